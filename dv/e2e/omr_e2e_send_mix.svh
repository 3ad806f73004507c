// omr_e2e_send_mix: Sends into receive WQEs of every stride and SGE count (+test=send_mix).
// Specification: DRAM structures, SQ and RQ rings and WQEs (receive WQE stride 1, 2, 4 or 8
// blocks from the largest SGE count, up to 16 SGEs); Responder, Placement (each SGE
// overlapping the packet's bytes gives one placement; an SGE of 0 bytes overlaps none) and
// Completion (BYTES = OFFSET + PAYLEN); Transport format (MTU 256 to the configuration's
// largest).
// +qps (32) connections, connection i with RQ stride 2^(i mod 4) blocks on both sides (its
// largest SGE count 2, 6, 14 or 16) and MTU code i mod (codes of the configuration), so every
// stride meets every MTU; MAC always ready, no pacing: A sends as fast as it can. Per
// connection +msgs (10) Sends (half of them with immediate, 30% of 1 to 256 bytes, the rest
// 1 byte to +max_pkts (4) MTUs) from 1 to 16 source SGEs; B posts every receive WQE at the
// start, each with 1 to the stride's largest SGE count of SGEs whose lengths split the Send's
// length plus up to 64 bytes of slack at random, about one SGE in six of 0 bytes (never all).
// A's senders post with flow control and ring after each WQE.
// Checks: every receive CQE (byte count, immediate, RQ index, order per queue) and every byte
// placed, guard bytes untouched: scoreboard and reference model; every ACK at A acknowledges
// only packets whose data is in B's memory (ack_place_mon).
// MEASURE (decide nothing; no target of the specification applies to this mix):
//   send_mix_core_cycles_per_pkt_<cfg>   B's request descriptors (omr_unit_stamps RXREQ),
//                                        10th to 90th percentile, core cycles per descriptor;
//   send_mix_payload_bytes_per_cycle_<cfg>  Send payload placed per core cycle from the first
//                                        to the last request descriptor;
//   send_mix_core_cycles_per_send_<cfg>  core cycles per Send completed at B over the same span.
class omr_e2e_send_mix extends omr_e2e_send_base;
  int unsigned n_qps;
  int unsigned n_msgs;
  int unsigned max_pkts;
  int unsigned plan_len [int unsigned] [$];
  bit          plan_imm [int unsigned] [$];

  function new(string name, omr_env env);
    super.new(name, env);
    n_qps    = plusarg_int("qps", 32);
    n_msgs   = plusarg_int("msgs", 10);
    max_pkts = plusarg_int("max_pkts", 4);
    if (n_qps > omr_tb_cfg_pkg::NUM_QP / 2) n_qps = omr_tb_cfg_pkg::NUM_QP / 2;
  endfunction

  // Largest SGE count per stride code (DRAM structures: up to 2 SGEs 1 block, 6 2, 14 4, 16 8)
  static function int unsigned max_sge_of(int unsigned code);
    case (code)
      0: return 2;
      1: return 6;
      2: return 14;
      default: return 16;
    endcase
  endfunction

  virtual function void shape_qps(omr_e2e_conn c);
    for (int s = 0; s < 2; s++) c.qp[s].rq_max_sge = max_sge_of(c.index % 4);
  endfunction

  // A receive WQE of capacity cap in n SGEs, about one in six of them of 0 bytes (never all).
  task post_recv_mix(omr_e2e_conn c, int unsigned cap, int unsigned n);
    int unsigned lens  [$];
    int unsigned pieces[$];
    bit          zero  [$];
    int unsigned n_nz = 0;
    for (int unsigned i = 0; i < n; i++) begin
      zero.push_back(rng.chance(17));
      if (!zero[i]) n_nz++;
    end
    if (n_nz == 0) begin
      zero[rng.range(0, n - 1)] = 1'b0;
      n_nz = 1;
    end
    if (n_nz > cap) begin
      // More non-empty SGEs than bytes: the surplus ones are empty.
      foreach (zero[i]) if (!zero[i] && n_nz > cap) begin
        zero[i] = 1'b1;
        n_nz--;
      end
    end
    split(cap, n_nz, pieces);
    foreach (zero[i]) begin
      if (zero[i] || pieces.size() == 0) lens.push_back(0);
      else lens.push_back(pieces.pop_front());
    end
    post_recv_sges(c, 1, lens, 1'b1);
  endtask

  task sender(omr_e2e_conn c);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned nsrc;
    foreach (plan_len[c.index][k]) begin
      nsrc    = rng.range(1, 16);
      w       = send_wqe(c, 0, plan_imm[c.index][k], plan_len[c.index][k], nsrc, 1'b1);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED) | (rng.chance(30) ? 8'(1 << `OMR_WQF_SOLICITED) : 8'h00);
      post_w(c, w, m);
      ring(c, 0);
    end
  endtask

  virtual task body();
    omr_cq           cq;
    omr_e2e_conn     watch[$];
    longint unsigned t[$];
    longint unsigned t0;
    longint unsigned t1;
    int unsigned     lo;
    int unsigned     hi;
    int unsigned     mtu;
    int unsigned     n;
    int unsigned     code;
    longint unsigned bytes = 0;
    int unsigned     n_sends = 0;
    int unsigned     n_drop;
    string           dline;
    int unsigned     combos[string];
    info($sformatf("Send mix: %0d connections x %0d Sends, receive WQE strides 1/2/4/8, up to %0d MTUs",
                   n_qps, n_msgs, max_pkts));
    max_outstanding = 8;
    push_pct        = 20;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_qps, -2, 1'b0, 0, 1);
    for (int i = 0; i < 2; i++) make_regions(i, 2, 1 << 18, 2, 1 << 23);
    watch = conns;
    fork
      ack_place_mon(watch);
    join_none
    foreach (conns[c]) begin
      mtu  = conns[c].qp[0].mtu();
      code = c % 4;
      combos[$sformatf("stride %0d MTU %0d", 1 << code, mtu)] = 1;
      for (int unsigned k = 0; k < n_msgs; k++) begin
        n = rng.chance(30) ? rng.range(1, 256) : rng.range(1, max_pkts * mtu);
        plan_len[c].push_back(n);
        plan_imm[c].push_back(rng.chance(50));
        post_recv_mix(conns[c], n + rng.range(0, 64), rng.range(1, max_sge_of(code)));
        bytes += 64'(n);
      end
      ring_rq(conns[c], 1);
    end
    info($sformatf("%0d stride and MTU pairs among the connections", combos.num()));
    env.enable();
    t0 = env.core.cycle;
    fork
      begin
        foreach (conns[c]) begin
          automatic omr_e2e_conn cc = conns[c];
          fork
            sender(cc);
          join_none
        end
        wait fork;
      end
    join
    drain_traffic("Send mix");
    t1 = env.core.cycle;
    for (int i = 0; i < omr_unit_stamps::t[1][omr_unit_stamps::RXREQ].size(); i++) begin
      longint unsigned s = omr_unit_stamps::t[1][omr_unit_stamps::RXREQ][i];
      if (s >= t0 && s <= t1) t.push_back(s);
    end
    n_sends = n_qps * n_msgs;
    lo      = t.size() / 10;
    hi      = (t.size() * 9) / 10;
    if (check(t.size() != 0 && hi > lo + 1 && t[hi] > t[lo], $sformatf(
              "%0d request descriptors at B for %0d Sends", t.size(), n_sends))) begin
      $display("MEASURE send_mix_core_cycles_per_pkt_%s %0.3f core_cycles",
               omr_tb_cfg_pkg::CFG_NAME, real'(t[hi] - t[lo]) / real'(hi - lo));
      $display("MEASURE send_mix_payload_bytes_per_cycle_%s %0.3f bytes",
               omr_tb_cfg_pkg::CFG_NAME, real'(bytes) / real'(t[t.size()-1] - t[0] + 1));
      $display("MEASURE send_mix_core_cycles_per_send_%s %0.3f core_cycles",
               omr_tb_cfg_pkg::CFG_NAME, real'(t[t.size()-1] - t[0] + 1) / real'(n_sends));
    end
    rx_drops(1, n_drop, dline);
    info($sformatf("B's RX parser drops %0d:%s (MAC always ready, not paced: drops are allowed and recovered by retransmission)",
                   n_drop, dline));
    ack_place_summary();
    finish_e2e();
  endtask
endclass
