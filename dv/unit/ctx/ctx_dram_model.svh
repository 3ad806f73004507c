// ctx_dram_model: DRAM behind the DMA read and write client ports of omr_ctx, and the checks
// of the DMA traffic. Memory is sparse, one 128-byte line per qid, with random initial
// contents. Like the DMA engine (specification, DMA client ports) it returns read data in
// request order, packed from lane 0, ceil(128/KEEP_W) beats, and write completions in request
// order; what varies is the read latency (per request, from acceptance to the first beat),
// gaps between beats, backpressure on the request and write-data readies, the write completion
// latency, and SLVERR/DECERR injected by qid, on a schedule (every Nth) or at random. A read
// snapshots DRAM when it is accepted; a write changes DRAM when its last data beat arrives,
// unless it is answered with an error (then DRAM keeps its old value). An errored read sets
// rdr_err from the first beat of the failing burst on (a line splits into two bursts only
// where it crosses a 1 KB boundary), and the errored beats carry garbage.
// Checks on every request: the address is ctx_base + qid*128 and the length 128; no second
// read of a qid while its fill is in flight (misses merge); no read of a qid while a write of
// that qid is without its completion, and no write of a qid while its fill is in flight (no
// fill from stale DRAM); at most one fill in flight per set (set = qid mod NSETS, the low qid
// bits); after a reset, no request before the first client request.
class ctx_dram_model;
  virtual omr_ctx_dma_if          vif;
  ctx_rng                         rng;
  ctx_rng                         rng_init;
  ctx_scoreboard                  sb;
  ctx_cover                       cov;

  bit                    [  47:0] base;
  bit                    [1023:0] mem[int];

  bit                             trace;
  // Knobs, set by the test
  int                             rd_lat_min           = 0;
  int                             rd_lat_max           = 300;
  int                             wr_lat_min           = 0;
  int                             wr_lat_max           = 300;
  int                             rd_ready_pct         = 80;
  int                             wr_ready_pct         = 80;
  int                             wrd_ready_pct        = 80;
  int                             beat_gap_pct         = 10;
  int                             rd_err_pm            = 0;
  int                             wr_err_pm            = 0;
  int                             rd_err_every         = 0;
  int                             wr_err_every         = 0;
  bit                             rd_err_qid[int];
  bit                             wr_err_qid[int];
  int                             wr_lat_qid[int];

  ctx_rd_req                      rq              [$];
  ctx_wr_req                      wq_data         [$];
  ctx_wr_req                      wq_cpl          [$];
  int                             fill_cnt[int];
  int                             set_cnt[int];
  int                             wr_cnt[int];
  longint                         last_wrc[int];
  bit                             rdr_presenting;
  bit                             wrc_pulse;
  ctx_wr_req                      wrc_cur;
  longint                         last_cpl_cycle;
  bit                             after_reset;
  longint                         n_rd;
  longint                         n_wr;
  longint                         n_rd_err;
  longint                         n_wr_err;
  longint                         n_rd_in_window;
  int                             max_rd_out;
  // Qids of write requests and fills accepted, for tests that react to them
  int                             wb_events       [$];
  int                             fill_events     [$];

  function new(ctx_rng rng, ctx_rng rng_init, ctx_cover cov);
    int t;
    // +trace_dma=1 prints every DMA request, last read beat and write completion.
    trace         = $value$plusargs("trace_dma=%d", t) && t != 0;
    this.rng      = rng;
    this.rng_init = rng_init;
    this.cov      = cov;
  endfunction

  function bit [1023:0] peek_line(int q);
    if (!mem.exists(q)) mem[q] = rng_init.line();
    return mem[q];
  endfunction

  function int cnt(ref int a[int], input int k);
    return a.exists(k) ? a[k] : 0;
  endfunction

  function bit fill_inflight(int q);
    return cnt(fill_cnt, q) > 0;
  endfunction

  function int wr_outstanding(int q);
    return cnt(wr_cnt, q);
  endfunction

  static function int set_of(int q);
    return q % NSETS;
  endfunction

  // A fill of another qid of the same set is in flight.
  function bit set_fill_inflight_other(int q);
    return cnt(set_cnt, set_of(q)) > cnt(fill_cnt, q);
  endfunction

  function bit idle();
    return rq.size() == 0 && wq_data.size() == 0 && wq_cpl.size() == 0 && !wrc_pulse;
  endfunction

  function int outstanding();
    return rq.size() + wq_data.size() + wq_cpl.size();
  endfunction

  // Address to qid; -1 (and a failure) if it is not a context line.
  function int addr_qid(bit [47:0] addr, bit [12:0] len, string what);
    bit [47:0] off;
    off = addr - base;
    ctx_report::check(len == 13'd128, $sformatf("DMA %s length %0d, not 128", what, len));
    if (off[6:0] != 0 || (off >> 7) >= 48'(NUM_QUEUES)) begin
      ctx_report::fail($sformatf(
                       "DMA %s address %h is not a context line (base %h)", what, addr, base));
      return -1;
    end
    return int'(off >> 7);
  endfunction

  function void reset();
    rq.delete();
    wq_data.delete();
    wq_cpl.delete();
    fill_cnt.delete();
    set_cnt.delete();
    wr_cnt.delete();
    rdr_presenting = 0;
    wrc_pulse      = 0;
    last_cpl_cycle = 0;
    after_reset    = 1;
    wb_events.delete();
    fill_events.delete();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Drive phase: outputs for the coming clock edge
  // ---------------------------------------------------------------------------------------
  function void drive(longint cyc, bit in_reset);
    ctx_rd_req r;
    if (in_reset) begin
      vif.rd_ready  = 1'b0;
      vif.wr_ready  = 1'b0;
      vif.wrd_ready = 1'b0;
      vif.rdr_valid = 1'b0;
      vif.rdr_last  = 1'b0;
      vif.rdr_err   = 1'b0;
      vif.rdr_tag   = '0;
      vif.rdr_data  = '0;
      vif.wrc_valid = 1'b0;
      vif.wrc_tag   = '0;
      vif.wrc_err   = 1'b0;
      return;
    end
    vif.rd_ready  = rng.pct(rd_ready_pct);
    vif.wr_ready  = rng.pct(wr_ready_pct);
    vif.wrd_ready = wq_data.size() > 0 && rng.pct(wrd_ready_pct);
    if (!rdr_presenting && rq.size() > 0 && rq[0].ready_cycle <= cyc) begin
      if (rq[0].beat == 0 || !rng.pct(beat_gap_pct)) rdr_presenting = 1;
    end
    if (rdr_presenting) begin
      r             = rq[0];
      vif.rdr_valid = 1'b1;
      vif.rdr_tag   = r.tag;
      vif.rdr_last  = r.beat == NBEATS - 1;
      vif.rdr_err   = r.err && r.beat >= r.err_beat;
      if (r.err && r.beat >= r.err_beat) vif.rdr_data = r.garbage[DATA_W*r.beat+:DATA_W];
      else vif.rdr_data = r.data[DATA_W*r.beat+:DATA_W];
    end else begin
      vif.rdr_valid = 1'b0;
      vif.rdr_last  = 1'b0;
      vif.rdr_err   = 1'b0;
      vif.rdr_tag   = '0;
      vif.rdr_data  = DATA_W'(rng.line());
    end
    wrc_pulse = 0;
    if (wq_cpl.size() > 0 && wq_cpl[0].cpl_cycle <= cyc) begin
      wrc_pulse = 1;
      wrc_cur   = wq_cpl.pop_front();
    end
    vif.wrc_valid = wrc_pulse;
    vif.wrc_tag   = wrc_pulse ? wrc_cur.tag : 8'h0;
    vif.wrc_err   = wrc_pulse ? wrc_cur.err : 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sample phase: transfers at the coming clock edge
  // ---------------------------------------------------------------------------------------
  function void sample (longint cyc);
    if (vif.rd_valid && vif.rd_ready) accept_read(cyc);
    if (rdr_presenting && vif.rdr_ready) take_beat(cyc);
    if (vif.wr_valid && vif.wr_ready) accept_write(cyc);
    if (vif.wrd_valid && vif.wrd_ready) take_wdata(cyc);
    if (wrc_pulse) complete_write(cyc);
  endfunction

  function bit pick_rd_err(int q);
    if (rd_err_qid.exists(q) && rd_err_qid[q]) return 1;
    if (rd_err_every > 0 && (n_rd % longint'(rd_err_every)) == longint'(rd_err_every) - 64'sd1)
      return 1;
    return rng.permille(rd_err_pm);
  endfunction

  function bit pick_wr_err(int q);
    if (wr_err_qid.exists(q) && wr_err_qid[q]) return 1;
    if (wr_err_every > 0 && (n_wr % longint'(wr_err_every)) == longint'(wr_err_every) - 64'sd1)
      return 1;
    return rng.permille(wr_err_pm);
  endfunction

  function void accept_read(longint cyc);
    ctx_rd_req        r;
    int               q;
    int               s;
    int               split;
    bit        [47:0] addr;
    q = addr_qid(vif.rd_addr, vif.rd_len, "read");
    if (after_reset && sb.n_acc_since_reset == 0) begin
      ctx_report::fail($sformatf(
                       "DMA read of address %h after reset before any request", vif.rd_addr));
    end
    r             = new();
    r.qid         = q;
    r.tag         = vif.rd_tag;
    r.acc_cycle   = cyc;
    r.ready_cycle = cyc + 1 + longint'(rng.range(rd_lat_min, rd_lat_max));
    r.garbage     = rng.line();
    if (q >= 0) begin
      s = set_of(q);
      if (fill_inflight(q)) begin
        ctx_report::fail({
                         $sformatf("second DMA read of qid %0d while its fill is in flight: ", q),
                         "the miss was not merged"
                         });
      end
      if (wr_outstanding(q) > 0) begin
        ctx_report::fail({
                         $sformatf(
                             "DMA read of qid %0d while %0d write-back(s) of it have ",
                             q,
                             wr_outstanding(
                                 q
                             )
                         ),
                         "no write response: fill from stale DRAM"
                         });
      end
      if (cnt(set_cnt, s) > 0) begin
        ctx_report::fail($sformatf(
                         "DMA read of qid %0d while another fill of set %0d is in flight", q, s));
      end
      if (last_wrc.exists(q) && cyc - last_wrc[q] <= 32) cov.hit("fill_right_after_writeback");
      r.data      = peek_line(q);
      r.err       = pick_rd_err(q);
      fill_cnt[q] = cnt(fill_cnt, q) + 1;
      set_cnt[s]  = cnt(set_cnt, s) + 1;
      fill_events.push_back(q);
    end else begin
      r.data = rng.line();
      r.err  = 1;
    end
    r.err_beat = 0;
    if (r.err) begin
      // A line that crosses a 1 KB boundary is two bursts; either may fail.
      addr  = vif.rd_addr;
      split = 1024 - int'(addr[9:0]);
      if (split < 128 && rng.pct(50)) r.err_beat = split / KEEP_W;
      n_rd_err++;
      cov.hit("dma_read_error");
    end
    n_rd++;
    n_rd_in_window++;
    rq.push_back(r);
    if (rq.size() > max_rd_out) max_rd_out = rq.size();
    if (q >= 0) sb.on_fill_req(q, cyc, r.err);
    if (trace) ctx_report::info($sformatf("dma read qid %0d set %0d err %0d", q, set_of(q), r.err));
    cov.hit("dma_read");
  endfunction

  function void take_beat(longint cyc);
    ctx_rd_req r;
    int        s;
    r = rq[0];
    if (r.err && r.beat >= r.err_beat && !r.err_reported && r.qid >= 0) begin
      r.err_reported = 1;
      sb.expect_err(4'(`OMR_ERR_CTX_FILL), r.qid, cyc);
    end
    r.beat++;
    rdr_presenting = 0;
    if (r.beat == NBEATS) begin
      void'(rq.pop_front());
      if (r.qid >= 0) begin
        s = set_of(r.qid);
        fill_cnt[r.qid]--;
        set_cnt[s]--;
        sb.on_fill_done(r.qid, cyc);
        if (trace) ctx_report::info($sformatf("dma read qid %0d last beat", r.qid));
      end
    end
  endfunction

  function void accept_write(longint cyc);
    ctx_wr_req w;
    int        q;
    q = addr_qid(vif.wr_addr, vif.wr_len, "write");
    if (after_reset && sb.n_acc_since_reset == 0) begin
      ctx_report::fail($sformatf(
                       "DMA write of address %h after reset before any request", vif.wr_addr));
    end
    w           = new();
    w.qid       = q;
    w.tag       = vif.wr_tag;
    w.acc_cycle = cyc;
    w.err       = 0;
    if (q >= 0) begin
      if (fill_inflight(q)) begin
        ctx_report::fail({
                         $sformatf("DMA write-back of qid %0d while its fill is in flight: ", q),
                         "the fill read DRAM before this write-back"
                         });
      end
      w.err     = pick_wr_err(q);
      wr_cnt[q] = cnt(wr_cnt, q) + 1;
      wb_events.push_back(q);
      if (w.err) begin
        n_wr_err++;
        sb.on_wb_error(q, cyc);
      end
    end
    n_wr++;
    wq_data.push_back(w);
    if (trace) ctx_report::info($sformatf("dma write qid %0d err %0d", q, w.err));
    cov.hit("dma_write");
  endfunction

  function void take_wdata(longint cyc);
    ctx_wr_req w;
    int        lat;
    w                              = wq_data[0];
    w.data[DATA_W*w.beats+:DATA_W] = vif.wrd_data;
    w.beats++;
    if (vif.wrd_last != (w.beats == NBEATS)) begin
      ctx_report::fail($sformatf(
                       "DMA write data of qid %0d: last flag %0d on beat %0d of %0d",
                       w.qid,
                       vif.wrd_last,
                       w.beats - 1,
                       NBEATS
                       ));
    end
    if (vif.wrd_last || w.beats == NBEATS) begin
      void'(wq_data.pop_front());
      if (w.qid >= 0 && !w.err) mem[w.qid] = w.data;
      lat = (w.qid >= 0 && wr_lat_qid.exists(w.qid)) ? wr_lat_qid[w.qid] :
          rng.range(wr_lat_min, wr_lat_max);
      w.cpl_cycle = cyc + 1 + longint'(lat);
      if (w.cpl_cycle <= last_cpl_cycle) w.cpl_cycle = last_cpl_cycle + 1;
      last_cpl_cycle = w.cpl_cycle;
      wq_cpl.push_back(w);
    end
  endfunction

  function void complete_write(longint cyc);
    if (trace) ctx_report::info($sformatf("dma write completion qid %0d", wrc_cur.qid));
    if (wrc_cur.qid >= 0) begin
      wr_cnt[wrc_cur.qid]--;
      last_wrc[wrc_cur.qid] = cyc;
      if (wrc_cur.err) begin
        sb.expect_err(4'(`OMR_ERR_CTX_WB), wrc_cur.qid, cyc);
        cov.hit("dma_write_error");
      end
    end
    wrc_pulse = 0;
  endfunction
endclass
