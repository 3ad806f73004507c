// omr_resp_eng_pf_chk: bound checker of omr_resp_eng_pf (receive-WQE prefetch and per-queue
// set-aside of the responder placement engine). It keeps its own model of the slots (held,
// sent to the engine, queue, barrier flag, asked for a control block, record landed, entry
// order) and checks, by the Responder chapter's ordering rules: a packet goes to the engine
// only once, after its record when it asked for one, and never before an older packet of its
// own queue; a barrier packet goes only when every older packet has gone, and no packet goes
// before an older barrier; a record lands only for a held slot that asked and has none yet;
// a slot is allocated only when free; the head is replaced only when free or taken; the
// request FIFO never refuses a prefetch; a packet moves to its queue's set-aside list only
// when that list holds its queue's packets or it has no record yet.
module omr_resp_eng_pf_chk #(
    parameter int QID_W = 15,
    parameter int SLOTS = 16
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     push,
    input logic [$clog2(SLOTS)-1:0] alloc,
    input logic [        QID_W-1:0] s_qid,
    input logic                     s_bar,
    input logic                     s_need,
    input logic                     pf_s_ready,
    input logic                     disp,
    input logic [$clog2(SLOTS)-1:0] disp_slot,
    input logic                     s_rec_valid,
    input logic [$clog2(SLOTS)-1:0] s_rec_slot,
    input logic                     hv_reg,
    input logic                     m_ready,
    input logic [$clog2(SLOTS)-1:0] hslot_reg,
    input logic                     move,
    input logic                     move_hit,
    input logic [$clog2(SLOTS)-1:0] mh_slot,
    input logic                     room,
    input logic                     mh_v,
    input logic                     mh_ok,
    input logic                     mh_bar,
    input logic                     any_busy,
    input logic                     pf_v,
    input logic                     pf_r
);

  logic                        held    [SLOTS];
  logic                        sent    [SLOTS];
  logic                        need    [SLOTS];
  logic                        got     [SLOTS];
  logic                        bar     [SLOTS];
  logic            [QID_W-1:0] qid     [SLOTS];
  longint unsigned             stamp   [SLOTS];
  longint unsigned             n_in;
  longint unsigned             n_aside;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < SLOTS; i++) begin
        held[i] <= 1'b0;
        sent[i] <= 1'b0;
      end
      n_in <= 0;
    end else begin
      if (disp) begin
        a_disp_held :
        assert (held[disp_slot] && !sent[disp_slot])
        else
          $error("omr_resp_eng_pf_chk: slot %0d sent to the engine twice or never held", disp_slot);
        a_disp_rec :
        assert (!need[disp_slot] || got[disp_slot])
        else $error("omr_resp_eng_pf_chk: slot %0d sent before its control block", disp_slot);
        a_disp_room :
        assert (!hv_reg || m_ready)
        else $error("omr_resp_eng_pf_chk: head replaced before it was taken");
        for (int i = 0; i < SLOTS; i++) begin
          if (held[i] && !sent[i] && i != int'(disp_slot) && stamp[i] < stamp[disp_slot]) begin
            a_queue_order :
            assert (qid[i] != qid[disp_slot])
            else
              $error(
                  "omr_resp_eng_pf_chk: queue %0d: slot %0d passed an older packet (%0d)",
                  qid[i],
                  disp_slot,
                  i
              );
            a_barrier :
            assert (!bar[i] && !bar[disp_slot])
            else
              $error(
                  "omr_resp_eng_pf_chk: slot %0d and older slot %0d crossed a barrier", disp_slot, i
              );
          end
        end
        sent[disp_slot] <= 1'b1;
      end
      if (s_rec_valid) begin
        a_rec_due :
        assert (held[s_rec_slot] && need[s_rec_slot] && !got[s_rec_slot])
        else $error("omr_resp_eng_pf_chk: control block for slot %0d that did not ask", s_rec_slot);
        got[s_rec_slot] <= 1'b1;
      end
      if (hv_reg && m_ready) begin
        a_take :
        assert (held[hslot_reg] && sent[hslot_reg])
        else $error("omr_resp_eng_pf_chk: engine took slot %0d not sent", hslot_reg);
        held[hslot_reg] <= 1'b0;
      end
      if (push) begin
        a_alloc_free :
        assert (!held[alloc] || (hv_reg && m_ready && hslot_reg == alloc))
        else $error("omr_resp_eng_pf_chk: slot %0d allocated while held", alloc);
        a_pf_room :
        assert (!s_need || pf_s_ready)
        else $error("omr_resp_eng_pf_chk: prefetch request FIFO refused a request");
        held[alloc]  <= 1'b1;
        sent[alloc]  <= 1'b0;
        need[alloc]  <= s_need;
        got[alloc]   <= 1'b0;
        bar[alloc]   <= s_bar;
        qid[alloc]   <= s_qid;
        stamp[alloc] <= n_in;
        n_in         <= n_in + 1;
      end
      if (move) begin
        a_move :
        assert (move_hit || !got[mh_slot] && need[mh_slot])
        else
          $error(
              "omr_resp_eng_pf_chk: slot %0d set aside with its record, its queue's list empty",
              mh_slot
          );
      end
    end
  end

  // Occupancy tallies, printed every 16,384 cycles in which packets entered (for the reports,
  // not checks): packets in and sent, cycles with every slot held, with a barrier waiting at
  // the head, with the engine's head not taken, with a prefetch request not taken, and the
  // mean cycles from a packet's arrival to its record.
  longint unsigned t_cyc, t_in, t_sent, t_full, t_bar, t_hold, t_pfw, t_rec, t_recw;
  longint unsigned arr[SLOTS];
  always_ff @(posedge clk) begin
    if (rst) begin
      t_cyc  <= 0;
      t_in   <= 0;
      t_sent <= 0;
      t_full <= 0;
      t_bar  <= 0;
      t_hold <= 0;
      t_pfw  <= 0;
      t_rec  <= 0;
      t_recw <= 0;
    end else begin
      t_cyc <= t_cyc + 1;
      if (push) begin
        t_in       <= t_in + 1;
        arr[alloc] <= t_cyc;
      end
      if (disp) t_sent <= t_sent + 1;
      if (!room) t_full <= t_full + 1;
      if (mh_v && mh_bar && mh_ok && any_busy) t_bar <= t_bar + 1;
      if (hv_reg && !m_ready) t_hold <= t_hold + 1;
      if (pf_v && !pf_r) t_pfw <= t_pfw + 1;
      if (s_rec_valid) begin
        t_rec  <= t_rec + 1;
        t_recw <= t_recw + (t_cyc - arr[s_rec_slot]);
      end
      if (t_cyc[13:0] == 14'h3fff && t_in != 0) begin
        $display(
            "omr_resp_eng_pf_chk %m: cycle %0d: in %0d sent %0d, slots full %0d, barrier %0d, head held %0d, prefetch waits %0d, record %0.1f cycles after arrival",
            t_cyc, t_in, t_sent, t_full, t_bar, t_hold, t_pfw,
            (t_rec != 0) ? real'(t_recw) / real'(t_rec) : 0.0);
        t_in   <= 0;
        t_sent <= 0;
        t_full <= 0;
        t_bar  <= 0;
        t_hold <= 0;
        t_pfw  <= 0;
        t_rec  <= 0;
        t_recw <= 0;
      end
    end
  end

  // Set-aside lists started, printed at the end (a tally for the reports, not a check).
  always_ff @(posedge clk) begin
    if (rst) n_aside <= 0;
    else if (move && !move_hit) n_aside <= n_aside + 1;
  end

  final $display("omr_resp_eng_pf_chk %m: set-aside lists started %0d", n_aside);

endmodule

bind omr_resp_eng_pf omr_resp_eng_pf_chk #(
    .QID_W(QID_W),
    .SLOTS(SLOTS)
) u_omr_resp_eng_pf_chk (
    .clk        (clk),
    .rst        (rst),
    .push       (push),
    .alloc      (alloc),
    .s_qid      (s_qid),
    .s_bar      (s_bar),
    .s_need     (s_need),
    .pf_s_ready (pf_s_ready),
    .disp       (disp),
    .disp_slot  (disp_slot),
    .s_rec_valid(s_rec_valid),
    .s_rec_slot (s_rec_slot),
    .hv_reg     (hv_reg),
    .m_ready    (m_ready),
    .hslot_reg  (hslot_reg),
    .move       (move),
    .move_hit   (any_hit),
    .mh_slot    (mh_slot),
    .room       (room_reg),
    .mh_v       (mh_v),
    .mh_ok      (mh_ok),
    .mh_bar     (mh_bar),
    .any_busy   (any_busy),
    .pf_v       (m_pf_valid),
    .pf_r       (m_pf_ready)
);
