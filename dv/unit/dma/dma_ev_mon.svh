// dma_ev_mon: checks the event pulses and the outstanding-burst gauges (the DMA chapter,
// Events and ID scheme). ev_pulse is registered: the pulse of an event in cycle c is seen in
// cycle c+1. Checked cycle by cycle: bit 0 against AR handshakes, bit 1 against AW
// handshakes, bit 12 against scatter acceptances, bit 15 against m_rxb_free. Checked as
// totals at the end: bit 2 equals the read bursts that returned an error; bits 7 to 9 equal
// the AR bursts of the descriptor, context and key unit clients; bits 10 and 11 lie between
// the gather stream's AR bursts and those plus the 1 KB windows of its err-marked fragments
// (such a fragment may be split into bursts that are granted without AR); bits 13 and 14
// equal the accepted context and completion write requests. Bit 3 is checked cycle by cycle
// only with +ev_b_strict=1; otherwise its total is compared at the end with the B responses
// that carried SLVERR/DECERR, and it may never run ahead of them (see the DMA unit testbench
// chapter, Failing tests). Bits 4 to 6 (stalls) are counted as cover points. The gauges
// count a burst from the cycle after its address handshake to the cycle after its last R
// beat or its B (inclusive) and are compared with the bench's own count every cycle.
class dma_ev_mon extends dma_component;
  virtual omr_dma_misc_if mvif;
  virtual omr_dma_axi_if avif;
  virtual omr_dma_sc_if scr_vif;
  virtual omr_dma_sc_if sct_vif;
  virtual omr_dma_rxb_if rvif;
  dma_scoreboard sb;
  dma_cover cov;

  bit prev_ar;
  bit prev_aw;
  bit prev_berr;
  bit prev_sc;
  bit prev_free;
  longint unsigned ev_cnt[EV_W];
  longint unsigned ar_total;
  longint unsigned aw_total;
  longint unsigned rl_total;
  longint unsigned b_total;
  longint unsigned rl_prev;  // last R beats up to two cycles ago
  longint unsigned b_prev;
  longint unsigned rl_last;  // up to the previous cycle
  longint unsigned b_last;
  int gauge_bad;
  bit b_strict;
  longint unsigned berr_total;  // B handshakes with an error, up to the previous cycle

  function new(dma_scoreboard sb, dma_cover cov);
    super.new("events");
    this.sb  = sb;
    this.cov = cov;
    b_strict = (plusarg_int("ev_b_strict", 0) != 0);
  endfunction

  virtual function void reset_state();
    prev_ar   = 1'b0;
    prev_aw   = 1'b0;
    prev_berr = 1'b0;
    prev_sc   = 1'b0;
    prev_free = 1'b0;
    foreach (ev_cnt[i]) ev_cnt[i] = 0;
    ar_total   = 0;
    aw_total   = 0;
    rl_total   = 0;
    b_total    = 0;
    rl_prev    = 0;
    b_prev     = 0;
    rl_last    = 0;
    b_last     = 0;
    berr_total = 0;
  endfunction

  function void one(int bit_i, bit want, string what);
    void'(check(
        mvif.ev_pulse[bit_i] == want,
        $sformatf(
            "ev_pulse[%0d] (%s) is %0d, expected %0d", bit_i, what, mvif.ev_pulse[bit_i], want)
    ));
  endfunction

  virtual function void sample ();
    logic            [EV_W-1:0] ev = mvif.ev_pulse;
    longint unsigned            want_rd;
    longint unsigned            want_wr;
    one(EV_RD_BURST, prev_ar, "read burst");
    one(EV_WR_BURST, prev_aw, "write burst");
    if (b_strict) one(EV_WR_ERR, prev_berr, "write error");
    one(EV_SCAT, prev_sc, "scatter accepted");
    one(EV_RXB_FREE, prev_free, "frame released");
    for (int i = 0; i < EV_W; i++) ev_cnt[i] += 64'(ev[i]);
    void'(check(
        ev_cnt[EV_WR_ERR] <= berr_total,
        $sformatf(
            "ev_pulse[3] (write error) pulsed %0d times after %0d B responses with an error",
            ev_cnt[EV_WR_ERR],
            berr_total)
    ));
    if (ev[EV_ROB_STALL]) cov.hit("ev_rob_full_stall_cycles");
    if (ev[EV_RID_STALL]) cov.hit("ev_read_id_stall_cycles");
    if (ev[EV_WID_STALL]) cov.hit("ev_write_id_stall_cycles");
    // Gauges: bursts handshaken up to the previous cycle, less those whose last R beat or B
    // was two or more cycles ago.
    want_rd = ar_total - rl_prev;
    want_wr = aw_total - b_prev;
    if (!check(
            longint'(mvif.rd_outstanding) == want_rd && longint'(mvif.wr_outstanding) == want_wr,
            $sformatf(
                "gauges rd_outstanding %0d wr_outstanding %0d, expected %0d %0d",
                mvif.rd_outstanding,
                mvif.wr_outstanding,
                want_rd,
                want_wr)
        ))
      gauge_bad++;
    if (want_rd == 64'(AXI_RD_OUT)) cov.hit("reads_outstanding_at_max_cycles");
    if (want_wr == 64'(AXI_WR_OUT)) cov.hit("writes_outstanding_at_max_cycles");
    // This cycle's handshakes, for the next cycle.
    prev_ar   = avif.arvalid && avif.arready;
    prev_aw   = avif.awvalid && avif.awready;
    prev_berr = avif.bvalid && avif.bready && avif.bresp[1];
    berr_total += longint'(prev_berr);
    prev_sc   = (scr_vif.valid && scr_vif.ready) || (sct_vif.valid && sct_vif.ready);
    prev_free = rvif.free_valid;
    rl_prev   = rl_last;
    b_prev    = b_last;
    ar_total += longint'(prev_ar);
    aw_total += longint'(prev_aw);
    rl_total += longint'(avif.rvalid && avif.rready && avif.rlast);
    b_total += longint'(avif.bvalid && avif.bready);
    rl_last = rl_total;
    b_last  = b_total;
  endfunction

  virtual function void end_check();
    string gn;
    void'(check(
        ev_cnt[EV_WR_ERR] == berr_total,
        $sformatf(
            "ev_pulse[3] (write error) pulsed %0d times for %0d B responses with an error",
            ev_cnt[EV_WR_ERR],
            berr_total)
    ));
    void'(check(
        ev_cnt[EV_RD_ERR] == sb.rd_err_bursts,
        $sformatf(
            "ev_pulse[2] (read error) pulsed %0d times, %0d read bursts returned an error",
            ev_cnt[EV_RD_ERR],
            sb.rd_err_bursts)
    ));
    for (int c = 0; c < NUM_RD; c++) begin
      void'(check(
          ev_cnt[EV_GNT_DESC+c] == sb.ar_bursts[rd_name(
              c
          )],
          $sformatf(
              "ev_pulse[%0d] (grant %s) pulsed %0d times for %0d AR bursts",
              EV_GNT_DESC + c,
              rd_name(
                  c
              ),
              ev_cnt[EV_GNT_DESC+c],
              sb.ar_bursts[rd_name(
                  c
              )])
      ));
    end
    for (int g = 0; g < 2; g++) begin
      gn = gat_name(g);
      void'(check(
          ev_cnt[EV_GNT_GREQ+g] >= sb.ar_bursts[gn] &&
                  ev_cnt[EV_GNT_GREQ+g] <= sb.ar_bursts[gn] + sb.err_frag_windows[g],
          $sformatf(
              "ev_pulse[%0d] (grant %s) pulsed %0d times for %0d AR bursts and %0d %s",
              EV_GNT_GREQ + g,
              gn,
              ev_cnt[EV_GNT_GREQ+g],
              sb.ar_bursts[gn],
              sb.err_frag_windows[g],
              "err-marked fragment windows")
      ));
    end
    void'(check(
        ev_cnt[EV_GNT_CTXWR] == sb.wr_accepted[WR_CTX],
        $sformatf(
            "ev_pulse[13] (grant context write) pulsed %0d times for %0d requests",
            ev_cnt[EV_GNT_CTXWR],
            sb.wr_accepted[WR_CTX])
    ));
    void'(check(
        ev_cnt[EV_GNT_CPL] == sb.wr_accepted[WR_CPL],
        $sformatf(
            "ev_pulse[14] (grant completion) pulsed %0d times for %0d requests",
            ev_cnt[EV_GNT_CPL],
            sb.wr_accepted[WR_CPL])
    ));
  endfunction
endclass
