// omr_e2e_err_evq: an async event ring entry write answered with SLVERR (or DECERR with
// +resp=decerr). The Completion unit chapter (Async event ring; Error sources, event entry
// write) says what follows: the entry is lost, the ring's producer index has moved past it,
// the sticky EQ_STATUS bit 1 is set, the event ring's vector does not fire for it, and error
// event bit 11 pulses; the error that raised the event runs its course (QP to ERROR, flush).
// Steps, on A: connections 0 and 1 each complete two good Writes; A's event ring slot 0 is
// made to answer its first write with the error; a descriptor fetch error on connection 0
// (three Writes, the first one's SQ block read failing once) raises a QP error event, whose
// write to slot 0 fails; the test waits for EQ_STATUS[1] and checks slot 0 unwritten,
// EQ_STATUS[0] clear and the ring's vector not fired; two more Writes on connection 0
// (flushed); then a descriptor fetch error on connection 1, whose QP error event must land in
// slot 1 (the producer index moved past the lost entry) and fire the vector; EQ_STATUS[1] is
// still set and clears on a write of 1. Observability counters on A count error event 11
// (one), completion unit event 11 (one: no CQE write fails here), completion unit event 7
// (two queues to ERROR) and error event 1 (two descriptor cache reports) between two
// snapshots. +bg connections (default 16) run throughout, half on A's CQ 0 and B's CQ 1
// (shared with connections 0 and 1), half on CQs 2 and 3; the scoreboard checks every one of
// their CQEs and bytes against the reference model, which also predicts both QP errors.
class omr_e2e_err_evq extends omr_e2e_err_base;
  localparam int unsigned EV_ERR_EQ_WR = 16 * `OMR_EVU_CQ_ERR + 11;
  localparam int unsigned EV_CQ_WR_FAIL = 16 * `OMR_EVU_CQ + 11;
  localparam int unsigned EV_CQ_TO_ERROR = 16 * `OMR_EVU_CQ + 7;
  localparam int unsigned EV_ERR_DESC = 16 * `OMR_EVU_CQ_ERR + `OMR_ESRC_DESC;
  localparam int unsigned EV_CQ_EQ_WRITTEN = 16 * `OMR_EVU_CQ + 5;

  bit    [1:0] resp;
  string       resp_name;

  function new(string name, omr_env env);
    super.new(name, env);
    resp_name = plusarg_str("resp", "slverr");
    resp      = (resp_name == "decerr") ? `OMR_AXI_RESP_DECERR : `OMR_AXI_RESP_SLVERR;
  endfunction

  // The 16 bytes of A's event ring slot `slot`.
  function void read_slot(int unsigned slot, ref byte unsigned b[$]);
    env.node[0].mem.read_bytes(eq[0].base + 64'(slot) * `OMR_AEV_BYTES, `OMR_AEV_BYTES, b);
  endfunction

  function bit slot_zero(int unsigned slot);
    byte unsigned b[$];
    read_slot(slot, b);
    foreach (b[i]) if (b[i] != 8'h00) return 1'b0;
    return 1'b1;
  endfunction

  // Polls EQ_STATUS on A until bit 1 is set, at most stall_cycles.
  task wait_eq_status(output bit [31:0] st);
    int unsigned waited = 0;
    env.wd.set_note("connection 0: EQ_STATUS[1] after the failed event entry write");
    do begin
      env.node[0].fw.eq_status(st);
      if (st[1]) return;
      env.wait_core(32);
      waited += 32;
    end while (waited < stall_cycles);
  endtask

  // IRQ_STATUS bit of A's event ring vector.
  task eq_irq(output bit fired);
    bit [31:0] v;
    env.node[0].fw.rd(omr_fw_agent::greg(`OMR_R_IRQ_STATUS), v);
    fired = v[eq[0].vec];
  endtask

  protected task victims(omr_e2e_conn v0, omr_e2e_conn v1);
    omr_axi_err_range        eqr;
    omr_axi_err_range        d0;
    omr_axi_err_range        d1;
    bit               [31:0] st;
    bit                      fired;
    byte unsigned            b           [$];
    longint unsigned         cnt         [5];
    omr_fw_agent             fa = env.node[0].fw;
    // Counters 0..4 of A on the events above, cleared by a first snapshot.
    fa.ctr_select(0, EV_ERR_EQ_WR);
    fa.ctr_select(1, EV_CQ_WR_FAIL);
    fa.ctr_select(2, EV_CQ_TO_ERROR);
    fa.ctr_select(3, EV_ERR_DESC);
    fa.ctr_select(4, EV_CQ_EQ_WRITTEN);
    fa.ctr_snapshot();
    good_writes(v0, 2, "connection 0: good Writes before the event ring error");
    good_writes(v1, 2, "connection 1: good Writes before the event ring error");
    fa.eq_status(st);
    void'(check(st[1:0] == 2'b00, $sformatf("A EQ_STATUS 0x%08h before the fault, 0 expected", st)
          ));
    eq_irq(fired);
    void'(check(!fired, "A event ring vector not fired before any event"));
    // Slot 0's first write fails; the error range covers only that slot (the next entry's
    // write may share its beat at 512 bits, hence one hit only).
    eqr = env.node[0].mem.add_err_range(eq[0].base, eq[0].base + `OMR_AEV_BYTES, resp, 1'b0,
                                        1'b1);
    eqr.max_hits = 1;
    info($sformatf("A event ring slot 0 (0x%0h): first write answered with %s", eq[0].base,
                   resp_name));
    post_desc_err(v0, 3, `OMR_AXI_RESP_SLVERR, d0);
    ring(v0, 0);
    wait_eq_status(st);
    void'(check(st[1], $sformatf(
                "A EQ_STATUS[1] set after the QP error event's entry write failed (0x%08h)", st)));
    void'(check(!st[0], $sformatf("A EQ_STATUS[0] clear: no event dropped (0x%08h)", st)));
    void'(check(eqr.hits == 1, $sformatf(
                "event ring error range answered %0d write bursts, 1 expected", eqr.hits)));
    sb.eq_lost(0, 0, `OMR_AEV_QP_ERROR, `OMR_ERR_AXI_DESC, 32'(v0.qp[0].qid),
               "QP error event of connection 0, entry write failed");
    env.wait_core(500);
    void'(check(slot_zero(0), "A event ring slot 0 unwritten after its failed write"));
    eq_irq(fired);
    void'(check(!fired, "A event ring vector not fired for the failed entry write"));
    // WQEs posted after the error: flushed.
    more_writes(v0, 2, 1'b1);
    // The next event goes to slot 1.
    post_desc_err(v1, 2, `OMR_AXI_RESP_SLVERR, d1);
    ring(v1, 0);
    wait_events(0, 2, "connection 1: QP error event in slot 1");
    read_slot(1, b);
    void'(check(
        b[`OMR_AEV_TYPE] == `OMR_AEV_QP_ERROR && b[`OMR_AEV_SYN] == `OMR_ERR_AXI_DESC &&
        {b[`OMR_AEV_ID+3], b[`OMR_AEV_ID+2], b[`OMR_AEV_ID+1], b[`OMR_AEV_ID]} ==
        32'(v1.qp[0].qid) && b[`OMR_AEV_PHASE_BYTE][7],
        $sformatf(
            "A event ring slot 1: type %0d syndrome 0x%02h id %0d phase %0d, expected QP error, 0x%02h, %0d, 1",
            b[`OMR_AEV_TYPE],
            b[`OMR_AEV_SYN],
            {b[`OMR_AEV_ID+3], b[`OMR_AEV_ID+2], b[`OMR_AEV_ID+1], b[`OMR_AEV_ID]},
            b[`OMR_AEV_PHASE_BYTE][7],
            `OMR_ERR_AXI_DESC,
            v1.qp[0].qid)
    ));
    void'(check(slot_zero(0), "A event ring slot 0 still unwritten after the next event"));
    env.wait_core(500);
    eq_irq(fired);
    void'(check(fired, "A event ring vector fired for the entry written in slot 1"));
    fa.eq_status(st);
    void'(check(st[1:0] == 2'b10, $sformatf("A EQ_STATUS 0x%08h: bit 1 sticky, bit 0 clear", st)
          ));
    fa.eq_status_clear(32'h2);
    fa.eq_status(st);
    void'(check(st[1:0] == 2'b00, $sformatf("A EQ_STATUS 0x%08h after a write of 1 to bit 1", st)
          ));
    more_writes(v1, 1, 1'b1);
    wait_conn_idle(v0, 0, "connection 0: flush CQEs");
    wait_conn_idle(v1, 0, "connection 1: flush CQEs");
    fa.ctr_snapshot();
    for (int i = 0; i < 5; i++) fa.ctr_read(i, cnt[i]);
    void'(check(cnt[0] == 1, $sformatf(
                "A error event 11 (event entry write failed) counted %0d, 1 expected", cnt[0])));
    void'(check(cnt[1] == 1, $sformatf(
                "A completion unit event 11 (CQE or event entry write failed) counted %0d, 1 expected",
                cnt[1]
                )));
    void'(check(cnt[2] == 2, $sformatf(
                "A completion unit event 7 (queue moved to ERROR) counted %0d, 2 expected", cnt[2])
          ));
    void'(check(cnt[3] == 2, $sformatf(
                "A error event 1 (descriptor cache report taken) counted %0d, 2 expected", cnt[3])
          ));
    // Whether a failed entry write counts as 'entry written' the chapter does not say: printed.
    info($sformatf("A completion unit event 5 (async event entry written) counted %0d", cnt[4]));
    void'(check(d0.hits == 1 && d1.hits == 1, $sformatf(
                "descriptor error ranges answered %0d and %0d bursts, 1 each expected",
                d0.hits,
                d1.hits
                )));
  endtask

  virtual task body();
    omr_cq cq;
    info($sformatf("event ring entry write %s beside %0d other connections", resp_name, n_bg));
    setup_bg();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 2, 12, 1'b1, cq);
      make_cq(i, 3, 12, 1'b1, cq);
    end
    connect(2, -1, 1'b0, 0, 1);
    bg_first = conns.size();
    connect(n_bg / 2, -1, 1'b0, 0, 1);
    connect(n_bg - n_bg / 2, -1, 1'b0, 2, 3);
    bg_last = conns.size();
    env.wd.set_note("enabling");
    env.enable();
    fork
      background();
      victims(conns[0], conns[1]);
    join
    drain_traffic("event ring entry write error");
    check_states();
    finish_e2e();
  endtask
endclass
