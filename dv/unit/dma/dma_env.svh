// dma_env: the bench's components and its cycle loop. Each cycle, at the falling clock edge,
// every component drives its outputs for the coming rising edge; four time units later (the
// engine's combinational outputs settled) every component samples the transfers that the
// rising edge makes: the memory model first (so that write responses of a cycle are known
// before completions and the retirement pointer of the same cycle are checked), then the
// scatter ports, the RX buffer, the other clients, the retirement pointer and the events.
// Reset is applied from here; right after each reset the engine's outputs must be idle. The
// cycle watchdog prints `TEST FAILED: watchdog` and calls $fatal after max_cycles cycles, or
// when work is pending and no transfer happened for stall_limit cycles.
class dma_env;
  virtual omr_dma_misc_if        mvif;
  virtual omr_dma_axi_if         avif;
  virtual omr_dma_rxb_if         rvif;
  virtual omr_dma_rd_if          rd_vif      [NUM_RD];
  virtual omr_dma_gat_if         gat_vif     [     2];
  virtual omr_dma_wr_if          wr_vif      [     2];
  virtual omr_dma_sc_if          sc_vif      [     2];

  dma_cover                      cov;
  dma_ref_model                  refm;
  dma_scoreboard                 sb;
  dma_axi_mem                    mem;
  dma_rxb_model                  rxb;
  dma_rd_agent                   rd          [NUM_RD];
  dma_gat_agent                  gat         [     2];
  dma_wr_agent                   wr          [     2];
  dma_sc_agent                   sc          [     2];
  dma_ev_mon                     ev;
  dma_component                  all         [     $];

  longint                        cycle;
  longint                        max_cycles;
  int                            stall_limit;
  longint                        last_move;
  int                            reset_left;
  bit                            in_reset;
  bit                            check_idle;
  logic                   [19:0] weights;
  longint unsigned               n_resets;

  function new();
    dma_addr_map::configure();
    cov    = new();
    refm   = new();
    sb     = new(refm, cov);
    mem    = new(cov);
    rxb    = new(cov);
    mem.sb = sb;
    sb.mem = mem;
    // Agents are named after their ports (the scoreboard counts AR bursts by these names).
    for (int c = 0; c < NUM_RD; c++) rd[c] = new(rd_name(c), c, sb, refm, cov);
    for (int g = 0; g < 2; g++) gat[g] = new(gat_name(g), g, sb, refm, cov);
    for (int c = 0; c < 2; c++) wr[c] = new(wr_name(c), c, sb, refm, cov);
    for (int p = 0; p < 2; p++) sc[p] = new(sc_name(p), p, sb, refm, rxb, cov);
    ev = new(sb, cov);
    // Sampling order (see the header).
    all.push_back(mem);
    for (int p = 0; p < 2; p++) all.push_back(sc[p]);
    all.push_back(rxb);
    for (int c = 0; c < NUM_RD; c++) all.push_back(rd[c]);
    for (int g = 0; g < 2; g++) all.push_back(gat[g]);
    for (int c = 0; c < 2; c++) all.push_back(wr[c]);
    all.push_back(ev);
    max_cycles  = longint'(dma_component::plusarg_int("max_cycles", 3000000));
    stall_limit = 20000;
    weights     = 20'h11111;
  endfunction

  function void set_vifs(
      virtual omr_dma_misc_if m, virtual omr_dma_axi_if a, virtual omr_dma_rxb_if r,
      virtual omr_dma_rd_if d0, virtual omr_dma_rd_if d1, virtual omr_dma_rd_if d2,
      virtual omr_dma_gat_if g0, virtual omr_dma_gat_if g1, virtual omr_dma_wr_if w0,
      virtual omr_dma_wr_if w1, virtual omr_dma_sc_if s0, virtual omr_dma_sc_if s1);
    mvif       = m;
    avif       = a;
    rvif       = r;
    rd_vif     = '{d0, d1, d2};
    gat_vif    = '{g0, g1};
    wr_vif     = '{w0, w1};
    sc_vif     = '{s0, s1};
    mem.vif    = a;
    rxb.vif    = r;
    ev.mvif    = m;
    ev.avif    = a;
    ev.rvif    = r;
    ev.scr_vif = s0;
    ev.sct_vif = s1;
    for (int c = 0; c < NUM_RD; c++) rd[c].vif = rd_vif[c];
    for (int g = 0; g < 2; g++) gat[g].vif = gat_vif[g];
    for (int c = 0; c < 2; c++) wr[c].vif = wr_vif[c];
    for (int p = 0; p < 2; p++) sc[p].vif = sc_vif[p];
  endfunction

  // Starts the cycle loop with the engine in reset for n cycles.
  task start(int n);
    reset_left = n;
    fork
      forever begin
        @(negedge mvif.clk);
        drive_all();
        #4;
        sample_all();
      end
    join_none
  endtask

  // Requests a reset of n cycles at the next falling edge.
  function void request_reset(int n);
    reset_left = n;
  endfunction

  function bit busy();
    foreach (all[i]) if (all[i].busy()) return 1'b1;
    return 1'b0;
  endfunction

  function string status();
    string s = "";
    foreach (all[i]) if (all[i].status() != "") s = {s, "\n    ", all[i].status()};
    return s;
  endfunction

  function void set_cycles();
    mem.set_cycle(cycle);
    rxb.set_cycle(cycle);
    for (int c = 0; c < NUM_RD; c++) rd[c].set_cycle(cycle);
    for (int g = 0; g < 2; g++) gat[g].set_cycle(cycle);
    for (int c = 0; c < 2; c++) wr[c].set_cycle(cycle);
    for (int p = 0; p < 2; p++) sc[p].set_cycle(cycle);
  endfunction

  function void drive_all();
    set_cycles();
    if (reset_left > 0) begin
      if (!in_reset) begin
        // Reset, also under traffic: the memory model, the RX buffer and every client drop
        // what they hold, as they would with the block's reset.
        if (refm.rd_fly.size() > 0 || refm.wr_fly.size() > 0 || mem.busy())
          cov.hit("reset_under_traffic");
        foreach (all[i]) all[i].reset_state();
        sb.reset_state();
        refm.on_reset();
        n_resets++;
      end
      in_reset = 1'b1;
      reset_left--;
    end else begin
      if (in_reset) check_idle = 1'b1;
      in_reset = 1'b0;
    end
    mvif.rst        = in_reset;
    mvif.cfg_weight = weights;
    foreach (all[i]) all[i].drive(in_reset);
  endfunction

  // The engine's outputs in the first cycle after reset: nothing valid, counts at zero.
  function void check_idle_outputs();
    bit idle = 1'b1;
    idle &= !avif.arvalid && !avif.awvalid && !avif.wvalid;
    idle &= !rvif.rd_valid && !rvif.free_valid;
    for (int c = 0; c < NUM_RD; c++) idle &= !rd_vif[c].rsp_valid;
    for (int g = 0; g < 2; g++) idle &= !gat_vif[g].data_valid;
    for (int c = 0; c < 2; c++) idle &= !wr_vif[c].cpl_valid;
    for (int p = 0; p < 2; p++) idle &= !sc_vif[p].cpl_valid && sc_vif[p].seq == '0;
    idle &= mvif.scat_retire == '0 && mvif.rd_outstanding == '0 && mvif.wr_outstanding == '0;
    idle &= mvif.ev_pulse == '0;
    void'(dma_log::check(
        idle,
        "env",
        $sformatf(
            {
              "outputs not idle in the first cycle after reset: arvalid %0d awvalid %0d ",
              "wvalid %0d rxb rd %0d free %0d seq %0d retire %0d gauges %0d %0d ev %h"
            },
            avif.arvalid,
            avif.awvalid,
            avif.wvalid,
            rvif.rd_valid,
            rvif.free_valid,
            sc_vif[0].seq,
            mvif.scat_retire,
            mvif.rd_outstanding,
            mvif.wr_outstanding,
            mvif.ev_pulse)
    ));
  endfunction

  function bit moved();
    bit m = 1'b0;
    m |= avif.arvalid && avif.arready;
    m |= avif.rvalid && avif.rready;
    m |= avif.awvalid && avif.awready;
    m |= avif.wvalid && avif.wready;
    m |= avif.bvalid && avif.bready;
    m |= rvif.rd_valid && rvif.rd_ready;
    for (int c = 0; c < NUM_RD; c++) begin
      m |= rd_vif[c].req_valid && rd_vif[c].req_ready;
      m |= rd_vif[c].rsp_valid && rd_vif[c].rsp_ready;
    end
    for (int g = 0; g < 2; g++) begin
      m |= gat_vif[g].frag_valid && gat_vif[g].frag_ready;
      m |= gat_vif[g].data_valid && gat_vif[g].data_ready;
    end
    for (int c = 0; c < 2; c++) begin
      m |= wr_vif[c].req_valid && wr_vif[c].req_ready;
      m |= wr_vif[c].wd_valid && wr_vif[c].wd_ready;
      m |= wr_vif[c].cpl_valid;
    end
    for (int p = 0; p < 2; p++) m |= (sc_vif[p].valid && sc_vif[p].ready) || sc_vif[p].cpl_valid;
    return m;
  endfunction

  function void sample_all();
    dma_log::cycle = longint'(cycle);
    if (!in_reset) begin
      if (check_idle) begin
        check_idle_outputs();
        check_idle = 1'b0;
      end
      foreach (all[i]) begin
        all[i].sample();
        if (all[i] == rxb) sb.retire_sample(mvif.scat_retire);
      end
      if (moved() || !busy()) last_move = cycle;
    end else begin
      last_move = cycle;
    end
    cycle++;
    if (cycle >= max_cycles || cycle - last_move > longint'(stall_limit)) begin
      $display("[cycle %0d] watchdog: %s; pending:%s", cycle,
               (cycle >= max_cycles) ? "cycle limit reached" : $sformatf
               ("no transfer for %0d cycles", stall_limit), status());
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  endfunction

  // Waits until no component has work left, then for `quiet` more cycles.
  task wait_done(int quiet = 200);
    while (busy()) @(posedge mvif.clk);
    repeat (quiet) @(posedge mvif.clk);
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge mvif.clk);
  endtask
endclass
