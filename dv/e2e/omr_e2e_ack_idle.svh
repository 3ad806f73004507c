// omr_e2e_ack_idle: ACKs at the block's own 64-byte frame rate while queues that went idle
// see their retransmit timers expire (+test=ack_idle; requirements, Targets: 64-byte Writes
// across 256 QPs with the MAC always ready; Requester retransmission, Latency and throughput
// and Retransmit timer, ACK and NAK: the ACK of a queue's last message re-arms its timer, so
// each queue that goes idle brings one expiry TIMEOUT later, while later queues still send).
// The traffic and checks of omr_e2e_ack_rate (one-packet 64-byte signaled Writes, all WQEs in
// DRAM before one SQ doorbell per connection, 20-cycle memory, both MAC directions always
// ready, an ACK per message; A's RX parser drops no frame of any reason and passes one ACK
// per message, A has no retransmit timeout and no NAK sequence, every CQE and byte checked),
// with a TIMEOUT shorter than the run: +timeout=N [100] ticks (both sides' QPs), +tick=N [64]
// core_clk cycles (TICK of both instances), +burst=N [8] (the scheduler's burst of every
// queue), +qpn0=N [1] (A's first QPN; the others follow it), +rx_gap=N [1] (idle mac_clk
// cycles the MAC models put between the frames they drive into either RX port; with 0 each
// RX port sees the frames as the other instance's TX port sent them, so B receives A's
// Writes at A's frame rate and its ACKs reach A at that rate, one per A's TX frame; with the
// default 1 a 64-byte Write takes four mac_clk cycles into B, one more than on A's TX port).
// Printed (figures, deciding nothing), from omr_tb_ack_path_probe: A's RX parser drops with
// the cycles (and microseconds) of the first and last, the retransmit expiries A's requester
// took during the traffic, and over the cycles from the first expiry to the last ACK
// descriptor, and from 1,000 before the first drop to the last drop, the ACK descriptors
// taken, the expiries and arm events admitted, the cycles with an ACK descriptor waiting and
// A's context-cache hits, misses, merges, set-conflict waits, parks, cycles refusing requester
// retransmission and segmenter requests taken:
//   MEASURE ack_idle_rx_drops_<config>, ack_idle_expiries_<config>
class omr_e2e_ack_idle extends omr_e2e_ack_rate;
  int unsigned timeout;

  function new(string name, omr_env env);
    super.new(name, env);
    timeout = plusarg_int("timeout", 100);
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 2; i++) begin
      env.node[i].fw.tick        = 32'(plusarg_int("tick", 64));
      env.node[i].fw.sched_burst = plusarg_int("burst", 8);
    end
    for (int i = 0; i < 2; i++) env.node[i].mac.rx_gap_cycles = plusarg_int("rx_gap", 1);
    qpn_first = plusarg_int("qpn0", 1);
  endfunction

  virtual function void shape_qps(omr_e2e_conn c);
    for (int s = 0; s < 2; s++) c.qp[s].timeout = 16'(timeout);
  endfunction

  virtual task body();
    longint unsigned t0;
    longint unsigned t_end;
    longint unsigned d0;
    longint unsigned d1;
    longint unsigned w0;
    int unsigned     n_drop;
    int unsigned     n_exp;
    info($sformatf("TIMEOUT %0d ticks of %0d core_clk cycles, scheduler burst %0d, first QPN %0d",
                   timeout, env.node[0].fw.tick, env.node[0].fw.sched_burst, qpn_first));
    t0 = env.core.cycle;
    super.body();
    t_end  = env.core.cycle;
    n_drop = omr_ack_path_data::count(omr_ack_path_data::rx_drop, t0, t_end);
    n_exp  = omr_ack_path_data::count(omr_ack_path_data::exp_take, t0, t_end);
    $display("MEASURE ack_idle_rx_drops_%s %0d frames", omr_tb_cfg_pkg::CFG_NAME, n_drop);
    $display("MEASURE ack_idle_expiries_%s %0d retransmit expiries taken by A's requester",
             omr_tb_cfg_pkg::CFG_NAME, n_exp);
    info($sformatf("last SQ doorbell at cycle %0d (%0.3f us); first expiry at cycle %0d",
                   env.node[0].fw.last_db_cycle, us(env.node[0].fw.last_db_cycle),
                   omr_ack_path_data::first_from(omr_ack_path_data::exp_take, t0)));
    d0 = omr_ack_path_data::first_from(omr_ack_path_data::exp_take, t0);
    d1 = omr_ack_path_data::last(omr_ack_path_data::ack_take);
    if (n_exp != 0 && d1 > d0) begin
      info({"expiries while ACKs arrive: ", window(d0, d1)});
    end
    if (n_drop == 0) return;
    d0 = omr_ack_path_data::first_from(omr_ack_path_data::rx_drop, t0);
    d1 = omr_ack_path_data::last(omr_ack_path_data::rx_drop);
    w0 = d0 > 1000 ? d0 - 1000 : 0;
    info($sformatf("A's RX parser dropped %0d frames in cycles %0d to %0d (%0.3f to %0.3f us)",
                   n_drop, d0, d1, us(d0), us(d1)));
    info({"from 1,000 cycles before the first drop to the last: ", window(w0, d1)});
  endtask

  // The ACK path's events in the cycles c0 to c1, for the log.
  static function string window(longint unsigned c0, longint unsigned c1);
    int unsigned n_ack = omr_ack_path_data::count(omr_ack_path_data::ack_take, c0, c1);
    int unsigned n_wait = omr_ack_path_data::count(omr_ack_path_data::ack_wait, c0, c1);
    int unsigned n_exp = omr_ack_path_data::count(omr_ack_path_data::exp_take, c0, c1);
    int unsigned n_arm = omr_ack_path_data::count(omr_ack_path_data::arm_take, c0, c1);
    int unsigned n_drop = omr_ack_path_data::count(omr_ack_path_data::rx_drop, c0, c1);
    int unsigned n_hit = omr_ack_path_data::count(omr_ack_path_data::ctx_hit, c0, c1);
    int unsigned n_miss = omr_ack_path_data::count(omr_ack_path_data::ctx_miss, c0, c1);
    int unsigned n_merge = omr_ack_path_data::count(omr_ack_path_data::ctx_merge, c0, c1);
    int unsigned n_swait = omr_ack_path_data::count(omr_ack_path_data::ctx_set_wait, c0, c1);
    int unsigned n_park = omr_ack_path_data::count(omr_ack_path_data::ctx_park, c0, c1);
    int unsigned n_ref = omr_ack_path_data::count(omr_ack_path_data::ctx_retx_refused, c0, c1);
    int unsigned n_seg = omr_ack_path_data::count(omr_ack_path_data::ctx_seg_take, c0, c1);
    real         len = real'(c1 - c0 + 1);
    return $sformatf({"cycles %0d to %0d (%0.0f): %0d ACK descriptors taken (one per %0.2f ",
                      "cycles), %0d expiries (one per %0.2f cycles) and %0d arm events ",
                      "admitted, %0d cycles with an ACK descriptor waiting, %0d RX parser drops; ",
                      "A's context cache: %0d hits, %0d misses, %0d merges, %0d set-conflict ",
                      "waits, %0d parks, %0d cycles refusing requester retransmission, %0d ",
                      "segmenter requests taken"},
                     c0, c1, len, n_ack, n_ack == 0 ? 0.0 : len / real'(n_ack), n_exp,
                     n_exp == 0 ? 0.0 : len / real'(n_exp), n_arm, n_wait, n_drop, n_hit, n_miss,
                     n_merge, n_swait, n_park, n_ref, n_seg);
  endfunction

  static function real us(longint unsigned c);
    return real'(c) * real'(omr_tb_cfg_pkg::CORE_PERIOD_PS) / 1.0e6;
  endfunction
endclass
