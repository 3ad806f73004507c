// omr_wake_probe_data: what omr_tb_wake_probe (connected by hierarchical reference in
// omr_tb_top to instance A's omr_top) saw of the queues a test watches (watch(qid)), for the
// requester wake-up tests: in core_clk cycle order, the context requests of the segmenter and
// of requester retransmission taken by the context cache (READ or WRITE), the context writes
// pushed into requester retransmission admission's write queue (reason: the write's mode,
// 0 for the requester RX group), the scheduler kicks
// of requester retransmission taken by the scheduler, the scheduler's dispatches taken by the
// segmenter and the segmenter's reports taken by the scheduler (with their reason). Recorded
// only while A's core_rst is low. It reads only; no RTL change.
class omr_wake_probe_data;
  typedef enum int {
    SEG_READ,
    SEG_WRITE,
    RETX_READ,
    RETX_WRITE,
    WQ_PUSH,
    KICK,
    DISPATCH,
    REPORT
  } kind_e;
  typedef struct {
    longint unsigned cycle;
    kind_e           kind;
    int unsigned     qid;
    int unsigned     reason;
  } ev_t;

  static bit  watched[int unsigned];
  static ev_t evs    [$];

  static function void watch(int unsigned qid);
    watched[qid] = 1'b1;
  endfunction

  static function bit is_watched(int unsigned qid);
    return watched.exists(qid);
  endfunction

  static function void record(longint unsigned cycle, kind_e kind, int unsigned qid,
                              int unsigned reason);
    ev_t e;
    e.cycle  = cycle;
    e.kind   = kind;
    e.qid    = qid;
    e.reason = reason;
    evs.push_back(e);
  endfunction

  // The first event of a kind for a queue at or after cycle c0 (cycle 0 when there is none).
  static function longint unsigned first_from(kind_e kind, int unsigned qid,
                                              longint unsigned c0);
    foreach (evs[i]) if (evs[i].cycle >= c0 && evs[i].kind == kind && evs[i].qid == qid)
      return evs[i].cycle;
    return 0;
  endfunction

  // The reason of the queue's last report at or after cycle c0 when no dispatch of the queue
  // followed it (the queue is then idle or parked); -1 otherwise.
  static function int idle_reason(int unsigned qid, longint unsigned c0);
    int last_rpt = -1;
    int last_dsp = -1;
    foreach (evs[i]) begin
      if (evs[i].qid != qid || evs[i].cycle < c0) continue;
      if (evs[i].kind == REPORT) last_rpt = i;
      if (evs[i].kind == DISPATCH) last_dsp = i;
    end
    if (last_rpt < 0 || last_rpt < last_dsp) return -1;
    return int'(evs[last_rpt].reason);
  endfunction

  // Events of a kind for a queue in the cycles c0 to c1 (both included); with reason >= 0,
  // only those with that reason.
  static function int unsigned count(kind_e kind, int unsigned qid, longint unsigned c0,
                                     longint unsigned c1, int reason = -1);
    int unsigned n = 0;
    foreach (evs[i]) begin
      if (evs[i].cycle > c1) break;
      if (evs[i].cycle >= c0 && evs[i].kind == kind && evs[i].qid == qid &&
          (reason < 0 || evs[i].reason == 32'(reason)))
        n++;
    end
    return n;
  endfunction
endclass
