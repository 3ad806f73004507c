// omr_retx_probe_data: what omr_tb_retx_probe (connected by hierarchical reference in
// omr_tb_top to instance A's requester retransmission) saw, for the test of an ACK arriving in
// the cycle its retransmit timer fires (omr_e2e_ack_expiry): per queue, the deadline and cycle
// of the last link of its retransmit entry into the timer wheel, the cycle of its last
// retransmit expiry offered by the wheel, the cycle its last ACK descriptor was first offered
// to the unit, and the cycles in which both were offered together (the corner case); the
// cycle of the last timer tick and the wheel's tick count. Also, written by omr_tb_top and
// counted only while instance A's core_rst is low (never from the random state before the
// first reset): A's request packets, those with the retransmission flag, and its requester's
// NAK sequences, RNR NAKs, retransmit timeouts and rewinds (Requester retransmission, Events
// 1, 2, 14 and 6); and per instance the number of times core_rst and mac_rst were released
// and the queues the completion unit moved to ERROR or reported broken (its events 7 and 8),
// and the frames its RX parser dropped (RX parser, Events: event 4, any drop reason).
class omr_retx_probe_data;
  static longint unsigned arm_cycle[int unsigned];
  static int unsigned     arm_dl[int unsigned];
  static longint unsigned exp_cycle[int unsigned];
  static longint unsigned ack_cycle[int unsigned];
  static int unsigned     n_together[int unsigned];
  static longint unsigned tick_cycle;
  static int unsigned     now_tick;
  static longint unsigned a_req_pkts;
  static longint unsigned a_retx_pkts;
  static longint unsigned a_nak_seqs;
  static longint unsigned a_rnr_naks;
  static longint unsigned a_timeouts;
  static longint unsigned a_rewinds;
  static int unsigned     core_rst_releases        [2];
  static int unsigned     mac_rst_releases         [2];
  static int unsigned     qp_errors                [2];
  static int unsigned     rx_drops                 [2];

  static function int unsigned together(int unsigned q);
    return n_together.exists(q) ? n_together[q] : 0;
  endfunction

  static function longint unsigned get(const ref longint unsigned a[int unsigned],
                                       input int unsigned q);
    return a.exists(q) ? a[q] : 0;
  endfunction
endclass
