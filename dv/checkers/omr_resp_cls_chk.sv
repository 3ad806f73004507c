// omr_resp_cls_chk: bound checker of omr_resp_cls (responder classify stage).
// The response tag FIFO never refuses a tag; the classified-packet channel holds its payload
// until taken; a stalled packet is never offered; the forwarding-state bypass only joins
// packets of one entry. Selective repeat, for each packet leaving C1 with its state written:
// a Go-Back-N queue's bitmap never changes; a packet placed out of order is a Write (its
// immediate end without the WQE read), or a Send whose MSN equals RMSN, inside the window whose
// bit was clear, sets exactly that bit and keeps EPSN; EPSN advances only with the expected
// packet, by one plus the run of set bits after it (or less, stopping just in front of the
// queue's deferred-completion record), the bitmap shifting by as much (computed here with a
// loop, apart from the RTL's encoder), or for an accepted Read request by its PSN count
// (nonzero) and, on a selective-repeat queue, the run after its last PSN; a message completes
// (WQE-consuming end) only in order, and a deferred completion only with a packet taken in
// order whose advance passes the record's PSN; a record is allocated only for a queue without
// one and into a free entry; a NAK sequence for a packet out of order only with NAK_SENT clear
// (one per gap). At the end of the run it prints the counts of
// the selective-repeat events (Send segments placed out of order, unmarked packets in the
// window dropped), the responder's event bits OMR_EV_RSR_SEND_OOO and OMR_EV_RSR_OOO_DROP.
`include "omr_defs.vh"

module omr_resp_cls_chk (
    input logic         clk,
    input logic         rst,
    input logic         rsp_rd,
    input logic         tq_s_ready,
    input logic         m_pk_valid,
    input logic         m_pk_ready,
    input logic [  1:0] m_pk_act,
    input logic [  7:0] m_pk_opc,
    input logic [ 63:0] m_pk_w12,
    input logic [ 23:0] st_rmsn,
    input logic         ev_sr_send,
    input logic         ev_sr_drop,
    input logic         rec_hit,
    input logic [ 23:0] rec_psn,
    input logic         dc_done,
    input logic         dc_we,
    input logic         dc_set,
    input logic         dc_free_any,
    input logic [ 23:0] m_pk_psn,
    input logic         m_pk_ack_en,
    input logic [ 23:0] m_pk_ack_psn,
    input logic [  7:0] m_pk_ack_syn,
    input logic         m_pk_fail,
    input logic         c1_valid_reg,
    input logic         c1_stall,
    input logic         c0_byp,
    input logic         c1_go,
    input logic         cls_we,
    input logic         cx_sr,
    input logic         expected,
    input logic         accept,
    input logic [ 23:0] st_epsn,
    input logic [127:0] st_bm,
    input logic         st_nak,
    input logic [ 23:0] n_epsn,
    input logic [127:0] n_bm,
    input logic         oos,
    input logic         m_pk_msg_end,
    input logic         m_pk_need_wqe,
    input logic         rd_new,
    input logic [ 23:0] rd_npsn
);

  // Run of set bits from bit 0 and the bitmap after EPSN passes the expected PSN and the run.
  function automatic int run_of(logic [127:0] b);
    for (int i = 0; i < 128; i++) if (!b[i]) return i;
    return 128;
  endfunction

  logic [ 23:0] d;
  int           run;
  logic [127:0] adv;
  logic         go_w;

  logic [127:0] rd_src;
  int           rd_run;
  logic         sd_any;

  assign d      = m_pk_psn - st_epsn;
  assign run    = run_of(st_bm);
  assign adv    = (run >= 127) ? '0 : (st_bm >> (run + 1));
  assign go_w   = c1_go && cls_we;
  // A Read of n PSNs: the bitmap seen from its last PSN, then the run after it.
  assign rd_src = (rd_npsn == 24'd0 || rd_npsn > 24'd128) ? '0 : (st_bm >> (rd_npsn - 24'd1));
  assign rd_run = run_of(rd_src);

  // Advance by r marked PSNs after the packet's last PSN: the run, or fewer when the run
  // stops in front of the queue's record (whose PSN then becomes EPSN).
  function automatic logic adv_ok(logic [127:0] src, int full, logic [23:0] base,
                                  logic [23:0] e_new, logic [127:0] b_new, logic hit,
                                  logic [23:0] r_psn);
    int r;
    r = int'(24'(e_new - base));
    if (r > full) return 1'b0;
    if (r < full && !(hit && r_psn == e_new)) return 1'b0;
    return b_new == ((r >= 127) ? 128'd0 : (src >> (r + 1)));
  endfunction

  assign sd_any = (m_pk_opc >= `OMR_OPC_SEND_FIRST && m_pk_opc <= `OMR_OPC_SEND_ONLY_IMM);

  int unsigned n_sr_send;
  int unsigned n_sr_drop;

  always_ff @(posedge clk) begin
    if (rst) begin
      n_sr_send <= 0;
      n_sr_drop <= 0;
    end else begin
      if (ev_sr_send) n_sr_send <= n_sr_send + 1;
      if (ev_sr_drop) n_sr_drop <= n_sr_drop + 1;
    end
  end

  final begin
    if (n_sr_send != 0 || n_sr_drop != 0) begin
      $display("omr_resp_cls_chk %m: SR Send segments placed out of order %0d,", n_sr_send,
               " unmarked packets in the window dropped %0d", n_sr_drop);
    end
  end

  a_sr_gbn_bm :
  assert property (@(posedge clk) disable iff (rst) go_w && !cx_sr |-> n_bm == st_bm)
  else $error("omr_resp_cls_chk: Go-Back-N queue's SR bitmap changed");

  a_sr_oos_place :
  assert property (@(posedge clk) disable iff (rst) go_w && oos |->
      cx_sr && ((m_pk_act == 2'd1 && m_pk_opc <= `OMR_OPC_WRITE_ONLY_IMM && !m_pk_need_wqe) ||
                (m_pk_act == 2'd2 && sd_any && m_pk_w12[55:32] == st_rmsn)) &&
      d >= 24'd1 && d <= 24'd128 &&
      !st_bm[d-1] && n_bm == (st_bm | (128'd1 << (d - 1))) && n_epsn == st_epsn)
  else $error("omr_resp_cls_chk: out-of-order placement outside its rule (PSN 0x%06h)", m_pk_psn);

  // An accepted Read request advances EPSN by the PSNs of its responses (npsn).
  a_sr_epsn_adv :
  assert property (@(posedge clk) disable iff (rst) go_w && cx_sr && n_epsn != st_epsn && !rd_new |->
      expected && accept &&
      adv_ok(
      st_bm, run, st_epsn + 24'd1, n_epsn, n_bm, rec_hit, rec_psn
  ))
  else
    $error(
        "omr_resp_cls_chk: SR EPSN 0x%06h -> 0x%06h not by the expected PSN and its run",
        st_epsn,
        n_epsn
    );

  a_gbn_epsn_adv :
  assert property (@(posedge clk) disable iff (rst) go_w && !cx_sr && n_epsn != st_epsn && !rd_new |->
      expected && accept && n_epsn == st_epsn + 24'd1)
  else $error("omr_resp_cls_chk: EPSN 0x%06h -> 0x%06h not by the expected PSN", st_epsn, n_epsn);

  a_rd_epsn_adv :
  assert property (@(posedge clk) disable iff (rst) go_w && rd_new |->
      expected && rd_npsn != 24'd0 &&
      (cx_sr ? adv_ok(
      rd_src, rd_run, st_epsn + rd_npsn, n_epsn, n_bm, rec_hit, rec_psn
  ) : n_epsn == st_epsn + rd_npsn))
  else
    $error(
        "omr_resp_cls_chk: Read moves EPSN 0x%06h -> 0x%06h, not by its %0d PSNs",
        st_epsn,
        n_epsn,
        rd_npsn
    );

  a_dc_passed :
  assert property (@(posedge clk) disable iff (rst) go_w && dc_done |->
      cx_sr && expected && accept && rec_hit && m_pk_msg_end && !oos &&
      24'(rec_psn - st_epsn) >= 24'd1 && 24'(n_epsn - rec_psn) >= 24'd1 &&
      24'(n_epsn - rec_psn) <= 24'd128)
  else $error("omr_resp_cls_chk: deferred completion without EPSN passing its record");

  a_dc_alloc :
  assert property (@(posedge clk) disable iff (rst) dc_we && dc_set |->
      !rec_hit && dc_free_any && oos)
  else
    $error("omr_resp_cls_chk: deferred-completion record allocated over a record or a full table");

  a_sr_send_ev :
  assert property (@(posedge clk) disable iff (rst) ev_sr_send |-> go_w && oos && m_pk_act == 2'd2)
  else $error("omr_resp_cls_chk: Send placed out of order counted without its placement");

  a_msg_end_in_order :
  assert property (@(posedge clk) disable iff (rst) c1_go && m_pk_msg_end |-> !oos)
  else $error("omr_resp_cls_chk: message completes out of order");

  a_nak_once :
  assert property (@(posedge clk) disable iff (rst)
      c1_go && !expected && m_pk_ack_en && m_pk_ack_syn == `OMR_SYN_NAK_SEQ |-> !st_nak)
  else $error("omr_resp_cls_chk: second NAK sequence for one gap");

  a_tag_room :
  assert property (@(posedge clk) disable iff (rst) rsp_rd |-> tq_s_ready)
  else $error("omr_resp_cls_chk: context response tag lost (tag FIFO full)");

  a_pk_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_pk_valid && !m_pk_ready |=> m_pk_valid &&
      $stable(
      {m_pk_act, m_pk_psn, m_pk_ack_en, m_pk_ack_psn, m_pk_ack_syn, m_pk_fail}
  ))
  else $error("omr_resp_cls_chk: classified packet withdrawn or changed before taken");

  a_stall :
  assert property (@(posedge clk) disable iff (rst) m_pk_valid |-> c1_valid_reg && !c1_stall)
  else $error("omr_resp_cls_chk: packet offered while C1 waits");

  a_bypass :
  assert property (@(posedge clk) disable iff (rst) c0_byp |-> c1_go)
  else $error("omr_resp_cls_chk: bypass from a packet that does not leave C1");

  a_fail_no_place :
  assert property (@(posedge clk) disable iff (rst) m_pk_valid && m_pk_fail |-> m_pk_act == 2'd0)
  else $error("omr_resp_cls_chk: refused packet is placed");

endmodule

bind omr_resp_cls omr_resp_cls_chk u_omr_resp_cls_chk (
    .clk          (clk),
    .rst          (rst),
    .rsp_rd       (rsp_rd),
    .tq_s_ready   (u_tagq.s_ready),
    .m_pk_valid   (m_pk_valid),
    .m_pk_ready   (m_pk_ready),
    .m_pk_act     (m_pk_act),
    .m_pk_opc     (m_pk_opc),
    .m_pk_w12     (m_pk_w12),
    .st_rmsn      (st_rmsn),
    .ev_sr_send   (ev_sr_send),
    .ev_sr_drop   (ev_sr_drop),
    .rec_hit      (c1_rec_hit_reg),
    .rec_psn      (rec_psn),
    .dc_done      (dc_done),
    .dc_we        (dc_we),
    .dc_set       (dc_set),
    .dc_free_any  (dc_free_any),
    .m_pk_psn     (m_pk_psn),
    .m_pk_ack_en  (m_pk_ack_en),
    .m_pk_ack_psn (m_pk_ack_psn),
    .m_pk_ack_syn (m_pk_ack_syn),
    .m_pk_fail    (m_pk_fail),
    .c1_valid_reg (c1_valid_reg),
    .c1_stall     (c1_stall),
    .c0_byp       (c0_byp),
    .c1_go        (c1_go),
    .cls_we       (cls_we),
    .cx_sr        (cx_sr),
    .expected     (expected),
    .accept       (accept),
    .st_epsn      (st_epsn),
    .st_bm        (st_bm),
    .st_nak       (st_nak),
    .n_epsn       (n_epsn),
    .n_bm         (n_bm),
    .oos          (oos),
    .m_pk_msg_end (m_pk_msg_end),
    .m_pk_need_wqe(m_pk_need_wqe),
    .rd_new       (rd == 2'd1),
    .rd_npsn      (c1_rd_npsn_reg)
);
