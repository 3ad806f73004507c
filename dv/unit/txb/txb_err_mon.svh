// txb_err_mon: takes the error reports on m_err with a random ready (ready_pct percent of
// cycles) and hands each to the scoreboard.
class txb_err_mon extends omr_component;
  vif_t          vif;
  txb_scoreboard sb;
  int unsigned   ready_pct = 60;

  function new(string name, omr_component parent, vif_t vif, txb_scoreboard sb);
    super.new(name, parent);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  virtual task run();
    vif.err_ready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst && vif.err_valid && vif.err_ready) sb.err_report(16'(vif.err_qid), vif.err_code);
      vif.err_ready <= rng.chance(ready_pct);
    end
  endtask
endclass
