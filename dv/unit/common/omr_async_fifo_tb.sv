// Unit test of omr_async_fifo, written from the Unit interfaces chapter, section Common cells.
// Two unrelated clocks (periods from +wr_ps=N and +rd_ps=N, 2500 and 3200 ps by default:
// 400 and 312.5 MHz), COMMIT from -DTB_COMMIT=0|1. The writer (+src_hold=0|1, by default 1
// with COMMIT = 1 and 0 with COMMIT = 0):
//   - holding (store and forward, as the TX path uses it): a beat is held until s_ready, by the
//     channel rules, and a frame has at most DEPTH beats, since it must fit before it can be
//     read; no beat is ever lost, so wr_overflow must stay low;
//   - not holding (a MAC-like writer, as the RX path has): a beat offered while s_ready is low
//     may be lost (the interface's overflow: a beat arrived while full); s_ready may be
//     conservative, so only wr_overflow says that a beat was lost. Frames up to 2 * DEPTH.
// The interface chapter does not say which writer each COMMIT mode has, nor the longest frame
// with COMMIT = 1; the defaults above are the test's reading of the architecture's TX and RX
// paths. Random frames and gaps, random read backpressure, resets of either side under
// traffic. After a write-side reset inside a frame, the writer goes on with that frame
// (+wr_rst_resume=1, the default: the FIFO must drop the rest of it) or starts a new frame
// (+wr_rst_resume=0: the FIFO may drop that one, taking it for the rest of the old one, unless
// -DTB_WR_RST_FRAMING=1 tells the FIFO that the writer is reset with the write side: then that
// frame must arrive whole, and with a holding writer no guard time follows a write-side reset).
// Reset-timing sweep (+sweep=KIND, default 0: resets at random times instead): 1 write side
// alone, 2 read side alone, 3 both overlapping with the write side first, 4 both overlapping
// with the read side first. Frames then have +sweep_len=N beats (default 8), and reset number i
// starts when the first side's position is phase i mod N: at phase 0 between frames, at phase
// k (1 to N - 1) inside a frame after k of its beats were taken (write side) or delivered (read
// side).
// The second reset of a pair starts at its clock's first falling edge at least lag ns after the
// first, the lag cycling through 0, 1, 2, 4 and 8 ns while both last 8 cycles of their clocks,
// so the two overlap either way. Resets are at least +sweep_gap=N write cycles apart (default
// 300); the test runs until +sweep_n=N resets (default 5 x N, every phase at every lag)
// and frames_target frames. The checks are the ones below.
// Beat data carries its frame number and beat index, so every delivered beat names the frame
// and position it came from. Checked:
//   - every delivered frame is either complete and intact (all its beats, in order, m_last on
//     its last beat and on no other) or ends with one beat with m_last and m_abort after an
//     intact prefix: never merged, shifted, duplicated or reordered;
//   - wr_overflow pulses only within 2 write cycles of a beat offered while s_ready was low
//     (so never with a holding writer); a frame that such a pulse can only belong to ends with
//     m_abort and is not delivered whole; a frame ends with m_abort only if a pulse may belong
//     to it or a reset hit it, and then after at least all its beats offered before the first
//     one offered with s_ready low;
//   - m_abort only with m_last; m_valid is held with stable beat until m_ready;
//   - COMMIT = 1: once a frame's first beat is valid, m_valid stays high to its last beat;
//   - a frame is lost or aborted only if a reset hit it: it was not fully delivered when a
//     reset began, or its first beat was offered during a reset or within GUARD_NS after one
//     (time for the pointers to re-synchronise);
//   - at the end every frame that no reset hit has been delivered.
`ifndef TB_COMMIT
`define TB_COMMIT 1
`endif
`ifndef TB_DEPTH
`define TB_DEPTH 16
`endif
`ifndef TB_WR_RST_FRAMING
`define TB_WR_RST_FRAMING 0
`endif
module omr_async_fifo_tb;
  localparam int WIDTH = 32;
  localparam int DEPTH = `TB_DEPTH;
  localparam int COMMIT = `TB_COMMIT;
  localparam int WR_RST_FRAMING = `TB_WR_RST_FRAMING;
  localparam real GUARD_NS = 100.0;  // test's bound: re-synchronisation time after a reset
  localparam int MAX_RD_CYCLES = 400000;

  `include "unit/common/omr_unit_tb.svh"

  logic             wr_clk = 1'b0;
  logic             wr_rst;
  logic             s_valid;
  logic             s_ready;
  logic [WIDTH-1:0] s_data;
  logic             s_last;
  logic             wr_overflow;
  logic             rd_clk = 1'b0;
  logic             rd_rst;
  logic             m_valid;
  logic             m_ready;
  logic [WIDTH-1:0] m_data;
  logic             m_last;
  logic             m_abort;

  omr_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .COMMIT(COMMIT),
      .WR_RST_FRAMING(WR_RST_FRAMING)
  ) u_dut (
      .wr_clk     (wr_clk),
      .wr_rst     (wr_rst),
      .s_valid    (s_valid),
      .s_ready    (s_ready),
      .s_data     (s_data),
      .s_last     (s_last),
      .wr_overflow(wr_overflow),
      .rd_clk     (rd_clk),
      .rd_rst     (rd_rst),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_data     (m_data),
      .m_last     (m_last),
      .m_abort    (m_abort)
  );

  // The half periods are plusargs, so Verilator cannot see that they are never zero.
  // verilator lint_off ZERODLY
  real wr_half_ns = 1.25;
  real rd_half_ns = 1.6;
  int unsigned frames_target = 3000;
  bit src_hold = (COMMIT == 1);
  bit wr_rst_resume = 1;
  bit next_damaged = 0;
  // Reset-timing sweep
  int unsigned sweep_kind = 0;
  int unsigned sweep_len = 8;
  int unsigned sweep_gap = 300;
  int unsigned sweep_n = 0;
  int unsigned sweep_done = 0;
  int unsigned sweep_quiet = 0;  // write cycles since the last reset ended
  real sweep_t2 = -1.0;  // time the second reset of a pair is due (-1: none)
  bit sweep_second_wr = 0;  // the second reset is the write side's
  real SWEEP_LAG_NS[5] = '{0.0, 1.0, 2.0, 4.0, 8.0};

  initial begin
    int unsigned ps;
    if ($value$plusargs("wr_ps=%d", ps)) wr_half_ns = ps / 2000.0;
    if ($value$plusargs("rd_ps=%d", ps)) rd_half_ns = ps / 2000.0;
    if (!$value$plusargs("frames=%d", frames_target)) frames_target = 3000;
    if ($value$plusargs("src_hold=%d", ps)) src_hold = (ps != 0);
    if ($value$plusargs("wr_rst_resume=%d", ps)) wr_rst_resume = (ps != 0);
    if (WR_RST_FRAMING != 0 && wr_rst_resume) begin
      tb_fail("-DTB_WR_RST_FRAMING=1 needs +wr_rst_resume=0: the writer is reset with the FIFO");
    end
    if ($value$plusargs("sweep=%d", ps)) sweep_kind = ps;
    if ($value$plusargs("sweep_len=%d", ps)) sweep_len = ps;
    if ($value$plusargs("sweep_gap=%d", ps)) sweep_gap = ps;
    if (!$value$plusargs("sweep_n=%d", sweep_n)) sweep_n = 5 * sweep_len;
    // Start the read clock at an unrelated phase.
    #(0.37);
    forever #(rd_half_ns) rd_clk = ~rd_clk;
  end
  initial forever #(wr_half_ns) wr_clk = ~wr_clk;
  // verilator lint_on ZERODLY

  // Frames sent: per frame number, its length, random beat contents, and what happened to it.
  int unsigned f_len[$];
  bit f_damaged[$];  // hit by a reset: may be lost or aborted
  // f_ovf: 2 if a wr_overflow pulse can only belong to this frame (it must end with m_abort),
  // 1 if a pulse may belong to it (it may end with m_abort), 0 if no pulse can.
  int unsigned f_ovf[$];
  int unsigned f_lmin[$];  // beats offered before the first one offered with s_ready low
  logic [7:0] f_rnd[int];
  int unsigned n_frames = 0;  // frames started by the source
  int unsigned exp_next = 0;  // first frame not yet fully delivered
  bit wr_in_rst = 1;
  bit rd_in_rst = 1;
  real guard_until = 0.0;
  bit stop = 0;

  function automatic logic [WIDTH-1:0] beat_data(int unsigned f, int unsigned b);
    return {16'(f), 8'(b), f_rnd[f*256+b]};
  endfunction

  // A reset of either side hits every frame not yet fully delivered.
  function automatic void reset_hits();
    for (int unsigned f = exp_next; f < n_frames; f++) f_damaged[f] = 1;
  endfunction

  function automatic bit in_reset();
    return wr_in_rst || rd_in_rst;
  endfunction

  function automatic void reset_ends();
    guard_until = $realtime + GUARD_NS;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Write side: a source that holds a beat until s_ready (src_hold) or never holds one.
  // ---------------------------------------------------------------------------------------
  int unsigned wr_cycle = 0;
  bit src_in_frame = 0;
  int unsigned src_frame = 0;
  int unsigned src_beat = 0;
  int unsigned src_idle = 0;
  bit src_taken = 0;
  int unsigned pct_beat = 60;
  int unsigned wr_phase_left = 0;
  int unsigned wr_rst_left = 0;
  int unsigned low_cycle[$];  // the last write cycles with a beat offered while s_ready low
  int unsigned low_frame[$];
  int unsigned pulses = 0;
  int unsigned overflows = 0;

  // Sweep: the phase and lag of the next reset, whether the first side is at that phase, and
  // whether the sweep may start a reset now.
  function automatic int unsigned sweep_phase();
    return sweep_done % sweep_len;
  endfunction

  function automatic real sweep_lag();
    return SWEEP_LAG_NS[(sweep_done/sweep_len)%5];
  endfunction

  function automatic bit sweep_ready();
    return sweep_kind != 0 && sweep_done < sweep_n && sweep_quiet >= sweep_gap && !in_reset() &&
        sweep_t2 < 0.0;
  endfunction

  function automatic bit wr_at_phase();
    if (sweep_phase() == 0) return !src_in_frame;
    return src_in_frame && src_beat == sweep_phase();
  endfunction

  // The first reset of a sweep step has started: schedule the second of a pair.
  function automatic void sweep_started(bit first_wr);
    if (sweep_kind >= 3) begin
      sweep_t2        = $realtime + sweep_lag();
      sweep_second_wr = !first_wr;
    end
    sweep_done++;
  endfunction

  function automatic void start_frame();
    int unsigned len;
    if (sweep_kind != 0) len = sweep_len;
    else if (src_hold) len = tb_chance(10) ? DEPTH : tb_range(1, DEPTH - 1);
    else len = tb_chance(10) ? tb_range(DEPTH, 2 * DEPTH) : tb_range(1, DEPTH - 1);
    f_len.push_back(len);
    f_damaged.push_back(in_reset() || ($realtime < guard_until) || next_damaged);
    next_damaged = 0;
    f_ovf.push_back(0);
    f_lmin.push_back(len);
    for (int unsigned b = 0; b < len; b++) f_rnd[n_frames*256+b] = 8'(tb_rand());
    src_frame    = n_frames;
    src_beat     = 0;
    src_in_frame = 1;
    n_frames++;
  endfunction

  always @(negedge wr_clk) begin
    if (wr_phase_left == 0) begin
      wr_phase_left = tb_range(50, 2000);
      pct_beat      = tb_chance(15) ? 100 : tb_range(20, 80);
    end
    wr_phase_left--;
    if (!in_reset()) sweep_quiet++;
    else sweep_quiet = 0;
    if (wr_rst_left > 0) begin
      wr_rst_left--;
      if (wr_rst_left == 0) begin
        wr_rst    = 1'b0;
        wr_in_rst = 0;
        // A holding writer reset with the write side waits for s_ready, so its next frame is
        // never cut: no guard time.
        if (WR_RST_FRAMING == 0 || !src_hold) reset_ends();
        src_idle = tb_range(0, 100);
        // Either the writer goes on with the frame it was inside (the FIFO must drop the rest
        // of it), or it starts a new frame (which the FIFO may drop, since it cannot tell it
        // from the rest of the old one).
        if (src_in_frame && !wr_rst_resume) begin
          src_in_frame = 0;
          next_damaged = (WR_RST_FRAMING == 0);
        end
      end
    end else if (sweep_kind != 0 && sweep_t2 >= 0.0 && sweep_second_wr &&
                 $realtime >= sweep_t2) begin
      wr_rst      = 1'b1;
      wr_in_rst   = 1;
      wr_rst_left = 8;
      sweep_t2    = -1.0;
      reset_hits();
    end else if (sweep_kind != 0 && wr_cycle > 20 && (sweep_kind == 1 || sweep_kind == 3) &&
                 sweep_ready() && wr_at_phase()) begin
      wr_rst      = 1'b1;
      wr_in_rst   = 1;
      wr_rst_left = 8;
      reset_hits();
      sweep_started(1);
    end else if (sweep_kind == 0 && wr_cycle > 20 && !stop && tb_chance(1) && tb_chance(5)) begin
      wr_rst      = 1'b1;
      wr_in_rst   = 1;
      wr_rst_left = tb_range(1, 8);
      reset_hits();
    end
    if (wr_rst || !src_hold || !s_valid || src_taken) begin
      s_valid = 1'b0;
      if (!wr_rst && src_idle > 0) begin
        src_idle--;
      end else if (!wr_rst && tb_chance(pct_beat) && (src_in_frame || !stop)) begin
        if (!src_in_frame) start_frame();
        s_valid = 1'b1;
      end
      s_data = s_valid ? beat_data(src_frame, src_beat) : WIDTH'(tb_rand());
      s_last = s_valid ? (src_beat == f_len[src_frame] - 1) : tb_chance(50);
    end
  end

  always @(posedge wr_clk) begin
    wr_cycle++;
    if (wr_rst) src_taken = 0;
    if (!wr_rst) begin
      src_taken = s_valid && (s_ready || !src_hold);
      if (s_valid && src_taken) begin
        // A beat offered while s_ready is low may be lost; wr_overflow says whether one was.
        if (!s_ready) begin
          if (f_lmin[src_frame] == f_len[src_frame]) f_lmin[src_frame] = src_beat;
          low_cycle.push_back(wr_cycle);
          low_frame.push_back(src_frame);
        end
        src_beat++;
        if (src_beat == f_len[src_frame]) src_in_frame = 0;
      end
      while (low_cycle.size() != 0 && wr_cycle - low_cycle[0] > 2) begin
        void'(low_cycle.pop_front());
        void'(low_frame.pop_front());
      end
      // A pulse belongs to a frame with a beat offered while s_ready was low in the last two
      // cycles; with one such frame it is that frame's overflow.
      if (wr_overflow) begin
        pulses++;
        if (low_cycle.size() == 0) begin
          if (!in_reset() && $realtime >= guard_until) begin
            tb_fail($sformatf(
                    "wr_overflow at write cycle %0d, no beat offered at s_ready low", wr_cycle));
          end
        end else if (low_frame[0] == low_frame[$]) begin
          if (f_ovf[low_frame[0]] != 2) overflows++;
          f_ovf[low_frame[0]] = 2;
        end else begin
          foreach (low_frame[i]) if (f_ovf[low_frame[i]] == 0) f_ovf[low_frame[i]] = 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read side: random backpressure; checks every beat as it is delivered.
  // ---------------------------------------------------------------------------------------
  int unsigned             rd_cycle = 0;
  int unsigned             pct_ready = 70;
  int unsigned             rd_phase_left = 0;
  int unsigned             rd_rst_left = 0;
  bit                      snk_in_frame = 0;
  int unsigned             snk_frame = 0;
  int unsigned             snk_beat = 0;
  int unsigned             intact = 0;
  int unsigned             aborted = 0;
  int unsigned             beats = 0;
  int unsigned             rd_resets = 0;
  int unsigned             wr_resets = 0;
  bit                      hold_q = 0;
  logic        [WIDTH+1:0] beat_q;

  function automatic bit rd_at_phase();
    if (sweep_phase() == 0) return !snk_in_frame;
    return snk_in_frame && snk_beat == sweep_phase();
  endfunction

  always @(negedge rd_clk) begin
    if (rd_phase_left == 0) begin
      rd_phase_left = tb_range(50, 2000);
      pct_ready     = tb_chance(30) ? 100 : tb_range(10, 100);
    end
    rd_phase_left--;
    if (rd_rst_left > 0) begin
      rd_rst_left--;
      if (rd_rst_left == 0) begin
        rd_rst    = 1'b0;
        rd_in_rst = 0;
        reset_ends();
      end
    end else if (sweep_kind != 0 && sweep_t2 >= 0.0 && !sweep_second_wr &&
                 $realtime >= sweep_t2) begin
      rd_rst      = 1'b1;
      rd_in_rst   = 1;
      rd_rst_left = 8;
      sweep_t2    = -1.0;
      reset_hits();
      rd_resets++;
    end else if (sweep_kind != 0 && rd_cycle > 20 && (sweep_kind == 2 || sweep_kind == 4) &&
                 sweep_ready() && rd_at_phase()) begin
      rd_rst      = 1'b1;
      rd_in_rst   = 1;
      rd_rst_left = 8;
      reset_hits();
      rd_resets++;
      sweep_started(0);
    end else if (sweep_kind == 0 && rd_cycle > 20 && !stop && tb_chance(1) && tb_chance(5)) begin
      rd_rst      = 1'b1;
      rd_in_rst   = 1;
      rd_rst_left = tb_range(1, 8);
      reset_hits();
      rd_resets++;
    end
    m_ready = stop || tb_chance(pct_ready);
  end

  // A frame delivered from its first beat names its frame number; the frames skipped on the
  // way must have been hit by a reset, or have overflowed and ended as a lone abort beat (an
  // abort beat with no beat before it names no frame, so such beats are counted as tokens and
  // matched here: each overflowed frame that no reset hit needs one, each frame a reset hit may
  // have one).
  int unsigned tokens = 0;

  function automatic void skip_to(int unsigned f);
    int unsigned need = 0;
    int unsigned may = 0;
    for (int unsigned g = exp_next; g < f; g++) begin
      if (f_damaged[g]) may++;
      else if (f_ovf[g] == 2) need++;
      else if (f_ovf[g] == 1) may++;
      else tb_fail($sformatf("frame %0d lost (next delivered: frame %0d)", g, f));
    end
    if (tokens < need) begin
      tb_fail($sformatf(
              "%0d overflowed frame(s) before frame %0d did not end with m_abort", need - tokens, f
              ));
    end
    if (tokens > need + may) begin
      tb_fail($sformatf(
              "%0d lone abort beat(s) before frame %0d, at most %0d expected", tokens, f, need + may
              ));
    end
    tokens   = 0;
    exp_next = f;
  endfunction

  function automatic void check_beat();
    int unsigned f = 32'(m_data[31:16]);
    int unsigned b = 32'(m_data[15:8]);
    if (m_abort && !m_last) tb_fail("m_abort without m_last");
    if (m_abort && !snk_in_frame) begin
      bit hit = 0;
      for (int unsigned g = exp_next; g < n_frames; g++) hit |= f_damaged[g] || f_ovf[g] != 0;
      if (!hit) tb_fail("a lone abort beat, but no frame overflowed or was hit by a reset");
      tokens++;
      aborted++;
      return;
    end
    if (m_abort) begin
      if (!f_damaged[snk_frame] && f_ovf[snk_frame] == 0) begin
        tb_fail($sformatf(
                "frame %0d aborted after %0d beats, but nothing hit it", snk_frame, snk_beat));
      end
      if (!f_damaged[snk_frame] && snk_beat < f_lmin[snk_frame]) begin
        tb_fail($sformatf(
                "frame %0d aborted after %0d beats, %0d offered at s_ready high",
                snk_frame,
                snk_beat,
                f_lmin[snk_frame]
                ));
      end
      aborted++;
      exp_next     = snk_frame + 1;
      snk_in_frame = 0;
      return;
    end
    if (!snk_in_frame) begin
      if (f >= n_frames || f < exp_next) begin
        tb_fail($sformatf("first beat names frame %0d, expected frame %0d or later", f, exp_next));
      end
      if (b != 0) tb_fail($sformatf("frame %0d delivered from beat %0d", f, b));
      skip_to(f);
      snk_frame    = f;
      snk_beat     = 0;
      snk_in_frame = 1;
    end
    if (m_data !== beat_data(snk_frame, snk_beat)) begin
      tb_fail($sformatf(
              "frame %0d beat %0d: data %h, expected %h",
              snk_frame,
              snk_beat,
              m_data,
              beat_data(
                  snk_frame, snk_beat
              )
              ));
    end
    if (m_last != (snk_beat == f_len[snk_frame] - 1)) begin
      tb_fail($sformatf(
              "frame %0d beat %0d of %0d: m_last %b", snk_frame, snk_beat, f_len[snk_frame], m_last
              ));
    end
    beats++;
    snk_beat++;
    if (m_last && f_ovf[snk_frame] == 2 && !f_damaged[snk_frame]) begin
      tb_fail($sformatf("frame %0d delivered whole, but wr_overflow pulsed for it", snk_frame));
    end
    if (m_last) begin
      intact++;
      exp_next     = snk_frame + 1;
      snk_in_frame = 0;
    end
  endfunction

  always @(posedge rd_clk) begin
    rd_cycle++;
    if (rd_cycle > MAX_RD_CYCLES) begin
      $display("%0d frames sent, %0d delivered intact, %0d aborted, %0d of %0d sweep resets",
               n_frames, intact, aborted, sweep_done, sweep_n);
      $display("TEST FAILED: watchdog at read cycle %0d", rd_cycle);
      $fatal(1, "watchdog");
    end
    if (rd_rst) begin
      snk_in_frame = 0;
      hold_q       = 0;
    end else begin
      if (hold_q && (!m_valid || {m_data, m_last, m_abort} !== beat_q)) begin
        tb_fail("m_valid dropped or the beat changed before m_ready");
      end
      if (COMMIT == 1 && snk_in_frame && !m_valid && !f_damaged[snk_frame]) begin
        tb_fail($sformatf("COMMIT=1: frame %0d underran after beat %0d", snk_frame, snk_beat));
      end
      if (m_valid && m_ready) check_beat();
      hold_q = m_valid && !m_ready;
      beat_q = {m_data, m_last, m_abort};
    end
  end

  // Write-side resets are counted here, where both sides' counts are printed.
  always @(posedge wr_rst) wr_resets++;

  initial begin
    real t_stop;
    tb_init_seed();
    // Power-up: both resets high together for at least 32 cycles of the slower clock
    // (Integration guide, Clocks and resets), so the FIFO takes it as a full reset.
    wr_rst      = 1'b1;
    rd_rst      = 1'b1;
    wr_rst_left = 48;
    rd_rst_left = 48;
    s_valid     = 1'b0;
    m_ready     = 1'b0;
    $display("omr_async_fifo WIDTH %0d DEPTH %0d COMMIT %0d, write %0.1f ns, read %0.1f ns", WIDTH,
             DEPTH, COMMIT, 2 * wr_half_ns, 2 * rd_half_ns);
    while (n_frames < frames_target || (sweep_kind != 0 && sweep_done < sweep_n)) begin
      @(posedge rd_clk);
    end
    stop = 1;
    while (src_in_frame || wr_rst || rd_rst) @(posedge rd_clk);
    t_stop = $realtime;
    while ($realtime < t_stop + 400.0 * (wr_half_ns + rd_half_ns)) @(posedge rd_clk);
    skip_to(n_frames);
    if (intact < frames_target / 3 || (!src_hold && (overflows == 0 || aborted == 0)) ||
        (src_hold && wr_resets + rd_resets < 4)) begin
      tb_fail(
          $sformatf(
          "too little checked: %0d intact, %0d aborted, %0d overflows", intact, aborted, overflows
          ));
    end
    $display("%0d frames sent, %0d delivered intact (%0d beats), %0d ended with abort", n_frames,
             intact, beats, aborted);
    $display("%0d overflows, %0d wr_overflow pulses, %0d write and %0d read resets", overflows,
             pulses, wr_resets, rd_resets);
    if (sweep_kind != 0) begin
      $display("reset sweep kind %0d: %0d resets at %0d phases of %0d-beat frames", sweep_kind,
               sweep_done, sweep_len, sweep_len);
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
