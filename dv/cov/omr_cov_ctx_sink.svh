// omr_cov_ctx_sink: where the bound context cache probes (omr_cov_ctx_probe) leave the event
// pulses they see, for the coverage collector to sample; also counted per event bit.
class omr_cov_ctx_sink;
  static bit              [15:0] pending[ $];
  static longint unsigned        count  [16];

  static function void put(bit [15:0] ev);
    pending.push_back(ev);
    for (int i = 0; i < 16; i++) if (ev[i]) count[i]++;
  endfunction
endclass
