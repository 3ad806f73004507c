// ktu_out_mon: one result port of the key unit. For the gather streams (greq, grsp) it drives
// ready on ready_pct of cycles; the placement results (rplr, rtxr) have no ready and are taken
// on every valid cycle. Each transferred piece goes to the scoreboard.
class ktu_out_mon extends omr_component;
  vif_t              vif;
  virtual omr_clk_if core;
  int                c;
  ktu_scoreboard     sb;
  int unsigned       ready_pct = 100;

  function new(string name, omr_component parent, vif_t vif, virtual omr_clk_if core, int c,
               ktu_scoreboard sb);
    super.new(name, parent);
    this.vif  = vif;
    this.core = core;
    this.c    = c;
    this.sb   = sb;
  endfunction

  function bit has_ready();
    return c == CL_GAT || c == CL_RRD;
  endfunction

  virtual task run();
    vif.out_ready[c] <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst) continue;
      if (vif.out_valid[c] === 1'b1 && (!has_ready() || vif.out_ready[c])) begin
        ktu_piece p = new();
        p.addr  = vif.out_addr[c];
        p.len   = 32'(vif.out_len[c]);
        p.first = vif.out_first[c];
        p.last  = vif.out_last[c];
        p.err   = vif.out_err[c];
        p.syn   = vif.out_syn[c];
        p.tag   = vif.out_tag[c];
        sb.piece(c, p, core.cycle);
      end
      vif.out_ready[c] <= has_ready() && rng.chance(ready_pct);
    end
  endtask
endclass
