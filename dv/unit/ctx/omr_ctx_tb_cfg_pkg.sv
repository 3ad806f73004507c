// omr_ctx_tb_cfg_pkg: configuration of the context cache unit testbench.
// One of the defines CFG_ENCLOSURE or CFG_BOOT selects the shipped configuration whose
// parameters the bench passes to omr_ctx (see the specification, Unit interfaces, Configuration
// parameters). Every width and size used by the bench's interfaces and classes comes from here.
package omr_ctx_tb_cfg_pkg;

`ifdef CFG_BOOT
  localparam string CFG_NAME = "boot-25g";
  localparam int QID_W = 7;
  localparam int CTX_ENTRIES = 16;
  localparam int CTX_WAYS = 2;
  localparam int CTX_ROB = 16;
  localparam int DATA_W = 128;
  localparam int NUM_QP = 64;
  localparam int NUM_RAW = 4;
`elsif CFG_ENCLOSURE
  localparam string CFG_NAME = "enclosure-100g";
  localparam int QID_W = 15;
  localparam int CTX_ENTRIES = 512;
  localparam int CTX_WAYS = 4;
  localparam int CTX_ROB = 256;
  localparam int DATA_W = 512;
  localparam int NUM_QP = 16384;
  localparam int NUM_RAW = 64;
`else
  // Neither configuration define is given: stop the compilation here.
  `omr_ctx_tb_needs_CFG_ENCLOSURE_or_CFG_BOOT
`endif

  localparam int NUM_QUEUES = NUM_QP + NUM_RAW;
  localparam int KEEP_W = DATA_W / 8;
  localparam int LINE_W = 1024;
  localparam int LINE_BYTES = 128;
  localparam int MASK_W = 128;
  localparam int NBEATS = LINE_BYTES / KEEP_W;
  localparam int NSETS = CTX_ENTRIES / CTX_WAYS;
  localparam int SET_W = $clog2(NSETS);
  localparam int WAY_W = $clog2(CTX_WAYS);
  localparam int TAG_W = 8;
  localparam int OP_W = 3;
  localparam int INFO_W = 16;
  localparam int ADDR_W = 48;
  localparam int LEN_W = 13;
  localparam int ERR_CODE_W = 4;
  localparam int EV_W = 16;
  localparam int NUM_CLIENTS = 6;

  // Client port order: the order in which the bench samples the ports within one cycle.
  localparam int CL_SEG = 0;
  localparam int CL_RESP = 1;
  localparam int CL_RETX = 2;
  localparam int CL_CQ = 3;
  localparam int CL_CSR = 4;
  localparam int CL_DBG = 5;

  function automatic string client_name(int c);
    case (c)
      CL_SEG:  return "seg";
      CL_RESP: return "resp";
      CL_RETX: return "retx";
      CL_CQ:   return "cq";
      CL_CSR:  return "csr";
      default: return "dbg";
    endcase
  endfunction

  // DBG_WAY response info (m_c_rsp_info), as the Unit interfaces chapter lays it out: [15]
  // valid, [14] dirty, [13] fill pending, [12:0] owner tag; the owner qid is
  // tag * NSETS + set.
  function automatic bit dbg_info_defined();
    return 1'b1;
  endfunction

  function automatic bit dbg_info_valid(logic [INFO_W-1:0] info);
    return info[INFO_W-1];
  endfunction

  function automatic bit dbg_info_dirty(logic [INFO_W-1:0] info);
    return info[INFO_W-2];
  endfunction

  function automatic int dbg_info_owner(logic [INFO_W-1:0] info, int set);
    return int'(info[12:0]) * NSETS + set;
  endfunction

  // ev_pulse bits whose counts the bench can predict exactly, in the order the Unit interfaces
  // chapter lists the context cache's events.
  localparam int EV_WRITE_BACK = 4;
  localparam int EV_FILL_ERROR = 6;
  localparam int EV_WB_ERROR = 7;
  localparam int EV_DEBUG_READ = 8;

  function automatic bit ev_order_defined();
    return 1'b1;
  endfunction

endpackage
