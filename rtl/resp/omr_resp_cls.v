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
//   of the message the next receive WQE serves (MSN = RMSN, the WQE known to exist) are placed
//   out of order and marked in the SR bitmap; a WQE-consuming message end (Send LAST or ONLY,
//   Write with immediate LAST or ONLY) so placed leaves a deferred-completion record
//   (omr_resp_srdc, one per queue). A packet taken in order (a Read by its PSN count) advances
//   EPSN over the marked run (omr_resp_srbm) and, when the run passes a record, carries that
//   message's completion to the engine and the tail.
// RQ space: with m messages completed by classify but not applied by the engine (at most 3),
//   the WQE surely exists if RQ_PI - RQ_CI > 5m (a WQE takes at most five blocks); with m = 0
//   the test is exact and failing it answers RNR NAK, else C1 waits for the engine.
// Latency: R, C0, C1: three cycles from a context response to the engine's input FIFO when
//   nothing waits. One packet per cycle, back to back on one queue (the deferred-completion
//   record, like the forwarding state, is bypassed from C1 to a C0 packet of the same queue).
// Handshakes: context responses have no ready (one tag per outstanding READ, and the tag FIFO
//   and RAMs hold CTX_TAGS); m_pk valid/ready to the engine; m_pk_valid does not depend on
//   m_pk_ready and the C1 payload is stable while it waits.
`include "omr_defs.vh"

module omr_resp_cls #(
    parameter integer QID_W    = 15,
    parameter integer RXH_W    = 8,
    parameter integer CTX_TAGS = 16,
    parameter integer FE_N     = 32,
    parameter integer SRDC_N   = 8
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
    output wire                        m_pk_dc,          // the completion is a deferred one
    output wire                        m_pk_dc_send,     // deferred message is a Send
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
    output wire                        ev_stall          // C1 waits for the engine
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
  localparam integer CXB_W = 7 + 128 + 1 + 2 + 5 + 1 + 16 + 16 + 48 + 5 + 16 + 24 + 1 + 7 + 24 +
      16 + 8 + 8 + 1;
  localparam integer ST_W = 128 + 2 + 24 + 1 + 7 + 24 + 2;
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
    cxb_rdata[199+:128],
    cxb_rdata[196+:2],
    cxb_rdata[65+:24],
    cxb_rdata[64],
    cxb_rdata[57+:7],
    cxb_rdata[33+:24],
    2'd0
  };
  assign c0_fe_st = {c0_srbm, c0_opseq, c0_epsn, c0_nak_sent, c0_ack_pend, c0_rmsn, c0_pinc};
  // The packet in C1 of the same queue goes this cycle: its result is newer than the entry.
  assign c0_byp = c1_go && c1_we && (c1_idx == c0_fe);

  // Deferred-completion record of the packet's queue: the C1 packet's result when it is of the
  // same queue and goes this cycle (bypass), else the table.
  localparam integer DC_IW = $clog2(SRDC_N);
  localparam integer REC_W = 24 + 3 + 32 + 32;
  wire             c0_rec_hit;
  wire [DC_IW-1:0] c0_rec_idx;
  wire [REC_W-1:0] c0_rec;
  wire             dc_free_any;
  wire [DC_IW-1:0] dc_free_idx;
  wire             dc_we;
  wire             dc_set;
  wire [DC_IW-1:0] dc_widx;
  wire [REC_W-1:0] dc_wrec;
  wire             c1_rec_hit_new;
  wire [DC_IW-1:0] c1_rec_idx_new;
  wire [REC_W-1:0] c1_rec_new;
  reg              c1_rec_hit_reg;
  reg  [DC_IW-1:0] c1_rec_idx_reg;
  reg  [REC_W-1:0] c1_rec_reg;

  omr_resp_srdc #(
      .QID_W  (QID_W),
      .ENTRIES(SRDC_N),
      .REC_W  (REC_W)
  ) u_srdc (
      .clk     (clk),
      .rst     (rst),
      .lk_qid  (pd_rdata[PD_W-2-QID_W+:QID_W]),
      .lk_hit  (c0_rec_hit),
      .lk_idx  (c0_rec_idx),
      .lk_rec  (c0_rec),
      .free_any(dc_free_any),
      .free_idx(dc_free_idx),
      .wr_en   (dc_we),
      .wr_set  (dc_set),
      .wr_idx  (dc_widx),
      .wr_qid  (c1_pd_reg[PD_W-2-QID_W+:QID_W]),
      .wr_rec  (dc_wrec)
  );

  always @(posedge clk) begin
    if (rst) begin
      c1_rec_hit_reg <= 1'b0;
    end else if (c0_adv) begin
      c1_rec_hit_reg <= c0_byp ? c1_rec_hit_new : c0_rec_hit;
    end
  end

  always @(posedge clk) begin
    if (c0_adv) begin
      c1_rec_idx_reg <= c0_byp ? c1_rec_idx_new : c0_rec_idx;
      c1_rec_reg     <= c0_byp ? c1_rec_new : c0_rec;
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

  wire [127:0] st_bm = c1_st_reg[60+:128];
  wire [1:0] st_opseq = c1_st_reg[58+:2];
  wire [23:0] st_epsn = c1_st_reg[34+:24];
  wire st_nak = c1_st_reg[33];
  wire [6:0] st_apend = c1_st_reg[26+:7];
  wire [23:0] st_rmsn = c1_st_reg[2+:24];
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
  // Out-of-order placement. A Write without immediate completes nothing and consumes no WQE.
  // A Send FIRST or MIDDLE of the message with MSN = RMSN is placed at the receive WQE the
  // engine holds next (every earlier message has passed it) and at the offset its header
  // carries; it ends no message, so EPSN passing it retires no completion. The WQE must surely
  // exist (rq_ok below). Message ends that consume a WQE (Send LAST or ONLY, Write with
  // immediate LAST or ONLY), a Send of a later message and a Read are dropped.
  wire [23:0] sd_msn = c1_pd_reg[P_W12+32+:24];
  wire [31:0] sd_off = c1_pd_reg[P_W12+:32];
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

  wire        rq_ok = (rq_avail > {12'd0, pend_blks});
  wire        rq_empty = !rq_ok && (pend_n == 2'd0);
  wire        sr_send = is_sd && !sd_end && (sd_msn == st_rmsn) && rq_ok;
  // A message end out of order needs a record: its queue has none and an entry is free.
  wire        sr_end = ((is_sd && sd_end && (sd_msn == st_rmsn)) || wr_imm_end) && rq_ok;
  wire        sr_end_ok = sr_end && !c1_rec_hit_reg && dc_free_any;
  wire        sr_place = (is_wr && !wr_imm_end) || sr_send || sr_end_ok;

  // Deferred-completion record: {PSN, Send, immediate present, solicited, immediate, bytes}.
  wire [23:0] rec_psn = c1_rec_reg[67+:24];
  wire        rec_send = c1_rec_reg[66];
  wire        rec_imm_en = c1_rec_reg[65];
  wire        rec_solic = c1_rec_reg[64];
  wire [31:0] rec_imm = c1_rec_reg[32+:32];
  wire [31:0] rec_bytes = c1_rec_reg[0+:32];
  // Its place after the packet's own PSNs: src bit rec_rel - pre of omr_resp_srbm. A record
  // lies 1..128 PSNs ahead of EPSN (it was placed inside the window, and EPSN never passes it
  // without freeing it); a Read whose PSNs cover it (not a valid request sequence) frees it.
  wire [23:0] rec_rel = rec_psn - st_epsn - 24'd1;
  wire [ 7:0] pre_amt = is_rd ? c1_rd_pre_reg : 8'd0;
  wire        rec_near = c1_rec_hit_reg && (rec_rel[23:7] == 17'd0);
  wire        rec_inside = rec_near && ({1'b0, rec_rel[6:0]} < pre_amt);
  wire [ 6:0] rec_lim = rec_rel[6:0] - pre_amt[6:0];
  // The packet cannot complete the record: it ends a message itself (the record's would be a
  // second completion), it is a Read, or no receive WQE is left for the record's message. The
  // run then stops in front of the record: its PSN becomes EPSN and its resend is taken in
  // order (an RNR NAK when the RQ is still empty).
  wire        rec_cut = sd_end || wr_imm_end || is_rd || rq_empty;

  omr_resp_srbm u_srbm (
      .bm    (st_bm),
      .pre   (pre_amt),
      .lim_en(rec_near && !rec_inside),
      .lim   (rec_lim),
      .cut   (rec_cut),
      .run   (bm_run),
      .pass  (bm_pass),
      .adv   (bm_adv),
      .gap   (bm_gap)
  );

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
  // An accepted packet of a selective-repeat queue whose run passes a record it can complete.
  wire dc_try = accept && (kind == K_PKT) && cx_sr && !is_rd && !sd_end && !wr_imm_end && bm_pass;
  wire dc_done = dc_try && rq_ok;

  // Waits: the WQE test is undecided (of the packet's message or of a deferred completion),
  // or a fourth unapplied message would be counted.
  assign c1_stall = c1_valid_reg && ((wqe_check && !rq_ok && (pend_n != 2'd0)) ||
                                     (dc_try && !rq_ok && (pend_n != 2'd0)) ||
                                     ((msg_end && accept || dc_done) && (pend_n == 2'd3)));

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
  reg  [  1:0] n_pinc;
  reg          wr;
  reg  [  1:0] rd;
  reg          rec_alloc;
  reg          rec_free;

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
    n_pinc    = st_pinc;
    wr        = 1'b0;
    rd        = 2'd0;
    rec_alloc = 1'b0;
    rec_free  = 1'b0;
    if (!cx_rsp_err && kind == K_FLUSH) begin
      // The RQ flush completes every WQE of the queue: its record goes with them.
      act      = A_FLUSH;
      wr       = 1'b1;
      rec_free = c1_rec_hit_reg;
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
          n_epsn   = st_epsn + c1_rd_npsn_reg + {16'd0, bm_run};
          n_bm     = bm_adv;
          rec_free = rec_inside || bm_pass;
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
          n_epsn  = st_epsn + {16'd0, bm_run} + 24'd1;
          n_bm    = bm_adv;
          ack_psn = st_epsn + {16'd0, bm_run};
          if (bm_run != 8'd0) begin
            n_opseq = `OMR_OPSEQ_UNKNOWN;
          end
          rec_free = bm_pass;
          if (bm_gap) begin
            ack_en   = 1'b1;
            ack_hold = 1'b0;
            ack_psn  = st_epsn + {16'd0, bm_run} + 24'd1;
            ack_syn  = `OMR_SYN_NAK_SEQ;
            n_nak    = 1'b1;
            n_apend  = 7'd0;
          end
        end
        if (msg_end || dc_done) begin
          n_rmsn = st_rmsn + 24'd1;
          n_pinc = st_pinc + 2'd1;
        end
      end
    end
  end

  assign c1_new_st = {n_bm, n_opseq, n_epsn, n_nak, n_apend, n_rmsn, n_pinc};

  // Record written when the packet leaves C1; the same result is bypassed to C0.
  wire [31:0] sr_bytes = is_wr ? c1_pd_reg[P_MLEN+:32] :
      (sd_off + {19'd0, c1_pd_reg[P_PAYLEN+:13]});
  assign dc_wrec = {psn, is_sd, imm_en, c1_pd_reg[P_SOLIC], c1_pd_reg[P_IMM+:32], sr_bytes};
  assign dc_we = c1_go && c1_we && (rec_alloc || rec_free);
  assign dc_set = rec_alloc;
  assign dc_widx = rec_alloc ? dc_free_idx : c1_rec_idx_reg;
  assign c1_rec_hit_new = rec_alloc || (c1_rec_hit_reg && !rec_free);
  assign c1_rec_idx_new = rec_alloc ? dc_free_idx : c1_rec_idx_reg;
  assign c1_rec_new = rec_alloc ? dc_wrec : c1_rec_reg;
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
  // A deferred completion's CQE fields are the record's; a Write carrying one reads the WQE.
  assign m_pk_solic = dc_done ? rec_solic : c1_pd_reg[P_SOLIC];
  assign m_pk_imm_en = dc_done ? rec_imm_en : imm_en;
  assign m_pk_need_wqe = (wr_imm_end && !oos) || (dc_done && is_wr);
  assign m_pk_msg_end = (msg_end && accept) || dc_done;
  assign m_pk_dc = dc_done;
  assign m_pk_dc_send = rec_send;
  assign m_pk_w12 = c1_pd_reg[P_W12+:64];
  assign m_pk_rkey = c1_pd_reg[P_RKEY+:32];
  assign m_pk_mlen = dc_done ? rec_bytes : c1_pd_reg[P_MLEN+:32];
  assign m_pk_imm = dc_done ? rec_imm : c1_pd_reg[P_IMM+:32];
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
  assign ev_sr_dc = c1_go && dc_done;
  assign ev_sr_dc_full = c1_go && live && (kind == K_PKT) && sr_win && !bm_hit && sr_end &&
      !sr_end_ok;
  assign ev_stall = c1_stall;

endmodule
