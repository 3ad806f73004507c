// Unit test of omr_resp_ackt (responder ACK coalescing timer and ACK output), from the
// Responder chapter, section ACK coalescing. Written with the design, so it is not an
// independent test: its purpose is stimulus for the bound checker omr_resp_ackt_chk, which
// checks the held ACK's bound, one entry per queue, the output's hold and the per-queue ACK
// order. A tail model offers, one descriptor per cycle at most and only while s_ready is high
// (the tail offers only what is taken), held ACKs, ACKs sent now and NAKs for random queues
// among 12 (more than the eight entries), with PSNs increasing per queue; the output is taken
// at random, with stretches of no taking. Phases: the tail offering every cycle (send-now
// descriptors back to back, so that an expired entry competes with the tail in every cycle),
// sparse traffic, hot queues. Checked here:
//   - every descriptor the tail sent now leaves, in the tail's order among the send-now ones;
//   - at the end, with the output always taken, each queue's newest ACK (held or sent now)
//     has left: a held ACK is never lost;
//   - the largest wait of a held entry (cycles with room in the output queue, from the
//     checker's count) is printed (MEASURE ackt_max_wait) beside its bound.
`ifndef TB_TIMER
`define TB_TIMER 64
`endif
module omr_resp_ackt_tb;
  localparam int QID_W = 8;
  localparam int HOLD_N = 8;
  localparam int NQ = 12;
  localparam int OPS = 40000;
  localparam int MAX_CYCLES = 2000000;
  localparam int HD_W = `OMR_HD_W;

  `include "unit/common/omr_unit_tb.svh"

  logic             clk = 1'b0;
  logic             rst;
  logic             s_pend;
  logic             s_valid;
  logic             s_ready;
  logic             s_hold;
  logic             s_nak;
  logic [QID_W-1:0] s_qid;
  logic [ HD_W-1:0] s_desc;
  logic             s_rf_ready;
  logic             m_valid;
  logic             m_ready;
  logic [ HD_W-1:0] m_desc;
  logic             ev_held;
  logic             ev_timer;
  logic [     15:0] cfg_ack_timer;

  omr_resp_ackt #(
      .QID_W (QID_W),
      .HOLD_N(HOLD_N)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_pend       (s_pend),
      .s_valid      (s_valid),
      .s_ready      (s_ready),
      .s_hold       (s_hold),
      .s_nak        (s_nak),
      .s_qid        (s_qid),
      .s_desc       (s_desc),
      .s_rf_valid   (1'b0),
      .s_rf_ready   (s_rf_ready),
      .s_rf_desc    ({HD_W{1'b0}}),
      .cfg_ack_timer(cfg_ack_timer),
      .m_valid      (m_valid),
      .m_ready      (m_ready),
      .m_desc       (m_desc),
      .ev_held      (ev_held),
      .ev_timer     (ev_timer)
  );

  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [HD_W-1:0] mk_desc(int unsigned q, int unsigned psn, bit nak);
    logic [HD_W-1:0] d = '0;
    d[8*`OMR_TH_PSN+:8]         = psn[23:16];
    d[8*(`OMR_TH_PSN+1)+:8]     = psn[15:8];
    d[8*(`OMR_TH_PSN+2)+:8]     = psn[7:0];
    d[8*`OMR_TH_SYNDROME+:8]    = nak ? `OMR_SYN_NAK_SEQ : `OMR_SYN_ACK;
    d[`OMR_HD_QID+:`OMR_QIDF_W] = `OMR_QIDF_W'(q);
    return d;
  endfunction

  function automatic int unsigned psn_of(logic [HD_W-1:0] d);
    return 32'({d[8*`OMR_TH_PSN+:8], d[8*(`OMR_TH_PSN+1)+:8], d[8*(`OMR_TH_PSN+2)+:8]});
  endfunction

  // ----------------------------------------------------------------------------------------
  // Tail model: the head descriptor waits with s_pend; s_valid is s_pend and s_ready.
  // ----------------------------------------------------------------------------------------
  int unsigned            psn            [NQ];
  int unsigned            newest_ack     [NQ];
  bit                     any_ack        [NQ];
  logic        [HD_W-1:0] now_q          [ $];
  int unsigned            n_sent = 0;
  int unsigned            n_out = 0;
  int unsigned            gap_pct = 0;
  int unsigned            hold_pct = 50;
  int unsigned            nak_pct = 10;
  int unsigned            hot_pct = 0;
  int unsigned            rdy_pct = 90;
  bit                     tail_on = 1'b0;
  bit                     head_v = 1'b0;

  assign s_valid = s_pend && s_ready;

  task automatic new_head();
    int unsigned q = tb_chance(hot_pct) ? 0 : tb_range(0, NQ - 1);
    bit          nak = tb_chance(nak_pct);
    bit          hold = !nak && tb_chance(hold_pct);
    psn[q] = (psn[q] + 1) & 32'h00ff_ffff;
    s_qid  <= QID_W'(q);
    s_nak  <= nak;
    s_hold <= hold;
    s_desc <= mk_desc(q, psn[q], nak);
  endtask

  always @(posedge clk) begin
    if (rst) begin
      s_pend <= 1'b0;
    end else begin
      if (s_valid) begin
        automatic int unsigned q = int'(s_qid);
        n_sent++;
        if (!s_nak) begin
          newest_ack[q] = psn_of(s_desc);
          any_ack[q]    = 1'b1;
        end
        if (!s_hold) now_q.push_back(s_desc);
      end
      if ((s_valid || !s_pend) && tail_on && !tb_chance(gap_pct)) begin
        new_head();
        s_pend <= 1'b1;
      end else if (s_valid) begin
        s_pend <= 1'b0;
      end
    end
  end

  // Output: send-now descriptors in order; the newest ACK out per queue.
  int unsigned out_ack[NQ];
  bit          out_any[NQ];
  always @(posedge clk) begin
    if (rst) m_ready <= 1'b0;
    else m_ready <= tb_chance(rdy_pct);
    if (!rst && m_valid && m_ready) begin
      automatic int unsigned q = int'(m_desc[`OMR_HD_QID+:QID_W]);
      automatic bit          is_ack = (m_desc[8*`OMR_TH_SYNDROME+:8] == `OMR_SYN_ACK);
      n_out++;
      if (is_ack) begin
        out_ack[q] = psn_of(m_desc);
        out_any[q] = 1'b1;
      end
      // A send-now descriptor leaves in the tail's order among the send-now ones; a held ACK
      // out of the timer is not in that list.
      if (now_q.size() != 0 && m_desc == now_q[0]) void'(now_q.pop_front());
      else if (!is_ack)
        tb_fail($sformatf("NAK of queue %0d PSN 0x%06h out of order", q, psn_of(m_desc)));
    end
  end

  // Largest wait of a held entry at its departure, from the checker's count.
  int unsigned max_wait = 0;
  always @(posedge clk) begin
    if (!rst)
      for (int e = 0; e < HOLD_N; e++)
      if (u_dut.vld_reg[e] && u_dut.u_omr_resp_ackt_chk.age[e] > max_wait)
        max_wait = u_dut.u_omr_resp_ackt_chk.age[e];
  end

  initial begin
    tb_init_seed();
    cfg_ack_timer = 16'(`TB_TIMER);
    rst           = 1'b1;
    s_hold        = 1'b0;
    s_nak         = 1'b0;
    s_qid         = '0;
    s_desc        = '0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    for (int q = 0; q < NQ; q++) psn[q] = tb_range(0, 32'h00ff_ffff);
    tail_on = 1'b1;
    for (int p = 0; p < OPS / 2000; p++) begin
      case (p % 4)
        0: begin  // the tail offers every cycle, mostly send-now
          gap_pct  = 0;
          hold_pct = 30;
          nak_pct  = 20;
          hot_pct  = 0;
          rdy_pct  = 95;
        end
        1: begin  // sparse holds
          gap_pct  = 80;
          hold_pct = 90;
          nak_pct  = 5;
          hot_pct  = 0;
          rdy_pct  = 70;
        end
        2: begin  // hot queue, output stalls
          gap_pct  = 10;
          hold_pct = 60;
          nak_pct  = 10;
          hot_pct  = 60;
          rdy_pct  = 40;
        end
        default: begin  // mixed
          gap_pct  = tb_range(0, 50);
          hold_pct = tb_range(20, 90);
          nak_pct  = tb_range(0, 30);
          hot_pct  = tb_range(0, 50);
          rdy_pct  = tb_range(50, 100);
        end
      endcase
      repeat (2000) @(posedge clk);
    end
    tail_on = 1'b0;
    rdy_pct = 100;
    repeat (int'(cfg_ack_timer) + 200) @(posedge clk);
    if (u_dut.vld_reg != '0) tb_fail("held entries left at the end");
    if (now_q.size() != 0) tb_fail($sformatf("%0d send-now descriptors never left", now_q.size()));
    for (int q = 0; q < NQ; q++)
    if (any_ack[q] && (!out_any[q] || out_ack[q] != newest_ack[q]))
      tb_fail($sformatf(
              "queue %0d: newest ACK PSN 0x%06h, last out 0x%06h", q, newest_ack[q], out_ack[q]));
    $display("descriptors %0d in, %0d out", n_sent, n_out);
    $display("MEASURE ackt_max_wait %0d (timer %0d, bound %0d)", max_wait, cfg_ack_timer,
             (int'(cfg_ack_timer) > HOLD_N - 1) ? int'(cfg_ack_timer) : HOLD_N - 1);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    tb_fail($sformatf("cycle watchdog: %0d cycles", MAX_CYCLES));
  end
endmodule
