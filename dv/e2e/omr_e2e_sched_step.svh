// omr_e2e_sched_step (+test=sched_step): the scheduler's freeze and single step on A
// (Doorbell scheduler chapter, Registers CTRL/STATUS/LAST_DSP/DSP_COUNT, Deficit round-robin),
// every transfer also checked by the scoreboard against the reference model. Four QPs on A,
// two in class 0 and two in class 1, burst 1 (one packet per service), quanta far above the
// bytes of the test, two single-packet Writes each. With CTRL[0] (freeze) set the doorbells
// are rung (class 0 and 1 alternately); while frozen no dispatch happens and A sends nothing.
// Then each write of CTRL[1] must give exactly one dispatch (DSP_COUNT + 1, STATUS[2] clear,
// one data frame of that queue when it has work, none otherwise); the test waits for the
// service's report (STATUS[15:8] back to 0) and the packet's ACK before the next step. Each
// decision is checked against a model of the chapter's rules (Table operations, Deficit
// round-robin): FIFO order within a class, re-enqueue at the report while work is left, the
// ACK's progress kick (Requester retransmission chapter) changing nothing (it serves only a
// queue parked on its window, which no queue of this test is: its windows never fill), and
// the class in turn keeping the turn while it has queues waiting. Which class holds the turn at the first step is not given by the
// chapter (it depends on the services before the freeze): the test takes it from the first
// step. Steps run until the model has every queue idle; further steps with nothing queued
// must dispatch nothing. The decisions are also read back as the trace's dispatch records
// (source 6), whose producer index must be the doorbell value rung. Then CTRL 0 and the
// traffic drains.
// Plusargs: +steps_extra=N [2] steps with nothing queued (each must dispatch nothing).
class omr_e2e_sched_step extends omr_e2e_trace;
  localparam bit [11:0] S_CTRL = 12'h000;
  localparam bit [11:0] S_STATUS = 12'h004;
  localparam bit [11:0] S_QUANTUM = 12'h010;
  localparam bit [11:0] S_DEFICIT = 12'h020;
  localparam bit [11:0] S_LAST_DSP = 12'h050;
  localparam bit [11:0] S_DSP_COUNT = 12'h054;
  localparam int unsigned QUANTUM = 1_000_000;
  localparam int unsigned PER_Q = 2;

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    env.node[0].fw.sched_burst = 1;
  endfunction

  task swr(bit [11:0] off, bit [31:0] d);
    env.node[0].fw.wr(`OMR_RB_SCHED | 24'(off), d);
  endtask

  task srd(bit [11:0] off, output bit [31:0] d);
    env.node[0].fw.rd(`OMR_RB_SCHED | 24'(off), d);
  endtask

  // Local QID of A whose frames go to B's queue dqpn (-1 if none).
  function int qid_of_frame(omr_frame f);
    omr_pkt p = omr_wire::parse(f.data);
    if (!p.is_transport || !is_req(p.opcode)) return -1;
    if (!peer_to_local[0].exists(32'(p.dqpn[23:0]))) return -1;
    return int'(peer_to_local[0][32'(p.dqpn[23:0])]);
  endfunction

  virtual task body();
    omr_cq                   cq;
    omr_wqe                  w;
    omr_ref_msg              m;
    bit               [31:0] v;
    bit               [31:0] st;
    bit               [31:0] cnt0;
    bit               [31:0] cnt;
    omr_frame                fl                                      [$];
    int unsigned             qid_w = omr_tb_cfg_pkg::QID_W;
    int unsigned             cls_q                                   [2]            [$];
    int unsigned             exp_q                                   [$];
    int unsigned             exp_c                                   [$];
    int unsigned             first_cls;
    int unsigned             n_steps;
    int unsigned             n_extra = plusarg_int("steps_extra", 2);
    int unsigned             waited;
    int                      fq;
    omr_e2e_trace_rec        recs                                    [$];
    bit               [31:0] lost;
    bit               [31:0] ttime;
    int unsigned             tpos;
    bit                      nowrap;
    int unsigned             k;
    int unsigned             s;
    int unsigned             turn;
    int unsigned             m_ci                                    [int unsigned];
    int unsigned             m_pi                                    [int unsigned];
    bit                      m_idle                                  [int unsigned];
    int unsigned             m_fifo                                  [2]            [$];
    bit               [15:0] exp_pi                                  [$];
    info("scheduler freeze and single step: 4 queues on A (classes 0, 0, 1, 1), burst 1");
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 10, 1'b1, cq);
      make_cq(i, 1, 10, 1'b1, cq);
    end
    connect(4, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    foreach (conns[c]) begin
      peer_to_local[0][conns[c].qp[1].qid] = conns[c].qp[0].qid;
      peer_to_local[1][conns[c].qp[0].qid] = conns[c].qp[1].qid;
    end
    make_regions(0, 1, 65536, 0, 0);
    make_regions(1, 0, 0, 1, 65536);
    trd(0, R_DEPTH, v);
    depth = (v == 0 || v > 65536) ? SPEC_DEPTH : v;
    // Classes: connections 0 and 1 in class 0, 2 and 3 in class 1 (queue table writes; each
    // enable dispatches the queue once with no work, before the freeze).
    foreach (conns[c]) begin
      int unsigned cl = (c < 2) ? 0 : 1;
      env.node[0].fw.sched_queue_setup(conns[c].qp[0].qid, cl);
      q_class[0][conns[c].qp[0].qid] = cl;
      cls_q[cl].push_back(conns[c].qp[0].qid);
    end
    for (int i = 0; i < 4; i++) swr(S_QUANTUM + 12'(4 * i), QUANTUM);
    env.enable();
    env.wait_core(500);
    // Freeze; the trace records dispatches only from here.
    swr(S_CTRL, 32'h1);
    srd(S_STATUS, st);
    void'(check(
        st[1] && !st[2] && st[15:8] == 0,
        $sformatf(
            "scheduler STATUS 0x%08h after freeze: frozen, no step pending, none outstanding", st)
    ));
    arm(0, 8'h40, 0, 0, 0, 0, 1'b0, 0, depth - 1, 0);
    srd(S_DSP_COUNT, cnt0);
    snap_frames();
    fl.delete();
    // Doorbells while frozen, classes alternating: 0, 2, 1, 3 (connection order).
    for (int j = 0; j < 4; j++) begin
      int unsigned c = (j == 0) ? 0 : (j == 1) ? 2 : (j == 2) ? 1 : 3;
      for (int unsigned n = 0; n < PER_Q; n++) begin
        w = write_wqe(conns[c], 0, 1'b0, rng.range(64, 800), 1, 1'b0);
        w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
        post(conns[c], 0, w, 1'b0, m);
      end
      ring_db(conns[c]);
    end
    env.wait_core(2000);
    srd(S_DSP_COUNT, cnt);
    void'(check(
        cnt == cnt0,
        $sformatf(
            "frozen with 4 queues rung: DSP_COUNT %0d, %0d before the doorbells", cnt, cnt0)
    ));
    drain(tx[0], fl);
    k = 0;
    foreach (fl[i]) if (qid_of_frame(fl[i]) >= 0) k++;
    void'(check(k == 0, $sformatf("frozen: A sent %0d data frames", k)));
    srd(S_STATUS, st);
    void'(check(st[1] && st[15:8] == 0, $sformatf("STATUS 0x%08h while frozen", st)));
    // Steps, against a model of the chapter's rules (Table operations): per queue idle,
    // queued or in service, its consumer index (one WQE per service at burst 1). A service
    // with work sends one packet and reports BURST (NO_WORK when nothing was left); the report
    // re-enqueues the queue at the tail when the consumer index differs from the producer
    // index, else it goes idle. The ACK of the packet is a progress kick of requester
    // retransmission: it is dropped for an idle queue, and the progress kick bit it sets on an
    // active one keeps only a window-full report from parking the queue, so it changes
    // nothing here. The class in turn keeps it while it has queues waiting; else the turn
    // passes to the next class with queues waiting.
    foreach (conns[c]) begin
      int unsigned q = conns[c].qp[0].qid;
      m_ci[q]   = 0;
      m_pi[q]   = PER_Q;
    end
    for (int t = 0; t < 2; t++) foreach (cls_q[t][i]) m_fifo[t].push_back(cls_q[t][i]);
    turn = 0;
    s    = 0;
    while (s < 64) begin
      int          pc;
      int unsigned pq;
      bit          work;
      bit          ack_first;
      bit          got_ack;
      // The prediction.
      if (s == 0) begin
        // The class holding the turn at the first step is taken from it (see the header).
        pc = -1;
      end else begin
        pc = -1;
        for (int t = 0; t < 4; t++)
        if (pc < 0 && m_fifo[(turn+t)%2].size() != 0) pc = (turn + t) % 2;
        if (pc < 0) break;
      end
      env.wd.set_note($sformatf("single step %0d", s));
      swr(S_CTRL, 32'h3);
      waited = 0;
      do begin
        srd(S_STATUS, st);
        waited++;
      end while (st[2] && waited < 100);
      void'(check(
          !st[2], $sformatf("step %0d: STATUS[2] clear after the dispatch (0x%08h)", s, st)
      ));
      srd(S_DSP_COUNT, cnt);
      void'(check(
          cnt == cnt0 + 32'(s + 1),
          $sformatf(
              "step %0d: DSP_COUNT %0d, exactly one dispatch expected (%0d)",
              s,
              cnt,
              cnt0 + 32'(s + 1))
      ));
      srd(S_LAST_DSP, v);
      if (s == 0) begin
        first_cls = (v >> qid_w) & 3;
        info($sformatf("first step: class %0d holds the turn", first_cls));
        void'(check(first_cls <= 1, $sformatf("first step dispatched class %0d", first_cls)));
        pc = int'(first_cls & 1);
      end
      turn = pc;
      pq   = m_fifo[pc].pop_front();
      // The turn passes at once when the class has no other queue waiting.
      if (m_fifo[pc].size() == 0 && m_fifo[1-pc].size() != 0) turn = 1 - pc;
      exp_q.push_back(pq);
      exp_c.push_back(pc);
      exp_pi.push_back(db_pi[0][pq][$]);
      void'(check(
          v[31] && (v & ((1 << qid_w) - 1)) == pq && ((v >> qid_w) & 3) == pc,
          $sformatf(
              "step %0d: LAST_DSP 0x%08h, queue %0d class %0d expected", s, v, pq, pc)
      ));
      if ((v & ((1 << qid_w) - 1)) != pq) begin
        error($sformatf("step %0d: the model and the scheduler part; steps stop here", s));
        break;
      end
      work   = m_ci[pq] != m_pi[pq];
      // The service: one data frame of that queue when it has work, none otherwise.
      waited = 0;
      fq     = -1;
      while (work && fq < 0 && waited < 20000) begin
        omr_frame f;
        if (tx[0].try_get(f)) fq = qid_of_frame(f);
        else begin
          env.wait_core(1);
          waited++;
        end
      end
      if (work)
        void'(check(
            fq == int'(pq),
            $sformatf(
                "step %0d: the data frame sent is of queue %0d, expected %0d", s, fq, pq)
        ));
      // The report (none outstanding); whether the ACK came in before it.
      ack_first = 1'b0;
      got_ack   = 1'b0;
      waited    = 0;
      do begin
        omr_frame f;
        if (rx[0].try_get(f)) got_ack = 1'b1;
        srd(S_STATUS, st);
        if (st[15:8] != 0 && got_ack) ack_first = 1'b1;
        env.wait_core(5);
        waited += 15;
      end while (st[15:8] != 0 && waited < 20000);
      void'(check(st[15:8] == 0, $sformatf("step %0d: service reported (STATUS 0x%08h)", s, st)));
      // The model: the service and its report (the ACK's progress kick changes nothing).
      if (work) m_ci[pq]++;
      if (m_ci[pq] != m_pi[pq]) begin
        m_fifo[pc].push_back(pq);
      end else begin
        m_idle[pq] = 1'b1;
      end
      if (work && !ack_first) begin
        waited = 0;
        while (!got_ack && waited < 20000) begin
          omr_frame f;
          if (rx[0].try_get(f)) got_ack = 1'b1;
          else begin
            env.wait_core(1);
            waited++;
          end
        end
        void'(check(got_ack, $sformatf("step %0d: the ACK of queue %0d's packet came", s, pq)));
      end
      env.wait_core(300);
      k = 0;
      begin
        omr_frame f;
        while (tx[0].try_get(f)) if (qid_of_frame(f) >= 0) k++;
      end
      void'(check(k == 0, $sformatf("step %0d: %0d further data frames in one step", s, k)));
      s++;
    end
    n_steps = s;
    info($sformatf("%0d single steps until every queue was idle", n_steps));
    void'(check(
        n_steps >= 4 * PER_Q && m_idle.size() == 4,
        $sformatf(
            "%0d steps, %0d queues idle at the end (every WQE served)", n_steps, m_idle.size())
    ));
    // Steps with nothing queued: no dispatch.
    for (int unsigned e = 0; e < n_extra; e++) begin
      swr(S_CTRL, 32'h3);
      env.wait_core(500);
      srd(S_DSP_COUNT, cnt);
      void'(check(
          cnt == cnt0 + 32'(n_steps),
          $sformatf(
              "step with nothing queued: DSP_COUNT %0d, expected %0d", cnt, cnt0 + 32'(n_steps))
      ));
    end
    for (int i = 0; i < 4; i++) begin
      srd(S_DEFICIT + 12'(4 * i), v);
      info($sformatf("DEFICIT%0d %0d after the steps", i, $signed(v)));
    end
    // The trace's dispatch records: the same sequence, with the doorbell values.
    twr(0, R_CTRL, 32'h2);
    wait_done(0, 2000, st);
    read_trace(0, depth - 1, 0, 1'b0, recs, lost, ttime, tpos, nowrap);
    void'(check(
        recs.size() == n_steps,
        $sformatf(
            "trace: %0d dispatch records for %0d steps", recs.size(), n_steps)
    ));
    foreach (recs[r]) begin
      if (r >= exp_q.size()) break;
      void'(check(
          recs[r].src == 3'(SRC_DSP) && recs[r].qpn == 24'(exp_q[r]) &&
                  recs[r].opc == 8'(exp_c[r]) && recs[r].infow[31:24] == 8'd1 &&
                  recs[r].infow[15:0] == exp_pi[r],
          $sformatf(
              "trace dispatch %0d: %s, expected queue %0d class %0d burst 1 index %0d",
              r,
              recs[r].convert2string(),
              exp_q[r],
              exp_c[r],
              exp_pi[r])
      ));
    end
    swr(S_CTRL, 32'h0);
    drain_traffic("after the single steps");
    finish_e2e();
  endtask
endclass
