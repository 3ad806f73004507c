// omr_resp_cls: responder classify stage.
// Function: context responses (in the context cache's order: per queue in request order,
//   queues may overtake) are written by tag into two small RAMs of the fields the responder
//   needs, and their tags queue in arrival order. R pops a tag and reads the descriptor and
//   context RAMs; C0 holds the RAM outputs and selects the packet's classify state: the result
//   of the packet in C1 when it is of the same queue (bypass), else the forwarding entry when
//   valid, else the context read. C1 classifies the PSN against EPSN (24-bit serial: zero
//   difference expected, negative duplicate, positive out of sequence), decides the action
//   (no placement, Write, Send or raw receive, RQ flush), the ACK or NAK, writes the new state
//   into the forwarding entry and hands the packet to the engine.
// Selective repeat: with PSN - EPSN in 1..128, a Write without immediate and a Send segment
//   whose receive WQE exists (the WQE of MSN m is at the queue's stride: RQ index of RMSN +
//   (m - RMSN) x stride) are placed out of order and marked in the SR bitmap; a Send end so
//   placed takes a deferred-completion record of the pool (a credit here, a bit in the end
//   bitmap of its queue's directory slot, omr_resp_srdc; the tail appends the record to the
//   slot's list). A packet taken in order (a Read by its PSN count) advances EPSN over the
//   marked run (omr_resp_srbm); the end bits it passes are counted (k) and go with the packet
//   to the tail, which releases that many records in MSN order; RMSN and the RQ index move by
//   k here, so the packet's ACK names the new RMSN.
// RQ space: a reliable-connection queue's test is exact (message m's WQE exists when
//   ((m - RMSN) + 1) x stride <= RQ_PI - index). A raw queue's WQEs take 1 to 5 blocks: with m
//   frames taken by classify but not applied by the engine (at most 3), the WQE surely exists
//   if RQ_PI - RQ_CI > 5m; with m = 0 the test is exact, else C1 waits for the engine.
// Latency: R, C0, C1: three cycles from a context response to the engine's input FIFO when
//   nothing waits. One packet per cycle, back to back on one queue (the deferred-completion
//   record, like the forwarding state, is bypassed from C1 to a C0 packet of the same queue).
// Handshakes: context responses have no ready (one tag per outstanding READ, and the tag FIFO
//   and RAMs hold CTX_TAGS); m_pk valid/ready to the engine; m_pk_valid does not depend on
//   m_pk_ready and the C1 payload is stable while it waits.
`include "omr_defs.vh"

module omr_resp_cls #(
    parameter integer QID_W     = 15,
    parameter integer RXH_W     = 8,
    parameter integer CTX_TAGS  = 16,
    parameter integer FE_N      = 32,
    parameter integer SRDC_DIR  = 16,
    parameter integer SRDC_POOL = 256
) (
    input  wire                        clk,              // clock
    input  wire                        rst,              // synchronous reset, active high
    input  wire [                 7:0] cfg_ack_every,    // ACK every N packets (0: on request)
    // descriptor RAM write from admission
    input  wire                        pd_we,            // write at pd_tag
    input  wire [$clog2(CTX_TAGS)-1:0] pd_tag,           // context tag
    input  wire [                 1:0] pd_kind,          // packet, raw frame, flush
    input  wire [           QID_W-1:0] pd_qid,           // queue
    input  wire [                 7:0] pd_opc,           // opcode
    input  wire                        pd_ackreq,        // ack request
    input  wire                        pd_solic,         // solicited event
    input  wire [                23:0] pd_psn,           // PSN
    input  wire [                63:0] pd_w12,           // header bytes 12..19
    input  wire [                31:0] pd_rkey,          // key
    input  wire [                31:0] pd_mlen,          // message length
    input  wire [                31:0] pd_imm,           // immediate
    input  wire [     `OMR_FLEN_W-1:0] pd_paylen,        // payload bytes
    input  wire [     `OMR_FLEN_W-1:0] pd_payoff,        // payload offset in the frame
    input  wire [           RXH_W-1:0] pd_handle,        // RX buffer frame
    input  wire [    $clog2(FE_N)-1:0] pd_fe,            // forwarding entry
    // context responses (no ready)
    input  wire                        s_ctx_rsp_valid,  // response
    input  wire [      `OMR_TAG_W-1:0] s_ctx_rsp_tag,    // tag (bit 7: a write's response)
    input  wire [ `OMR_CTX_LINE_W-1:0] s_ctx_rsp_data,   // line
    input  wire                        s_ctx_rsp_err,    // fill error: line not valid
    // tag release to admission
    output wire                        tag_free_valid,   // tag returned
    output wire [$clog2(CTX_TAGS)-1:0] tag_free_idx,     // tag value
    // forwarding table
    output wire [    $clog2(FE_N)-1:0] c0_idx,           // entry read in C0
    input  wire                        c0_sv,            // state valid
    input  wire [                23:0] c0_epsn,          // EPSN
    input  wire                        c0_nak_sent,      // NAK_SENT
    input  wire [                 1:0] c0_opseq,         // OPSEQ
    input  wire [               127:0] c0_srbm,          // SR bitmap
    input  wire [                 6:0] c0_ack_pend,      // ACK_PEND
    input  wire [                23:0] c0_rmsn,          // RMSN
    input  wire [                 1:0] c0_pinc,          // classify message count
    input  wire [                15:0] c0_rqi,           // WQE index of message RMSN
    input  wire                        c0_fail,          // queue failed
    output wire [    $clog2(FE_N)-1:0] c1_idx,           // entry of C1
    input  wire [                15:0] c1_rqb,           // engine RQ consumer index
    input  wire [                 1:0] c1_pdec,          // engine message count
    output wire                        cls_we,           // write classify state
    output wire                        cls_init,         // also load the engine fields
    output wire [                23:0] cls_epsn,         // EPSN
    output wire                        cls_nak_sent,     // NAK_SENT
    output wire [                 1:0] cls_opseq,        // OPSEQ
    output wire [               127:0] cls_srbm,         // SR bitmap
    output wire [                 6:0] cls_ack_pend,     // ACK_PEND
    output wire [                23:0] cls_rmsn,         // RMSN
    output wire [                 1:0] cls_pinc,         // classify message count
    output wire [                15:0] cls_rqi,          // WQE index of message RMSN
    output wire [                15:0] cls_rqb,          // RQ_CI from the context
    // classified packet to the engine
    output wire                        m_pk_valid,       // packet offered
    input  wire                        m_pk_ready,       // packet taken
    output wire [                 1:0] m_pk_act,         // action
    output wire                        m_pk_sr,          // selective-repeat queue
    output wire                        m_pk_oos,         // placed out of order
    output wire                        m_pk_raw,         // raw frame
    output wire [           QID_W-1:0] m_pk_qid,         // queue
    output wire [    $clog2(FE_N)-1:0] m_pk_fe,          // forwarding entry
    output wire [                 7:0] m_pk_opc,         // opcode
    output wire [                23:0] m_pk_psn,         // PSN
    output wire                        m_pk_solic,       // solicited
    output wire                        m_pk_imm_en,      // the opcode carries an immediate
    output wire                        m_pk_need_wqe,    // Write with immediate: WQE at end
    output wire                        m_pk_msg_end,     // completes a WQE-consuming message
    output wire [                15:0] m_pk_wqe_idx,     // receive WQE (reliable connection)
    output wire [                 1:0] m_pk_stride,      // RQ_STRIDE of the queue
    output wire [                15:0] m_pk_rqi_next,    // WQE index of RMSN after the packet
    output wire                        m_pk_dc_new,      // Send end out of order: a record
    output wire [                 7:0] m_pk_dc_rel,      // deferred completions it releases
    output wire                        m_pk_dc_flush,    // RQ flush: take the slot's records
    output wire [$clog2(SRDC_DIR)-1:0] m_pk_dc_slot,     // directory slot of the queue
    output wire [                63:0] m_pk_w12,         // header bytes 12..19
    output wire [                31:0] m_pk_rkey,        // key
    output wire [                31:0] m_pk_mlen,        // message length
    output wire [                31:0] m_pk_imm,         // immediate
    output wire [     `OMR_FLEN_W-1:0] m_pk_paylen,      // payload bytes
    output wire [     `OMR_FLEN_W-1:0] m_pk_payoff,      // payload offset
    output wire [           RXH_W-1:0] m_pk_handle,      // frame
    output wire                        m_pk_has_frame,   // a frame to place or free
    output wire                        m_pk_ack_en,      // send an ACK or NAK
    output wire                        m_pk_ack_hold,    // accepted, ACK left to the timer
    output wire [                23:0] m_pk_ack_psn,     // its PSN
    output wire [                 7:0] m_pk_ack_syn,     // its syndrome
    output wire [                23:0] m_pk_ack_msn,     // responder MSN
    output wire                        m_pk_fail,        // the packet is refused: fatal
    output wire [                 7:0] m_pk_fail_syn,    // NAK syndrome for it
    output wire [                 7:0] m_pk_fail_code,   // error code for it
    output wire                        m_pk_wr,          // responder state changed
    output wire [               143:0] m_pk_cxa,         // ACK addressing fields
    output wire [                15:0] m_pk_pd,          // protection domain
    output wire [                15:0] m_pk_rq_cqn,      // RQ completion queue
    output wire [                47:0] m_pk_rq_base,     // RQ ring base
    output wire [                 4:0] m_pk_rq_log,      // RQ ring size log
    output wire [                15:0] m_pk_rq_pi,       // RQ producer index
    output wire [                 7:0] m_pk_err_syn,     // context error syndrome
    // Read request to the read-request table (taken with the packet)
    output wire [                 1:0] m_pk_rd,          // 0 none, 1 new Read, 2 duplicate
    output wire [                23:0] m_pk_rd_npsn,     // PSNs the Read consumes
    output wire [                 2:0] m_pk_rd_mtu,      // MTU_CODE of the queue
    output wire [                 3:0] m_pk_rd_depth,    // RD_RESP_DEPTH of the queue
    // events
    output wire                        ev_accept,        // expected packet accepted
    output wire                        ev_dup,           // duplicate
    output wire                        ev_oos,           // out of sequence
    output wire                        ev_nak_seq,       // NAK sequence decided
    output wire                        ev_rnr,           // RNR NAK decided
    output wire                        ev_drop,          // dropped: queue not ready or failed
    output wire                        ev_ctx_err,       // dropped: context fill error
    output wire                        ev_raw_drop,      // raw frame dropped: RQ empty
    output wire                        ev_inv,           // invalid request refused
    output wire                        ev_sr_send,       // Send segment placed out of order
    output wire                        ev_sr_drop,       // unmarked packet in the window dropped
    output wire                        ev_sr_dc,         // deferred completion carried
    output wire                        ev_sr_dc_full,    // message end dropped at the bound
    output wire                        ev_stall,         // C1 waits for the engine
    // deferred-completion pool
    input  wire                        dc_ready,         // the pool's reset sweep is done
    input  wire                        dc_ret,           // a record freed by the tail
    input  wire                        dc_ret2           // a second one in the same cycle
);

  localparam integer TAG_IW = $clog2(CTX_TAGS);
  localparam integer FE_W = $clog2(FE_N);
  localparam [1:0] K_PKT = 2'd0;
  localparam [1:0] K_RAW = 2'd1;
  localparam [1:0] K_FLUSH = 2'd2;
  localparam [1:0] A_NONE = 2'd0;
  localparam [1:0] A_WRITE = 2'd1;
  localparam [1:0] A_SEND = 2'd2;
  localparam [1:0] A_FLUSH = 2'd3;
  localparam integer PD_W = 2 + QID_W + 8 + 2 + 24 + 64 + 96 + 26 + RXH_W + FE_W;
  localparam integer CXA_W = 144;
  localparam integer CXB_W = 2 + 7 + 128 + 1 + 2 + 5 + 1 + 16 + 16 + 48 + 5 + 16 + 24 + 1 + 7 + 24 +
      16 + 8 + 8 + 1;
  localparam integer ST_W = 16 + 128 + 2 + 24 + 1 + 7 + 24 + 2;
  localparam [23:0] SR_WIN = 24'd128;
  localparam [7:0] MAX_PEND = 8'd127;

  generate
    if (CTX_TAGS < 2 || (CTX_TAGS & (CTX_TAGS - 1)) != 0) begin : g_bad_tags
      $error("omr_resp_cls: CTX_TAGS must be a power of two, at least 2");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Descriptor RAM (written at admission) and context-field RAMs (written at the response).
  // ------------------------------------------------------------------------------------------
  wire [           PD_W-1:0] pd_wdata;
  wire [           PD_W-1:0] pd_rdata;
  wire [          CXA_W-1:0] cxa_wdata;
  wire [          CXA_W-1:0] cxa_rdata;
  wire [          CXB_W-1:0] cxb_wdata;
  wire [          CXB_W-1:0] cxb_rdata;
  wire                       rsp_rd;
  wire                       tq_m_valid;
  wire [         TAG_IW-1:0] tq_m_data;
  wire                       rd_go;
  wire [`OMR_CTX_LINE_W-1:0] cl;

  assign pd_wdata = {
    pd_kind,
    pd_qid,
    pd_opc,
    pd_ackreq,
    pd_solic,
    pd_psn,
    pd_w12,
    pd_rkey,
    pd_mlen,
    pd_imm,
    pd_paylen,
    pd_payoff,
    pd_handle,
    pd_fe
  };

  assign cl = s_ctx_rsp_data;
  // ACK addressing: TOS, remote QPN, UDP source port, remote IP and MAC, VLAN enable, VID, PCP.
  assign cxa_wdata = {
    cl[`OMR_CX_TOS+:8],
    cl[`OMR_CX_RQPN+:24],
    cl[`OMR_CX_UDP_SPORT+:16],
    cl[`OMR_CX_RIP+:32],
    cl[`OMR_CX_RMAC+:48],
    cl[`OMR_CX_VLAN_EN],
    cl[`OMR_CX_VLAN_VID+:12],
    cl[`OMR_CX_VLAN_PCP+:3]
  };
  assign cxb_wdata = {
    cl[`OMR_CX_RQ_STRIDE+:`OMR_CX_RQ_STRIDE_W],
    cl[`OMR_CX_RD_RESP_DEPTH+:`OMR_CX_RD_RESP_DEPTH_W],
    cl[`OMR_CX_MTU_CODE+:`OMR_CX_MTU_CODE_W],
    cl[`OMR_CX_SR_BITMAP+:128],
    cl[`OMR_CX_SR_MODE],
    cl[`OMR_CX_OPSEQ+:`OMR_CX_OPSEQ_W],
    cl[`OMR_CX_RNR_TIMER+:`OMR_CX_RNR_TIMER_W],
    cl[`OMR_CX_ENABLE],
    cl[`OMR_CX_PD+:16],
    cl[`OMR_CX_RQ_CQN+:16],
    cl[`OMR_CX_RQ_BASE+:48],
    cl[`OMR_CX_RQ_LOG+:5],
    cl[`OMR_CX_RQ_PI+:16],
    cl[`OMR_CX_EPSN+:24],
    cl[`OMR_CX_NAK_SENT],
    cl[`OMR_CX_ACK_PEND+:`OMR_CX_ACK_PEND_W],
    cl[`OMR_CX_RMSN+:24],
    cl[`OMR_CX_RQ_CI+:16],
    cl[`OMR_CX_STATE+:8],
    cl[`OMR_CX_ERR_SYN+:8],
    s_ctx_rsp_err
  };

  /* verilator lint_off UNUSEDSIGNAL */
  // Context fields owned by other units (requester groups, rings of the SQ, token bucket) and
  // the tag bits above the READ tags.
  wire unused_ctx;
  assign unused_ctx = &{1'b0, cl, s_ctx_rsp_tag};
  /* verilator lint_on UNUSEDSIGNAL */

  // Write responses (tag bit 7) carry nothing the responder needs and are discarded.
  assign rsp_rd     = s_ctx_rsp_valid && !s_ctx_rsp_tag[`OMR_TAG_W-1];

  omr_ram_1r1w #(
      .WIDTH(PD_W),
      .DEPTH(CTX_TAGS)
  ) u_pd_ram (
      .clk    (clk),
      .wr_en  (pd_we),
      .wr_mask(1'b1),
      .wr_addr(pd_tag),
      .wr_data(pd_wdata),
      .rd_en  (rd_go),
      .rd_addr(tq_m_data),
      .rd_data(pd_rdata)
  );

  omr_ram_1r1w #(
      .WIDTH(CXA_W),
      .DEPTH(CTX_TAGS)
  ) u_cxa_ram (
      .clk    (clk),
      .wr_en  (rsp_rd),
      .wr_mask(1'b1),
      .wr_addr(s_ctx_rsp_tag[TAG_IW-1:0]),
      .wr_data(cxa_wdata),
      .rd_en  (rd_go),
      .rd_addr(tq_m_data),
      .rd_data(cxa_rdata)
  );

  omr_ram_1r1w #(
      .WIDTH(CXB_W),
      .DEPTH(CTX_TAGS)
  ) u_cxb_ram (
      .clk    (clk),
      .wr_en  (rsp_rd),
      .wr_mask(1'b1),
      .wr_addr(s_ctx_rsp_tag[TAG_IW-1:0]),
      .wr_data(cxb_wdata),
      .rd_en  (rd_go),
      .rd_addr(tq_m_data),
      .rd_data(cxb_rdata)
  );

  // Tags of returned READs in arrival order. At most CTX_TAGS READs are outstanding, so the
  // FIFO never refuses a tag (its checker asserts no push while full).
  /* verilator lint_off PINCONNECTEMPTY */
  // The tag FIFO's s_ready and count are not needed (no overflow by construction).
  omr_sync_fifo #(
      .WIDTH(TAG_IW),
      .DEPTH(CTX_TAGS)
  ) u_tagq (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rsp_rd),
      .s_ready(),
      .s_data (s_ctx_rsp_tag[TAG_IW-1:0]),
      .m_valid(tq_m_valid),
      .m_ready(rd_go),
      .m_data (tq_m_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A tag is free once its RAM words are read: the RAM outputs hold until the next read.
  assign tag_free_valid = rd_go;
  assign tag_free_idx   = tq_m_data;

  // ------------------------------------------------------------------------------------------
  // C0: RAM outputs and state selection
  // ------------------------------------------------------------------------------------------
  reg              c0_valid_reg;
  reg              c0_valid_next;
  reg              c1_valid_reg;
  reg              c1_valid_next;
  wire             c0_adv;
  wire             c1_go;
  wire             c1_stall;
  wire             c1_we;
  reg  [ PD_W-1:0] c1_pd_reg;
  reg  [CXA_W-1:0] c1_cxa_reg;
  reg  [CXB_W-1:0] c1_cxb_reg;
  reg  [ ST_W-1:0] c1_st_reg;
  reg              c1_init_reg;
  reg              c1_fail_reg;
  reg  [     23:0] c1_rd_npsn_reg;
  reg  [      7:0] c1_rd_pre_reg;
  reg              c1_rd_lbad_reg;
  wire [     23:0] c0_rd_npsn;
  wire [      7:0] c0_rd_pre;
  wire             c0_rd_lbad;
  wire [ ST_W-1:0] c1_new_st;
  wire [ ST_W-1:0] c0_ctx_st;
  wire [ ST_W-1:0] c0_fe_st;
  reg  [ ST_W-1:0] c0_st_sel;
  wire             c0_byp;

  assign rd_go  = tq_m_valid && (!c0_valid_reg || c0_adv);
  assign c0_adv = c0_valid_reg && (!c1_valid_reg || c1_go);

  always @* begin
    c0_valid_next = c0_valid_reg;
    if (rd_go) begin
      c0_valid_next = 1'b1;
    end else if (c0_adv) begin
      c0_valid_next = 1'b0;
    end
  end

  always @* begin
    c1_valid_next = c1_valid_reg;
    if (c0_adv) begin
      c1_valid_next = 1'b1;
    end else if (c1_go) begin
      c1_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      c0_valid_reg <= 1'b0;
      c1_valid_reg <= 1'b0;
    end else begin
      c0_valid_reg <= c0_valid_next;
      c1_valid_reg <= c1_valid_next;
    end
  end

  // C0 fields
  wire [FE_W-1:0] c0_fe;
  assign c0_fe = pd_rdata[FE_W-1:0];
  assign c0_idx = c0_fe;
  // Context state: SR bitmap, OPSEQ, EPSN, NAK_SENT, ACK_PEND, RMSN from the line; no message
  // pending.
  assign c0_ctx_st = {
    cxb_rdata[17+:16],
    cxb_rdata[199+:128],
    cxb_rdata[196+:2],
    cxb_rdata[65+:24],
    cxb_rdata[64],
    cxb_rdata[57+:7],
    cxb_rdata[33+:24],
    2'd0
  };
  assign c0_fe_st = {
    c0_rqi, c0_srbm, c0_opseq, c0_epsn, c0_nak_sent, c0_ack_pend, c0_rmsn, c0_pinc
  };
  // The packet in C1 of the same queue goes this cycle: its result is newer than the entry.
  assign c0_byp = c1_go && c1_we && (c1_idx == c0_fe);

  // Deferred-completion directory slot of the packet's queue: the C1 packet's result when it
  // is of the same queue and goes this cycle (bypass), else the directory.
  localparam integer DC_IW = $clog2(SRDC_DIR);
  localparam integer CR_W = $clog2(SRDC_POOL + 1);
  wire             c0_dir_hit;
  wire [DC_IW-1:0] c0_dir_idx;
  wire [    127:0] c0_ebm;
  wire             dir_free_any;
  wire [DC_IW-1:0] dir_free_idx;
  wire             dir_we;
  wire             dir_vld;
  wire [DC_IW-1:0] dir_widx;
  wire [    127:0] dir_webm;
  wire             c1_dir_hit_new;
  wire [DC_IW-1:0] c1_dir_idx_new;
  wire [    127:0] c1_ebm_new;
  reg              c1_dir_hit_reg;
  reg  [DC_IW-1:0] c1_dir_idx_reg;
  reg  [    127:0] c1_ebm_reg;

  omr_resp_srdc #(
      .QID_W(QID_W),
      .SLOTS(SRDC_DIR)
  ) u_srdc (
      .clk     (clk),
      .rst     (rst),
      .lk_qid  (pd_rdata[PD_W-2-QID_W+:QID_W]),
      .lk_hit  (c0_dir_hit),
      .lk_idx  (c0_dir_idx),
      .lk_ebm  (c0_ebm),
      .free_any(dir_free_any),
      .free_idx(dir_free_idx),
      .wr_en   (dir_we),
      .wr_vld  (dir_vld),
      .wr_idx  (dir_widx),
      .wr_qid  (c1_pd_reg[PD_W-2-QID_W+:QID_W]),
      .wr_ebm  (dir_webm)
  );

  always @(posedge clk) begin
    if (rst) begin
      c1_dir_hit_reg <= 1'b0;
    end else if (c0_adv) begin
      c1_dir_hit_reg <= c0_byp ? c1_dir_hit_new : c0_dir_hit;
    end
  end

  always @(posedge clk) begin
    if (c0_adv) begin
      c1_dir_idx_reg <= c0_byp ? c1_dir_idx_new : c0_dir_idx;
      c1_ebm_reg     <= c0_byp ? c1_ebm_new : c0_ebm;
    end
  end

  // Pool credits: records not yet decided. One is taken per record decided in C1 and returned
  // by the tail for each record it takes from a list or never appends.
  reg  [CR_W-1:0] dc_cred_reg;
  reg  [CR_W-1:0] dc_cred_next;
  wire            dc_take;

  always @* begin
    dc_cred_next = dc_cred_reg + {{(CR_W - 1) {1'b0}}, dc_ret} + {{(CR_W - 1) {1'b0}}, dc_ret2};
    if (dc_take) begin
      dc_cred_next = dc_cred_next - {{(CR_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dc_cred_reg <= SRDC_POOL[CR_W-1:0];
    end else begin
      dc_cred_reg <= dc_cred_next;
    end
  end

  always @* begin
    if (c0_byp) begin
      c0_st_sel = c1_new_st;
    end else if (c0_sv) begin
      c0_st_sel = c0_fe_st;
    end else begin
      c0_st_sel = c0_ctx_st;
    end
  end

  always @(posedge clk) begin
    if (c0_adv) begin
      c1_pd_reg      <= pd_rdata;
      c1_cxa_reg     <= cxa_rdata;
      c1_cxb_reg     <= cxb_rdata;
      c1_st_reg      <= c0_st_sel;
      c1_init_reg    <= !c0_byp && !c0_sv;
      c1_fail_reg    <= c0_fail;
      c1_rd_npsn_reg <= c0_rd_npsn;
      c1_rd_pre_reg  <= c0_rd_pre;
      c1_rd_lbad_reg <= c0_rd_lbad;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read request: PSN count max(1, ceil(length / MTU)), computed in C0 so that C1 adds it to
  // EPSN without a shift in its path. A length above 2^31 (the largest message) is invalid.
  // ------------------------------------------------------------------------------------------
  omr_resp_rdn u_rdn (
      .mtu_code(cxb_rdata[327+:3]),
      .len     (pd_rdata[FE_W+RXH_W+13+13+32+:32]),
      .npsn    (c0_rd_npsn),
      .len_bad (c0_rd_lbad)
  );

  // Selective repeat: the SR bitmap shift of a Read before its run, its PSN count minus one,
  // floor((length - 1) / MTU) (0 for a zero length), clamped to 128 (every mark then lies
  // inside the Read's own PSNs). One decrement and a five-way select, beside the count above.
  wire [ 2:0] c0_rd_code = (cxb_rdata[327+:3] > 3'd4) ? 3'd4 : cxb_rdata[327+:3];
  wire [31:0] c0_rd_len = pd_rdata[FE_W+RXH_W+13+13+32+:32];
  wire [31:0] c0_rd_lm1 = c0_rd_len - 32'd1;
  reg  [23:0] c0_rd_q;

  always @* begin
    case (c0_rd_code)
      3'd0:    c0_rd_q = c0_rd_lm1[31:8];
      3'd1:    c0_rd_q = {1'b0, c0_rd_lm1[31:9]};
      3'd2:    c0_rd_q = {2'b0, c0_rd_lm1[31:10]};
      3'd3:    c0_rd_q = {3'b0, c0_rd_lm1[31:11]};
      default: c0_rd_q = {4'b0, c0_rd_lm1[31:12]};
    endcase
  end

  assign c0_rd_pre = (c0_rd_len == 32'd0) ? 8'd0 :
      ((c0_rd_q[23:7] != 17'd0) ? 8'd128 : {1'b0, c0_rd_q[6:0]});

  /* verilator lint_off UNUSEDSIGNAL */
  // The low eight bits of the decremented length are below every MTU.
  wire unused_rd_lm1;
  assign unused_rd_lm1 = &{1'b0, c0_rd_lm1[7:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // C1's copy of the context's responder state: C0 has already selected the state used.
  wire unused_c1;
  assign unused_c1 = &{1'b0, c1_cxb_reg[326:199], c1_cxb_reg[197:196], c1_cxb_reg[88:33]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------------------------
  // C1 fields
  // ------------------------------------------------------------------------------------------
  localparam integer P_FE = 0;
  localparam integer P_HANDLE = P_FE + FE_W;
  localparam integer P_PAYOFF = P_HANDLE + RXH_W;
  localparam integer P_PAYLEN = P_PAYOFF + 13;
  localparam integer P_IMM = P_PAYLEN + 13;
  localparam integer P_MLEN = P_IMM + 32;
  localparam integer P_RKEY = P_MLEN + 32;
  localparam integer P_W12 = P_RKEY + 32;
  localparam integer P_PSN = P_W12 + 64;
  localparam integer P_SOLIC = P_PSN + 24;
  localparam integer P_ACKREQ = P_SOLIC + 1;
  localparam integer P_OPC = P_ACKREQ + 1;
  localparam integer P_QID = P_OPC + 8;
  localparam integer P_KIND = P_QID + QID_W;

  wire [1:0] kind = c1_pd_reg[P_KIND+:2];
  wire [7:0] opc = c1_pd_reg[P_OPC+:8];
  wire ackreq = c1_pd_reg[P_ACKREQ];
  wire [23:0] psn = c1_pd_reg[P_PSN+:24];
  wire [FE_W-1:0] fe = c1_pd_reg[P_FE+:FE_W];

  wire cx_enable = c1_cxb_reg[190];
  wire [4:0] cx_rnr_timer = c1_cxb_reg[191+:5];
  wire cx_sr = c1_cxb_reg[198];
  wire [15:0] cx_rq_pi = c1_cxb_reg[89+:16];
  wire [6:0] cx_rd = c1_cxb_reg[327+:7];
  wire [15:0] cx_rq_ci = c1_cxb_reg[17+:16];
  wire [7:0] cx_state = c1_cxb_reg[9+:8];
  wire cx_rsp_err = c1_cxb_reg[0];
  wire [1:0] cx_stride = c1_cxb_reg[334+:2];

  wire [127:0] st_bm = c1_st_reg[60+:128];
  wire [1:0] st_opseq = c1_st_reg[58+:2];
  wire [23:0] st_epsn = c1_st_reg[34+:24];
  wire st_nak = c1_st_reg[33];
  wire [6:0] st_apend = c1_st_reg[26+:7];
  wire [23:0] st_rmsn = c1_st_reg[2+:24];
  wire [15:0] st_rqi = c1_st_reg[188+:16];
  wire [1:0] st_pinc = c1_st_reg[0+:2];

  // Opcode classes
  wire is_wr = (opc <= `OMR_OPC_WRITE_ONLY_IMM);
  wire is_sd = (opc >= `OMR_OPC_SEND_FIRST) && (opc <= `OMR_OPC_SEND_ONLY_IMM);
  wire wr_imm_end = (opc == `OMR_OPC_WRITE_LAST_IMM) || (opc == `OMR_OPC_WRITE_ONLY_IMM);
  wire sd_start = (opc == `OMR_OPC_SEND_FIRST) || (opc == `OMR_OPC_SEND_ONLY) ||
      (opc == `OMR_OPC_SEND_ONLY_IMM);
  wire sd_end = (opc == `OMR_OPC_SEND_LAST) || (opc == `OMR_OPC_SEND_LAST_IMM) ||
      (opc == `OMR_OPC_SEND_ONLY) || (opc == `OMR_OPC_SEND_ONLY_IMM);
  wire is_rd = (opc == `OMR_OPC_READ_REQ);
  wire imm_en = wr_imm_end || (opc == `OMR_OPC_SEND_LAST_IMM) || (opc == `OMR_OPC_SEND_ONLY_IMM);

  // Opcode sequence (Transport format, Opcode sequence): a FIRST or ONLY (a Read request
  // counts as an ONLY) needs no message in progress; a MIDDLE or LAST needs one of its own
  // family (Write or Send) in progress. OPSEQ is the family of the message in progress.
  wire op_first = (opc == `OMR_OPC_WRITE_FIRST) || (opc == `OMR_OPC_SEND_FIRST);
  wire op_cont = (opc == `OMR_OPC_WRITE_MIDDLE) || (opc == `OMR_OPC_WRITE_LAST) ||
      (opc == `OMR_OPC_WRITE_LAST_IMM) || (opc == `OMR_OPC_SEND_MIDDLE) ||
      (opc == `OMR_OPC_SEND_LAST) || (opc == `OMR_OPC_SEND_LAST_IMM);
  wire op_mid = (opc == `OMR_OPC_WRITE_MIDDLE) || (opc == `OMR_OPC_SEND_MIDDLE);
  wire [1:0] op_fam = is_wr ? `OMR_OPSEQ_WRITE : `OMR_OPSEQ_SEND;
  // Under selective repeat the marked packets an advance passes are not classified in order:
  // the advance leaves OPSEQ unknown, the next packet taken in order is not checked and sets
  // OPSEQ from its own opcode (a MIDDLE: its family), and checks resume after it.
  wire op_unk = (st_opseq == `OMR_OPSEQ_UNKNOWN);
  wire seq_ok = op_unk || (op_cont ? (st_opseq == op_fam) : (st_opseq == `OMR_OPSEQ_NONE));
  wire [1:0] seq_next = (op_first || op_mid) ? op_fam : `OMR_OPSEQ_NONE;

  // PSN classification
  wire [23:0] psn_diff = psn - st_epsn;
  wire expected = (psn_diff == 24'd0);
  wire dup = psn_diff[23];

  // Selective repeat: d = PSN - EPSN in 1..128 is inside the window, bit d - 1 of the bitmap
  // (EPSN + d received). When EPSN arrives, EPSN advances over it and the run of received
  // PSNs after it: run = trailing ones of the bitmap (lowest zero isolated, then encoded),
  // bitmap shifted right by run + 1.
  wire sr_win = cx_sr && !expected && !dup && (psn_diff <= SR_WIN);
  wire [6:0] bm_idx = psn_diff[6:0] - 7'd1;
  wire bm_hit = st_bm[bm_idx];
  wire [7:0] bm_run;
  wire [127:0] bm_adv;
  wire bm_gap;
  wire bm_pass;

  // Engine fields: the context's for the first packet of a new entry.
  wire [15:0] eng_rqb = c1_init_reg ? cx_rq_ci : c1_rqb;
  // Raw queues: WQEs of 1 to 5 blocks, consumed in order at the engine's RQ index. With m
  // frames taken here and not yet applied by the engine, the next WQE surely exists when
  // RQ_PI - RQ index > 5m.
  wire [1:0] eng_pdec = c1_init_reg ? 2'd0 : c1_pdec;
  wire [1:0] pend_n = st_pinc - eng_pdec;
  wire [15:0] rq_avail = cx_rq_pi - eng_rqb;
  reg [3:0] pend_blks;

  always @* begin
    case (pend_n)
      2'd0: pend_blks = 4'd0;
      2'd1: pend_blks = 4'd5;
      2'd2: pend_blks = 4'd10;
      default: pend_blks = 4'd15;
    endcase
  end

  wire raw_rq_ok = (rq_avail > {12'd0, pend_blks});

  // Reliable connections: WQEs at the queue's stride, so the WQE of MSN m is at the index of
  // RMSN's WQE + (m - RMSN) x stride and exists when ((m - RMSN) + 1) x stride <= RQ_PI -
  // index (exact: no wait for the engine). A Send out of order names m in its header (bytes
  // 13..15); a packet taken in order and a Write with immediate take RMSN's WQE.
  wire [23:0] sd_msn = c1_pd_reg[P_W12+32+:24];
  wire [23:0] msn_rel = (is_sd && !expected) ? (sd_msn - st_rmsn) : 24'd0;
  wire [16:0] wqe_need = {1'b0, msn_rel[15:0] + 16'd1} << cx_stride;
  wire [15:0] rc_avail = cx_rq_pi - st_rqi;
  wire rc_rq_ok = (msn_rel[23:13] == 11'd0) && (wqe_need <= {1'b0, rc_avail});
  wire [15:0] wqe_idx = st_rqi + (msn_rel[15:0] << cx_stride);
  wire rq_ok = (kind == K_RAW) ? raw_rq_ok : rc_rq_ok;
  wire rq_empty = !rq_ok && ((kind != K_RAW) || (pend_n == 2'd0));

  // Out-of-order placement. A Write without immediate completes nothing and consumes no WQE;
  // a Send FIRST or MIDDLE whose WQE exists is placed there at the offset its header carries.
  // A Send end is placed only with a deferred-completion record: a pool credit, a directory
  // slot (its queue's or a free one), and no record of its queue at a later PSN (the new one
  // goes to the tail of the queue's list, which stays in MSN order). A Write with immediate
  // end (no MSN in its header) and a Read are dropped.
  wire sr_send = is_sd && !sd_end && rq_ok;
  wire sr_end = is_sd && sd_end && rq_ok;
  wire dc_room = dc_ready && (dc_cred_reg != {CR_W{1'b0}}) && (c1_dir_hit_reg || dir_free_any);
  wire dc_order = ((c1_ebm_reg >> bm_idx) == 128'd0);
  wire sr_end_ok = sr_end && dc_room && dc_order;
  wire sr_place = (is_wr && !wr_imm_end) || sr_send || sr_end_ok;

  wire [7:0] pre_amt = is_rd ? c1_rd_pre_reg : 8'd0;

  /* verilator lint_off UNUSEDSIGNAL */
  // Records are released by count, not by a place in the bitmap: the advance never stops in
  // front of one, so the advance unit's record compare is not used.
  wire unused_srbm;
  assign unused_srbm = &{1'b0, bm_pass};
  /* verilator lint_on UNUSEDSIGNAL */

  omr_resp_srbm u_srbm (
      .bm    (st_bm),
      .pre   (pre_amt),
      .lim_en(1'b0),
      .lim   (7'd0),
      .cut   (1'b0),
      .run   (bm_run),
      .pass  (bm_pass),
      .adv   (bm_adv),
      .gap   (bm_gap)
  );

  // End bitmap: shifted with the SR bitmap; the ends an advance passes (bits below pre + run)
  // are released, k of them.
  wire [127:0] ebm_src = c1_ebm_reg >> pre_amt;
  wire [127:0] ebm_adv = {1'b0, ebm_src[127:1]} >> bm_run;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 0 of the shifted end bitmap is the packet's own last PSN, never a recorded end.
  wire         unused_ebm;
  assign unused_ebm = &{1'b0, ebm_src[0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [  8:0] pass_n = {1'b0, pre_amt} + {1'b0, bm_run};
  wire    [127:0] pass_mask = (pass_n >= 9'd128) ? {128{1'b1}} : ~({128{1'b1}} << pass_n[6:0]);
  wire    [127:0] ebm_pass = c1_ebm_reg & pass_mask;
  reg     [  7:0] rel_n;
  integer         pc;

  always @* begin
    rel_n = 8'd0;
    for (pc = 0; pc < 128; pc = pc + 1) begin
      rel_n = rel_n + {7'd0, ebm_pass[pc]};
    end
  end

  // Decision inputs
  wire q_ready = cx_enable && (cx_state == `OMR_QPS_READY);
  wire live = !cx_rsp_err && (kind != K_FLUSH) && !c1_fail_reg && q_ready;
  wire pkt_exp = live && (kind == K_PKT) && expected;
  wire valid_opc = is_wr || is_sd || (is_rd && !c1_rd_lbad_reg);
  // An opcode the responder takes, in a valid position of its message
  wire good_opc = valid_opc && seq_ok;
  wire wqe_check = (live && (kind == K_RAW)) || (pkt_exp && good_opc && (sd_start || wr_imm_end));
  wire msg_end = (live && (kind == K_RAW)) || (pkt_exp && good_opc && (sd_end || wr_imm_end));
  wire accept = (live && (kind == K_RAW) && !rq_empty) ||
      (pkt_exp && good_opc && !(wqe_check && rq_empty));
  // An accepted packet of a selective-repeat queue whose advance passes recorded ends
  // releases them (a Read too).
  wire dc_rel_en = accept && (kind == K_PKT) && cx_sr && (rel_n != 8'd0);

  // Waits: a raw queue's WQE test is undecided, or a fourth unapplied message would be
  // counted.
  assign c1_stall = c1_valid_reg && ((wqe_check && !rq_ok && !rq_empty) ||
                                     (msg_end && accept && (pend_n == 2'd3)));

  // ACK coalescing
  wire [  7:0] apend_inc = {1'b0, st_apend} + 8'd1;
  wire         ack_due = ackreq || ((cfg_ack_every != 8'd0) && (apend_inc >= cfg_ack_every));

  reg  [  1:0] act;
  reg          ack_en;
  reg          ack_hold;
  reg  [ 23:0] ack_psn;
  reg  [  7:0] ack_syn;
  reg          fail;
  reg  [ 23:0] n_epsn;
  reg          n_nak;
  reg  [  1:0] n_opseq;
  reg  [127:0] n_bm;
  reg          oos;
  reg  [  6:0] n_apend;
  reg  [ 23:0] n_rmsn;
  reg  [ 15:0] n_rqi;
  reg  [  1:0] n_pinc;
  reg          wr;
  reg  [  1:0] rd;
  reg          rec_alloc;
  reg          ebm_shift;
  reg          dir_flush;

  always @* begin
    act       = A_NONE;
    ack_en    = 1'b0;
    ack_hold  = 1'b0;
    ack_psn   = psn;
    ack_syn   = `OMR_SYN_ACK;
    fail      = 1'b0;
    n_epsn    = st_epsn;
    n_nak     = st_nak;
    n_opseq   = st_opseq;
    n_bm      = st_bm;
    oos       = 1'b0;
    n_apend   = st_apend;
    n_rmsn    = st_rmsn;
    n_rqi     = st_rqi;
    n_pinc    = st_pinc;
    wr        = 1'b0;
    rd        = 2'd0;
    rec_alloc = 1'b0;
    ebm_shift = 1'b0;
    dir_flush = 1'b0;
    if (!cx_rsp_err && kind == K_FLUSH) begin
      // The RQ flush completes every WQE of the queue: its slot and records go with them.
      act       = A_FLUSH;
      wr        = 1'b1;
      dir_flush = c1_dir_hit_reg;
    end else if (live && kind == K_RAW) begin
      if (!rq_empty) begin
        act    = A_SEND;
        n_pinc = st_pinc + 2'd1;
        wr     = 1'b1;
      end
    end else if (live && kind == K_PKT) begin
      if (dup && is_rd) begin
        // Duplicate Read: the read-request table replays it or refuses it; no re-ACK.
        rd = 2'd2;
      end else if (dup) begin
        ack_en  = 1'b1;
        ack_psn = st_epsn - 24'd1;
      end else if (sr_win && bm_hit) begin
        // Selective repeat: already received out of order, a duplicate.
        ack_en  = 1'b1;
        ack_psn = st_epsn - 24'd1;
      end else if (sr_win && sr_place) begin
        // Selective repeat: placed out of order and marked; one NAK sequence per gap.
        act          = is_wr ? A_WRITE : A_SEND;
        oos          = 1'b1;
        n_bm[bm_idx] = 1'b1;
        wr           = 1'b1;
        rec_alloc    = sr_end_ok;
        if (!st_nak) begin
          ack_en  = 1'b1;
          ack_psn = st_epsn;
          ack_syn = `OMR_SYN_NAK_SEQ;
          n_nak   = 1'b1;
        end
      end else if (!expected) begin
        // One NAK sequence per gap: NAK_SENT holds it off until the expected PSN arrives.
        if (!st_nak) begin
          ack_en  = 1'b1;
          ack_psn = st_epsn;
          ack_syn = `OMR_SYN_NAK_SEQ;
          n_nak   = 1'b1;
          wr      = 1'b1;
        end
      end else if (!good_opc) begin
        // Unknown opcode or broken opcode sequence: NAK invalid, the queue to the error state.
        fail = 1'b1;
      end else if (wqe_check && rq_empty) begin
        // RNR NAK with the queue's delay code; the packet is not consumed.
        ack_en  = 1'b1;
        ack_syn = `OMR_SYN_RNR | {3'd0, cx_rnr_timer};
        n_nak   = 1'b1;
        wr      = 1'b1;
      end else if (is_rd) begin
        // Read: to the read-request table; its responses acknowledge it, no ACK here.
        n_epsn  = st_epsn + c1_rd_npsn_reg;
        n_nak   = 1'b0;
        n_opseq = `OMR_OPSEQ_NONE;
        wr      = 1'b1;
        rd      = 2'd1;
        if (cx_sr) begin
          // The bitmap moves by the Read's PSN count, then EPSN passes the run after its last
          // PSN. Marked PSNs passed are acknowledged now (the ACK names the newest in-order
          // PSN); marks left beyond a new gap give one NAK sequence naming the gap.
          n_epsn    = st_epsn + c1_rd_npsn_reg + {16'd0, bm_run};
          n_bm      = bm_adv;
          ebm_shift = 1'b1;
          n_rmsn    = st_rmsn + {16'd0, rel_n};
          n_rqi     = st_rqi + ({8'd0, rel_n} << cx_stride);
          if (bm_run != 8'd0) begin
            n_opseq = `OMR_OPSEQ_UNKNOWN;
          end
          if (bm_gap) begin
            ack_en  = 1'b1;
            ack_psn = st_epsn + c1_rd_npsn_reg + {16'd0, bm_run};
            ack_syn = `OMR_SYN_NAK_SEQ;
            n_nak   = 1'b1;
            n_apend = 7'd0;
          end else if (bm_run != 8'd0) begin
            ack_en  = 1'b1;
            ack_psn = st_epsn + c1_rd_npsn_reg + {16'd0, bm_run} - 24'd1;
            n_apend = 7'd0;
          end
        end
      end else begin
        act      = is_wr ? A_WRITE : A_SEND;
        n_epsn   = st_epsn + 24'd1;
        n_nak    = 1'b0;
        n_opseq  = seq_next;
        n_apend  = ack_due ? 7'd0 : ((apend_inc > MAX_PEND) ? 7'd127 : apend_inc[6:0]);
        ack_en   = ack_due;
        ack_hold = !ack_due;
        wr       = 1'b1;
        if (cx_sr) begin
          // EPSN passes the run of PSNs received out of order; the ACK names the newest. With
          // received PSNs left beyond a new gap, a NAK sequence names the gap's first PSN (it
          // acknowledges every PSN before it), once.
          n_epsn    = st_epsn + {16'd0, bm_run} + 24'd1;
          n_bm      = bm_adv;
          ebm_shift = 1'b1;
          ack_psn   = st_epsn + {16'd0, bm_run};
          if (bm_run != 8'd0) begin
            n_opseq = `OMR_OPSEQ_UNKNOWN;
          end
          if (bm_gap) begin
            ack_en   = 1'b1;
            ack_hold = 1'b0;
            ack_psn  = st_epsn + {16'd0, bm_run} + 24'd1;
            ack_syn  = `OMR_SYN_NAK_SEQ;
            n_nak    = 1'b1;
            n_apend  = 7'd0;
          end
        end
        // RMSN and the RQ index: the packet's own message end, then the released ends.
        n_rmsn = st_rmsn + {23'd0, msg_end} + (cx_sr ? {16'd0, rel_n} : 24'd0);
        n_rqi  = st_rqi + (({8'd0, (cx_sr ? rel_n : 8'd0)} + {15'd0, msg_end}) << cx_stride);
        if (msg_end) begin
          n_pinc = st_pinc + 2'd1;
        end
      end
    end
  end

  assign c1_new_st = {n_rqi, n_bm, n_opseq, n_epsn, n_nak, n_apend, n_rmsn, n_pinc};

  // Directory slot written when the packet leaves C1; the same result is bypassed to C0. A
  // new end bit, or the end bitmap shifted by the advance; an empty bitmap frees the slot.
  wire [127:0] ebm_next = rec_alloc ? (c1_ebm_reg | (128'd1 << bm_idx)) :
      (ebm_shift ? ebm_adv : c1_ebm_reg);
  assign dc_take = c1_go && c1_we && rec_alloc;
  assign dir_we = c1_go && c1_we && (c1_dir_hit_reg || rec_alloc);
  assign dir_vld = !dir_flush && (ebm_next != 128'd0);
  assign dir_widx = c1_dir_hit_reg ? c1_dir_idx_reg : dir_free_idx;
  assign dir_webm = ebm_next;
  assign c1_dir_hit_new = dir_we ? dir_vld : c1_dir_hit_reg;
  assign c1_dir_idx_new = dir_we ? dir_widx : c1_dir_idx_reg;
  assign c1_ebm_new = dir_we ? (dir_vld ? ebm_next : 128'd0) : c1_ebm_reg;
  // A failed context read leaves the state unknown: it is neither written nor forwarded.
  assign c1_we = !cx_rsp_err;
  assign c1_go = c1_valid_reg && !c1_stall && m_pk_ready;
  assign c1_idx = fe;

  assign cls_we = c1_go && c1_we;
  assign cls_init = c1_init_reg;
  assign cls_epsn = n_epsn;
  assign cls_nak_sent = n_nak;
  assign cls_opseq = n_opseq;
  assign cls_srbm = n_bm;
  assign cls_ack_pend = n_apend;
  assign cls_rmsn = n_rmsn;
  assign cls_pinc = n_pinc;
  assign cls_rqi = n_rqi;
  assign cls_rqb = cx_rq_ci;

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  assign m_pk_valid = c1_valid_reg && !c1_stall;
  assign m_pk_act = act;
  assign m_pk_sr = cx_sr;
  assign m_pk_oos = oos;
  assign m_pk_raw = (kind == K_RAW);
  assign m_pk_qid = c1_pd_reg[P_QID+:QID_W];
  assign m_pk_fe = fe;
  assign m_pk_opc = opc;
  assign m_pk_psn = psn;
  assign m_pk_solic = c1_pd_reg[P_SOLIC];
  assign m_pk_imm_en = imm_en;
  assign m_pk_need_wqe = wr_imm_end && !oos;
  assign m_pk_msg_end = msg_end && accept;
  // Receive WQE (reliable connection), stride, and the deferred completions of the packet.
  assign m_pk_wqe_idx = wqe_idx;
  assign m_pk_stride = cx_stride;
  assign m_pk_rqi_next = n_rqi;
  assign m_pk_dc_new = oos && rec_alloc;
  assign m_pk_dc_rel = dc_rel_en ? rel_n : 8'd0;
  assign m_pk_dc_flush = dir_flush;
  assign m_pk_dc_slot = c1_dir_hit_reg ? c1_dir_idx_reg : dir_free_idx;
  assign m_pk_w12 = c1_pd_reg[P_W12+:64];
  assign m_pk_rkey = c1_pd_reg[P_RKEY+:32];
  assign m_pk_mlen = c1_pd_reg[P_MLEN+:32];
  assign m_pk_imm = c1_pd_reg[P_IMM+:32];
  assign m_pk_paylen = c1_pd_reg[P_PAYLEN+:13];
  assign m_pk_payoff = c1_pd_reg[P_PAYOFF+:13];
  assign m_pk_handle = c1_pd_reg[P_HANDLE+:RXH_W];
  assign m_pk_has_frame = (kind != K_FLUSH);
  assign m_pk_ack_en = ack_en;
  assign m_pk_ack_hold = ack_hold;
  assign m_pk_ack_psn = ack_psn;
  assign m_pk_ack_syn = ack_syn;
  assign m_pk_ack_msn = n_rmsn;
  assign m_pk_fail = fail;
  assign m_pk_fail_syn = `OMR_SYN_NAK_INV;
  assign m_pk_fail_code = `OMR_ERR_REM_INV;
  assign m_pk_wr = wr;
  assign m_pk_cxa = c1_cxa_reg;
  assign m_pk_pd = c1_cxb_reg[174+:16];
  assign m_pk_rq_cqn = c1_cxb_reg[158+:16];
  assign m_pk_rq_base = c1_cxb_reg[110+:48];
  assign m_pk_rq_log = c1_cxb_reg[105+:5];
  assign m_pk_rq_pi = cx_rq_pi;
  assign m_pk_err_syn = c1_cxb_reg[1+:8];
  assign m_pk_rd = rd;
  assign m_pk_rd_npsn = c1_rd_npsn_reg;
  assign m_pk_rd_mtu = cx_rd[2:0];
  assign m_pk_rd_depth = cx_rd[6:3];

  // Events, one per packet leaving C1
  assign ev_accept = c1_go && accept && (kind == K_PKT);
  assign ev_dup = c1_go && live && (kind == K_PKT) && (dup || (sr_win && bm_hit));
  assign ev_oos = c1_go && live && (kind == K_PKT) && !expected && !dup && !(sr_win && bm_hit);
  assign ev_nak_seq = (c1_go && live && (kind == K_PKT) && !expected && !dup &&
                       !(sr_win && bm_hit) && !st_nak) ||
      (c1_go && accept && (kind == K_PKT) && cx_sr && bm_gap);
  assign ev_rnr = c1_go && pkt_exp && good_opc && wqe_check && rq_empty;
  assign ev_drop = c1_go && !cx_rsp_err && (kind != K_FLUSH) && (c1_fail_reg || !q_ready);
  assign ev_ctx_err = c1_go && cx_rsp_err;
  assign ev_raw_drop = c1_go && live && (kind == K_RAW) && rq_empty;
  assign ev_inv = c1_go && pkt_exp && !good_opc;
  assign ev_sr_send = c1_go && live && (kind == K_PKT) && sr_win && !bm_hit && is_sd && sr_place;
  assign ev_sr_drop = c1_go && live && (kind == K_PKT) && sr_win && !bm_hit && !sr_place;
  assign ev_sr_dc = c1_go && dc_rel_en;
  assign ev_sr_dc_full = c1_go && live && (kind == K_PKT) && sr_win && !bm_hit && sr_end &&
      !sr_end_ok;
  assign ev_stall = c1_stall;

endmodule
