// omr_unit_stamps: the cycles of the unit-boundary handshakes of omr_top in each instance,
// recorded by omr_tb_lat_probe (bound by hierarchical reference in omr_tb_top) for the
// latency tests' per-unit split. Per instance and event, the core_clk cycles of the last
// KEEP events, in order; first_at() finds the first at or after a given cycle.
class omr_unit_stamps;
  localparam int KEEP = 4096;
  // Event numbers (bit positions of the probe's ev input)
  localparam int SQDB = 0;  // doorbell into the scheduler (csr -> sched)
  localparam int DSP = 1;  // dispatch (sched -> seg)
  localparam int CTX_SEG_RSP = 2;  // context response to the segmenter (ctx -> seg)
  localparam int DRSP = 3;  // WQE response (desc -> seg)
  localparam int GAT = 4;  // gather piece (seg -> ktu)
  localparam int GREQ = 5;  // translated gather request (ktu -> dma)
  localparam int AR = 6;  // AXI4 read address accepted (instance port)
  localparam int R = 7;  // AXI4 read beat accepted (instance port)
  localparam int GDATA = 8;  // gather data beat into the TX frame builder (dma -> txb)
  localparam int GDATA_LAST = 9;  // last gather data beat of a packet (dma -> txb)
  localparam int RXREQ = 10;  // request packet descriptor (rxp -> resp)
  localparam int CTX_RESP_RSP = 11;  // context response to the responder (ctx -> resp)
  localparam int ACKHD = 12;  // ACK descriptor (resp -> txb)
  localparam int N_EV = 13;

  static longint unsigned t[2][N_EV][$];

  static function void put(int node, int ev, longint unsigned cycle);
    t[node][ev].push_back(cycle);
    if (t[node][ev].size() > KEEP) void'(t[node][ev].pop_front());
  endfunction

  // The first cycle of event ev of instance node at or after cycle t0; 0 if none.
  static function longint unsigned first_at(int node, int ev, longint unsigned t0);
    foreach (t[node][ev][i]) if (t[node][ev][i] >= t0) return t[node][ev][i];
    return 0;
  endfunction
endclass
