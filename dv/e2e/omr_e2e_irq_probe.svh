// omr_e2e_irq_probe: the completion unit's vec_fire pulses of instance A (Completion unit,
// Parameters and ports: vec_fire[8], one pulse per fire of a vector), sampled by omr_tb_top by
// hierarchical reference (no RTL change) on every core_clk edge while A's core_rst is low and
// queued with the core_clk cycle count, for omr_e2e_irq_mon.
class omr_e2e_irq_probe;
  static longint unsigned fire_cycle[$];
  static bit        [7:0] fire_bits [$];

  static function void put(longint unsigned cycle, bit [7:0] bits);
    fire_cycle.push_back(cycle);
    fire_bits.push_back(bits);
  endfunction
endclass
