// omr_test_base: root of the top-level tests; omr_e2e_base, which every test extends, adds the
// reference model and the scoreboard. run_test() calls configure() (knobs, before anything
// starts), starts the environment, resets both instances, runs bring-up steps 1 and 2 on
// both, then body() (the test: queues, traffic and its checks), then the environment's
// end-of-test checks and verdict. Helpers create connected QP pairs, buffers and CQs, compare
// memory and gather frames, each check counted by omr_report.
// Frames are gathered from the start on the channels tx[i] (sent by instance i) and rx[i]
// (driven into instance i).
virtual class omr_test_base extends omr_component;
  omr_env                  env;
  omr_channel #(omr_frame) tx         [2];
  omr_channel #(omr_frame) rx         [2];
  int unsigned             cqe_timeout     = 200000;

  function new(string name, omr_env env);
    super.new(name, env);
    this.env = env;
  endfunction

  // Knobs of the models and the firmware, before anything runs.
  virtual function void configure();
  endfunction

  pure virtual task body();

  task run_test();
    configure();
    for (int i = 0; i < 2; i++) begin
      tx[i] = env.node[i].mac.tx_pub.subscribe($sformatf("%s.tx%0d", name, i));
      rx[i] = env.node[i].mac.rx_pub.subscribe($sformatf("%s.rx%0d", name, i));
    end
    env.start();
    env.reset();
    env.wd.set_note("bring-up (STATUS[0], global registers)");
    env.bring_up();
    body();
    env.wd.set_note("end of test: waiting for the MAC ports to go idle");
    env.drain();
    env.finish();
  endtask

  // QP qa on A and qb on B, connected to each other, with MTU code mtu_code and first PSNs
  // psn_a (sent by A) and psn_b (sent by B); SQ completions to CQ sq_cqn, receive completions
  // to rq_cqn on each side; protection domain pd.
  task connect_qps(int unsigned qa, int unsigned qb, bit [2:0] mtu_code, bit [23:0] psn_a,
                   bit [23:0] psn_b, bit [15:0] pd, bit [15:0] sq_cqn, bit [15:0] rq_cqn,
                   output omr_qp a, output omr_qp b);
    a           = new();
    b           = new();
    a.qid       = qa;
    b.qid       = qb;
    a.mtu_code  = mtu_code;
    b.mtu_code  = mtu_code;
    a.rqpn      = 24'(qb);
    b.rqpn      = 24'(qa);
    a.rmac      = env.node[1].fw.mac;
    b.rmac      = env.node[0].fw.mac;
    a.rip       = env.node[1].fw.ip;
    b.rip       = env.node[0].fw.ip;
    a.npsn0     = psn_a;
    b.epsn0     = psn_a;
    b.npsn0     = psn_b;
    a.epsn0     = psn_b;
    a.pd        = pd;
    b.pd        = pd;
    a.sq_cqn    = sq_cqn;
    b.sq_cqn    = sq_cqn;
    a.rq_cqn    = rq_cqn;
    b.rq_cqn    = rq_cqn;
    a.udp_sport = 16'hC000 + 16'(qa);
    b.udp_sport = 16'hC000 + 16'(qb);
    env.wd.set_note($sformatf("creating QP %0d on A", qa));
    env.node[0].fw.create_qp(a);
    env.wd.set_note($sformatf("creating QP %0d on B", qb));
    env.node[1].fw.create_qp(b);
  endtask

  // Fills n bytes at virtual address va of region mr with seeded random bytes; returns them.
  function void fill_random(int i, omr_mr mr, bit [63:0] va, int unsigned n,
                            ref byte unsigned b[$]);
    b.delete();
    repeat (n) b.push_back(rng.next_byte());
    mr.write_va(env.node[i].mem, va, b);
  endfunction

  // Compares n bytes of region mr on instance i at va with exp; reports the first
  // differences. Returns 1 on a match.
  function bit compare_va(int i, omr_mr mr, bit [63:0] va, const ref byte unsigned exp[$],
                          input string what);
    byte unsigned got        [$];
    int unsigned  bad = 0;
    int           first = -1;
    mr.read_va(env.node[i].mem, va, exp.size(), got);
    foreach (exp[k]) begin
      if (got[k] != exp[k]) begin
        if (first < 0) first = k;
        bad++;
      end
    end
    if (bad != 0)
      error($sformatf(
            "%s: %0d of %0d bytes differ, first at +%0d (va 0x%0h): 0x%02h, expected 0x%02h",
            what,
            bad,
            exp.size(),
            first,
            va + 64'(first),
            got[first],
            exp[first]
            ));
    return check(bad == 0, what);
  endfunction

  // Checks that n bytes at va of region mr on instance i all still hold b (guard bytes).
  function bit check_guard(int i, omr_mr mr, bit [63:0] va, int unsigned n, byte unsigned b,
                           string what);
    byte unsigned exp[$];
    repeat (n) exp.push_back(b);
    return compare_va(i, mr, va, exp, what);
  endfunction

  // Waits for the next CQE of cq on instance i; an error if none comes in cqe_timeout cycles.
  task wait_cqe(int i, omr_cq cq, output omr_cqe e, input string what);
    env.wd.set_note(what);
    env.node[i].fw.poll_cq(cq, e, cqe_timeout);
    if (e == null) begin
      error($sformatf(
            "%s: no CQE on CQ %0d of %s within %0d cycles",
            what,
            cq.cqn,
            env.node[i].label,
            cqe_timeout
            ));
      diagnose();
    end
  endtask

  // Takes every frame gathered so far on ch.
  function void drain(omr_channel#(omr_frame) ch, ref omr_frame q[$]);
    omr_frame f;
    while (ch.try_get(f)) q.push_back(f);
  endfunction

  // Prints where traffic stands: per instance, AXI bursts by the firmware structure they
  // touched, frames sent and received, and the link's decisions.
  virtual function void diagnose();
    for (int i = 0; i < 2; i++) begin
      info($sformatf(
           {
             "diagnosis %s: AXI %0d read bursts, %0d write bursts; TX %0d frames; ", "RX %0d frames"
           },
           env.node[i].label,
           env.node[i].mem.n_rd_bursts,
           env.node[i].mem.n_wr_bursts,
           env.node[i].mac.n_tx_frames,
           env.node[i].mac.n_rx_frames
           ));
      env.node[i].print_traffic();
    end
  endfunction
endclass
