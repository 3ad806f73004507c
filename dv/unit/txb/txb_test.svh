// txb_test: the TX frame builder unit test. Phases, each drained before the next:
//   1. random: every class mixed, random gaps on every input, MAC ready on 70% of cycles;
//   2. new configuration (MAC, IP, UDP port, TTL changed while idle), inputs without gaps
//      and the MAC always ready; then 64-byte request frames back to back, whose rate is
//      printed as MEASURE txb_core_cycles_per_frame_64b (a figure, not a check);
//   3. priority: the MAC stalled, requests submitted until the buffer holds some, then read
//      responses and ACKs; once the MAC is released, the frames after those already committed
//      to egress must be every ACK, then every response, then the remaining requests;
//   4. handle order: short request and response frames (1 to 128 payload bytes, so several
//      fit a class's credits at boot-25g too) with every payload pick made at random among the
//      queues' oldest frames, descriptors without gaps and payload on half the cycles;
//   5. random again with the MAC ready on 15% of cycles.
// At the end each payload class must have sent some frame's payload before that of a frame
// whose descriptor came earlier (the freedom of pairing by frame handle).
// Items: payload lengths 0 to MAX_MTU with weight on 0, 1, beat and row boundaries and the
// MTU; 40% with an 802.1Q tag; 10% of requests raw frames (14 to MAX_MTU + 82 bytes); 6% of
// payload frames with a gather error; ACK descriptors with a random PAYLEN (ignored); a random
// transport header with the class's opcode; one of 16 queue numbers, so frames of one queue
// are often in flight together (per-queue order is checked). Plusargs: +frames=N (phases 1
// and 4, default 600), +seed=N.
class txb_test extends omr_component;
  txb_env      env;
  int unsigned n_frames;
  int unsigned seq      [3];
  localparam int N_QUEUES = 16;

  function new(string name, txb_env env);
    super.new(name, env);
    this.env = env;
    n_frames = plusarg_int("frames", 600);
  endfunction

  protected function int unsigned pick_paylen();
    int unsigned r = rng.range(0, 99);
    int unsigned b = KEEP_W * rng.range(1, MAX_MTU / KEEP_W) + rng.range(0, 2) - 1;
    if (r < 5) return 0;
    if (r < 15) return rng.range(1, 16);
    if (r < 35) return (b > MAX_MTU) ? MAX_MTU : b;
    if (r < 40) return MAX_MTU - rng.range(0, 1);
    return rng.range(1, MAX_MTU);
  endfunction

  protected function bit [7:0] pick_opcode(int cls);
    bit [7:0] req_opc[12] = '{
        8'h00,
        8'h01,
        8'h02,
        8'h03,
        8'h04,
        8'h05,
        8'h08,
        8'h09,
        8'h0A,
        8'h0B,
        8'h0C,
        8'h0D
    };
    if (cls == CLS_ACK) return `OMR_OPC_ACK;
    if (cls == CLS_RSP) return 8'(`OMR_OPC_READ_RSP_FIRST + rng.range(0, 3));
    return req_opc[rng.range(0, 11)];
  endfunction

  // A random item of class cls; paylen < 0 picks the length, raw < 0 picks the kind.
  function txb_item make_item(int cls, int paylen = -1, int raw = -1, int err = -1);
    txb_item     it = new();
    int unsigned n;
    it.cls = cls;
    it.seq = seq[cls]++;
    for (int i = 0; i < 8; i++) it.th[32*i+:32] = rng.next();
    it.th[7:0] = pick_opcode(cls);
    it.dmac    = {rng.next_byte() & 8'hFE, rng.next_byte(), rng.next()};
    it.dip     = rng.next();
    it.sport   = 16'(rng.next());
    it.tos     = rng.next_byte();
    it.vtci    = 16'(rng.next());
    it.vlan    = rng.chance(40);
    it.qid     = 16'(rng.range(0, N_QUEUES - 1));
    it.raw     = (cls == CLS_REQ) && ((raw < 0) ? rng.chance(10) : (raw != 0));
    if (cls == CLS_ACK) begin
      n               = 0;
      it.paylen_field = 13'(rng.next());  // ignored for ACKs
    end else begin
      if (it.raw) n = (paylen >= 0) ? paylen : rng.range(14, MAX_MTU + 82);
      else n = (paylen >= 0) ? paylen : pick_paylen();
      it.paylen_field = 13'(n);
      repeat (n) it.payload.push_back(rng.next_byte());
      it.credits = txb_credit::blocks(n);
    end
    if (cls != CLS_ACK && n != 0) it.err = (err < 0) ? rng.chance(6) : (err != 0);
    return it;
  endfunction

  function void submit_random(int unsigned n);
    int unsigned r;
    for (int unsigned i = 0; i < n; i++) begin
      r = rng.range(0, 99);
      env.submit(make_item((r < 30) ? CLS_ACK : (r < 50) ? CLS_RSP : CLS_REQ));
    end
  endfunction

  function void set_gaps(int unsigned hd_pct, int unsigned pay_pct);
    for (int c = 0; c < 3; c++) begin
      env.hd[c].gap_pct = hd_pct;
      if (c != CLS_ACK) env.pay[c].gap_pct = pay_pct;
    end
  endfunction

  task phase_random(string what, int unsigned n, int unsigned ready_pct);
    info($sformatf("phase %s: %0d frames, MAC ready %0d%%", what, n, ready_pct));
    env.mac.ready_pct = ready_pct;
    submit_random(n);
    env.wait_idle({"phase ", what});
  endtask

  task phase_rate();
    int unsigned     n = 200;
    longint unsigned f0;
    longint unsigned c0;
    longint unsigned c1;
    info("phase rate: 64-byte request frames, no gaps, MAC always ready");
    set_gaps(0, 0);
    env.mac.ready_pct = 100;
    f0                = env.mac.n_frames;
    for (int unsigned i = 0; i < n; i++) begin
      txb_item it = make_item(CLS_REQ, 64, 0, 0);
      it.vlan = 1'b0;
      env.submit(it);
    end
    // The rate from the first to the last of these frames' last beats.
    while (env.mac.n_frames == f0) @(posedge env.vif.clk);
    c0 = env.mac.last_cycle;
    env.wait_idle("phase rate");
    c1 = env.mac.last_cycle;
    void'(check(
        env.mac.n_frames - f0 == 64'(n),
        $sformatf(
            "phase rate: %0d frames, expected %0d", env.mac.n_frames - f0, n)
    ));
    if (c1 > c0)
      omr_report::measure("txb_core_cycles_per_frame_64b", real'(c1 - c0) / real'(n - 1),
                          "core_cycles");
  endtask

  task phase_handle_order();
    info("phase handle order: short payload frames, payload picked at random among the queues");
    set_gaps(0, 50);
    env.mac.ready_pct = 100;
    for (int c = CLS_RSP; c <= CLS_REQ; c++) env.pay[c].ooo_pct = 100;
    for (int unsigned i = 0; i < 200; i++) begin
      int cls = rng.chance(50) ? CLS_RSP : CLS_REQ;
      env.submit(make_item(cls, rng.range(1, 128), 0, 0));
    end
    env.wait_idle("phase handle order");
    for (int c = CLS_RSP; c <= CLS_REQ; c++) env.pay[c].ooo_pct = 50;
  endtask

  task phase_priority();
    int unsigned n_req = BOOT ? 6 : 8;
    int unsigned n_rsp = 2;
    int unsigned n_ack = 3;
    int unsigned p;
    int unsigned k;
    bit          ok;
    info("phase priority: MAC stalled, requests, then responses and ACKs");
    set_gaps(0, 0);
    env.mac.stall = 1'b1;
    repeat (8) @(posedge env.vif.clk);
    for (int unsigned i = 0; i < n_req; i++) env.submit(make_item(CLS_REQ, MAX_MTU, 0, 0));
    repeat (3000) @(posedge env.vif.clk);
    for (int unsigned i = 0; i < n_rsp; i++) env.submit(make_item(CLS_RSP, 300, 0, 0));
    for (int unsigned i = 0; i < n_ack; i++) env.submit(make_item(CLS_ACK));
    repeat (3000) @(posedge env.vif.clk);
    env.sb.logging = 1'b1;
    env.sb.log_cls.delete();
    env.mac.stall = 1'b0;
    env.wait_idle("phase priority");
    env.sb.logging = 1'b0;
    // Expected: REQ^p ACK^n_ack RSP^n_rsp REQ^(n_req - p), with p < n_req.
    p              = 0;
    while (p < env.sb.log_cls.size() && env.sb.log_cls[p] == CLS_REQ) p++;
    ok = (env.sb.log_cls.size() == n_req + n_rsp + n_ack) && (p < n_req);
    k  = p;
    for (int unsigned i = 0; i < n_ack && ok; i++) ok = (env.sb.log_cls[k++] == CLS_ACK);
    for (int unsigned i = 0; i < n_rsp && ok; i++) ok = (env.sb.log_cls[k++] == CLS_RSP);
    while (ok && k < env.sb.log_cls.size()) ok = (env.sb.log_cls[k++] == CLS_REQ);
    void'(check(
        p < n_req,
        $sformatf(
            "phase priority: all %0d requests left before the ACKs were eligible", n_req)
    ));
    void'(check(
        ok,
        $sformatf(
            "phase priority: classes in order %p, expected %0d REQ, %0d ACK, %0d RSP, the rest REQ",
            env.sb.log_cls,
            p,
            n_ack,
            n_rsp)
    ));
    info($sformatf("phase priority: %0d requests were committed to egress before the stall ended", p
         ));
  endtask

  // Start, configuration, reset and the initial credit checks, common to the bench's tests.
  task setup();
    env.start();
    void'(check(txb_crc32::self_test(), "reference CRC-32 of \"123456789\" is 0xCBF43926"));
    env.cfg.randomize_from(rng);
    env.drive_cfg();
    env.reset();
    repeat (4) @(posedge env.vif.clk);
    void'(check(
        int'(env.vif.reqcr_init) == EXP_REQ_CREDITS,
        $sformatf(
            "reqcr_init %0d, expected %0d", env.vif.reqcr_init, EXP_REQ_CREDITS)
    ));
    void'(check(
        int'(env.vif.rspcr_init) == EXP_RSP_CREDITS,
        $sformatf(
            "rspcr_init %0d, expected %0d", env.vif.rspcr_init, EXP_RSP_CREDITS)
    ));
    info($sformatf(
         "DATA_W %0d, buffer %0d bytes, MAX_MTU %0d; %s",
         DATA_W,
         TXBUF_BYTES,
         MAX_MTU,
         env.cfg.convert2string()
         ));
  endtask

  virtual task run();
    setup();
    set_gaps(30, 20);
    phase_random("random", n_frames, 70);
    env.cfg.randomize_from(rng);
    env.drive_cfg();
    repeat (4) @(posedge env.vif.clk);
    info({"new configuration: ", env.cfg.convert2string()});
    set_gaps(0, 0);
    phase_random("full rate", n_frames / 2, 100);
    phase_rate();
    phase_priority();
    phase_handle_order();
    set_gaps(40, 40);
    phase_random("back-pressure", n_frames / 2, 15);
    env.end_check();
    omr_report::finish();
  endtask
endclass
