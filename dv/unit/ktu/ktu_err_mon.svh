// ktu_err_mon: the key unit's error report port m_err (valid/ready). Drives ready on
// ready_pct of cycles and passes each report (qid, code) to the scoreboard.
class ktu_err_mon extends omr_component;
  vif_t          vif;
  ktu_scoreboard sb;
  int unsigned   ready_pct = 70;

  function new(string name, omr_component parent, vif_t vif, ktu_scoreboard sb);
    super.new(name, parent);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  virtual task run();
    vif.err_ready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst) continue;
      if (vif.err_valid === 1'b1 && vif.err_ready) sb.report(int'(vif.err_qid), vif.err_code);
      vif.err_ready <= rng.chance(ready_pct);
    end
  endtask
endclass
