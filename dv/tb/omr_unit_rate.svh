// omr_unit_rate: busy and stalled cycles of the unit-boundary channels of omr_top in each
// instance, recorded by omr_tb_rate_probe (bound by hierarchical reference in omr_tb_top) for
// the rate test's per-unit report. Per instance and channel it counts cycles with valid and
// ready (busy: a transfer) and with valid and not ready (stalled: the receiving unit holds the
// channel); an event channel (a drop pulse) counts its pulses as busy. The running counts are
// kept every SNAP cycles, so a window's counts are read to within SNAP cycles.
class omr_unit_rate;
  localparam longint unsigned SNAP = 16;
  // Channel numbers (bit positions of the probe's valid and ready inputs)
  localparam int DSP = 0;  // dispatch (sched -> seg)
  localparam int GAT = 1;  // gather piece (seg -> ktu)
  localparam int GREQ = 2;  // translated gather request (ktu -> dma)
  localparam int GDATA = 3;  // gather data beat (dma -> txb)
  localparam int WREC = 4;  // window record (seg -> retx)
  localparam int RXACK = 5;  // ACK and read-response descriptor (rxp -> retx)
  localparam int RXREQ = 6;  // request packet descriptor (rxp -> resp)
  localparam int ACKHD = 7;  // ACK descriptor (resp -> txb)
  localparam int CTX_SEG = 8;  // context request (seg -> ctx)
  localparam int CTX_RETX = 9;  // context request (retx -> ctx)
  localparam int CTX_RESP = 10;  // context request (resp -> ctx)
  localparam int RX_DROP = 11;  // RX parser drop, any reason (event)
  localparam int RX_DROP_OTHER = 12;  // RX parser drop of another reason, CLASS_FULL among them
  localparam int N_CH = 13;

  static
  string
  name[N_CH] = '{
      "sched->seg dispatch",
      "seg->ktu gather",
      "ktu->dma gather request",
      "dma->txb gather data",
      "seg->retx window record",
      "rxp->retx ACK descriptor",
      "rxp->resp request descriptor",
      "resp->txb ACK descriptor",
      "seg->ctx request",
      "retx->ctx request",
      "resp->ctx request",
      "rxp drop (any reason)",
      "rxp drop (other reason, CLASS_FULL among them)"
  };

  static longint unsigned busy[2][N_CH];
  static longint unsigned stall[2][N_CH];
  static longint unsigned busy_snap[2][N_CH][$];
  static longint unsigned stall_snap[2][N_CH][$];

  static function void put(int node, int ch, bit v, bit r, longint unsigned cycle);
    if (v && r) busy[node][ch]++;
    if (v && !r) stall[node][ch]++;
    if (cycle % SNAP == 0) begin
      busy_snap[node][ch].push_back(busy[node][ch]);
      stall_snap[node][ch].push_back(stall[node][ch]);
    end
  endfunction

  // Count at cycle c (the last snapshot at or before it); 0 before the first.
  static function longint unsigned at(bit stalled, int node, int ch, longint unsigned c);
    longint unsigned i = c / SNAP;
    longint unsigned n;
    if (stalled) n = longint'(stall_snap[node][ch].size());
    else n = longint'(busy_snap[node][ch].size());
    if (n == 0) return 0;
    if (i >= n) i = n - 1;
    return stalled ? stall_snap[node][ch][i] : busy_snap[node][ch][i];
  endfunction

  // Whether the probes ran (a report from no samples would read as all idle).
  static function bit sampled();
    return busy_snap[0][0].size() > 0 && busy_snap[1][0].size() > 0;
  endfunction
endclass
