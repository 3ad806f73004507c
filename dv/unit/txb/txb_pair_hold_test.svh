// txb_pair_hold_test (+mode=pair_hold): directed test of the request class's descriptor table
// (TX frame builder chapter, Structure: pairing by frame handle, the bypass register and the
// early offer on the DMA's announcement): a frame offered to start is held, with its handle and
// descriptor, until it starts, in the two windows of a refused early offer of frame X, the last
// descriptor written, whose first beat is announced on the empty payload stream:
//   (a) in the cycle of the refused early offer a new descriptor Y of the class is written;
//   (b) Y is a frame without payload whose queue has no frame waiting, ready in the next cycle.
// Each round makes the request ingress refuse every frame: the MAC is stalled and ACK frames
// (first in the arbitration) are offered until the ACK port stays not ready for 64 cycles, so
// the TX FIFO and egress are full of ACKs and take no request frame; then PEND_DEPTH (8, the
// chapter's frames in flight of a payload class) request frames of one beat start and stay in
// the ingress. X is written with its payload held; Y is offered d cycles before X's payload is
// released with the announcement (txb_pay_driver.announce), d swept from 0 to 12, so that one
// offset puts Y's write in the cycle of X's early offer (the header checksum pipeline lies in
// between). Case (a) takes as Y in turn a frame with payload of another queue, one of X's queue
// and a frame without payload of X's queue (waiting for X); case (b) a frame without payload
// of another queue. After 32 cycles the MAC is released and every frame drains through the
// scoreboard. txb_pair_mon checks every offer of the table and counts the refused early offers
// in each window; the test prints the counts and fails if a window was never reached.
// Plusargs: +rounds=N (sweeps over d per case, default 3), +seed=N.
class txb_pair_hold_test extends txb_test;
  localparam int PEND_DEPTH = 8;
  localparam int D_MAX = 12;
  int unsigned n_rounds;
  int unsigned n_setup;  // rounds in which the request ingress was filled
  longint unsigned n_early_refused[2];  // refused early offers in rounds of case (a), (b)

  function new(string name, txb_env env);
    super.new(name, env);
    n_rounds = plusarg_int("rounds", 3);
  endfunction

  // Offers ACK frames until the ACK port has taken none for 64 cycles (egress is full).
  protected task fill_egress_with_acks();
    int unsigned last = env.hd[CLS_ACK].n_sent;
    int unsigned still = 0;
    int unsigned n = 0;
    while (still < 64) begin
      if (env.hd[CLS_ACK].q.size() == 0) begin
        if (n == 2000) begin
          fatal("2000 ACK frames taken with the MAC stalled: egress does not fill up");
        end
        env.submit(make_item(CLS_ACK));
        n++;
      end
      @(posedge env.vif.clk);
      if (env.hd[CLS_ACK].n_sent != last) begin
        last  = env.hd[CLS_ACK].n_sent;
        still = 0;
      end else begin
        still++;
      end
    end
    info($sformatf("%0d ACK frames offered until egress stopped taking them", n), 2);
  endtask

  protected function txb_item req_item(int unsigned paylen, bit [15:0] qid);
    txb_item it = make_item(CLS_REQ, paylen, 0, 0);
    it.qid = qid;
    return it;
  endfunction

  // One round: case_b selects window (b), kind the frame Y of window (a), d the cycles from
  // offering Y to releasing X's payload. Returns after the round's frames have drained.
  protected task round(bit case_b, int unsigned kind, int unsigned d);
    bit              [15:0] qx = 16'(rng.range(0, N_QUEUES - 1));
    bit              [15:0] qy = 16'((32'(qx) + rng.range(1, N_QUEUES - 1)) % N_QUEUES);
    txb_item                fill                                                        [$];
    txb_item                x;
    txb_item                y;
    longint unsigned        starts0;
    longint unsigned        refused0;
    longint unsigned        hits0;
    int unsigned            wait_cycles;
    env.wd.set_note($sformatf("pair hold round: case %s kind %0d d %0d", case_b ? "b" : "a", kind, d
                    ));
    env.mac.stall = 1'b1;
    repeat (4) @(posedge env.vif.clk);
    fill_egress_with_acks();
    // The request ingress takes PEND_DEPTH frames, which then stay.
    starts0 = env.pm.n_starts;
    for (int i = 0; i < PEND_DEPTH; i++) begin
      bit [15:0] q;
      do q = 16'(rng.range(0, N_QUEUES - 1)); while (q == qx || q == qy);
      fill.push_back(req_item(rng.range(1, KEEP_W), q));
      env.submit(fill[$]);
    end
    wait_cycles = 0;
    while (wait_cycles < 2000 && env.pm.n_starts - starts0 < 64'(PEND_DEPTH)) begin
      @(posedge env.vif.clk);
      wait_cycles++;
    end
    if (wait_cycles == 2000) begin
      warning($sformatf(
              "round skipped: %0d of %0d request frames started in 2000 cycles with egress full",
              env.pm.n_starts - starts0,
              PEND_DEPTH
              ));
    end else begin
      n_setup++;
      repeat (8) @(posedge env.vif.clk);
      // X: its descriptor is written (the bypass register's frame) while its payload is held.
      @(negedge env.vif.clk);
      env.pay[CLS_REQ].hold = 1'b1;
      x                     = req_item(rng.range(1, 3 * KEEP_W), qx);
      env.submit(x);
      while (!x.hdr_done) @(posedge env.vif.clk);
      repeat (rng.range(10, 16)) @(posedge env.vif.clk);
      // Y, then d cycles later X's first beat, announced one cycle before it is at the head.
      if (case_b) y = req_item(0, qy);
      else if (kind == 0) y = req_item(rng.range(1, 2 * KEEP_W), qy);
      else if (kind == 1) y = req_item(rng.range(1, 2 * KEEP_W), qx);
      else y = req_item(0, qx);
      refused0 = env.pm.n_early_refused;
      hits0    = env.pm.n_new_desc + env.pm.n_nopay_rdy;
      @(negedge env.vif.clk);
      env.submit(y);
      repeat (d) @(negedge env.vif.clk);
      env.pay[CLS_REQ].hold = 1'b0;
      repeat (32) @(posedge env.vif.clk);
      n_early_refused[case_b] += env.pm.n_early_refused - refused0;
      if (env.pm.n_new_desc + env.pm.n_nopay_rdy != hits0)
        info($sformatf(
             "round of case (%s), Y of kind %0d, d %0d: window reached",
             case_b ? "b" : "a",
             case_b ? 3 : kind,
             d
             ));
    end
    env.pay[CLS_REQ].hold = 1'b0;
    env.mac.stall         = 1'b0;
    env.wait_idle("pair hold round drain");
  endtask

  virtual task run();
    setup();
    set_gaps(0, 0);
    env.want_ooo              = 1'b0;
    env.mac.ready_pct         = 100;
    env.pay[CLS_REQ].announce = 1'b1;
    env.pay[CLS_REQ].ooo_pct  = 0;
    info($sformatf("pair hold: %0d rounds of d = 0 to %0d per case", n_rounds, D_MAX));
    for (int unsigned r = 0; r < n_rounds; r++) begin
      for (int unsigned d = 0; d <= D_MAX; d++) begin
        round(1'b0, (r * (D_MAX + 1) + d) % 3, d);
        round(1'b1, 0, d);
      end
    end
    env.end_check();
    info($sformatf(
         {
           "pair hold: %0d of %0d rounds filled the request ingress; refused early offers ",
           "%0d in case (a) rounds, %0d in case (b) rounds; %0d beats announced"
         },
         n_setup,
         2 * n_rounds * (D_MAX + 1),
         n_early_refused[0],
         n_early_refused[1],
         env.pay[CLS_REQ].n_announced
         ));
    info($sformatf(
         "pair hold: case (a) early offer refused in the cycle of a new descriptor: %0d hits",
         env.pm.n_new_desc
         ));
    info($sformatf(
         {
           "pair hold: case (b) early offer refused in the cycle before a frame without ",
           "payload is ready: %0d hits"
         },
         env.pm.n_nopay_rdy
         ));
    void'(check(
        env.pm.n_new_desc > 0,
        "case (a) never reached: no early offer refused in the cycle of a new descriptor"
    ));
    void'(check(
        env.pm.n_nopay_rdy > 0,
        "case (b) never reached: no early offer refused before a frame without payload is ready"
    ));
    omr_report::finish();
  endtask
endclass
