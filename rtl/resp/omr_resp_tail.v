// omr_resp_tail: responder tail. Retires packets in order.
// Function: pairs each tail entry of the engine with its scatter result (both in packet
//   order) and in one cycle sends the ACK or NAK header descriptor, requests the receive CQE
//   (SEQ = the message's last scatter), reports a failure, queues the masked write of the
//   responder group, commits the RQ consumer index and releases the forwarding count. A
//   failed packet NAKs its own PSN and rolls EPSN back to it with NAK_SENT set; a suppressed
//   packet (its queue failed earlier) only retires.
// Deferred completions (selective repeat): a message end placed out of order appends its CQE
//   to its directory slot's list in the pool (omr_dmq, MSN order); a packet releasing k of
//   them has, after its own CQE, the first k records taken one per cycle and their CQEs
//   requested with its SEQ (the Write-with-immediate records, in list order, with the wrids
//   and WQE indices the packet brought), nothing else retiring meanwhile; an RQ flush takes
//   the whole list
//   without CQEs. Each record taken, or decided and never appended, returns a pool credit.
// Ordering: ACKs leave in packet order, each covering only packets whose fate is known; a
//   CQE request follows every scatter of its message in DMA sequence order.
// Latency: one cycle from both heads present to the outputs' skid buffers.
// Handshakes: s_tl and s_dn push into FIFOs here; m_ackhd, m_cqe, m_err valid/ready from
//   registered buffers; the context write is pushed into admission's write queue while it
//   shows space.
`include "omr_defs.vh"

module omr_resp_tail #(
    parameter integer QID_W = 15,
    parameter integer FE_N = 32,
    parameter integer TL_D = 16,
    parameter integer SRDC_DIR = 16,
    parameter integer SRDC_POOL = 256
) (
    input  wire                        clk,             // clock
    input  wire                        rst,             // synchronous reset, active high
    // tail entries from the engine
    input  wire                        s_tl_push,       // entry written
    output wire                        s_tl_ready,      // FIFO has space
    input  wire [           QID_W-1:0] s_tl_qid,        // queue
    input  wire                        s_tl_sr,         // selective-repeat queue
    input  wire                        s_tl_oos,        // placed out of order
    input  wire [    $clog2(FE_N)-1:0] s_tl_fe,         // forwarding entry
    input  wire                        s_tl_pkt_end,    // the packet retires with this entry
    input  wire [               143:0] s_tl_cxa,        // ACK addressing fields
    input  wire                        s_tl_ack_en,     // ACK or NAK
    input  wire                        s_tl_ack_hold,   // accepted, ACK coalesced (not sent)
    input  wire [                23:0] s_tl_ack_psn,    // its PSN
    input  wire [                 7:0] s_tl_ack_syn,    // its syndrome
    input  wire [                23:0] s_tl_ack_msn,    // responder MSN
    input  wire [                23:0] s_tl_psn,        // packet PSN
    input  wire                        s_tl_wr,         // write the responder group
    input  wire                        s_tl_cqe_en,     // request a CQE
    input  wire                        s_tl_seq_en,     // the CQE waits for its scatter
    input  wire [                15:0] s_tl_cqn,        // CQE: completion queue
    input  wire [                63:0] s_tl_wrid,       // CQE: work request id
    input  wire [                31:0] s_tl_bytes,      // CQE: byte count
    input  wire [                31:0] s_tl_imm,        // CQE: immediate
    input  wire [                 7:0] s_tl_opc,        // CQE: opcode
    input  wire [                 7:0] s_tl_status,     // CQE: status
    input  wire [                 7:0] s_tl_flags,      // CQE: flags
    input  wire [                15:0] s_tl_wqe_idx,    // CQE: RQ index
    input  wire                        s_tl_rqc_we,     // commit the RQ consumer index
    input  wire [                15:0] s_tl_rq_next,    // committed value
    input  wire                        s_tl_dc_new,     // append the CQE as a deferred record
    input  wire [                 7:0] s_tl_dc_rel,     // deferred completions to release
    input  wire [64*`OMR_SRDC_WIM-1:0] s_tl_dc_wrid,    // wrids of released Writes with imm.
    input  wire [16*`OMR_SRDC_WIM-1:0] s_tl_dc_widx,    // their WQEs
    input  wire                        s_tl_dc_flush,   // take every record of the slot
    input  wire [$clog2(SRDC_DIR)-1:0] s_tl_dc_slot,    // directory slot
    // packet results from the scatter stage
    input  wire                        s_dn_push,       // result written
    output wire                        s_dn_ready,      // FIFO has space
    input  wire [      `OMR_SEQ_W-1:0] s_dn_seq,        // last scatter sequence number
    input  wire                        s_dn_fail,       // failed
    input  wire [                 7:0] s_dn_fail_syn,   // NAK syndrome
    input  wire [                 7:0] s_dn_fail_code,  // error code
    input  wire                        s_dn_supp,       // suppressed
    // scatter completion errors
    input  wire                        s_cerr_valid,    // report
    output wire                        s_cerr_ready,    // taken
    input  wire [           QID_W-1:0] s_cerr_qid,      // queue
    // forwarding table
    output wire [    $clog2(FE_N)-1:0] tl_idx,          // entry of the head
    input  wire [                23:0] tl_epsn,         // EPSN
    input  wire                        tl_nak_sent,     // NAK_SENT
    input  wire [                 1:0] tl_opseq,        // OPSEQ
    input  wire [               127:0] tl_srbm,         // SR bitmap
    input  wire [                 6:0] tl_ack_pend,     // ACK_PEND
    input  wire [                23:0] tl_rmsn,         // RMSN
    input  wire [                15:0] tl_rqc_rd,       // committed RQ index
    output wire                        tl_rqc_we,       // commit
    output wire [                15:0] tl_rqc,          // new committed RQ index
    output wire                        tl_dec,          // the packet retires
    output wire                        tl_dec_ok,       // it was neither failed nor suppressed
    // context write into admission's write queue
    output wire                        m_wq_push,       // write queued
    input  wire                        m_wq_ready,      // queue has space
    output wire [           QID_W-1:0] m_wq_qid,        // queue
    output wire [                23:0] m_wq_epsn,       // EPSN
    output wire                        m_wq_nak_sent,   // NAK_SENT
    output wire [                 1:0] m_wq_opseq,      // OPSEQ
    output wire [               127:0] m_wq_srbm,       // SR bitmap
    output wire [                 6:0] m_wq_ack_pend,   // ACK_PEND
    output wire [                23:0] m_wq_rmsn,       // RMSN
    output wire [                15:0] m_wq_rq_ci,      // RQ_CI
    // configuration
    input  wire [                15:0] cfg_ack_timer,   // coalescing timer, core cycles (0: off)
    // ACK header descriptors to the TX frame builder
    output wire                        m_ackhd_valid,   // descriptor offered
    input  wire                        m_ackhd_ready,   // taken
    output wire [       `OMR_HD_W-1:0] m_ackhd_desc,    // header descriptor, no payload
    // refusal NAKs of the read-request table, onto the same output
    input  wire                        s_rf_valid,      // descriptor offered
    output wire                        s_rf_ready,      // taken
    input  wire [       `OMR_HD_W-1:0] s_rf_desc,       // header descriptor, no payload
    // receive CQE requests to the completion unit
    output wire                        m_cqe_valid,     // request offered
    input  wire                        m_cqe_ready,     // taken
    output wire [      `OMR_CQR_W-1:0] m_cqe_desc,      // CQE request
    // error reports to the error controller
    output wire                        m_err_valid,     // report offered
    input  wire                        m_err_ready,     // taken
    output wire [           QID_W-1:0] m_err_qid,       // queue
    output wire [      `OMR_ERR_W-1:0] m_err_code,      // OMR_ERR_*
    // events
    output wire                        ev_ack,          // ACK sent
    output wire                        ev_nak,          // NAK or RNR NAK sent
    output wire                        ev_cqe,          // receive CQE requested
    output wire                        ev_err,          // error reported
    output wire                        ev_supp,         // packet suppressed
    // deferred-completion pool credits to classify
    output wire                        dc_init_done,    // the pool's reset sweep is done
    output wire                        dc_ret,          // a record taken from a list
    output wire                        dc_ret2          // a decided record never appended
);

  localparam integer FE_W = $clog2(FE_N);
  localparam integer DIR_W = $clog2(SRDC_DIR);
  localparam integer REC_W = 16 + 64 + 32 + 32 + 8 + 8 + 16;
  localparam integer TL_W = 80 * `OMR_SRDC_WIM +
      DIR_W + 1 + 8 + 1 + 2 + QID_W + FE_W + 1 + 144 + 1 + 1 + 24 + 8 + 24 + 24 + 1 + 1 + 1 +
      16 + 64 + 32 + 32 + 8 + 8 + 8 + 16 + 1 + 16;
  localparam integer DN_W = 16 + 1 + 8 + 8 + 1;
  localparam integer ER_W = QID_W + 8;

  generate
    if (TL_D < 4) begin : g_bad_tl_d
      $error("omr_resp_tail: TL_D must be at least 4");
    end
  endgenerate

  wire            tl_v;
  wire [TL_W-1:0] tl;
  wire            dn_v;
  wire [DN_W-1:0] dn;
  wire            go;

  /* verilator lint_off PINCONNECTEMPTY */
  // FIFO counts are not needed.
  omr_ram_fifo #(
      .WIDTH(TL_W),
      .DEPTH(TL_D)
  ) u_tlq (
      .clk(clk),
      .rst(rst),
      .s_valid(s_tl_push),
      .s_ready(s_tl_ready),
      .s_data({
        s_tl_dc_wrid,
        s_tl_dc_widx,
        s_tl_dc_slot,
        s_tl_dc_flush,
        s_tl_dc_rel,
        s_tl_dc_new,
        s_tl_sr,
        s_tl_oos,
        s_tl_qid,
        s_tl_fe,
        s_tl_pkt_end,
        s_tl_cxa,
        s_tl_ack_hold,
        s_tl_ack_en,
        s_tl_ack_psn,
        s_tl_ack_syn,
        s_tl_ack_msn,
        s_tl_psn,
        s_tl_wr,
        s_tl_cqe_en,
        s_tl_seq_en,
        s_tl_cqn,
        s_tl_wrid,
        s_tl_bytes,
        s_tl_imm,
        s_tl_opc,
        s_tl_status,
        s_tl_flags,
        s_tl_wqe_idx,
        s_tl_rqc_we,
        s_tl_rq_next
      }),
      .m_valid(tl_v),
      .m_ready(go),
      .m_data(tl),
      .count()
  );

  omr_sync_fifo #(
      .WIDTH(DN_W),
      .DEPTH(4)
  ) u_dnq (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_dn_push),
      .s_ready(s_dn_ready),
      .s_data ({s_dn_seq, s_dn_fail, s_dn_fail_syn, s_dn_fail_code, s_dn_supp}),
      .m_valid(dn_v),
      .m_ready(go),
      .m_data (dn),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Tail entry fields, from the least significant end
  localparam integer T_RQNEXT = 0;
  localparam integer T_RQCWE = 16;
  localparam integer T_WQEIDX = 17;
  localparam integer T_FLAGS = 33;
  localparam integer T_STATUS = 41;
  localparam integer T_OPC = 49;
  localparam integer T_IMM = 57;
  localparam integer T_BYTES = 89;
  localparam integer T_WRID = 121;
  localparam integer T_CQN = 185;
  localparam integer T_SEQEN = 201;
  localparam integer T_CQEEN = 202;
  localparam integer T_WR = 203;
  localparam integer T_PSN = 204;
  localparam integer T_AMSN = 228;
  localparam integer T_ASYN = 252;
  localparam integer T_APSN = 260;
  localparam integer T_AEN = 284;
  localparam integer T_AHOLD = 285;
  localparam integer T_CXA = 286;
  localparam integer T_PEND = 430;
  localparam integer T_FE = 431;
  localparam integer T_QID = T_FE + FE_W;

  localparam integer T_OOS = T_QID + QID_W;
  localparam integer T_SR = T_OOS + 1;
  localparam integer T_DCNEW = T_SR + 1;
  localparam integer T_DCREL = T_DCNEW + 1;
  localparam integer T_DCFL = T_DCREL + 8;
  localparam integer T_DCSLOT = T_DCFL + 1;
  localparam integer T_DCWIDX = T_DCSLOT + DIR_W;
  localparam integer T_DCWRID = T_DCWIDX + 16 * `OMR_SRDC_WIM;

  wire [QID_W-1:0] t_qid = tl[T_QID+:QID_W];
  wire             t_sr = tl[T_SR];
  wire             t_oos = tl[T_OOS];
  wire [ FE_W-1:0] t_fe = tl[T_FE+:FE_W];
  wire             t_pend = tl[T_PEND];
  wire [    143:0] t_cxa = tl[T_CXA+:144];
  wire             t_aen = tl[T_AEN];
  wire             t_ahold = tl[T_AHOLD];
  wire [     23:0] t_apsn = tl[T_APSN+:24];
  wire [      7:0] t_asyn = tl[T_ASYN+:8];
  wire [     23:0] t_amsn = tl[T_AMSN+:24];
  wire [     23:0] t_psn = tl[T_PSN+:24];
  wire             t_wr = tl[T_WR];
  wire             t_cqeen = tl[T_CQEEN];
  wire             t_seqen = tl[T_SEQEN];
  wire             t_rqcwe = tl[T_RQCWE];
  wire             t_dcnew = tl[T_DCNEW];
  wire [      7:0] t_dcrel = tl[T_DCREL+:8];
  wire             t_dcfl = tl[T_DCFL];
  wire [DIR_W-1:0] t_dcslot = tl[T_DCSLOT+:DIR_W];
  wire [     15:0] t_rqnext = tl[T_RQNEXT+:16];

  wire [     15:0] d_seq = dn[18+:16];
  wire             d_fail = dn[17];
  wire [      7:0] d_fsyn = dn[9+:8];
  wire [      7:0] d_fcode = dn[1+:8];
  wire             d_supp = dn[0];

  // Actions of the head pair
  wire             act = !d_supp;
  wire             need_ack = act && (d_fail || t_aen);
  // A coalesced ACK is held for the timer; with the timer off it waits for the count or an
  // ack request, as it always does.
  wire             need_hold = act && !d_fail && !t_aen && t_ahold && (cfg_ack_timer != 16'd0);
  wire             need_cqe = act && !d_fail && t_cqeen;
  wire             need_err = act && d_fail;
  wire             need_wr = act && (t_wr || d_fail);
  wire             commit = act && !d_fail && t_rqcwe;

  wire             ack_s_ready;
  wire             cqe_s_ready;
  wire             er_s_ready;
  wire             enq_ready;
  // A Send end placed out of order appends its CQE to its slot's list (a credit was taken in
  // classify, so the pool has a free slot); a packet that releases records starts the walker.
  wire             need_enq = act && !d_fail && t_dcnew;

  wire             wk_busy;

  assign go = tl_v && dn_v && !wk_busy && (!(need_ack || need_hold) || ack_s_ready) &&
      (!need_cqe || cqe_s_ready) && (!need_err || er_s_ready) && (!need_wr || m_wq_ready) &&
      (!need_enq || enq_ready);

  // ------------------------------------------------------------------------------------------
  // ACK header descriptor
  // ------------------------------------------------------------------------------------------
  wire [         15:0] x_vtci;
  wire [         23:0] x_rqpn = t_cxa[112+:24];
  wire [         23:0] h_psn = d_fail ? t_psn : t_apsn;
  wire [          7:0] h_syn = d_fail ? d_fsyn : t_asyn;
  reg  [`OMR_TH_W-1:0] th;
  reg  [`OMR_HD_W-1:0] hd;

  // 802.1Q tag control: PCP in [15:13], DEI zero, VID in [11:0].
  assign x_vtci = {t_cxa[0+:3], 1'b0, t_cxa[3+:12]};

  always @* begin
    th                        = {`OMR_TH_W{1'b0}};
    th[8*`OMR_TH_OPCODE+:8]   = `OMR_OPC_ACK;
    th[8*`OMR_TH_DQPN+:8]     = x_rqpn[23:16];
    th[8*(`OMR_TH_DQPN+1)+:8] = x_rqpn[15:8];
    th[8*(`OMR_TH_DQPN+2)+:8] = x_rqpn[7:0];
    th[8*`OMR_TH_PSN+:8]      = h_psn[23:16];
    th[8*(`OMR_TH_PSN+1)+:8]  = h_psn[15:8];
    th[8*(`OMR_TH_PSN+2)+:8]  = h_psn[7:0];
    th[8*`OMR_TH_MSN+:8]      = t_amsn[23:16];
    th[8*(`OMR_TH_MSN+1)+:8]  = t_amsn[15:8];
    th[8*(`OMR_TH_MSN+2)+:8]  = t_amsn[7:0];
    th[8*`OMR_TH_SYNDROME+:8] = h_syn;
  end

  always @* begin
    hd                           = {`OMR_HD_W{1'b0}};
    hd[`OMR_HD_TH+:`OMR_TH_W]    = th;
    hd[`OMR_HD_DMAC+:48]         = t_cxa[16+:48];
    hd[`OMR_HD_DIP+:32]          = t_cxa[64+:32];
    hd[`OMR_HD_SPORT+:16]        = t_cxa[96+:16];
    hd[`OMR_HD_TOS+:8]           = t_cxa[136+:8];
    hd[`OMR_HD_VTCI+:16]         = x_vtci;
    hd[`OMR_HD_VLAN]             = t_cxa[15];
    hd[`OMR_HD_RAW]              = 1'b0;
    hd[`OMR_HD_PAYLEN+:13]       = 13'd0;
    hd[`OMR_HD_QID+:`OMR_QIDF_W] = {{(`OMR_QIDF_W - QID_W) {1'b0}}, t_qid};
  end

  wire ackt_ev_held;
  wire ackt_ev_timer;

  omr_resp_ackt #(
      .QID_W (QID_W),
      .HOLD_N(8)
  ) u_ackt (
      .clk          (clk),
      .rst          (rst),
      .s_pend       (tl_v && dn_v && (need_ack || need_hold)),
      .s_valid      (go && (need_ack || need_hold)),
      .s_ready      (ack_s_ready),
      .s_hold       (need_hold),
      .s_nak        (d_fail || (t_asyn != `OMR_SYN_ACK)),
      .s_qid        (t_qid),
      .s_desc       (hd),
      .s_rf_valid   (s_rf_valid),
      .s_rf_ready   (s_rf_ready),
      .s_rf_desc    (s_rf_desc),
      .cfg_ack_timer(cfg_ack_timer),
      .m_valid      (m_ackhd_valid),
      .m_ready      (m_ackhd_ready),
      .m_desc       (m_ackhd_desc),
      .ev_held      (ackt_ev_held),
      .ev_timer     (ackt_ev_timer)
  );

  // ------------------------------------------------------------------------------------------
  // CQE request
  // ------------------------------------------------------------------------------------------
  reg [`OMR_CQR_W-1:0] cqr;
  always @* begin
    cqr                       = {`OMR_CQR_W{1'b0}};
    cqr[`OMR_CQR_CQN+:16]     = tl[T_CQN+:16];
    cqr[`OMR_CQR_QID+:16]     = {{(`OMR_QIDF_W - QID_W) {1'b0}}, t_qid};
    cqr[`OMR_CQR_WRID+:64]    = tl[T_WRID+:64];
    cqr[`OMR_CQR_BYTES+:32]   = tl[T_BYTES+:32];
    cqr[`OMR_CQR_IMM+:32]     = tl[T_IMM+:32];
    cqr[`OMR_CQR_OPC+:8]      = tl[T_OPC+:8];
    cqr[`OMR_CQR_STATUS+:8]   = tl[T_STATUS+:8];
    cqr[`OMR_CQR_FLAGS+:8]    = tl[T_FLAGS+:8];
    cqr[`OMR_CQR_WQE_IDX+:16] = tl[T_WQEIDX+:16];
    cqr[`OMR_CQR_SEQ+:16]     = d_seq;
    cqr[`OMR_CQR_SEQ_VALID]   = t_seqen;
  end

  // ------------------------------------------------------------------------------------------
  // Deferred completions: the pool of records (one list per directory slot, MSN order) and
  // the release walker. The walker takes the first k records of a slot (or, for an RQ flush,
  // all of them), a dequeue per cycle while its four-entry buffer has room for every
  // response in flight (the dmq answers two cycles after a dequeue, without ready), and
  // requests their CQEs in list order with the releasing packet's SEQ. The tail retires
  // nothing while the walker runs, so its CQE requests follow the releasing packet's own and
  // precede every later one.
  // ------------------------------------------------------------------------------------------
  wire [REC_W-1:0] enq_rec = {
    tl[T_CQN+:16],
    tl[T_WRID+:64],
    tl[T_BYTES+:32],
    tl[T_IMM+:32],
    tl[T_OPC+:8],
    tl[T_FLAGS+:8],
    tl[T_WQEIDX+:16]
  };
  wire deq_valid;
  wire deq_ready;
  wire rsp_valid;
  wire rsp_empty;
  wire [REC_W-1:0] rsp_rec;
  wire wb_s_valid;
  wire wb_m_valid;
  wire wb_m_ready;
  wire [REC_W-1:0] wb_m_rec;
  wire [2:0] wb_count;

  reg wk_busy_reg;
  reg wk_drain_reg;  // RQ flush: take every record, no CQE
  reg wk_end_reg;  // drain: the list was found empty
  reg [7:0] wk_left_reg;  // dequeues still to issue
  reg [1:0] wk_out_reg;  // dequeues whose response is not yet in
  reg [DIR_W-1:0] wk_slot_reg;
  reg [QID_W-1:0] wk_qid_reg;
  reg [15:0] wk_seq_reg;
  // wrids and WQEs of the release's Write-with-immediate records, and how many were taken
  reg [64*`OMR_SRDC_WIM-1:0] wk_wrid_reg;
  reg [16*`OMR_SRDC_WIM-1:0] wk_widx_reg;
  reg [1:0] wk_wn_reg;

  /* verilator lint_off PINCONNECTEMPTY */
  // Peek, the response's queue and the free count are not needed (credits are in classify);
  // the walker's buffer cannot overflow (a dequeue is issued only with room for its response).
  omr_dmq #(
      .NUM_Q(SRDC_DIR),
      .DEPTH(SRDC_POOL),
      .WIDTH(REC_W)
  ) u_pool (
      .clk         (clk),
      .rst         (rst),
      .s_enq_valid (go && need_enq),
      .s_enq_ready (enq_ready),
      .s_enq_qid   (t_dcslot),
      .s_enq_data  (enq_rec),
      .s_deq_valid (deq_valid),
      .s_deq_ready (deq_ready),
      .s_deq_qid   (wk_slot_reg),
      .m_deq_valid (rsp_valid),
      .m_deq_empty (rsp_empty),
      .m_deq_qid   (),
      .m_deq_data  (rsp_rec),
      .s_peek_valid(1'b0),
      .s_peek_ready(),
      .s_peek_qid  ({DIR_W{1'b0}}),
      .m_peek_valid(),
      .m_peek_empty(),
      .m_peek_qid  (),
      .m_peek_data (),
      .free_count  (),
      .init_done   (dc_init_done)
  );

  wire wk_start_rel = go && act && !d_fail && (t_dcrel != 8'd0);
  wire wk_start_fl = go && t_dcfl;
  wire wk_room = ({1'b0, wk_out_reg} + wb_count) < 3'd4;

  assign deq_valid = wk_busy_reg && (wk_drain_reg ? (!wk_end_reg && wk_out_reg == 2'd0) :
                                     ((wk_left_reg != 8'd0) && wk_room));
  assign wk_busy = wk_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      wk_busy_reg <= 1'b0;
    end else if (wk_start_rel || wk_start_fl) begin
      wk_busy_reg <= 1'b1;
    end else if (wk_busy_reg && wk_out_reg == 2'd0 && !wb_m_valid &&
                 (wk_drain_reg ? wk_end_reg : (wk_left_reg == 8'd0))) begin
      wk_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wk_left_reg <= 8'd0;
      wk_out_reg  <= 2'd0;
      wk_end_reg  <= 1'b0;
    end else if (wk_start_rel || wk_start_fl) begin
      wk_left_reg <= wk_start_fl ? 8'd0 : t_dcrel;
      wk_out_reg  <= 2'd0;
      wk_end_reg  <= 1'b0;
    end else begin
      // A list shorter than the count (records of suppressed packets never appended) ends
      // the release at its first empty response.
      if (rsp_valid && rsp_empty) begin
        wk_left_reg <= 8'd0;
        wk_end_reg  <= 1'b1;
      end else if (deq_valid && deq_ready && !wk_drain_reg) begin
        wk_left_reg <= wk_left_reg - 8'd1;
      end
      if ((deq_valid && deq_ready) && !rsp_valid) begin
        wk_out_reg <= wk_out_reg + 2'd1;
      end else if (!(deq_valid && deq_ready) && rsp_valid) begin
        wk_out_reg <= wk_out_reg - 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (wk_start_rel || wk_start_fl) begin
      wk_drain_reg <= wk_start_fl;
      wk_slot_reg  <= t_dcslot;
      wk_qid_reg   <= t_qid;
      wk_seq_reg   <= d_seq;
      wk_wrid_reg  <= tl[T_DCWRID+:64*`OMR_SRDC_WIM];
      wk_widx_reg  <= tl[T_DCWIDX+:16*`OMR_SRDC_WIM];
    end
  end

  assign wb_s_valid = rsp_valid && !rsp_empty && !wk_drain_reg;

  omr_sync_fifo #(
      .WIDTH(REC_W),
      .DEPTH(4)
  ) u_wk_buf (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wb_s_valid),
      .s_ready(),
      .s_data (rsp_rec),
      .m_valid(wb_m_valid),
      .m_ready(wb_m_ready),
      .m_data (wb_m_rec),
      .count  (wb_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign dc_ret  = rsp_valid && !rsp_empty;
  assign dc_ret2 = go && t_dcnew && !need_enq;

  // CQE request of a released record. A Write with immediate placed out of order could not
  // name its WQE (its header has no MSN): its record has the opcode WRITE_IMM_RECV, and the
  // releasing packet brought the wrids and indices of their WQEs in list order (classify
  // holds at most OMR_SRDC_WIM per queue). Missing records (of suppressed packets) are only
  // the list's last ones, so the n-th such record taken gets the n-th wrid.
  wire wk_wim = (wb_m_rec[REC_W-152+:8] == `OMR_CQE_OPC_WRITE_IMM_RECV);

  always @(posedge clk) begin
    if (rst || wk_start_rel || wk_start_fl) begin
      wk_wn_reg <= 2'd0;
    end else if (wb_m_valid && wb_m_ready && wk_wim) begin
      wk_wn_reg <= wk_wn_reg + 2'd1;
    end
  end

  reg [`OMR_CQR_W-1:0] wk_cqr;
  always @* begin
    wk_cqr                       = {`OMR_CQR_W{1'b0}};
    wk_cqr[`OMR_CQR_CQN+:16]     = wb_m_rec[REC_W-16+:16];
    wk_cqr[`OMR_CQR_QID+:16]     = {{(`OMR_QIDF_W - QID_W) {1'b0}}, wk_qid_reg};
    wk_cqr[`OMR_CQR_WRID+:64]    = wk_wim ? wk_wrid_reg[64*wk_wn_reg+:64] : wb_m_rec[REC_W-80+:64];
    wk_cqr[`OMR_CQR_BYTES+:32]   = wb_m_rec[REC_W-112+:32];
    wk_cqr[`OMR_CQR_IMM+:32]     = wb_m_rec[REC_W-144+:32];
    wk_cqr[`OMR_CQR_OPC+:8]      = wb_m_rec[REC_W-152+:8];
    wk_cqr[`OMR_CQR_STATUS+:8]   = `OMR_ERR_NONE;
    wk_cqr[`OMR_CQR_FLAGS+:8]    = wb_m_rec[REC_W-160+:8];
    wk_cqr[`OMR_CQR_WQE_IDX+:16] = wk_wim ? wk_widx_reg[16*wk_wn_reg+:16] : wb_m_rec[0+:16];
    wk_cqr[`OMR_CQR_SEQ+:16]     = wk_seq_reg;
    wk_cqr[`OMR_CQR_SEQ_VALID]   = 1'b1;
  end

  // The walker's requests and the retiring packet's never meet: go is low while it runs.
  assign wb_m_ready = wk_busy_reg && cqe_s_ready;

  omr_skid_buf #(
      .WIDTH(`OMR_CQR_W)
  ) u_cqe_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid((go && need_cqe) || (wk_busy_reg && wb_m_valid)),
      .s_ready(cqe_s_ready),
      .s_data (wk_busy_reg ? wk_cqr : cqr),
      .m_valid(m_cqe_valid),
      .m_ready(m_cqe_ready),
      .m_data (m_cqe_desc)
  );

  // ------------------------------------------------------------------------------------------
  // Error reports: packet failures first, then scatter completion errors.
  // ------------------------------------------------------------------------------------------
  wire            er_m_valid;
  wire [ER_W-1:0] er_m_data;
  wire            er_m_ready;

  omr_skid_buf #(
      .WIDTH(ER_W)
  ) u_err_q (
      .clk    (clk),
      .rst    (rst),
      .s_valid(go && need_err),
      .s_ready(er_s_ready),
      .s_data ({t_qid, d_fcode}),
      .m_valid(er_m_valid),
      .m_ready(er_m_ready),
      .m_data (er_m_data)
  );

  reg              eo_valid_reg;
  reg  [QID_W-1:0] eo_qid_reg;
  reg  [      7:0] eo_code_reg;
  wire             eo_load = !eo_valid_reg || m_err_ready;

  assign er_m_ready   = eo_load;
  assign s_cerr_ready = eo_load && !er_m_valid;

  always @(posedge clk) begin
    if (rst) begin
      eo_valid_reg <= 1'b0;
    end else if (eo_load) begin
      eo_valid_reg <= er_m_valid || s_cerr_valid;
    end
  end

  always @(posedge clk) begin
    if (eo_load) begin
      if (er_m_valid) begin
        eo_qid_reg  <= er_m_data[8+:QID_W];
        eo_code_reg <= er_m_data[0+:8];
      end else begin
        eo_qid_reg  <= s_cerr_qid;
        eo_code_reg <= `OMR_ERR_AXI_SCATTER;
      end
    end
  end

  assign m_err_valid   = eo_valid_reg;
  assign m_err_qid     = eo_qid_reg;
  assign m_err_code    = eo_code_reg;

  // ------------------------------------------------------------------------------------------
  // Forwarding entry and context write
  // ------------------------------------------------------------------------------------------
  assign tl_idx        = t_fe;
  assign tl_rqc_we     = go && commit;
  assign tl_rqc        = t_rqnext;
  assign tl_dec        = go && t_pend;
  assign tl_dec_ok     = !d_supp && !d_fail;

  assign m_wq_push     = go && need_wr;
  assign m_wq_qid      = t_qid;
  // A failed packet placed out of order (selective repeat) keeps EPSN: the gap before it is
  // still open. A failure on a selective-repeat queue fills the bitmap, so that packets
  // arriving before the error state is written are taken as duplicates, never placed.
  assign m_wq_epsn     = (d_fail && !t_oos) ? t_psn : tl_epsn;
  assign m_wq_srbm     = (d_fail && t_sr) ? {128{1'b1}} : tl_srbm;
  assign m_wq_nak_sent = d_fail ? 1'b1 : tl_nak_sent;
  assign m_wq_opseq    = tl_opseq;
  assign m_wq_ack_pend = tl_ack_pend;
  assign m_wq_rmsn     = tl_rmsn;
  assign m_wq_rq_ci    = commit ? t_rqnext : tl_rqc_rd;

  assign ev_ack        = (go && need_ack && !d_fail && (t_asyn == `OMR_SYN_ACK)) || ackt_ev_held;
  /* verilator lint_off UNUSEDSIGNAL */
  // The timer's own pulse is kept for the checker; every ACK it sends counts in ev_ack.
  wire unused_tail_ev;
  assign unused_tail_ev = &{1'b0, ackt_ev_timer};
  /* verilator lint_on UNUSEDSIGNAL */
  assign ev_nak         = go && need_ack && (d_fail || (t_asyn != `OMR_SYN_ACK));
  assign ev_cqe         = (go && need_cqe) || (wb_m_valid && wb_m_ready);
  assign ev_err         = go && need_err;
  assign ev_supp        = go && d_supp;

endmodule
