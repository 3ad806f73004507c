// omr_e2e_lossfree_chk: in a loss-free run, instance A's requester had no NAK sequence, no
// retransmit timeout and no rewind but those that end RNR waits (Requester retransmission,
// Events: event 6 counts each rewind, the end of an RNR wait among them). An RNR NAK refuses a
// Send and drops what follows it at the responder; on a selective-repeat queue the packets
// behind it are marked, so the refused Send's resent FIRST, taken with its LAST unmarked,
// draws one NAK sequence for the new gap and a one-packet replay (Responder, Selective
// repeat): each RNR NAK allows one NAK sequence, and each NAK sequence one more rewind. A run
// is loss-free when, over the whole test, the link model dropped, duplicated, reordered,
// corrupted, held back by a gate or did not deliver (direction off, frame aborted by the
// instance) no frame, neither memory model answered a burst with SLVERR or DECERR, neither RX
// parser dropped a frame (any drop reason: a test that runs its MAC models above the port
// rate drops by design), no frame was injected into an RX port, neither instance's core_rst
// or mac_rst was released more than once (a reset under traffic cuts frames), and neither
// completion unit moved a queue to ERROR or reported one broken (events 7 and 8; a queue in
// error drops its own frames or refuses its peer's, so sequence gaps follow without any loss
// on the link). Otherwise end_check prints which of these made the run lossy and checks
// nothing of A's retransmissions. The counts come from omr_tb_top (omr_retx_probe_data),
// taken only while A's core_rst is low. Added by omr_tb_top to every top-level test as an
// environment extension. +lossfree_check=0 turns it off, which counts as a failed check;
// +lossfree_check=2 applies it even to a run that is not loss-free (to show that it fails
// when A retransmits).
class omr_e2e_lossfree_chk extends omr_component;
  omr_env env;

  function new(string name, omr_component parent, omr_env env);
    super.new(name, parent);
    this.env = env;
  endfunction

  virtual task run();
  endtask

  // Appends " <n> <what>;" to r when n is not zero.
  function void add_reason(ref string r, input longint unsigned n, input string what);
    if (n != 0) r = {r, $sformatf(" %0d %s;", n, what)};
  endfunction

  // Why the run is not loss-free ("" when it is).
  function string lossy_reasons();
    string       r = "";
    string       lbl;
    int unsigned n_gated = 0;
    foreach (env.link.rules[i]) if (env.link.rules[i].gate) n_gated += env.link.rules[i].dropped;
    for (int d = 0; d < 2; d++) begin
      lbl = env.node[d].label;
      add_reason(r, env.link.n_dropped[d], $sformatf("frames from %0d dropped", d));
      add_reason(r, env.link.n_dup[d], $sformatf("frames from %0d duplicated", d));
      add_reason(r, env.link.n_reordered[d], $sformatf("frames from %0d reordered", d));
      add_reason(r, env.link.n_corrupted[d], $sformatf("frames from %0d corrupted", d));
      add_reason(r, env.link.n_off[d], $sformatf("frames from %0d not delivered (off)", d));
      add_reason(r, env.link.n_aborted[d], $sformatf("frames from %0d aborted", d));
      add_reason(r, env.node[d].mem.n_rd_err + env.node[d].mem.n_wr_err, $sformatf(
                 "bursts answered with an error by %s memory", lbl));
      add_reason(r, env.node[d].mac.n_rx_injected, $sformatf(
                 "frames injected into %s's RX port", lbl));
      add_reason(r, 64'(omr_retx_probe_data::rx_drops[d]), $sformatf(
                 "frames dropped by %s's RX parser", lbl));
      add_reason(r, 64'(omr_retx_probe_data::qp_errors[d]), $sformatf(
                 "queues of %s moved to ERROR or broken", lbl));
      if (omr_retx_probe_data::core_rst_releases[d] > 1 ||
          omr_retx_probe_data::mac_rst_releases[d] > 1)
        r = {r, $sformatf(" %s reset under traffic;", lbl)};
    end
    add_reason(r, 64'(n_gated), "frames held by link gates");
    return r;
  endfunction

  virtual function void end_check();
    string why;
    if (plusarg_int("lossfree_check", 1) == 0) begin
      void'(check(1'b0, "loss-free retransmission check turned off by +lossfree_check=0"));
      return;
    end
    why = lossy_reasons();
    if (why != "" && plusarg_int("lossfree_check", 1) == 2) begin
      info({"loss-free retransmission check applied by +lossfree_check=2 although:", why});
    end else if (why != "") begin
      info({"loss-free retransmission check not applied, the run is not loss-free:", why});
      return;
    end
    info($sformatf(
         "loss-free run: A had %0d NAK sequences, %0d RNR NAKs, %0d timeouts, %0d rewinds",
         omr_retx_probe_data::a_nak_seqs,
         omr_retx_probe_data::a_rnr_naks,
         omr_retx_probe_data::a_timeouts,
         omr_retx_probe_data::a_rewinds
         ));
    void'(check(
        omr_retx_probe_data::a_nak_seqs <= omr_retx_probe_data::a_rnr_naks,
        $sformatf(
            "loss-free run: A's requester processed %0d NAK sequences for %0d RNR NAKs",
            omr_retx_probe_data::a_nak_seqs,
            omr_retx_probe_data::a_rnr_naks)
    ));
    void'(check(
        omr_retx_probe_data::a_timeouts == 0,
        $sformatf(
            "loss-free run: A's requester had %0d retransmit timeouts, expected none",
            omr_retx_probe_data::a_timeouts)
    ));
    void'(check(
        omr_retx_probe_data::a_rewinds <=
            omr_retx_probe_data::a_rnr_naks + omr_retx_probe_data::a_nak_seqs,
        $sformatf(
            "loss-free run: A's requester issued %0d rewinds for %0d RNR NAKs, %0d NAK sequences",
            omr_retx_probe_data::a_rewinds,
            omr_retx_probe_data::a_rnr_naks,
            omr_retx_probe_data::a_nak_seqs)
    ));
  endfunction
endclass
