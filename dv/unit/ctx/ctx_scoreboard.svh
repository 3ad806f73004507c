// ctx_scoreboard: the transaction-level reference model of omr_ctx and its checks.
// Model: one ctx_line_model per qid, advanced in the order of that qid's responses, which must
// be the order in which the DUT accepted its requests across all clients (specification,
// Context cache: responses for one qid leave in request order). A response is matched to the
// oldest outstanding request of its qid; any other match is an order failure.
// Checked per response: order per qid; READ and WRITE data (WRITE: the line after the merge);
// rsp_err only where a fill of that qid failed while the request could have waited on it, and
// after an errored response a later error-free READ or WRITE must have been served by a new
// fill (the line stayed invalid); rsp_err never on INSTALL and INVAL, nor on FLUSH unless its
// write-back failed; a FLUSH response comes after its write-back's write response and leaves
// DRAM equal to the line. DBG_WAY: see check_dbg. Error reports: one OMR_ERR_CTX_FILL per
// failed fill and one OMR_ERR_CTX_WB per failed write-back, with the qid, within ERR_LAT
// cycles, and no other report.
class ctx_scoreboard;
  // An error response may come from a request accepted up to this many cycles after the last
  // data beat of the failed fill (the DUT's lookup pipeline between acceptance and merge).
  localparam longint MERGE_SLACK = 64;
  // Cycles the DUT has to report an error on m_err_* after it received it.
  localparam longint ERR_LAT = 2000;

  ctx_dram_model dram;
  ctx_cover      cov;
  ctx_line_model lines[int];
  ctx_op         pend[int]             [          $];
  ctx_fill_rec   fills[int]            [          $];
  longint        install_acc[int]      [          $];
  longint        wb_err_cycles[int]    [          $];
  longint        refill_after[int];
  ctx_err_exp    err_exp           [$];
  // Requests accepted since the last reset; the DRAM model checks that none is issued before
  // the first one.
  longint        n_acc_since_reset;
  longint        seq;
  longint        n_acc;
  longint        n_rsp;
  longint        n_data_checked;
  longint        n_err_rsp;
  longint        n_dbg;
  // Acceptances in the current cycle, to find two for one qid in one cycle.
  longint        acc_cycle_now;
  int            acc_qids_now      [$];
  ctx_lat_stat   lat_hit;
  ctx_lat_stat   lat_miss;
  // Qids whose response latency a test watches
  bit            lat_watch_q[int];
  ctx_lat_stat   lat_watch;
  // Clients with outstanding requests per qid, for the "all clients on one qid" cover point.
  int            q_client_out[int]     [NUM_CLIENTS];

  function new(ctx_cover cov);
    this.cov      = cov;
    lat_hit       = new("hit_latency_cycles");
    lat_miss      = new("miss_latency_cycles");
    lat_watch     = new("watched_latency_cycles");
    acc_cycle_now = -1;
  endfunction

  function ctx_line_model line(int q);
    if (!lines.exists(q)) lines[q] = new(q, dram.peek_line(q));
    return lines[q];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------------------
  function void on_accept(ctx_op o, longint cyc);
    int q;
    int n_cl;
    o.seq       = seq++;
    o.acc_cycle = cyc;
    n_acc++;
    n_acc_since_reset++;
    if (cyc != acc_cycle_now) begin
      acc_cycle_now = cyc;
      acc_qids_now.delete();
    end
    cov.hit({"op_", ctx_op::op_name(o.op)});
    if (o.op == `OMR_CTX_OP_DBG_WAY) begin
      n_dbg++;
      return;
    end
    q = o.qid;
    // Two requests for one qid taken in the same cycle have no defined order: the interface
    // takes one lookup per cycle.
    foreach (acc_qids_now[i]) begin
      if (acc_qids_now[i] == q) begin
        ctx_report::fail({
                         $sformatf("two requests for qid %0d accepted in one cycle: ", q),
                         $sformatf("their order is undefined (%s)", o.str())
                         });
      end
    end
    acc_qids_now.push_back(q);
    void'(line(q));
    o.chain_clean = 1;
    if (pend.exists(q)) begin
      foreach (pend[q][i]) begin
        if (!pend[q][i].needs_data()) o.chain_clean = 0;
      end
    end
    o.fill_inflight_at_acc = dram.fill_inflight(q);
    o.wb_pending_at_acc    = dram.wr_outstanding(q) > 0;
    if (o.fill_inflight_at_acc) cov.hit("merge_candidate");
    if (o.wb_pending_at_acc) cov.hit("race_request_while_writeback_pending");
    if (dram.set_fill_inflight_other(q)) cov.hit("set_conflict_candidate");
    pend[q].push_back(o);
    if (o.op == `OMR_CTX_OP_INSTALL) install_acc[q].push_back(cyc);
    if (!q_client_out.exists(q)) begin
      for (int c = 0; c < NUM_CLIENTS; c++) q_client_out[q][c] = 0;
    end
    q_client_out[q][o.client]++;
    n_cl = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) if (q_client_out[q][c] > 0) n_cl++;
    if (n_cl == NUM_CLIENTS) cov.hit("all_clients_outstanding_on_one_qid");
  endfunction

  // ---------------------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------------------
  function void on_response(ctx_op o);
    int            q;
    int            idx;
    ctx_line_model m;
    n_rsp++;
    if (o.rsp_err) n_err_rsp++;
    if (o.op == `OMR_CTX_OP_DBG_WAY) begin
      check_dbg(o);
      return;
    end
    q   = o.qid;
    idx = -1;
    if (pend.exists(q)) begin
      foreach (pend[q][i]) begin
        if (pend[q][i] == o) begin
          idx = i;
          break;
        end
      end
    end
    if (idx < 0) begin
      ctx_report::fail($sformatf("response for a request the model does not hold: %s", o.str()));
      return;
    end
    if (idx != 0) begin
      ctx_report::fail(
          $sformatf(
          "response order for qid %0d: %s answered before older %s", q, o.str(), pend[q][0].str()));
    end
    pend[q].delete(idx);
    q_client_out[q][o.client]--;
    m = line(q);
    if (o.saw_fill) lat_miss.add(o.rsp_cycle - o.acc_cycle);
    else lat_hit.add(o.rsp_cycle - o.acc_cycle);
    if (lat_watch_q.exists(q)) lat_watch.add(o.rsp_cycle - o.acc_cycle);
    case (o.op)
      `OMR_CTX_OP_READ, `OMR_CTX_OP_WRITE: process_data(o, m);
      `OMR_CTX_OP_INSTALL: begin
        ctx_report::check(!o.rsp_err, $sformatf("rsp_err on %s (no fill)", o.str()));
        m.write(o.wdata, '1);
        refill_after.delete(q);
      end
      `OMR_CTX_OP_FLUSH: process_flush(o, m);
      default: begin
        ctx_report::check(!o.rsp_err, $sformatf("rsp_err on %s (no fill)", o.str()));
        m.widen();
      end
    endcase
    if (o.tainted) m.widen();
  endfunction

  // An INSTALL of qid q was accepted after cycle a and before cycle b.
  function bit install_between(int q, longint a, longint b);
    if (!install_acc.exists(q)) return 0;
    foreach (install_acc[q][i]) begin
      if (install_acc[q][i] > a && install_acc[q][i] < b) return 1;
    end
    return 0;
  endfunction

  // The most recent failed fill that request o could have waited on, or null.
  function ctx_fill_rec err_fill_for(ctx_op o);
    int q;
    q = o.qid;
    if (!fills.exists(q)) return null;
    for (int i = fills[q].size() - 1; i >= 0; i--) begin
      ctx_fill_rec f;
      longint      end_c;
      f = fills[q][i];
      if (!f.err || f.voided || f.acc_cycle > o.rsp_cycle) continue;
      end_c = f.done ? f.done_cycle : o.rsp_cycle;
      if (o.acc_cycle > end_c + MERGE_SLACK) continue;
      if (install_between(q, f.acc_cycle, o.acc_cycle)) continue;
      return f;
    end
    return null;
  endfunction

  // A fill of qid q without error, issued after cycle a, completed by cycle b.
  function bit good_fill_between(int q, longint a, longint b);
    if (!fills.exists(q)) return 0;
    foreach (fills[q][i]) begin
      ctx_fill_rec f;
      f = fills[q][i];
      if (!f.err && !f.voided && f.done && f.acc_cycle > a && f.done_cycle <= b) return 1;
    end
    return 0;
  endfunction

  function void process_data(ctx_op o, ctx_line_model m);
    ctx_fill_rec f;
    string       msg;
    int          n;
    int          q;
    q = o.qid;
    if (o.rsp_err) begin
      f = err_fill_for(o);
      if (f == null) begin
        ctx_report::fail($sformatf(
                         "rsp_err on %s: no failed fill of this qid it could wait on", o.str()));
      end else begin
        f.n_err_rsp++;
        refill_after[q] = f.acc_cycle;
        cov.hit("rsp_err_fill");
        if (o.fill_inflight_at_acc) cov.hit("rsp_err_merged");
      end
      // The request failed: a WRITE is not merged, the line stays invalid.
      return;
    end
    if (refill_after.exists(q)) begin
      if (!good_fill_between(q, refill_after[q], o.rsp_cycle)) begin
        ctx_report::fail({
                         $sformatf(
                             "%s answered without error after a failed fill of this ", o.str()
                         ),
                         $sformatf("qid (read accepted in cycle %0d) ", refill_after[q]),
                         "with no new fill: the line did not stay invalid"
                         });
      end else begin
        cov.hit("refill_after_fill_error");
      end
      refill_after.delete(q);
    end
    if (o.op == `OMR_CTX_OP_WRITE) m.write(o.wdata, o.wmask);
    n = m.mismatches(o.rsp_data, msg);
    n_data_checked++;
    ctx_report::n_checks++;
    if (n != 0) begin
      ctx_report::fail($sformatf("data of %s: %0d bytes differ:%s", o.str(), n, msg));
    end
    m.resolve(o.rsp_data);
  endfunction

  function bit wb_err_in(int q, longint a, longint b);
    if (!wb_err_cycles.exists(q)) return 0;
    foreach (wb_err_cycles[q][i]) begin
      if (wb_err_cycles[q][i] >= a && wb_err_cycles[q][i] <= b) return 1;
    end
    return 0;
  endfunction

  function void process_flush(ctx_op o, ctx_line_model m);
    bit             wb_err;
    bit    [1023:0] d;
    string          msg;
    int             n;
    wb_err = wb_err_in(o.qid, o.acc_cycle, o.rsp_cycle);
    if (!wb_err) ctx_report::check(!o.rsp_err, $sformatf("rsp_err on %s", o.str()));
    else cov.hit("flush_with_writeback_error");
    ctx_report::check(dram.wr_outstanding(o.qid) == 0, $sformatf(
                      "%s answered before its write-back's write response", o.str()));
    d = dram.peek_line(o.qid);
    if (!wb_err) begin
      n = m.mismatches(d, msg);
      if (n != 0) begin
        ctx_report::fail($sformatf(
                         "DRAM after %s: %0d bytes differ from the line:%s", o.str(), n, msg));
      end
      m.set_known(d);
    end else begin
      n = m.mismatches_h(d, msg);
      if (n != 0) begin
        ctx_report::fail($sformatf(
                         "DRAM after %s with a write-back error: %0d bytes hold %s",
                         o.str(),
                         n,
                         {
                           "values the line never had:", msg
                         }
                         ));
      end
    end
  endfunction

  // DBG_WAY: no rsp_err. When the way is reported valid, its owner qid belongs to the set
  // addressed, the owner was requested since the last reset (no stale line), and each data
  // byte is a value the owner's line had, may have in DRAM, or an outstanding write of the
  // owner carries (a debug read is not ordered against the owner's requests).
  function void check_dbg(ctx_op o);
    int            set;
    int            owner;
    ctx_line_model m;
    int            n;
    string         msg;
    ctx_report::check(!o.rsp_err, $sformatf("rsp_err on %s", o.str()));
    if (!dbg_info_defined()) return;
    set = o.qid >> WAY_W;
    if (!dbg_info_valid(o.rsp_info)) begin
      cov.hit("dbg_way_invalid");
      return;
    end
    cov.hit("dbg_way_valid");
    owner = dbg_info_owner(o.rsp_info, set);
    if ((owner % NSETS) != set) begin
      ctx_report::fail(
          $sformatf(
          "%s: owner qid %0d of set %0d is not in set %0d", o.str(), owner, owner % NSETS, set));
      return;
    end
    if (!lines.exists(owner)) begin
      ctx_report::fail($sformatf(
                       "%s: valid line of qid %0d, never requested since reset", o.str(), owner));
      return;
    end
    m   = lines[owner];
    n   = 0;
    msg = "";
    for (int b = 0; b < 128; b++) begin
      bit [7:0] v;
      bit       ok;
      v  = o.rsp_data[8*b+:8];
      ok = m.h[b][v];
      if (!ok && pend.exists(owner)) begin
        foreach (pend[owner][i]) begin
          ctx_op p;
          p = pend[owner][i];
          if ((p.op == `OMR_CTX_OP_WRITE && p.wmask[b] && p.wdata[8*b+:8] == v) ||
              (p.op == `OMR_CTX_OP_INSTALL && p.wdata[8*b+:8] == v))
            ok = 1;
        end
      end
      if (!ok) begin
        if (n < 4) msg = {msg, $sformatf(" byte %0d=%02h;", b, v)};
        n++;
      end
    end
    if (n != 0) begin
      ctx_report::fail(
          $sformatf(
          "%s: data of owner qid %0d has %0d bytes it never held:%s", o.str(), owner, n, msg));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // DRAM side
  // ---------------------------------------------------------------------------------------
  function void on_fill_req(int q, longint cyc, bit err);
    ctx_fill_rec f;
    f           = new();
    f.qid       = q;
    f.acc_cycle = cyc;
    f.err       = err;
    fills[q].push_back(f);
    if (pend.exists(q)) foreach (pend[q][i]) pend[q][i].saw_fill = 1;
  endfunction

  function void on_fill_done(int q, longint cyc);
    if (!fills.exists(q)) return;
    foreach (fills[q][i]) begin
      if (!fills[q][i].done && !fills[q][i].voided) begin
        fills[q][i].done       = 1;
        fills[q][i].done_cycle = cyc;
        return;
      end
    end
  endfunction

  // A write-back of qid q is answered with an error and DRAM is not written: the cached value
  // may be lost from now on, and for every request of q outstanding now.
  function void on_wb_error(int q, longint cyc);
    line(q).widen();
    if (pend.exists(q)) foreach (pend[q][i]) pend[q][i].tainted = 1;
    wb_err_cycles[q].push_back(cyc);
    cov.hit("writeback_error");
  endfunction

  function void expect_err(bit [3:0] code, int q, longint cyc);
    ctx_err_exp e;
    e          = new();
    e.code     = code;
    e.qid      = q;
    e.earliest = cyc;
    e.deadline = cyc + ERR_LAT;
    err_exp.push_back(e);
  endfunction

  function void on_err_report(bit [3:0] code, int q, longint cyc);
    foreach (err_exp[i]) begin
      if (err_exp[i].code == code && err_exp[i].qid == q && err_exp[i].earliest <= cyc) begin
        err_exp.delete(i);
        cov.hit((code == 4'(`OMR_ERR_CTX_FILL)) ? "err_report_fill" : "err_report_wb");
        return;
      end
    end
    ctx_report::fail($sformatf(
                     "error report code %0h qid %0d with no such error outstanding", code, q));
  endfunction

  function void check_deadlines(longint cyc);
    for (int i = err_exp.size() - 1; i >= 0; i--) begin
      if (cyc > err_exp[i].deadline) begin
        ctx_report::fail($sformatf(
                         "no error report code %0h for qid %0d within %0d cycles",
                         err_exp[i].code,
                         err_exp[i].qid,
                         ERR_LAT
                         ));
        err_exp.delete(i);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reset and end of test
  // ---------------------------------------------------------------------------------------
  // Called after the DRAM model dropped its in-flight transfers: cached state is gone, every
  // line is DRAM's value, no response and no error report is owed.
  function void on_reset();
    pend.delete();
    q_client_out.delete();
    foreach (fills[q]) foreach (fills[q][i]) if (!fills[q][i].done) fills[q][i].voided = 1;
    err_exp.delete();
    refill_after.delete();
    install_acc.delete();
    n_acc_since_reset = 0;
    foreach (lines[q]) lines[q].set_known(dram.peek_line(q));
  endfunction

  function int n_pending();
    int n;
    n = 0;
    foreach (pend[q]) n += pend[q].size();
    return n;
  endfunction

  function void final_check();
    foreach (pend[q]) begin
      foreach (pend[q][i]) ctx_report::fail($sformatf("no response for %s", pend[q][i].str()));
    end
    foreach (err_exp[i]) begin
      ctx_report::fail(
          $sformatf(
          "no error report code %0h for qid %0d by the end", err_exp[i].code, err_exp[i].qid));
    end
    foreach (fills[q]) begin
      foreach (fills[q][i]) begin
        ctx_fill_rec f;
        f = fills[q][i];
        if (f.err && f.done && !f.voided && f.n_err_rsp == 0) begin
          ctx_report::fail($sformatf(
                           "failed fill of qid %0d (read accepted in cycle %0d) %s",
                           q,
                           f.acc_cycle,
                           "answered no request with rsp_err"
                           ));
        end
      end
    end
  endfunction
endclass
