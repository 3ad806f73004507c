// omr_irq_handler: the firmware agent's interrupt service for one instance, on the level
// outputs irq[7:0] (Register map: IRQ_STATUS, write ones to clear; IRQ_MASK; CQ doorbell +4,
// bit 0 arm; Completion unit, Moderation and interrupts). The reference driver in sw/ has no
// interrupt routine, so the steps are the Register map's: while a vector it serves (`take`)
// has its level high, read IRQ_STATUS, write the bits read back to clear them, then arm again
// every CQ bound to each such vector whose `rearm` bit is set (a fire disarms the CQs that
// counted toward it, at their next CQE). The CQEs themselves are consumed by whoever polls
// the CQs (the scoreboard's pollers, each ringing the CQ's consumer-index doorbell). Every arm
// doorbell and every IRQ_STATUS clear is recorded with the core_clk cycle on which its write
// had been taken (omr_axil_driver::last_wr_cycle), for a monitor to judge the arm state.
class omr_irq_handler extends omr_component;
  omr_fw_agent            fw;
  omr_cq                  cqs         [8][$];
  bit               [7:0] take;
  bit               [7:0] rearm;
  bit                     stop;
  longint unsigned        arm_cycle   [int unsigned][$];  // per CQ number
  longint unsigned        clear_cycle [8][$];
  int unsigned            n_taken     [8];

  function new(string name, omr_component parent, omr_fw_agent fw);
    super.new(name, parent);
    this.fw = fw;
  endfunction

  function void add_cq(omr_cq cq);
    cqs[cq.vec].push_back(cq);
  endfunction

  task arm(omr_cq cq);
    fw.cq_arm(cq);
    arm_cycle[cq.cqn].push_back(fw.axil.last_wr_cycle);
  endtask

  task arm_vector(int unsigned v);
    foreach (cqs[v][i]) arm(cqs[v][i]);
  endtask

  // The latest arm doorbell of a CQ taken at or before cycle t (0: none).
  function longint unsigned last_arm(int unsigned cqn, longint unsigned t);
    longint unsigned a = 0;
    if (!arm_cycle.exists(cqn)) return 0;
    foreach (arm_cycle[cqn][i]) if (arm_cycle[cqn][i] <= t) a = arm_cycle[cqn][i];
    return a;
  endfunction

  virtual task run();
    bit [31:0] st;
    bit [ 7:0] bits;
    forever begin
      @(posedge fw.core.clk);
      if (stop || (fw.axil.vif.irq & take) == 8'h00) continue;
      fw.rd(omr_fw_agent::greg(`OMR_R_IRQ_STATUS), st);
      bits = st[7:0] & take;
      if (bits == 8'h00) continue;
      fw.wr(omr_fw_agent::greg(`OMR_R_IRQ_STATUS), 32'(bits));
      for (int v = 0; v < 8; v++) begin
        if (!bits[v]) continue;
        clear_cycle[v].push_back(fw.axil.last_wr_cycle);
        n_taken[v]++;
      end
      for (int v = 0; v < 8; v++) if (bits[v] && rearm[v]) arm_vector(v);
    end
  endtask
endclass
