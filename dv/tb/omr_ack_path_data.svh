// omr_ack_path_data: what omr_tb_ack_path_probe (connected by hierarchical reference in
// omr_tb_top to instance A's requester retransmission and RX parser) saw, for the ACK-path
// rate tests (omr_e2e_ack_idle, omr_e2e_ack_burst): the core_clk cycles, in order, in which
// the unit took an ACK descriptor from the RX parser (s_ack, opcode ACK), held one offered
// and not taken, took a retransmit-entry expiry from its timer wheel (m_exp), admitted an arm
// event, and pulsed its events 0 (ACK processed) and 14 (retransmit timeout), and in which the
// RX parser pulsed its event 4 (a frame dropped, any reason); and of A's context cache: its
// events 0 (hit), 1 (miss), 2 (merge), 5 (set-conflict wait) and 9 (park), the cycles in
// which it refused a request offered by requester retransmission (valid, not ready) and in
// which it took a request of the segmenter. Recorded only while A's core_rst is low (never
// from the random state before the first reset).
class omr_ack_path_data;
  static longint unsigned ack_take[$];
  static longint unsigned ack_wait[$];
  static longint unsigned exp_take[$];
  static longint unsigned arm_take[$];
  static longint unsigned ack_done[$];
  static longint unsigned timeout[$];
  static longint unsigned rx_drop[$];
  static longint unsigned ctx_hit[$];
  static longint unsigned ctx_miss[$];
  static longint unsigned ctx_merge[$];
  static longint unsigned ctx_set_wait[$];
  static longint unsigned ctx_park[$];
  static longint unsigned ctx_retx_refused[$];
  static longint unsigned ctx_seg_take[$];

  // Entries of q in the cycles c0 to c1 (both included); q is in increasing order.
  static function int unsigned count(const ref longint unsigned q[$], input longint unsigned c0,
                                     input longint unsigned c1);
    int unsigned n = 0;
    foreach (q[i]) begin
      if (q[i] > c1) break;
      if (q[i] >= c0) n++;
    end
    return n;
  endfunction

  // The first entry of q at or after cycle c0 (0 when there is none).
  static function longint unsigned first_from(const ref longint unsigned q[$],
                                              input longint unsigned c0);
    foreach (q[i]) if (q[i] >= c0) return q[i];
    return 0;
  endfunction

  // The last entry of q (0 when q is empty).
  static function longint unsigned last(const ref longint unsigned q[$]);
    return q.size() == 0 ? 0 : q[q.size()-1];
  endfunction
endclass
