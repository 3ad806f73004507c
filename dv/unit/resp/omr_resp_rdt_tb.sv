// Unit test of omr_resp_rdt (responder read-request table), from the Responder chapter,
// section Read requests (Table, Window, Jobs and service order). Written with the design, so
// it is not an independent test: its purpose is stimulus for the bound checker
// omr_resp_rdt_chk, whose model of every queue's list checks each decision, the forwarded
// queue-table rows and each duplicate's walk. Random new Reads (PSNs increasing per queue,
// random PSN counts and depths), duplicates of recent and of forgotten Reads and of PSNs just
// after a Read (some of which carried no Read), RQ flushes
// (also of raw queues, above NUM_QP), phases on one or two hot queues so that operations of a
// queue come back to back, and a generator model that takes jobs, reads their entries, puts
// some back after a burst and reports them done after random delays, with random readies on
// the job, done and refusal channels, and tail NAKs (omr_resp_nakq's slots) for random queues.
// Checked here:
//   - every request has exactly one outcome (accepted, replayed, dropped or refused; a flush
//     none), and refusals reach the refusal output in decision order with the request's PSN;
//   - directed duplicates of known outcome (Window): on a queue of depth 1 whose Reads cross
//     the PSN wrap, copies of a recycled Read (PSNs numerically above and below the holding
//     Read's, and the queue's first Read) sent right after the recycling Read are dropped, a
//     copy of the held Read is replayed and a PSN after it is refused; on a queue below its
//     depth a PSN before every Read it was sent is dropped and one after its newest is refused;
//   - the random phases reach a duplicate dropped before its queue's oldest live entry and a
//     duplicate refused on a queue with a live entry;
//   - the generator never holds two jobs of one queue; a job's entry row names its queue and a
//     Read the bench sent on it, and a replay's offset is inside that Read (not checked for a
//     job the table abandoned: m_job_stale at its take, or m_abn while held; the model then
//     reports it done at once, as the generator does);
//   - where the table holds every queue's depth, recycles that abandon replays happen (a queue
//     at its depth whose oldest entry has only replays outstanding): the Window rule's case;
//   - at the end every job is done and nothing is left in the run FIFO;
//   - every tail NAK gets one outcome (sent now, dropped, or its deferred job's turn), some
//     become deferred jobs, and with more queues than entries some are sent now;
//   - in a phase of new Reads offered back to back, with the generator and the refusal output
//     always ready, the table takes at least 0.85 operations (requests and done reports) per
//     cycle (one per cycle by design; the first cycles of the phase are counted).
`ifndef TB_ENTRIES
`define TB_ENTRIES 16
`endif
`ifndef TB_NUM_QP
`define TB_NUM_QP 8
`endif
module omr_resp_rdt_tb;
  localparam int ENTRIES = `TB_ENTRIES;
  localparam int NUM_QP = `TB_NUM_QP;
  localparam int QID_W = $clog2(NUM_QP) + 1;
  localparam int IW = $clog2(ENTRIES);
  localparam int BW = 339 + QID_W;
  localparam int OPS = 20000;
  localparam int MAX_CYCLES = 2000000;

  `include "unit/common/omr_unit_tb.svh"

  logic             clk = 1'b0;
  logic             rst;
  logic             s_rq_valid;
  logic             s_rq_ready;
  logic             s_rq_dup;
  logic             s_rq_flush;
  logic [QID_W-1:0] s_rq_qid;
  logic [     23:0] s_rq_psn;
  logic [     23:0] s_rq_npsn;
  logic [      3:0] s_rq_depth;
  logic             s_dn_valid;
  logic             s_dn_ready;
  logic [   IW-1:0] s_dn_idx;
  logic [QID_W-1:0] s_dn_qid;
  logic             s_dn_rf;
  logic             s_tn_valid;
  logic             s_tn_ready;
  logic [QID_W-1:0] s_tn_qid;
  logic [      1:0] s_tn_slot;
  logic             m_tnd_valid;
  logic [      1:0] m_tnd_slot;
  logic             m_tnd_send;
  logic             m_tnj_valid;
  logic [      1:0] m_tnj_slot;
  logic             m_nak_valid;
  logic             m_nak_ready;
  logic [QID_W-1:0] m_nak_qid;
  logic [     23:0] m_nak_psn;
  logic [     23:0] m_nak_msn;
  logic [    143:0] m_nak_cxa;
  logic             m_nak_hd;
  logic             m_job_valid;
  logic             m_job_ready;
  logic [   IW-1:0] m_job_idx;
  logic [     23:0] m_job_off;
  logic             m_job_rf;
  logic             m_job_stale;
  logic             m_abn_valid;
  logic [   IW-1:0] m_abn_idx;
  logic             s_rot_valid;
  logic             s_rot_ready;
  logic [   IW-1:0] s_rot_idx;
  logic [     23:0] s_rot_off;
  logic             rd_en;
  logic [   IW-1:0] rd_idx;
  logic [   BW-1:0] rd_data;
  logic [     47:0] rd_rfd;
  logic             init_done;
  logic             ev_accept;
  logic             ev_replay;
  logic             ev_refuse;
  logic             ev_dup_drop;
  logic             ev_recycle;
  logic             ev_stall;

  omr_resp_rdt #(
      .QID_W  (QID_W),
      .NUM_QP (NUM_QP),
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .s_rq_valid (s_rq_valid),
      .s_rq_ready (s_rq_ready),
      .s_rq_dup   (s_rq_dup),
      .s_rq_flush (s_rq_flush),
      .s_rq_qid   (s_rq_qid),
      .s_rq_psn   (s_rq_psn),
      .s_rq_npsn  (s_rq_npsn),
      .s_rq_va    (64'(s_rq_psn) << 8),
      .s_rq_rkey  (32'h1234),
      .s_rq_len   (32'(s_rq_npsn) << 8),
      .s_rq_pd    (16'd1),
      .s_rq_mtu   (3'd0),
      .s_rq_depth (s_rq_depth),
      .s_rq_msn   (24'(s_rq_qid)),
      .s_rq_cxa   (144'd0),
      .s_dn_valid (s_dn_valid),
      .s_dn_ready (s_dn_ready),
      .s_dn_idx   (s_dn_idx),
      .s_dn_qid   (s_dn_qid),
      .s_dn_rf    (s_dn_rf),
      .s_tn_valid (s_tn_valid),
      .s_tn_ready (s_tn_ready),
      .s_tn_qid   (s_tn_qid),
      .s_tn_slot  (s_tn_slot),
      .m_tnd_valid(m_tnd_valid),
      .m_tnd_slot (m_tnd_slot),
      .m_tnd_send (m_tnd_send),
      .m_tnj_valid(m_tnj_valid),
      .m_tnj_slot (m_tnj_slot),
      .m_nak_valid(m_nak_valid),
      .m_nak_ready(m_nak_ready),
      .m_nak_qid  (m_nak_qid),
      .m_nak_psn  (m_nak_psn),
      .m_nak_msn  (m_nak_msn),
      .m_nak_cxa  (m_nak_cxa),
      .m_nak_hd   (m_nak_hd),
      .m_job_valid(m_job_valid),
      .m_job_ready(m_job_ready),
      .m_job_idx  (m_job_idx),
      .m_job_off  (m_job_off),
      .m_job_rf   (m_job_rf),
      .m_job_stale(m_job_stale),
      .m_abn_valid(m_abn_valid),
      .m_abn_idx  (m_abn_idx),
      .s_rot_valid(s_rot_valid),
      .s_rot_ready(s_rot_ready),
      .s_rot_idx  (s_rot_idx),
      .s_rot_off  (s_rot_off),
      .rd_en      (rd_en),
      .rd_idx     (rd_idx),
      .rd_data    (rd_data),
      .rd_rfd     (rd_rfd),
      .init_done  (init_done),
      .ev_accept  (ev_accept),
      .ev_replay  (ev_replay),
      .ev_refuse  (ev_refuse),
      .ev_dup_drop(ev_dup_drop),
      .ev_recycle (ev_recycle),
      .ev_stall   (ev_stall)
  );

  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ----------------------------------------------------------------------------------------
  // Requests
  // ----------------------------------------------------------------------------------------
  typedef struct {
    int unsigned first;
    int unsigned npsn;
  } rd_t;
  rd_t         sent            [int unsigned][$];
  int unsigned next_psn        [NUM_QP];
  int unsigned depth           [NUM_QP];
  int unsigned n_req = 0;
  int unsigned n_flush = 0;
  int unsigned n_out = 0;
  int unsigned hot_q = 0;
  int unsigned hot_pct = 0;
  int unsigned nak_exp         [     $];
  int unsigned refuse_psn      [     $];
  int unsigned rq_gap_pct = 30;

  task automatic send_req(bit dup, bit flush, int unsigned q, int unsigned psn, int unsigned n);
    s_rq_valid <= 1'b1;
    s_rq_dup   <= dup;
    s_rq_flush <= flush;
    s_rq_qid   <= QID_W'(q);
    s_rq_psn   <= 24'(psn);
    s_rq_npsn  <= 24'(n);
    s_rq_depth <= (q < NUM_QP) ? 4'(depth[q]) : 4'd0;
    @(posedge clk);
    while (!s_rq_ready) @(posedge clk);
    // s_rq_valid stays high for a request that follows at once (the caller lowers it before a
    // gap).
    if (flush) n_flush++;
    else n_req++;
  endtask

  task automatic one_req();
    int unsigned q = tb_chance(hot_pct) ? hot_q : tb_range(0, NUM_QP - 1);
    int unsigned k;
    int unsigned n;
    if (tb_chance(2)) begin
      send_req(1'b0, 1'b1, tb_chance(30) ? NUM_QP + tb_range(0, NUM_QP - 1) : q, 0, 0);
    end else if (tb_chance(30) && sent.exists(q) && sent[q].size() != 0) begin
      k = tb_range(0, sent[q].size() - 1);
      if (tb_chance(80) && sent[q].size() > 20)
        k = tb_range(sent[q].size() - 20, sent[q].size() - 1);
      // Now and then the PSN just after the Read: the next Read's first PSN, or one that carried
      // no Read (the gap of 0 to 2 PSNs between a queue's Reads).
      if (tb_chance(8)) n = sent[q][k].npsn + tb_range(0, 1);
      else n = tb_range(0, sent[q][k].npsn - 1);
      send_req(1'b1, 1'b0, q, (sent[q][k].first + n) & 32'h00ff_ffff, 0);
    end else begin
      n = tb_chance(10) ? tb_range(1, 40) : tb_range(1, 3);
      send_req(1'b0, 1'b0, q, next_psn[q], n);
      sent[q].push_back('{first: next_psn[q], npsn: n});
      next_psn[q] = (next_psn[q] + n + tb_range(0, 2)) & 32'h00ff_ffff;
    end
    if (tb_chance(rq_gap_pct)) begin
      s_rq_valid <= 1'b0;
      repeat (tb_range(1, 6)) @(posedge clk);
    end
  endtask

  // Outcomes, and refusals in decision order; in the directed phase each request's outcome in
  // order (O_*).
  localparam int O_ACCEPT = 0;
  localparam int O_REPLAY = 1;
  localparam int O_DROP = 2;
  localparam int O_REFUSE = 3;
  int unsigned n_ev             [6];
  int unsigned n_ops = 0;
  int unsigned n_dup_before = 0;
  int unsigned n_dup_refuse = 0;
  bit          dir_on = 1'b0;
  int          dir_out          [$];
  int unsigned nak_rdy_pct = 60;
  always @(posedge clk) begin
    if (!rst) begin
      n_ev[0] += int'(ev_accept);
      n_ev[1] += int'(ev_recycle);
      n_ev[2] += int'(ev_replay);
      n_ev[3] += int'(ev_dup_drop);
      n_ev[4] += int'(ev_refuse);
      n_ev[5] += int'(ev_refuse && u_dut.u_rfj);
      n_ops += int'(u_dut.d_go);
      n_out += int'(ev_accept) + int'(ev_replay) + int'(ev_refuse) + int'(ev_dup_drop);
      if (ev_refuse) refuse_psn.push_back(int'(u_dut.op_psn_reg));
      // A duplicate dropped with no matching entry, and one refused on a queue with a live
      // entry (the table's D state, read for the count only).
      n_dup_before += int'(ev_dup_drop && !u_dut.w_hit_reg);
      n_dup_refuse += int'(ev_refuse && u_dut.op_kind_reg == 2'd1 && u_dut.q_live != 5'd0);
      if (dir_on && (ev_accept || ev_replay || ev_dup_drop || ev_refuse))
        dir_out.push_back(
            ev_accept ? O_ACCEPT : ev_replay ? O_REPLAY : ev_dup_drop ? O_DROP : O_REFUSE);
      if (m_nak_valid && m_nak_ready) begin
        if (refuse_psn.size() == 0) tb_fail("refusal output without a refusal");
        else if (int'(m_nak_psn) != refuse_psn[0])
          tb_fail($sformatf(
                  "refusal of PSN 0x%06h out of order (expected 0x%06h)", m_nak_psn, refuse_psn[0]
                  ));
        else void'(refuse_psn.pop_front());
      end
    end
  end

  // ----------------------------------------------------------------------------------------
  // Generator model
  // ----------------------------------------------------------------------------------------
  typedef struct {
    int unsigned     idx;
    int unsigned     off;
    bit              rf;
    bit              stale;
    int unsigned     qid;
    int unsigned     npsn;
    longint unsigned t;
  } job_t;
  job_t        held             [$];
  bit          take_d;
  job_t        take_j;
  int unsigned job_rdy_pct = 70;
  int unsigned n_jobs = 0;
  int unsigned n_done = 0;
  int unsigned n_abn = 0;
  int unsigned n_stale = 0;

  assign rd_en  = m_job_valid && m_job_ready;
  assign rd_idx = m_job_idx;

  always @(posedge clk) begin
    if (rst) begin
      m_job_ready <= 1'b0;
      take_d      <= 1'b0;
      held.delete();
    end else begin
      m_job_ready <= tb_chance(job_rdy_pct);
      take_d      <= m_job_valid && m_job_ready;
      // Abandoned replays: held jobs of the entry end at once (the next packet is not issued).
      if (m_abn_valid) begin
        n_abn++;
        foreach (held[i])
        if (held[i].idx == 32'(m_abn_idx) && !held[i].rf) begin
          held[i].stale = 1'b1;
          held[i].t     = cycle;
        end
        if (take_d && take_j.idx == 32'(m_abn_idx) && !take_j.rf) take_j.stale = 1'b1;
      end
      if (take_d) begin
        automatic int unsigned q = int'(rd_data[BW-1-:QID_W]);
        automatic int unsigned f = int'(rd_data[BW-QID_W-1-:24]);
        automatic bit          found = 1'b0;
        take_j.qid = q;
        take_j.t   = take_j.stale ? cycle : cycle + 64'(tb_range(1, 40));
        n_stale += int'(take_j.stale);
        foreach (held[i]) if (held[i].qid == q) tb_fail($sformatf("two jobs of queue %0d", q));
        if (sent.exists(q))
          foreach (sent[q][k]) begin
            if (sent[q][k].first == f && take_j.off < sent[q][k].npsn) begin
              found       = 1'b1;
              take_j.npsn = sent[q][k].npsn;
            end
          end
        if (!found && !take_j.rf && !take_j.stale)
          tb_fail($sformatf(
                  "job of entry %0d (queue %0d, PSN 0x%06h + %0d) matches no Read",
                  take_j.idx,
                  q,
                  f,
                  take_j.off
                  ));
        held.push_back(take_j);
      end
      // Taken after the previous job's entry row was used above.
      if (m_job_valid && m_job_ready) begin
        take_j.idx   = 32'(m_job_idx);
        take_j.off   = 32'(m_job_off);
        take_j.rf    = m_job_rf;
        take_j.stale = m_job_stale;
        n_jobs++;
      end
    end
  end

  // Done reports and put-backs, one at a time, held until taken.
  initial begin
    s_dn_valid  = 1'b0;
    s_rot_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst && held.size() != 0 && held[0].t <= cycle) begin
        automatic job_t j = held.pop_front();
        if (!j.rf && !j.stale && j.off + 1 < j.npsn && tb_chance(20)) begin
          s_rot_valid <= 1'b1;
          s_rot_idx   <= IW'(j.idx);
          s_rot_off   <= 24'(j.off + 1);
          @(posedge clk);
          while (!s_rot_ready) @(posedge clk);
          s_rot_valid <= 1'b0;
        end else begin
          s_dn_valid <= 1'b1;
          s_dn_idx   <= IW'(j.idx);
          s_dn_qid   <= QID_W'(j.qid);
          s_dn_rf    <= j.rf;
          @(posedge clk);
          while (!s_dn_ready) @(posedge clk);
          s_dn_valid <= 1'b0;
          n_done++;
        end
      end else if (held.size() > 1 && tb_chance(30)) begin
        // Serve another job first: rotate the list.
        held.push_back(held.pop_front());
      end
    end
  end

  always @(posedge clk) m_nak_ready <= rst ? 1'b0 : tb_chance(nak_rdy_pct);

  // ----------------------------------------------------------------------------------------
  // Tail NAKs (omr_resp_nakq's slots): now and then one for a random queue in a free slot;
  // each must get exactly one outcome (sent now, dropped, or its job's turn), and a job's turn
  // only for a queue that held an entry. The bound checker checks each decision against its
  // model of the queue.
  // ----------------------------------------------------------------------------------------
  bit          tn_busy      [4];
  int unsigned tn_q         [4];
  int unsigned n_tn = 0;
  int unsigned n_tn_out     [3];
  bit          tn_on = 1'b0;

  always @(posedge clk) begin
    if (!rst) begin
      if (m_tnd_valid) begin
        if (!tn_busy[m_tnd_slot]) tb_fail($sformatf("decision for idle slot %0d", m_tnd_slot));
        tn_busy[m_tnd_slot] <= 1'b0;
        n_tn_out[m_tnd_send?0 : 1]++;
      end
      if (m_tnj_valid) begin
        if (!tn_busy[m_tnj_slot]) tb_fail($sformatf("job turn for idle slot %0d", m_tnj_slot));
        if (m_tnd_valid && m_tnd_slot == m_tnj_slot)
          tb_fail($sformatf("slot %0d decided and turned in one cycle", m_tnj_slot));
        tn_busy[m_tnj_slot] <= 1'b0;
        n_tn_out[2]++;
      end
    end
  end

  initial begin
    s_tn_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst && tn_on && tb_chance(3)) begin
        automatic int k = -1;
        for (int i = 0; i < 4; i++) if (!tn_busy[i] && k < 0) k = i;
        if (k >= 0) begin
          automatic int unsigned q = tb_chance(hot_pct) ? hot_q : tb_range(0, NUM_QP - 1);
          tn_busy[k] = 1'b1;
          tn_q[k]    = q;
          s_tn_valid <= 1'b1;
          s_tn_qid   <= QID_W'(q);
          s_tn_slot  <= 2'(k);
          @(posedge clk);
          while (!s_tn_ready) @(posedge clk);
          s_tn_valid <= 1'b0;
          n_tn++;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------------------
  // Directed requests of known outcome
  // ----------------------------------------------------------------------------------------
  // Waits until the generator model holds no job and none is offered or in the table's D.
  task automatic drain_jobs();
    int unsigned quiet = 0;
    while (quiet < 50) begin
      @(posedge clk);
      if (held.size() == 0 && !m_job_valid && !s_dn_valid && !s_rot_valid && !u_dut.d_v_reg)
        quiet++;
      else quiet = 0;
    end
  endtask

  task automatic dir_req(bit dup, int unsigned q, int unsigned psn, int unsigned n, int want,
                         string what);
    int unsigned k0 = dir_out.size();
    send_req(dup, 1'b0, q, psn & 32'h00ff_ffff, n);
    s_rq_valid <= 1'b0;
    if (!dup) begin
      sent[q].push_back('{first: psn & 32'h00ff_ffff, npsn: n});
      next_psn[q] = (psn + n) & 32'h00ff_ffff;
    end
    while (dir_out.size() == k0) @(posedge clk);
    if (dir_out[k0] != want)
      tb_fail($sformatf(
              "%s (queue %0d, PSN 0x%06h): outcome %0d, expected %0d",
              what,
              q,
              psn & 32'h00ff_ffff,
              dir_out[k0],
              want
              ));
  endtask

  // Queue 0 has depth 1 and its Reads start at 0xfffff0, so that its two Reads of the
  // throughput phase and R1 below are before the PSN wrap and R2 after it; queue 1 has depth 4
  // and holds fewer entries than that (two Reads sent at most).
  task automatic directed();
    int unsigned s1;
    drain_jobs();
    dir_on = 1'b1;
    s1     = sent[1][0].first;
    dir_req(1'b0, 0, 32'h00ff_fffe, 3, O_ACCEPT, "R1 (0xfffffe..0x000000) recycles R0");
    drain_jobs();
    dir_req(1'b0, 0, 32'h0000_0001, 2, O_ACCEPT, "R2 recycles R1 at depth 1");
    // Right behind R2, its job still queued or in service.
    dir_req(1'b1, 0, 32'h00ff_ffff, 0, O_DROP, "copy of R1, PSN above R2's");
    dir_req(1'b1, 0, 32'h0000_0000, 0, O_DROP, "copy of R1's last PSN, after the wrap");
    dir_req(1'b1, 0, 32'h00ff_fff0, 0, O_DROP, "copy of the queue's first Read");
    dir_req(1'b1, 0, 32'h0000_0002, 0, O_REPLAY, "copy of R2");
    dir_req(1'b1, 1, s1 - 5, 0, O_DROP, "below depth: PSN before every Read of the queue");
    dir_req(1'b1, 1, next_psn[1], 0, O_REFUSE, "below depth: PSN after the newest Read");
    dir_req(1'b1, 0, 32'h0000_0003, 0, O_REFUSE, "PSN after R2, the queue's only entry");
    dir_on = 1'b0;
    drain_jobs();
  endtask

  // ----------------------------------------------------------------------------------------
  // Test
  // ----------------------------------------------------------------------------------------
  initial begin
    int unsigned c0;
    int unsigned o0;
    tb_init_seed();
    s_rq_valid = 1'b0;
    s_rq_dup   = 1'b0;
    s_rq_flush = 1'b0;
    rst        = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    for (int q = 0; q < NUM_QP; q++) begin
      next_psn[q] = tb_range(0, 32'h00ff_ffff);
      depth[q]    = tb_chance(20) ? 0 : tb_range(1, 6);
    end
    next_psn[0] = 32'h00ff_fff0;
    depth[0]    = 1;
    depth[1]    = 4;
    while (!init_done) @(posedge clk);
    // Throughput: new Reads to idle queues, generator and refusal output always ready.
    job_rdy_pct = 100;
    rq_gap_pct  = 0;
    c0          = int'(cycle);
    o0          = n_ops;
    nak_rdy_pct = 100;
    for (int i = 0; i < 2 * NUM_QP; i++) begin
      automatic int unsigned q = i % NUM_QP;
      send_req(1'b0, 1'b0, q, next_psn[q], 1);
      sent[q].push_back('{first: next_psn[q], npsn: 1});
      next_psn[q] = (next_psn[q] + 1) & 32'h00ff_ffff;
    end
    s_rq_valid <= 1'b0;
    repeat (4) @(posedge clk);
    $display("MEASURE rdt_ops_per_cycle %0.3f (%0d operations in %0d cycles)",
             real'(n_ops - o0) / real'(int'(cycle) - c0 - 4), n_ops - o0, int'(cycle) - c0 - 4);
    if (20 * (n_ops - o0) < 17 * (int'(cycle) - c0 - 4))
      tb_fail("fewer than 0.85 operations per cycle with requests offered back to back");
    directed();
    nak_rdy_pct = 60;
    job_rdy_pct = 70;
    rq_gap_pct  = 30;
    tn_on       = 1'b1;
    // Random phases: hot queues, then spread.
    for (int p = 0; p < OPS / 500; p++) begin
      hot_q       = tb_range(0, NUM_QP - 1);
      hot_pct     = (p % 3 == 0) ? 0 : tb_range(50, 95);
      job_rdy_pct = tb_range(20, 100);
      for (int i = 0; i < 500; i++) one_req();
    end
    s_rq_valid <= 1'b0;
    tn_on       = 1'b0;
    // Drain: every job done, nothing left.
    job_rdy_pct = 100;
    repeat (20000) begin
      @(posedge clk);
      if (n_jobs == n_done && held.size() == 0 && !m_job_valid && refuse_psn.size() == 0 &&
          !u_dut.d_v_reg && !s_tn_valid && tn_busy ==
          '{default: 1'b0}
          )
        break;
    end
    if (n_out != n_req) tb_fail($sformatf("%0d requests, %0d outcomes", n_req, n_out));
    if (m_job_valid || held.size() != 0) tb_fail("jobs left at the end");
    if (refuse_psn.size() != 0) tb_fail("refusals not delivered");
    if (n_tn_out[0] + n_tn_out[1] + n_tn_out[2] != n_tn)
      tb_fail($sformatf("%0d tail NAKs, %0d outcomes", n_tn, n_tn_out[0] + n_tn_out[1] + n_tn_out[2]
              ));
    // A deferred job is reached in every size; a NAK sent now only where some queue never
    // gets an entry (more queues than entries: rdt_e16_q64).
    if (n_tn_out[2] == 0) tb_fail("no tail NAK became a deferred job: the bench missed the case");
    if (NUM_QP > ENTRIES && n_tn_out[0] == 0)
      tb_fail("no tail NAK sent now with more queues than entries: the bench missed the case");
    // Queues reach their depth where the table has room for every queue's depth; with more
    // queues than entries (rdt_e16_q64) the first queues hold the table and the case may not
    // arise (the checker still checks every decision against the rule).
    if (NUM_QP <= ENTRIES && n_abn == 0)
      tb_fail("no recycle abandoned a replay: the bench missed the case");
    if (n_dup_before == 0)
      tb_fail("no duplicate dropped before its queue's entries: the bench missed the case");
    if (n_dup_refuse == 0)
      tb_fail("no duplicate refused on a queue with a live entry: the bench missed the case");
    $display("requests %0d, flushes %0d, jobs %0d", n_req, n_flush, n_jobs);
    $display("accepted %0d (recycled %0d), replayed %0d, dropped %0d, refused %0d (deferred %0d)",
             n_ev[0], n_ev[1], n_ev[2], n_ev[3], n_ev[4], n_ev[5]);
    $display("tail NAKs %0d: sent now %0d, dropped %0d, deferred jobs %0d", n_tn, n_tn_out[0],
             n_tn_out[1], n_tn_out[2]);
    $display("recycles abandoning replays %0d, abandoned jobs taken %0d", n_abn, n_stale);
    $display("duplicates dropped before their queue's entries %0d, refused with a live entry %0d",
             n_dup_before, n_dup_refuse);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    tb_fail($sformatf(
            "cycle watchdog: %0d cycles; requests %0d, outcomes %0d, jobs %0d, done %0d",
            MAX_CYCLES,
            n_req,
            n_out,
            n_jobs,
            n_done
            ));
  end
endmodule
