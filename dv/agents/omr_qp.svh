// omr_qp: one queue pair as firmware creates it: the static fields of its context line, the
// initial values of the other groups, its rings, and firmware's producer indices. context()
// builds the 128-byte line in the DRAM structures chapter's layout (bit offsets OMR_CX_*).
// Receive WQEs of a reliable-connection QP sit at a fixed stride (DRAM structures, RQ ring):
// rq_max_sge, the largest SGE count the test will post to the RQ (16 unless set before the QP
// is created), gives RQ_STRIDE; rq_log counts ring blocks, so the ring holds 2^rq_log /
// stride receive WQEs. When the firmware agent allocates the RQ ring (rq_base 0 at
// create_qp), it widens rq_log by the stride code first, so that the ring holds as many
// receive WQEs as the requested rq_log had blocks.
class omr_qp;
  int unsigned qid;
  // Static group
  bit sr_mode;
  // A raw Ethernet queue (qid at or above NUM_QP)
  bit raw;
  bit vlan_en;
  bit [2:0] mtu_code = `OMR_MTU_1024;
  bit [7:0] ack_every;
  bit [7:0] tos;
  bit [3:0] retry_lim = 4'd7;
  bit [3:0] rnr_lim = 4'd7;
  bit [23:0] rqpn;
  bit [15:0] pd;
  bit [15:0] sq_cqn;
  bit [15:0] rq_cqn;
  bit [15:0] udp_sport = 16'hC000;
  bit [31:0] rip;
  bit [47:0] rmac;
  bit [11:0] vlan_vid;
  bit [2:0] vlan_pcp;
  bit [15:0] timeout = 16'd64;
  bit [15:0] token_rate;
  bit [23:0] token_depth;
  bit [7:0] window;
  // Reads kept in the responder's read-request table (0: OMR_RD_DEPTH_MAX)
  bit [3:0] rd_resp_depth;
  // Reads the requester keeps unanswered at once, set to the peer's RD_RESP_DEPTH (0: 16)
  bit [3:0] rd_req_depth;
  longint unsigned sq_base;
  bit [4:0] sq_log = 5'd6;
  bit [4:0] rnr_timer;  // RNR_TIMER: delay code of the responder's RNR NAK
  longint unsigned rq_base;
  bit [4:0] rq_log = 5'd6;
  int unsigned rq_max_sge = 16;  // largest SGE count posted to the RQ: sets RQ_STRIDE
  // Initial values of the other groups
  bit [23:0] npsn0;  // first PSN this QP sends
  bit [23:0] epsn0;  // first PSN it expects (the peer's npsn0)
  // Firmware state
  bit [15:0] sq_pi;
  bit [15:0] rq_pi;

  // RQ_STRIDE code: the block count of a WQE of rq_max_sge SGEs, rounded up to a power of two
  // (up to 2 SGEs: 1 block, 6: 2, 14: 4, 16: 8). A raw queue keeps its WQEs back to back.
  function bit [1:0] rq_stride_code();
    int unsigned nblk = (rq_max_sge <= 2) ? 1 : 1 + (rq_max_sge - 2 + 3) / 4;
    if (raw || nblk <= 1) return 2'd0;
    if (nblk <= 2) return 2'd1;
    if (nblk <= 4) return 2'd2;
    return 2'd3;
  endfunction

  // Blocks between consecutive receive WQEs (0: a raw queue, each WQE its own block count)
  function int unsigned rq_stride();
    return raw ? 0 : (1 << rq_stride_code());
  endfunction

  function int unsigned mtu();
    return 256 << mtu_code;
  endfunction

  function longint unsigned sq_block_addr(bit [15:0] idx);
    return sq_base + 64'(idx % (1 << sq_log)) * `OMR_BLK_BYTES;
  endfunction

  function longint unsigned rq_block_addr(bit [15:0] idx);
    return rq_base + 64'(idx % (1 << rq_log)) * `OMR_BLK_BYTES;
  endfunction

  protected static function void set(ref bit [`OMR_CTX_LINE_W-1:0] l, input int unsigned at,
                                     input int unsigned w, input bit [63:0] v);
    for (int unsigned i = 0; i < w; i++) l[at+i] = v[i];
  endfunction

  function bit [`OMR_CTX_LINE_W-1:0] context_line();
    bit [`OMR_CTX_LINE_W-1:0] l = '0;
    set(l, `OMR_CX_ENABLE, 1, 1);
    set(l, `OMR_CX_SR_MODE, 1, 64'(sr_mode));
    set(l, `OMR_CX_VLAN_EN, 1, 64'(vlan_en));
    set(l, `OMR_CX_RAW, 1, 64'(raw));
    set(l, `OMR_CX_MTU_CODE, 3, 64'(mtu_code));
    set(l, `OMR_CX_ACK_EVERY, 8, 64'(ack_every));
    set(l, `OMR_CX_TOS, 8, 64'(tos));
    set(l, `OMR_CX_RETRY_LIM, 4, 64'(retry_lim));
    set(l, `OMR_CX_RNR_LIM, 4, 64'(rnr_lim));
    set(l, `OMR_CX_RQPN, 24, 64'(rqpn));
    set(l, `OMR_CX_PD, 16, 64'(pd));
    set(l, `OMR_CX_SQ_CQN, 16, 64'(sq_cqn));
    set(l, `OMR_CX_RQ_CQN, 16, 64'(rq_cqn));
    set(l, `OMR_CX_UDP_SPORT, 16, 64'(udp_sport));
    set(l, `OMR_CX_RIP, 32, 64'(rip));
    set(l, `OMR_CX_RMAC, 48, 64'(rmac));
    set(l, `OMR_CX_VLAN_VID, 12, 64'(vlan_vid));
    set(l, `OMR_CX_VLAN_PCP, 3, 64'(vlan_pcp));
    set(l, `OMR_CX_TIMEOUT, 16, 64'(timeout));
    set(l, `OMR_CX_TOKEN_RATE, 16, 64'(token_rate));
    set(l, `OMR_CX_TOKEN_DEPTH, 24, 64'(token_depth));
    set(l, `OMR_CX_WINDOW, 8, 64'(window));
    set(l, `OMR_CX_RD_RESP_DEPTH, `OMR_CX_RD_RESP_DEPTH_W, 64'(rd_resp_depth));
    set(l, `OMR_CX_RD_REQ_DEPTH, `OMR_CX_RD_REQ_DEPTH_W, 64'(rd_req_depth));
    set(l, `OMR_CX_SQ_BASE, 48, 64'(sq_base));
    set(l, `OMR_CX_SQ_LOG, 5, 64'(sq_log));
    set(l, `OMR_CX_RNR_TIMER, `OMR_CX_RNR_TIMER_W, 64'(rnr_timer));
    set(l, `OMR_CX_RQ_BASE, 48, 64'(rq_base));
    set(l, `OMR_CX_RQ_LOG, 5, 64'(rq_log));
    set(l, `OMR_CX_RQ_STRIDE, `OMR_CX_RQ_STRIDE_W, 64'(rq_stride_code()));
    set(l, `OMR_CX_RQ_PI, 16, 0);
    // Requester TX: next PSN, nothing sent yet, tokens full.
    set(l, `OMR_CX_NPSN, 24, 64'(npsn0));
    set(l, `OMR_CX_SQ_CI, 16, 0);
    set(l, `OMR_CX_TOKENS, 24, 64'(token_depth));
    // Requester RX: nothing unacknowledged.
    set(l, `OMR_CX_UNA_PSN, 24, 64'(npsn0));
    set(l, `OMR_CX_CPL_IDX, 16, 0);
    // Responder: expecting the peer's first PSN.
    set(l, `OMR_CX_EPSN, 24, 64'(epsn0));
    set(l, `OMR_CX_RMSN, 24, 0);
    set(l, `OMR_CX_RQ_CI, 16, 0);
    // Error group
    set(l, `OMR_CX_STATE, 8, 64'(`OMR_QPS_READY));
    return l;
  endfunction

  function void context_bytes(ref byte unsigned b[$]);
    bit [`OMR_CTX_LINE_W-1:0] l = context_line();
    b.delete();
    for (int i = 0; i < `OMR_CTX_BYTES; i++) b.push_back(l[8*i+:8]);
  endfunction
endclass
