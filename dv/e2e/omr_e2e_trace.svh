// omr_e2e_trace (+test=trace): the trace buffer of the observability block (Observability
// chapter, Trace buffer and Registers) under Writes and Sends from A to B on several QPs,
// every transfer also checked by the scoreboard against the reference model. The test arms
// the trace of both instances through block 6 (TRC_*), runs the traffic, reads
// TRC_STATUS/START/COUNT/TRG_ROW/TRG_TIME/LOST and every valid row through TRC_RD_ROW and
// TRC_RD_DATA0..3, and checks the rows against what the bench saw on the same channels: the
// frames A sent and B received (sources 0 and 3: opcode, PSN, local QID, flags byte, payload
// length), the ACK frames B sent and A received (sources 2 and 4, also the syndrome byte), and
// the SQ doorbells the firmware rang (source 6: queue, class, burst, producer index). Records
// of one source must be the bench's items of that source in order; an item skipped between
// two matched records is a lost record and must be counted in TRC_LOST.
// Modes (+mode=):
//   trig    A triggers on the dispatch event of class 1 (one late QP in class 1), B on the
//           responder's receive CQE requested; PRE and POST depths (+pre, +post); checks the
//           row counts, the trigger row's position, stamps around TRG_TIME, no loss.
//   filter  A records only one QP's Send packets and its dispatches, B only the Write packets
//           of even QIDs and (by the opcode filter) none of its ACKs; armed before traffic,
//           FORCE after it with POST 0: every matching item appears and nothing else.
//   wrap    more records than TRACE_DEPTH before the trigger during traffic, PRE above
//           DEPTH - POST: START/COUNT wrap and the pre-trigger rows are DEPTH - POST. The
//           trigger is a FORCE write (+trig=force, the default) or the class-1 dispatch event
//           (+trig=event). The rows are read once the trace is done, while the rest of the
//           traffic runs.
//   busy    rows read while the writer runs read back unchanged after the recording stops;
//           TRC_LOST equals the items missing between matched records.
// Plusargs: +qps=N [6] connections, +msgs=N [8] per connection (first half Writes, second
// half Sends), +max_len=N [3000], +mtu_code=C [0: 256 bytes], +pre=N, +post=N.
class omr_e2e_trace_rec;
  int unsigned        row;
  bit          [31:0] stamp;
  bit          [ 2:0] src;
  bit          [ 4:0] zero;
  bit          [23:0] qpn;
  bit          [ 7:0] opc;
  bit          [23:0] psn;
  bit          [31:0] infow;
  function string convert2string();
    return $sformatf(
        "row %0d t %0d src %0d qpn %0d opc 0x%02h psn 0x%06h info 0x%08h",
        row,
        stamp,
        src,
        qpn,
        opc,
        psn,
        infow
    );
  endfunction
endclass

// One item the bench saw on a traced channel.
class omr_e2e_trace_item;
  bit              [ 2:0] src;
  bit              [23:0] qpn;
  bit              [ 7:0] opc;
  bit              [23:0] psn;
  bit              [ 7:0] flags;
  bit              [ 7:0] syn;
  int unsigned            pay;
  longint unsigned        cycle;
  function string convert2string();
    return $sformatf(
        "src %0d qpn %0d opc 0x%02h psn 0x%06h flags 0x%02h pay %0d (bench cycle %0d)",
        src,
        qpn,
        opc,
        psn,
        flags,
        pay,
        cycle
    );
  endfunction
endclass

class omr_e2e_trace extends omr_e2e_base;
  // Observability chapter, Registers: offsets in block 6.
  localparam bit [11:0] R_CTRL = 12'h600;
  localparam bit [11:0] R_SRC = 12'h604;
  localparam bit [11:0] R_QPN = 12'h608;
  localparam bit [11:0] R_QMASK = 12'h60C;
  localparam bit [11:0] R_OPC = 12'h610;
  localparam bit [11:0] R_TRIG = 12'h614;
  localparam bit [11:0] R_PRE = 12'h618;
  localparam bit [11:0] R_POST = 12'h61C;
  localparam bit [11:0] R_STATUS = 12'h620;
  localparam bit [11:0] R_START = 12'h624;
  localparam bit [11:0] R_COUNT = 12'h628;
  localparam bit [11:0] R_TRG_ROW = 12'h62C;
  localparam bit [11:0] R_TRG_TIME = 12'h630;
  localparam bit [11:0] R_LOST = 12'h634;
  localparam bit [11:0] R_RD_ROW = 12'h638;
  localparam bit [11:0] R_DEPTH = 12'h63C;
  localparam bit [11:0] R_RD_DATA = 12'h640;
  localparam int unsigned ST_REC = 0;
  localparam int unsigned ST_TRG = 1;
  localparam int unsigned ST_DONE = 2;
  localparam int unsigned ST_ARM = 3;
  localparam int unsigned ST_RDBUSY = 4;
  // Sources (Trace buffer, Sources).
  localparam int unsigned SRC_TX_REQ = 0;
  localparam int unsigned SRC_TX_RRSP = 1;
  localparam int unsigned SRC_TX_ACK = 2;
  localparam int unsigned SRC_RX_REQ = 3;
  localparam int unsigned SRC_RX_ACK = 4;
  localparam int unsigned SRC_DSP = 6;
  // Event numbers: 16 * unit + bit (Doorbell scheduler and Responder chapters, Events).
  localparam int unsigned EV_DSP_CLASS1 = 16 * `OMR_EVU_SCHED + 3;
  localparam int unsigned EV_RECV_CQE = 16 * `OMR_EVU_RESP + 7;
  // Trace depth by configuration (Observability chapter, Structure).
