// dma_prio_mon: probe of the gather priority rule (interface chapter, DMA client ports: the
// response stream has priority at the AXI read port). The response stream counts as
// backlogged in a cycle when its fragment channel has been valid and not ready for `window`
// cycles in a row: the engine then holds response fragments it has not issued. A request
// stream AR burst in such a cycle is counted as a priority violation. Also counts the AR bursts
// of each stream while both are backlogged.
class dma_prio_mon extends dma_component;
  virtual omr_dma_gat_if vif              [2];
  dma_scoreboard         sb;
  int                    window                = 8;
  int                    stall            [2];
  longint unsigned       ar_prev          [2];
  longint unsigned       n_backlog_cycles;
  longint unsigned       n_both_cycles;
  longint unsigned       n_ar_both        [2];
  longint unsigned       n_violations;

  function new(dma_scoreboard sb);
    super.new("prio");
    this.sb = sb;
  endfunction

  virtual function void reset_state();
    stall   = '{0, 0};
    ar_prev = '{0, 0};
  endfunction

  virtual function void sample ();
    longint unsigned ar_now [2];
    bit              backlog[2];
    for (int g = 0; g < 2; g++) begin
      ar_now[g]  = sb.ar_bursts[gat_name(g)];
      backlog[g] = stall[g] >= window;
    end
    if (backlog[G_RSP]) begin
      n_backlog_cycles++;
      if (ar_now[G_REQ] != ar_prev[G_REQ]) begin
        n_violations++;
        error(
            $sformatf(
            "request-stream AR burst while the response stream has waited %0d cycles", stall[G_RSP]
            ));
      end
    end
    if (backlog[G_RSP] && backlog[G_REQ]) begin
      n_both_cycles++;
      for (int g = 0; g < 2; g++) n_ar_both[g] += ar_now[g] - ar_prev[g];
    end
    for (int g = 0; g < 2; g++) begin
      stall[g]   = (vif[g].frag_valid && !vif[g].frag_ready) ? stall[g] + 1 : 0;
      ar_prev[g] = ar_now[g];
    end
  endfunction
endclass
