// omr_e2e_irq: interrupts of instance A under traffic (Completion unit, Moderation and
// interrupts; Register map, IRQ_STATUS and IRQ_MASK; CQ doorbell arm). A has 16 CQs, CQ c on
// vector c mod 8, each the SQ CQ of one connection (B's CQ c takes its receive completions),
// all polled by the scoreboard; the event ring is on vector 7. Moderation per vector
// (VEC_CNT, VEC_TMR in ticks): 0: 1, 0; 1: 2, 0; 2: 4, 0; 3: 0 (counts as 1), 0; 4: 1000, 4;
// 5: 1000, 12; 6: 3, 6; 7: 2, 0. IRQ_MASK 0 on A. The firmware agent's interrupt handler
// (omr_irq_handler) takes every vector: reads IRQ_STATUS, clears the bits read, re-arms the
// vector's CQs. Every CQ is armed once at the start. Phases:
//   1. armed: Writes and Sends on every connection, spread over time (counts and timers);
//   2. lazy disarm: the handler stops re-arming vectors 0 to 3 and their connections carry
//      more traffic (after each CQ's first fire its later CQEs must not count: no fire for
//      them), then those CQs are armed again and carry a little more; then (2b) on each of
//      vectors 0 to 3, with the vector's other CQs idle, VEC_CNT (at least one) messages on an
//      armed CQ that the handler does not re-arm (one fire; a CQE surely counted) and one more
//      (the CQE of a surely disarmed CQ: no fire);
//   3. IRQ_MASK: vectors 4 to 7 masked and traffic on them: each vector that fires sets its
//      IRQ_STATUS bit (read back: set) with its output low; then unmasked: the outputs rise
//      and the handler takes them;
//   4. event ring: a descriptor fetch error on a connection of its own (SQ CQ 7): the QP
//      error event's entry write fires vector 7.
// omr_e2e_irq_mon judges the record (never before the CQE in memory, never for a disarmed
// CQ, when the count or the timer says, the event ring's vector, the level outputs against
// status, clears and mask). Here: every vector fired in phase 1; in phase 2 CQEs of
// disarmed CQs came on vectors 0 to 3; in phase 3 each vector 4 to 7 fired while masked,
// its status bit was set and its output low. The scoreboard checks every CQE, byte and event.
class omr_e2e_irq extends omr_e2e_err_base;
  localparam int unsigned NCQ = 16;

  omr_irq_handler h;
  omr_e2e_irq_mon mon;
  omr_cq          acq [NCQ];

  function new(string name, omr_env env);
    super.new(name, env);
    h   = new("irq_handler", this, env.node[0].fw);
    mon = new("irq_mon", this, env, h);
    env.add_extension(h);
    env.add_extension(mon);
  endfunction

  // VEC_CNT and VEC_TMR of vector v.
  static function int unsigned vcnt(int unsigned v);
    case (v)
      0: return 1;
      1: return 2;
      2: return 4;
      3: return 0;
      4: return 1000;
      5: return 1000;
      6: return 3;
      default: return 2;
    endcase
  endfunction

  static function int unsigned vtmr(int unsigned v);
    case (v)
      4: return 4;
      5: return 12;
      6: return 6;
      default: return 0;
    endcase
  endfunction

  virtual function void configure();
    super.configure();
    env.node[0].fw.irq_mask = 8'h00;
  endfunction

  task set_mask(bit [7:0] m);
    env.node[0].fw.wr(omr_fw_agent::greg(`OMR_R_IRQ_MASK), 32'(m));
    mon.set_mask(m, env.node[0].fw.axil.last_wr_cycle);
  endtask

  // n messages on connection c (Writes and Sends, receive WQEs posted first), each rung on
  // its own after a gap of gap_lo to gap_hi cycles, then a wait for A's completions.
  protected task traffic(omr_e2e_conn c, int unsigned n, int unsigned gap_lo, int unsigned gap_hi);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned len;
    bit          snd;
    for (int unsigned k = 0; k < n; k++) begin
      len = rng.range(1, 2 * c.qp[0].mtu());
      snd = rng.chance(30);
      if (snd) begin
        post_recv_for(c, 1, len, 1, 1'b1);
        ring_rq(c, 1);
        w = send_wqe(c, 0, rng.chance(50), len, 1, 1'b1);
      end else begin
        w = write_wqe(c, 0, 1'b0, len, rng.range(1, 2), 1'b1);
      end
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      env.wait_core(rng.range(gap_lo, gap_hi));
      post(c, 0, w, 1'b0, m);
      ring(c, 0);
    end
    wait_conn_idle(c, 0, $sformatf("%s: interrupt traffic", c.name()));
  endtask

  // Traffic on every connection whose CQ's vector is in vs.
  protected task traffic_on(bit [7:0] vs, int unsigned n, int unsigned gap_lo, int unsigned gap_hi);
    fork
      begin
        for (int unsigned i = 0; i < NCQ; i++) begin
          automatic int unsigned ii = i;
          if (vs[ii%8])
            fork
              traffic(conns[ii], n, gap_lo, gap_hi);
            join_none
        end
        wait fork;
      end
    join
  endtask

  protected function int unsigned fires_since(int unsigned v, longint unsigned t);
    int unsigned n = 0;
    foreach (mon.fires[v][i]) if (mon.fires[v][i] >= t) n++;
    return n;
  endfunction

  // Phase 2b on vector v (count mode, no timer): with the vector's CQs idle, CQ v armed and
  // not re-armed by the handler, max(VEC_CNT, 1) messages on connection v, one at a time, give
  // CQEs of which at least the first is surely counted (its CQ armed, no fire near it, or the
  // only CQE near the one fire on a vector that fires on every CQE), and exactly one fire (the
  // count reached, from zero: a VEC_CNT above one is first brought to a fire by messages on
  // the vector's other CQ); one more message then gives the CQE of a surely disarmed CQ: no
  // fire may follow it.
  protected task isolated_disarm(int unsigned v);
    longint unsigned t;
    int unsigned     need = (vcnt(v) == 0) ? 1 : vcnt(v);
    h.rearm[v] = 1'b0;
    // With VEC_CNT above one the vector's count may hold CQEs of earlier traffic: messages on the
    // vector's other CQ (armed), one at a time, until it fires, leave it at zero.
    if (need > 1) begin
      h.arm(acq[v+8]);
      env.wait_core(200);
      t = env.core.cycle;
      for (int unsigned k = 0; k < need && fires_since(v, t) == 0; k++) begin
        traffic(conns[v+8], 1, 10, 20);
        env.wait_core(300);
      end
      void'(check(fires_since(v, t) == 1, $sformatf(
                  "phase 2b: vector %0d fired once for at most %0d CQEs of CQ %0d (%0d fires)",
                  v,
                  need,
                  v + 8,
                  fires_since(v, t)
                  )));
    end
    h.arm(acq[v]);
    env.wait_core(200);
    t = env.core.cycle;
    for (int unsigned k = 0; k < need; k++) begin
      traffic(conns[v], 1, 10, 20);
      env.wait_core(100);
    end
    env.wait_core(300);
    void'(check(fires_since(v, t) == 1, $sformatf(
                "phase 2b: vector %0d fired once for %0d CQEs of its armed CQ %0d (%0d fires)",
                v,
                need,
                v,
                fires_since(v, t)
                )));
    t = env.core.cycle;
    traffic(conns[v], 1, 10, 20);
    env.wait_core(400);
    void'(check(fires_since(v, t) == 0, $sformatf(
                "phase 2b: vector %0d did not fire for the CQE of its disarmed CQ %0d (%0d fires)",
                v,
                v,
                fires_since(v, t)
                )));
    h.rearm[v] = 1'b1;
    h.arm_vector(v);
  endtask

  virtual task body();
    omr_fw_agent      fa = env.node[0].fw;
    omr_cq            cq;
    omr_axi_err_range r;
    bit        [31:0] st;
    longint unsigned  t;
    int unsigned      f0                   [8];
    info("interrupts on eight vectors under traffic");
    setup_eq();
    mon.tick   = fa.tick;
    mon.eq_vec = int'(eq[0].vec);
    mon.eq_lo  = eq[0].base;
    mon.eq_hi  = eq[0].base + 64'(1 << eq[0].log_n) * `OMR_AEV_BYTES;
    for (int v = 0; v < 8; v++) begin
      fa.wr(`OMR_RB_CQ | 24'(12'h040 + 8 * v), vcnt(v));
      fa.wr(`OMR_RB_CQ | 24'(12'h044 + 8 * v), vtmr(v));
      mon.vec_cnt[v] = vcnt(v);
      mon.vec_tmr[v] = vtmr(v);
    end
    for (int unsigned c = 0; c < NCQ; c++) begin
      fa.create_cq(c, 8, c % 8, acq[c]);
      sb.start_poll(0, acq[c]);
      mon.add_cq(acq[c]);
      h.add_cq(acq[c]);
      make_cq(1, c, 8, 1'b1, cq);
    end
    for (int i = 0; i < 2; i++) make_regions(i, 2, 65536, 2, 1 << 20);
    for (int unsigned c = 0; c < NCQ; c++) connect(1, -1, 1'b0, c, c);
    connect(1, -1, 1'b0, 7, 7);
    set_mask(8'h00);
    h.take  = 8'hFF;
    h.rearm = 8'hFF;
    for (int v = 0; v < 8; v++) h.arm_vector(v);
    env.wd.set_note("enabling");
    env.enable();
    // Phase 1
    t = env.core.cycle;
    traffic_on(8'hFF, 5, 20, 1000);
    env.wait_core(16 * fa.tick);
    for (int v = 0; v < 8; v++)
    void'(check(fires_since(v, t) != 0, $sformatf("phase 1: vector %0d fired", v)));
    // Phase 2
    h.rearm = 8'hF0;
    traffic_on(8'h0F, 4, 200, 1200);
    env.wait_core(2000);
    h.rearm = 8'hFF;
    for (int v = 0; v < 4; v++) h.arm_vector(v);
    traffic_on(8'h0F, 2, 200, 1000);
    env.wait_core(2000);
    // Phase 2b
    for (int v = 0; v < 4; v++) isolated_disarm(v);
    // Phase 3
    set_mask(8'hF0);
    t = env.core.cycle;
    traffic_on(8'hF0, 3, 100, 1000);
    env.wait_core(16 * fa.tick);
    fa.rd(omr_fw_agent::greg(`OMR_R_IRQ_STATUS), st);
    for (int v = 4; v < 8; v++) begin
      void'(check(fires_since(v, t + 8) != 0, $sformatf("phase 3: vector %0d fired while masked",
                                                        v)));
      void'(check(st[v], $sformatf("phase 3: IRQ_STATUS bit %0d set while masked (0x%02h)", v,
                                   st[7:0])));
      void'(check(!fa.axil.vif.irq[v], $sformatf("phase 3: irq[%0d] low while masked", v)));
    end
    set_mask(8'h00);
    env.wait_core(2000);
    void'(check(h.n_taken[4] + h.n_taken[5] + h.n_taken[6] + h.n_taken[7] != 0,
                "phase 3: the handler took the unmasked vectors"));
    // Phase 4
    post_desc_err(conns[NCQ], 2, `OMR_AXI_RESP_SLVERR, r);
    ring(conns[NCQ], 0);
    wait_events(0, 1, "phase 4: QP error event");
    wait_conn_idle(conns[NCQ], 0, "phase 4: error and flush CQEs");
    env.wait_core(2000);
    drain_traffic("interrupts");
    for (int v = 0; v < 4; v++) mon.expect_disarmed[v] = 1'b1;
    check_states();
    finish_e2e();
  endtask
endclass