`ifdef CFG_BOOT
  localparam int unsigned SPEC_DEPTH = 256;
`else
  localparam int unsigned SPEC_DEPTH = 4096;
`endif

  string              mode;
  int unsigned        n_qps;
  int unsigned        n_msgs;
  int unsigned        max_len;
  int unsigned        mtu_code;
  int unsigned        depth;
  // Per node: doorbell values rung per queue, class per queue, remote QID to local QID.
  bit          [15:0] db_pi        [2][int unsigned]     [$];
  int unsigned        q_class      [2][int unsigned];
  int unsigned        peer_to_local[2][int unsigned];
  omr_frame           fr_tx        [2]               [$];
  omr_frame           fr_rx        [2]               [$];

  function new(string name, omr_env env);
    super.new(name, env);
    mode     = plusarg_str("mode", "trig");
    n_qps    = plusarg_int("qps", 6);
    n_msgs   = plusarg_int("msgs", 8);
    max_len  = plusarg_int("max_len", 3000);
    mtu_code = plusarg_int("mtu_code", int'(`OMR_MTU_256));
    if (n_qps < 2) n_qps = 2;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------------------
  task twr(int node, bit [11:0] off, bit [31:0] d);
    env.node[node].fw.wr(`OMR_RB_OBS | 24'(off), d);
  endtask

  task trd(int node, bit [11:0] off, output bit [31:0] d);
    env.node[node].fw.rd(`OMR_RB_OBS | 24'(off), d);
  endtask

  // Programs the filters, trigger and depths, then arms; waits until the arm has taken
  // effect (TRC_STATUS[3] clear, [0] set), at most 200 cycles.
  task arm(int node, bit [7:0] src, bit [23:0] qpn, bit [23:0] qmask, bit [7:0] opc,
           bit [7:0] omask, bit trig_en, bit [7:0] trig_ev, int unsigned pre, int unsigned post);
    bit          [31:0] st;
    int unsigned        n = 0;
    twr(node, R_SRC, 32'(src));
    twr(node, R_QPN, 32'(qpn));
    twr(node, R_QMASK, 32'(qmask));
    twr(node, R_OPC, {16'h0, omask, opc});
    twr(node, R_TRIG, {23'h0, trig_en, trig_ev});
    twr(node, R_PRE, 32'(pre));
    twr(node, R_POST, 32'(post));
    twr(node, R_CTRL, 32'h1);
    do begin
      trd(node, R_STATUS, st);
      n++;
    end while ((st[ST_ARM] || !st[ST_REC]) && n < 50);
    void'(check(
        !st[ST_ARM] && st[ST_REC],
        $sformatf(
            "%s trace: armed (TRC_STATUS 0x%08h after %0d reads)", env.node[node].label, st, n)
    ));
  endtask

  // Reads one row through TRC_RD_ROW, TRC_STATUS[4] and TRC_RD_DATA0..3.
  task read_row(int node, int unsigned row, output omr_e2e_trace_rec r, output bit ok);
    bit          [ 31:0] st;
    bit          [ 31:0] w;
    bit          [127:0] d;
    int unsigned         n = 0;
    twr(node, R_RD_ROW, 32'(row));
    do begin
      trd(node, R_STATUS, st);
      n++;
    end while (st[ST_RDBUSY] && n < 20);
    ok = !st[ST_RDBUSY];
    if (!ok)
      error($sformatf(
            "%s trace: row %0d read still busy after %0d status reads", env.node[node].label, row, n
            ));
    for (int i = 0; i < 4; i++) begin
      trd(node, R_RD_DATA + 12'(4 * i), w);
      d[32*i+:32] = w;
    end
    r       = new();
    r.row   = row;
    r.stamp = d[127:96];
    r.src   = d[95:93];
    r.zero  = d[92:88];
    r.qpn   = d[87:64];
    r.opc   = d[63:56];
    r.psn   = d[55:32];
    r.infow = d[31:0];
  endtask

  // Waits for TRC_STATUS done, at most `limit` cycles.
  task wait_done(int node, int unsigned limit, output bit [31:0] st);
    int unsigned n = 0;
    env.wd.set_note($sformatf("%s trace: waiting for done", env.node[node].label));
    do begin
      trd(node, R_STATUS, st);
      env.wait_core(20);
      n += 30;
    end while (!st[ST_DONE] && n < limit);
    void'(check(
        st[ST_DONE],
        $sformatf(
            "%s trace: done within %0d cycles (TRC_STATUS 0x%08h)", env.node[node].label, limit, st)
    ));
  endtask

  // ---------------------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------------------
  task ring_db(omr_e2e_conn c);
    ring(c, 0);
    db_pi[0][c.qp[0].qid].push_back(c.qp[0].sq_pi);
  endtask

  // The messages of connection c from A: first half Writes, second half Sends (their
  // receives were posted before), a doorbell after each one or two.
  task sender(omr_e2e_conn c);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned since = 0;
    for (int unsigned k = 0; k < n_msgs; k++) begin
      int unsigned len = rng.range(1, max_len);
      if (k < n_msgs / 2) w = write_wqe(c, 0, 1'b0, len, rng.range(1, 2), 1'b1);
      else w = send_wqe(c, 0, rng.chance(30), 32'(c.recvs[1][k-n_msgs/2].cap), 1, 1'b1);
      w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
      post(c, 0, w, 1'b0, m);
      if (++since >= 2 || k == n_msgs - 1) begin
        ring_db(c);
        since = 0;
        env.wait_core(rng.range(0, 30));
      end
    end
  endtask

  task setup_traffic();
    omr_cq cq;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 10, 1'b1, cq);
      make_cq(i, 1, 10, 1'b1, cq);
    end
    connect(n_qps, int'(mtu_code), 1'b0, 0, 1);
    foreach (conns[c]) begin
      peer_to_local[0][conns[c].qp[1].qid] = conns[c].qp[0].qid;
      peer_to_local[1][conns[c].qp[0].qid] = conns[c].qp[1].qid;
      q_class[0][conns[c].qp[0].qid]       = 0;
    end
    make_regions(0, 2, 65536, 0, 0);
    make_regions(1, 0, 0, 2, n_qps * n_msgs * (max_len + 400) + 65536);
    env.enable();
    foreach (conns[c]) begin
      for (int unsigned k = n_msgs / 2; k < n_msgs; k++)
      post_recv_for(conns[c], 1, rng.range(1, max_len), 1, 1'b1);
      ring_rq(conns[c], 1);
    end
  endtask

  // The last connection's queue on A in class 1 (queue table write; the scheduler chapter,
  // Table operations: enabling dispatches it once with no work, before the trace is armed).
  task late_class1();
    omr_e2e_conn c = conns[conns.size()-1];
    env.node[0].fw.sched_queue_setup(c.qp[0].qid, 1);
    q_class[0][c.qp[0].qid] = 1;
    env.wait_core(200);
  endtask

  // ---------------------------------------------------------------------------------------
  // Expected items and matching
  // ---------------------------------------------------------------------------------------
  static function bit is_req(bit [7:0] o);
    return o < 8'h11;
  endfunction

  static function bit is_rrsp(bit [7:0] o);
    return o >= `OMR_OPC_READ_RSP_FIRST && o <= `OMR_OPC_READ_RSP_ONLY;
  endfunction

  // The bench's items of node `node`, source s (0 to 4), in channel order.
  function void expected_items(int node, int unsigned s, ref omr_e2e_trace_item q[$]);
    omr_frame          fl   [$];
    omr_pkt            p;
    omr_e2e_trace_item it;
    bit                want;
    q.delete();
    if (s <= SRC_TX_ACK) fl = fr_tx[node];
    else fl = fr_rx[node];
    foreach (fl[i]) begin
      if (fl[i].aborted || fl[i].mac_err) continue;
      p = omr_wire::parse(fl[i].data);
      if (!p.is_transport) continue;
      case (s)
        SRC_TX_REQ, SRC_RX_REQ: want = is_req(p.opcode);
        SRC_TX_RRSP: want = is_rrsp(p.opcode);
        SRC_TX_ACK: want = p.opcode == `OMR_OPC_ACK;
        default: want = p.opcode == `OMR_OPC_ACK || is_rrsp(p.opcode);
      endcase
      if (!want) continue;
      it       = new();
      it.src   = 3'(s);
      it.opc   = p.opcode;
      it.psn   = p.psn[23:0];
      it.flags = p.th_flags;
      it.syn   = p.syndrome;
      it.pay   = p.payload.size();
      it.cycle = fl[i].first_cycle;
      if (s <= SRC_TX_ACK)
        it.qpn = peer_to_local[node].exists(
            32'(p.dqpn[23:0])
        ) ? 24'(peer_to_local[node][32'(p.dqpn[23:0])]) : 24'hFFFFFF;
      else it.qpn = p.dqpn[23:0];
      q.push_back(it);
    end
  endfunction

  static function bit pass_filter(bit [23:0] qpn, bit [7:0] opc, bit opc_used, bit [23:0] fq,
                                  bit [23:0] fm, bit [7:0] fo, bit [7:0] fom);
    return ((qpn ^ fq) & fm) == 0 && (!opc_used || ((opc ^ fo) & fom) == 0);
  endfunction

  // Matches the header records of source s against the bench's items (filtered): each record
  // must be an item, in order; items skipped between matched records are counted in `lost`.
  // first_ix and next_ix give the first matched item and the one after the last.
  function void match_source(int node, int unsigned s, const ref omr_e2e_trace_rec recs[$],
                             input bit [23:0] fq, bit [23:0] fm, bit [7:0] fo, bit [7:0] fom,
                             output int unsigned lost, output int first_ix, output int next_ix,
                             output int unsigned n_rec);
    omr_e2e_trace_item all                        [$];
    omr_e2e_trace_item q                          [$];
    int                ptr = 0;
    int                k;
    string             lbl = env.node[node].label;
    expected_items(node, s, all);
    foreach (all[i])
    if (pass_filter(all[i].qpn, all[i].opc, 1'b1, fq, fm, fo, fom)) q.push_back(all[i]);
    lost     = 0;
    first_ix = -1;
    n_rec    = 0;
    foreach (recs[r]) begin
      if (recs[r].src != 3'(s)) continue;
      n_rec++;
      for (k = ptr; k < q.size(); k++)
      if (q[k].qpn == recs[r].qpn && q[k].opc == recs[r].opc && q[k].psn == recs[r].psn) break;
      if (k >= q.size()) begin
        error($sformatf(
              "%s trace: %s matches no item of the bench's channel from item %0d of %0d",
              lbl,
              recs[r].convert2string(),
              ptr,
              q.size()
              ));
        continue;
      end
      if (first_ix < 0) first_ix = k;
      else lost += k - ptr;
      if (k != ptr && first_ix != k)
        info($sformatf(
             "%s trace: source %0d: %0d bench items not recorded before %s",
             lbl,
             s,
             k - ptr,
             q[k].convert2string()
             ));
      void'(check(
          recs[r].infow[23:16] == q[k].flags && recs[r].infow[12:0] == 13'(q[k].pay) &&
                  (s != SRC_TX_ACK && s != SRC_RX_ACK || recs[r].infow[31:24] == q[k].syn),
          $sformatf(
              "%s trace: %s information word against the frame's %s",
              lbl,
              recs[r].convert2string(),
              q[k].convert2string())
      ));
      ptr = k + 1;
    end
    next_ix = ptr;
    info($sformatf(
         "%s trace: source %0d: %0d records, bench items %0d (after filters), matched %0d..%0d, %0d skipped",
         lbl,
         s,
         n_rec,
         q.size(),
         first_ix,
         next_ix - 1,
         lost
         ));
  endfunction

  // Checks the dispatch records against the doorbells rung (queue rung, class, burst, one of
  // the producer indices rung for it); returns per queue whether its last index was seen.
  function void check_dispatches(int node, const ref omr_e2e_trace_rec recs[$], output int n_dsp,
                                 output bit last_seen[int unsigned]);
    bit    found;
    string lbl = env.node[node].label;
    n_dsp = 0;
    last_seen.delete();
    foreach (recs[r]) begin
      if (recs[r].src != 3'(SRC_DSP)) continue;
      n_dsp++;
      if (!check(
              db_pi[node].exists(
                  32'(recs[r].qpn)
              ),
              $sformatf(
                  "%s trace: dispatch %s of a queue the firmware rang",
                  lbl,
                  recs[r].convert2string())
          ))
        continue;
      found = 1'b0;
      foreach (db_pi[node][32'(recs[r].qpn)][i])
      if (db_pi[node][32'(recs[r].qpn)][i] == recs[r].infow[15:0]) found = 1'b1;
      void'(check(
          found,
          $sformatf(
              "%s trace: dispatch %s: producer index one the firmware rang",
              lbl,
              recs[r].convert2string())
      ));
      void'(check(
          recs[r].opc == 8'(q_class[node][32'(recs[r].qpn)]) &&
                  recs[r].infow[31:24] == 8'(env.node[node].fw.sched_burst) &&
                  recs[r].psn == 0,
          $sformatf(
              "%s trace: dispatch %s: class %0d, burst %0d, PSN 0",
              lbl,
              recs[r].convert2string(),
              q_class[node][32'(recs[r].qpn)],
              env.node[node].fw.sched_burst)
      ));
      if (recs[r].infow[15:0] == db_pi[node][32'(recs[r].qpn)][$])
        last_seen[32'(recs[r].qpn)] = 1'b1;
    end
  endfunction

  // Reads the state registers and every valid row; checks the row arithmetic of the chapter
  // (Trigger and depth) against PRE/POST, the record format, stamps nondecreasing in ring
  // order from START and the stamps around the trigger row.
  // wrapped: the ring is known to have wrapped before the trigger; else, with TRG_ROW below
  // min(PRE, DEPTH - POST), the rows before the trigger are taken to be TRG_ROW (no wrap) and
  // nowrap is set: the caller then checks that the first record is the bench's first item.
  // share_port: other threads use the node's AXI4-Lite port meanwhile (senders' doorbells and
  // the CQ pollers while traffic runs). The driver's lock goes to whichever thread asks first and a thread that
  // waits for it looks once per cycle, so the readout waits two cycles after each row: a
  // waiting thread then takes the port before the next row's access.
  task read_trace(int node, int unsigned pre, int unsigned post, bit wrapped,
                  output omr_e2e_trace_rec recs[$], output bit [31:0] lost,
                  output bit [31:0] trg_time, output int unsigned trg_pos, output bit nowrap,
                  input bit share_port = 1'b0);
    bit               [31:0] st;
    bit               [31:0] start;
    bit               [31:0] count;
    bit               [31:0] trg_row;
    bit               [31:0] ctrl;
    bit                      ok;
    int unsigned             pre_got;
    int unsigned             pre_exp;
    int unsigned             bad_stamp = 0;
    int unsigned             bad_pre = 0;
    omr_e2e_trace_rec        r;
    string                   lbl = env.node[node].label;
    trd(node, R_STATUS, st);
    trd(node, R_CTRL, ctrl);
    trd(node, R_START, start);
    trd(node, R_COUNT, count);
    trd(node, R_TRG_ROW, trg_row);
    trd(node, R_TRG_TIME, trg_time);
    trd(node, R_LOST, lost);
    info($sformatf(
         "%s trace: STATUS 0x%08h START %0d COUNT %0d TRG_ROW %0d TRG_TIME %0d LOST %0d",
         lbl,
         st,
         start,
         count,
         trg_row,
         trg_time,
         lost
         ));
    void'(check(
        st[ST_DONE] && st[ST_TRG] && !st[ST_REC] && !ctrl[0],
        $sformatf(
            "%s trace: done, triggered, stopped (TRC_STATUS 0x%08h, TRC_CTRL 0x%08h)",
            lbl,
            st,
            ctrl)
    ));
    void'(check(
        start < depth && trg_row < depth && count <= depth,
        $sformatf(
            "%s trace: START %0d, TRG_ROW %0d, COUNT %0d within TRACE_DEPTH %0d",
            lbl,
            start,
            trg_row,
            count,
            depth)
    ));
    pre_got = (trg_row + depth - start) % depth;
    // Rows written before the trigger: TRG_ROW when the ring has not wrapped before it.
    pre_exp = pre;
    if (depth - post < pre_exp) pre_exp = depth - post;
    nowrap = !wrapped && trg_row < pre_exp;
    if (nowrap) pre_exp = trg_row;
    void'(check(
        pre_got == pre_exp,
        $sformatf(
            "%s trace: %0d rows before the trigger row, expected min(PRE %0d, written, DEPTH - POST %0d) = %0d",
            lbl,
            pre_got,
            pre,
            depth - post,
            pre_exp)
    ));
    void'(check(
        count == pre_got + post,
        $sformatf(
            "%s trace: COUNT %0d = %0d pre-trigger rows + POST %0d", lbl, count, pre_got, post)
    ));
    trg_pos = pre_got;
    recs.delete();
    env.wd.set_note($sformatf("%s trace: reading %0d rows", lbl, count));
    for (int unsigned k = 0; k < count; k++) begin
      read_row(node, (start + k) % depth, r, ok);
      if (share_port) env.wait_core(2);
      recs.push_back(r);
      if (r.zero != 0 || r.src == 3'd7 && r.opc != 0)
        error({lbl, " trace: reserved bits set in ", r.convert2string()});
      if (k != 0 && $signed(r.stamp - recs[k-1].stamp) < 0) begin
        if (bad_stamp < 5)
          error($sformatf(
                "%s trace: stamp decreases: %s after %s",
                lbl,
                r.convert2string(),
                recs[k-1].convert2string()
                ));
        bad_stamp++;
      end
      // Rows before the trigger row were written before the trigger.
      if (k < pre_got && $signed(r.stamp - trg_time) > 0) begin
        if (bad_pre < 5)
          error($sformatf(
                "%s trace: pre-trigger %s stamped after TRG_TIME %0d",
                lbl,
                r.convert2string(),
                trg_time
                ));
        bad_pre++;
      end
    end
    void'(check(
        bad_pre == 0,
        $sformatf(
            "%s trace: %0d pre-trigger rows stamped after TRG_TIME", lbl, bad_pre)
    ));
    for (int k = int'(pre_got) - 4; k < int'(pre_got) + 6; k++)
      if (k >= 0 && k < recs.size())
        info($sformatf(
             "%s trace: %s row %0d: %s",
             lbl,
             (k < int'(pre_got)) ? "pre " : "post",
             k,
             recs[k].convert2string()
             ));
    void'(check(
        bad_stamp == 0,
        $sformatf(
            "%s trace: stamps nondecreasing over %0d rows (%0d decreases)", lbl, count, bad_stamp)
    ));
  endtask

  task snap_frames();
    for (int i = 0; i < 2; i++) begin
      drain(tx[i], fr_tx[i]);
      drain(rx[i], fr_rx[i]);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Modes
  // ---------------------------------------------------------------------------------------
  task run_senders(int unsigned first, int unsigned last);
    fork
      begin
        for (int unsigned c = first; c <= last; c++) begin
          automatic omr_e2e_conn cc = conns[c];
          fork
            sender(cc);
          join_none
        end
        wait fork;
      end
    join
  endtask

  task mode_trig();
    int unsigned             pre = plusarg_int("pre", 48);
    int unsigned             post = plusarg_int("post", 24);
    omr_e2e_trace_rec        recs                           [2]            [$];
    bit               [31:0] lost                           [2];
    bit               [31:0] ttime                          [2];
    bit               [31:0] st;
    int unsigned             tpos                           [2];
    bit                      nowrap                         [2];
    int unsigned             l;
    int unsigned             n;
    int                      f;
    int                      nx;
    int                      n_dsp;
    bit                      last_seen                      [int unsigned];
    bit                      seen;
    omr_e2e_conn             lc;
    longint unsigned         tx0;
    int unsigned             waited;
    late_class1();
    lc = conns[conns.size()-1];
    arm(0, 8'h51, 0, 0, 0, 0, 1'b1, 8'(EV_DSP_CLASS1), pre, post);
    arm(1, 8'h0C, 0, 0, 0, 0, 1'b1, 8'(EV_RECV_CQE), pre, post);
    env.wd.set_note("traffic");
    tx0 = env.node[0].mac.n_tx_frames;
    run_senders(0, conns.size() - 2);
    // The class-1 queue's doorbells only once A has sent more than PRE + 32 frames: A's
    // trigger, with the pre-trigger rows full.
    waited = 0;
    while (env.node[0].mac.n_tx_frames - tx0 <= longint'(pre) + 32 && waited < 200000) begin
      env.wait_core(10);
      waited += 10;
    end
    run_senders(conns.size() - 1, conns.size() - 1);
    drain_traffic("trace trigger traffic");
    for (int i = 0; i < 2; i++) wait_done(i, 20000, st);
    snap_frames();
    for (int i = 0; i < 2; i++) begin
      read_trace(i, pre, post, 1'b0, recs[i], lost[i], ttime[i], tpos[i], nowrap[i]);
      void'(check(
          lost[i] == 0,
          $sformatf(
              "%s trace: TRC_LOST %0d, none expected", env.node[i].label, lost[i])
      ));
    end
    // A: TX requests, RX ACKs, dispatches.
    match_source(0, SRC_TX_REQ, recs[0], 0, 0, 0, 0, l, f, nx, n);
    void'(check(l == 0 && n > 0, $sformatf("A trace: TX request records %0d, %0d skipped", n, l)));
    if (nowrap[0]) void'(check(f == 0, "A trace: no wrap before the trigger, first record first"));
    match_source(0, SRC_RX_ACK, recs[0], 0, 0, 0, 0, l, f, nx, n);
    void'(check(l == 0, $sformatf("A trace: RX ACK records, %0d skipped", l)));
    check_dispatches(0, recs[0], n_dsp, last_seen);
    // A's trigger: the class-1 dispatch, a dispatch record of the late queue in class 1 within
    // 8 cycles before TRG_TIME at or after the trigger row (it was in the pipeline).
    seen = 1'b0;
    foreach (recs[0][r])
      if (r >= tpos[0] && recs[0][r].src == 3'(SRC_DSP) && recs[0][r].qpn == 24'(lc.qp[0].qid) &&
        recs[0][r].opc == 8'd1 && $signed(
              ttime[0] - recs[0][r].stamp
          ) >= 0 && $signed(
              ttime[0] - recs[0][r].stamp
          ) <= 8)
        seen = 1'b1;
    void'(check(
        seen,
        $sformatf(
            "A trace: the class-1 dispatch of queue %0d stamped within 8 cycles before TRG_TIME %0d, at or after the trigger row",
            lc.qp[0].qid,
            ttime[0])
    ));
    // B: RX requests, TX ACKs; its trigger: a receive CQE, so an RX Send last or only packet
    // stamped before TRG_TIME among the rows before the trigger row.
    match_source(1, SRC_RX_REQ, recs[1], 0, 0, 0, 0, l, f, nx, n);
    void'(check(l == 0 && n > 0, $sformatf("B trace: RX request records %0d, %0d skipped", n, l)));
    if (nowrap[1]) void'(check(f == 0, "B trace: no wrap before the trigger, first record first"));
    match_source(1, SRC_TX_ACK, recs[1], 0, 0, 0, 0, l, f, nx, n);
    void'(check(l == 0, $sformatf("B trace: TX ACK records, %0d skipped", l)));
    seen = 1'b0;
    foreach (recs[1][r])
      if (r < tpos[1] && recs[1][r].src == 3'(SRC_RX_REQ) &&
        (recs[1][r].opc >= `OMR_OPC_SEND_LAST && recs[1][r].opc <= `OMR_OPC_SEND_ONLY_IMM))
        seen = 1'b1;
    void'(check(
        seen,
        "B trace: an RX Send last or only packet before the trigger row (the receive CQE that triggered)"
    ));
  endtask

  task mode_filter();
    omr_e2e_trace_rec         recs                    [2]            [$];
    bit                [31:0] lost                    [2];
    bit                [31:0] ttime                   [2];
    bit                [31:0] st;
    int unsigned              tpos                    [2];
    bit                       nowrap                  [2];
    int unsigned              l;
    int unsigned              n;
    int                       f;
    int                       nx;
    int                       n_dsp;
    bit                       last_seen               [int unsigned];
    omr_e2e_trace_item        q                       [$];
    int unsigned              n_exp;
    int unsigned              pre = depth - 1;
    int unsigned              qa = conns[1].qp[0].qid;
    // A: sources 0 (TX requests) and 6 (dispatches), QID qa only, opcodes 0x08..0x0F (Sends).
    arm(0, 8'h41, 24'(qa), 24'hFFFFFF, 8'h08, 8'hF8, 1'b0, 0, pre, 0);
    // B: sources 3 (RX requests) and 2 (TX ACKs), even QIDs, opcodes 0x00..0x07 (Writes):
    // the opcode filter excludes every ACK.
    arm(1, 8'h0C, 24'h0, 24'h000001, 8'h00, 8'hF8, 1'b0, 0, pre, 0);
    env.wd.set_note("traffic");
    run_senders(0, conns.size() - 1);
    drain_traffic("trace filter traffic");
    for (int i = 0; i < 2; i++) twr(i, R_CTRL, 32'h2);
    for (int i = 0; i < 2; i++) wait_done(i, 2000, st);
    snap_frames();
    for (int i = 0; i < 2; i++) begin
      read_trace(i, pre, 0, 1'b0, recs[i], lost[i], ttime[i], tpos[i], nowrap[i]);
      void'(check(
          lost[i] == 0,
          $sformatf(
              "%s trace: TRC_LOST %0d, none expected", env.node[i].label, lost[i])
      ));
      foreach (recs[i][r])
      void'(check(
          recs[i][r].src == 3'(i == 0 ? SRC_TX_REQ : SRC_RX_REQ) ||
                  recs[i][r].src == 3'(i == 0 ? SRC_DSP : SRC_TX_ACK),
          $sformatf(
              "%s trace: %s from an enabled source", env.node[i].label, recs[i][r].convert2string())
      ));
    end
    // A: every Send packet of qa, nothing else, and qa's dispatches only.
    match_source(0, SRC_TX_REQ, recs[0], 24'(qa), 24'hFFFFFF, 8'h08, 8'hF8, l, f, nx, n);
    expected_items(0, SRC_TX_REQ, q);
    n_exp = 0;
    foreach (q[i])
      if (pass_filter(q[i].qpn, q[i].opc, 1'b1, 24'(qa), 24'hFFFFFF, 8'h08, 8'hF8)) n_exp++;
    void'(check(
        n > 0 && f == 0 && nx == int'(n_exp) && l == 0 && n == n_exp,
        $sformatf(
            "A trace: %0d records of queue %0d's Send packets, the bench saw %0d", n, qa, n_exp)
    ));
    check_dispatches(0, recs[0], n_dsp, last_seen);
    foreach (recs[0][r])
      if (recs[0][r].src == 3'(SRC_DSP))
        void'(check(
            recs[0][r].qpn == 24'(qa),
            $sformatf(
                "A trace: dispatch %s passes the QPN filter", recs[0][r].convert2string())
        ));
    void'(check(
        n_dsp > 0 && last_seen.exists(
            qa
        ),
        $sformatf(
            "A trace: %0d dispatches of queue %0d, one with its last doorbell's index %0d",
            n_dsp,
            qa,
            db_pi[0][qa][$])
    ));
    // B: every Write packet to an even QID; no ACK record.
    match_source(1, SRC_RX_REQ, recs[1], 24'h0, 24'h1, 8'h00, 8'hF8, l, f, nx, n);
    expected_items(1, SRC_RX_REQ, q);
    n_exp = 0;
    foreach (q[i]) if (pass_filter(q[i].qpn, q[i].opc, 1'b1, 24'h0, 24'h1, 8'h00, 8'hF8)) n_exp++;
    void'(check(
        n > 0 && f == 0 && nx == int'(n_exp) && l == 0 && n == n_exp,
        $sformatf(
            "B trace: %0d records of Write packets to even QIDs, the bench saw %0d", n, n_exp)
    ));
    match_source(1, SRC_TX_ACK, recs[1], 24'h0, 24'h1, 8'h00, 8'hF8, l, f, nx, n);
    void'(check(n == 0, $sformatf("B trace: %0d ACK records, the opcode filter keeps none", n)));
  endtask

  task mode_wrap();
    int unsigned             post = plusarg_int("post", depth / 4);
    int unsigned             pre = depth - 1;
    omr_e2e_trace_rec        recs                                               [$];
    bit               [31:0] lost;
    bit               [31:0] ttime;
    bit               [31:0] st;
    int unsigned             tpos;
    bit                      nowrap;
    int unsigned             l;
    int unsigned             n;
    int                      f;
    int                      nx;
    int                      n_dsp;
    bit                      last_seen                                          [int unsigned];
    longint unsigned         tx0;
    longint unsigned         rx0;
    bit                      forced;
    bit                      by_event = plusarg_str("trig", "force") == "event";
    // A: TX requests and RX ACKs (and, with +trig=event, dispatches); the trigger once the
    // bench has seen more than DEPTH + 64 of them: a write of TRC_CTRL.FORCE (RUN written 1,
    // as the recording is to go on), or with +trig=event the first doorbell of the class-1
    // queue (its dispatch event).
    if (by_event) late_class1();
    arm(0, by_event ? 8'h51 : 8'h11, 0, 0, 0, 0, by_event, 8'(EV_DSP_CLASS1), pre, post);
    tx0 = env.node[0].mac.n_tx_frames;
    rx0 = env.node[0].mac.n_rx_frames;
    env.wd.set_note("traffic");
    // Once done the trace records nothing more (the taps are off while not recording), so its
    // rows are read while the rest of the traffic is posted and drains.
    forced = 1'b0;
    fork
      run_senders(0, conns.size() - (by_event ? 2 : 1));
      begin
        while (!forced) begin
          env.wait_core(50);
          if (env.node[0].mac.n_tx_frames - tx0 + env.node[0].mac.n_rx_frames - rx0 >
              longint'(depth) + 64) begin
            forced = 1'b1;
            if (by_event) run_senders(conns.size() - 1, conns.size() - 1);
            else twr(0, R_CTRL, 32'h3);
          end
        end
      end
      begin
        while (!forced) env.wait_core(10);
        wait_done(0, 400000, st);
        read_trace(0, pre, post, 1'b1, recs, lost, ttime, tpos, nowrap, 1'b1);
      end
    join
    void'(check(forced, "A trace: trigger given during traffic"));
    drain_traffic("trace wrap traffic");
    snap_frames();
    void'(check(lost == 0, $sformatf("A trace: TRC_LOST %0d, none expected", lost)));
    void'(check(
        recs.size() == depth,
        $sformatf(
            "A trace: %0d valid rows after a wrap, TRACE_DEPTH %0d", recs.size(), depth)
    ));
    match_source(0, SRC_TX_REQ, recs, 0, 0, 0, 0, l, f, nx, n);
    void'(check(
        l == 0 && f > 0,
        $sformatf(
            "A trace: TX request records start at the bench's item %0d (older ones overwritten), %0d skipped",
            f,
            l)
    ));
    match_source(0, SRC_RX_ACK, recs, 0, 0, 0, 0, l, f, nx, n);
    void'(check(l == 0, $sformatf("A trace: RX ACK records, %0d skipped", l)));
    check_dispatches(0, recs, n_dsp, last_seen);
  endtask

  task mode_busy();
    omr_e2e_trace_rec        early           [$];
    omr_e2e_trace_rec        recs            [$];
    omr_e2e_trace_rec        r;
    bit               [31:0] lost;
    bit               [31:0] ttime;
    bit               [31:0] st;
    int unsigned             tpos;
    bit                      nowrap;
    int unsigned             l;
    int unsigned             lsum = 0;
    int unsigned             n;
    int                      f;
    int                      nx;
    int unsigned             pre = depth - 1;
    int unsigned             wrow;
    int unsigned             next_row = 0;
    bit                      ok;
    bit                      running;
    int unsigned             n_changed = 0;
    // A: TX requests, RX ACKs and dispatches, no trigger until FORCE after the traffic; the
    // traffic must stay below TRACE_DEPTH rows (no wrap), so the test checks it.
    arm(0, 8'h51, 0, 0, 0, 0, 1'b0, 0, pre, 0);
    env.wd.set_note("traffic with readout");
    running = 1'b1;
    fork
      begin
        run_senders(0, conns.size() - 1);
        running = 1'b0;
      end
      begin
        while (running) begin
          trd(0, R_STATUS, st);
          wrow = 32'(st[31:16]);
          while (next_row < wrow && next_row < depth && running) begin
            read_row(0, next_row, r, ok);
            early.push_back(r);
            next_row++;
          end
          env.wait_core(10);
        end
      end
    join
    drain_traffic("trace readout traffic");
    twr(0, R_CTRL, 32'h2);
    wait_done(0, 2000, st);
    snap_frames();
    read_trace(0, pre, 0, 1'b0, recs, lost, ttime, tpos, nowrap);
    void'(check(
        early.size() > 0, $sformatf("A trace: %0d rows read while recording", early.size())
    ));
    void'(check(
        recs.size() < depth,
        $sformatf(
            "A trace: %0d rows, below TRACE_DEPTH %0d (no wrap: every row read early is still valid)",
            recs.size(),
            depth)
    ));
    foreach (early[i]) begin
      if (early[i].row >= recs.size()) begin
        error($sformatf(
              "A trace: row %0d read while recording is beyond COUNT %0d", early[i].row, recs.size()
              ));
        continue;
      end
      r = recs[early[i].row];
      if ({r.stamp, r.src, r.qpn, r.opc, r.psn, r.infow} != {early[i].stamp, early[i].src,
                                                            early[i].qpn, early[i].opc,
                                                            early[i].psn, early[i].infow}) begin
        if (n_changed < 5)
          error($sformatf(
                "A trace: row read while recording %s reads later %s",
                early[i].convert2string(),
                r.convert2string()
                ));
        n_changed++;
      end
    end
    void'(check(
        n_changed == 0,
        $sformatf(
            "A trace: %0d rows read while recording read back unchanged (%0d differ)",
            early.size(),
            n_changed)
    ));
    match_source(0, SRC_TX_REQ, recs, 0, 0, 0, 0, l, f, nx, n);
    lsum += l;
    void'(check(f == 0, "A trace: the first TX request record is the bench's first"));
    match_source(0, SRC_RX_ACK, recs, 0, 0, 0, 0, l, f, nx, n);
    lsum += l;
    void'(check(
        lsum == lost,
        $sformatf(
            "A trace: TRC_LOST %0d, the bench's items missing between matched records %0d",
            lost,
            lsum)
    ));
  endtask

  // Debug window of the observability block (Registers, DBG_*): context lines by queue,
  // read while traffic runs. The line's configuration group (bits [415:0], the fields the
  // firmware writes at QP creation, up to RQ_LOG) must read as the firmware wrote it; each
  // read must finish (DBG_STATUS[0] clear) within DBG_BOUND cycles. The chapter gives no
  // bound for the read; DBG_BOUND is the test's.
  localparam int unsigned DBG_BOUND = 2000;
  localparam int unsigned CFG_BITS = 416;

  task mode_dbg();
    bit              [`OMR_CTX_LINE_W-1:0] line;
    bit              [`OMR_CTX_LINE_W-1:0] want;
    bit              [               31:0] st;
    int unsigned                           n_reads = 0;
    int unsigned                           n_busy = 0;
    int unsigned                           rounds = 0;
    int unsigned                           worst = 0;
    bit                                    running = 1'b1;
    longint unsigned                       t0;
    fork
      begin
        run_senders(0, conns.size() - 1);
        drain_traffic("debug window traffic");
        running = 1'b0;
      end
      begin
        while (running || rounds < 3) begin
          rounds++;
          foreach (conns[c]) begin
            omr_qp       q = conns[c].qp[c%2];
            int unsigned nd = c % 2;
            bit          busy_now = sb.outstanding() != 0;
            twr(nd, 12'h500, 32'h0);
            twr(nd, 12'h504, q.qid);
            twr(nd, 12'h508, 32'h1);
            t0 = env.core.cycle;
            do trd(nd, 12'h50C, st); while (st[0] && env.core.cycle - t0 < longint'(DBG_BOUND));
            if (env.core.cycle - t0 > longint'(worst)) worst = int'(env.core.cycle - t0);
            void'(check(
                !st[0] && !st[1],
                $sformatf(
                    "%s debug window: context line of queue %0d read within %0d cycles without error (DBG_STATUS 0x%08h)",
                    env.node[nd].label,
                    q.qid,
                    DBG_BOUND,
                    st)
            ));
            for (int i = 0; i < 32; i++) begin
              bit [31:0] w;
              trd(nd, 12'h580 + 12'(4 * i), w);
              line[32*i+:32] = w;
            end
            want = q.context_line();
            void'(check(
                line[CFG_BITS-1:0] == want[CFG_BITS-1:0],
                $sformatf(
                    "%s debug window: queue %0d configuration group 0x%0h, the firmware wrote 0x%0h",
                    env.node[nd].label,
                    q.qid,
                    line[CFG_BITS-1:0],
                    want[CFG_BITS-1:0])
            ));
            n_reads++;
            if (busy_now) n_busy++;
          end
        end
      end
    join
    info($sformatf(
         "debug window: %0d context line reads, %0d of them under traffic, the longest %0d cycles",
         n_reads,
         n_busy,
         worst
         ));
    void'(check(
        n_busy >= conns.size(),
        $sformatf(
            "debug window: %0d reads under traffic, at least one per connection", n_busy)
    ));
  endtask

  virtual task body();
    bit [31:0] d;
    info($sformatf(
         "trace %s: %0d connections x %0d messages up to %0d bytes", mode, n_qps, n_msgs, max_len));
    setup_traffic();
    trd(0, R_DEPTH, d);
    depth = d;
    void'(check(
        d == SPEC_DEPTH,
        $sformatf(
            "TRC_DEPTH reads %0d, the chapter gives %0d for %s",
            d,
            SPEC_DEPTH,
            omr_tb_cfg_pkg::CFG_NAME)
    ));
    if (depth == 0 || depth > 65536) depth = SPEC_DEPTH;
    case (mode)
      "trig":   mode_trig();
      "filter": mode_filter();
      "wrap":   mode_wrap();
      "busy":   mode_busy();
      "dbg":    mode_dbg();
      default:  error({"+mode: unknown mode ", mode});
    endcase
    finish_e2e();
  endtask
endclass
