// omr_link_model: joins instance 0's TX to instance 1's RX and back. Per frame and by seed it
// drops (drop_pm per mille), duplicates (dup_pm), holds the frame back behind the next one
// (reorder_pm; a held frame is released after hold_cycles mac_clk cycles if none follows) or
// flips one bit at a byte from corrupt_from on (corrupt_pm). Frames the instance aborted
// (tuser) are discarded, as a MAC would. enabled[d] switches direction d (from instance d)
// off: its frames are then counted and not delivered. Targeted drops (add_drop) discard the
// transport frames of one direction that match a destination QPN, a kind (data packet, ACK,
// NAK: an ACK frame whose syndrome is not ACK) and optionally a PSN: every match, or `count`
// of them after the first `skip`; a gate (add_gate) holds such frames instead, until the test
// releases them (release_gate; release_gates interleaves several gates' frames). A periodic drop (add_drop_one_in) takes exactly one of every
// `every` matching frames, at a position in each block of `every` drawn from the link's
// seeded generator when the block starts, so the rate is exact and the positions are fixed by
// the test seed. deliver_copy lets a test deliver one more copy of a frame
// instance d sent at a moment it chooses (a duplicate timed against other traffic). Every
// decision is published on ev_pub.
class omr_link_model extends omr_component;
  typedef enum int {
    DROP_ANY,
    DROP_DATA,
    DROP_ACK,
    DROP_NAK
  } drop_kind_e;
  typedef struct {
    int          d;
    int          qpn;
    drop_kind_e  kind;
    int          psn;
    int unsigned skip;
    int unsigned count;
    int unsigned seen;
    int unsigned dropped;
    bit          gate;
    // Periodic rule: every is the block length (0: not periodic), pick the position taken in
    // the current block (0-based)
    int unsigned every;
    int unsigned pick;
  } drop_rule_t;

  omr_mac_model                   mac         [2];
  bit                             enabled     [2];
  int unsigned                    drop_pm;
  int unsigned                    dup_pm;
  int unsigned                    reorder_pm;
  int unsigned                    corrupt_pm;
  int unsigned                    corrupt_from         = 14;
  int unsigned                    hold_cycles          = 2000;
  omr_publisher #(omr_link_event) ev_pub;
  longint unsigned                n_frames    [2];
  longint unsigned                n_dropped   [2];
  longint unsigned                n_dup       [2];
  longint unsigned                n_reordered [2];
  longint unsigned                n_corrupted [2];
  longint unsigned                n_aborted   [2];
  longint unsigned                n_off       [2];
  drop_rule_t                     rules       [$];
  omr_frame                       gated[int]      [$];

  function new(string name, omr_component parent, omr_mac_model m0, omr_mac_model m1);
    super.new(name, parent);
    mac[0]     = m0;
    mac[1]     = m1;
    enabled[0] = 1'b1;
    enabled[1] = 1'b1;
    ev_pub     = new({name, ".ev"});
  endfunction

  virtual task run();
    fork
      direction(0);
      direction(1);
    join
  endtask

  // A targeted drop of frames from instance d to QPN qpn (-1: any) of a kind, PSN psn (-1:
  // any): the matches after the first skip, count of them (0: every one). Returns its index.
  function int add_drop(int d, int qpn, drop_kind_e kind, int psn = -1, int unsigned skip = 0,
                        int unsigned count = 0);
    drop_rule_t r;
    r.d       = d;
    r.qpn     = qpn;
    r.kind    = kind;
    r.psn     = psn;
    r.skip    = skip;
    r.count   = count;
    r.seen    = 0;
    r.dropped = 0;
    r.gate    = 1'b0;
    r.every   = 0;
    r.pick    = 0;
    rules.push_back(r);
    return rules.size() - 1;
  endfunction

  // A periodic drop: of the frames from instance d to QPN qpn (-1: any) of a kind, after the
  // first `skip`, exactly one in each block of `every` (every >= 1), at a position drawn from
  // the link's generator when the block's first frame is seen; count drops at most (0: no
  // limit). The frames are
  // counted in the order the link sees them, first copies and repeats alike. Returns its index.
  function int add_drop_one_in(int d, int qpn, drop_kind_e kind, int unsigned every,
                               int unsigned count = 0, int unsigned skip = 0);
    int i = add_drop(d, qpn, kind, -1, skip, count);
    rules[i].every = (every == 0) ? 1 : every;
    return i;
  endfunction

  // Frames rule i has seen so far (matches, taken or not).
  function int unsigned rule_seen(int i);
    return rules[i].seen;
  endfunction

  // A gate: like add_drop, but the frames taken are held until release_gate(i).
  function int add_gate(int d, int qpn, drop_kind_e kind, int psn = -1, int unsigned skip = 0,
                        int unsigned count = 0);
    int i = add_drop(d, qpn, kind, psn, skip, count);
    rules[i].gate = 1'b1;
    return i;
  endfunction

  // Frames gate i holds now.
  function int unsigned gate_held(int i);
    return gated.exists(i) ? gated[i].size() : 0;
  endfunction

  // Delivers the frames gate i holds, in order, now.
  function void release_gate(int i);
    omr_link_event ev;
    if (!gated.exists(i)) return;
    foreach (gated[i][k]) begin
      ev        = new();
      ev.from   = rules[i].d;
      ev.frame  = gated[i][k];
      ev.action = "released";
      deliver(rules[i].d, gated[i][k], ev);
      ev_pub.write(ev);
    end
    gated[i].delete();
  endfunction

  // Delivers the frames the gates gi hold now, interleaved: the first frame of each gate in
  // the order of gi, then the second of each, and so on (each gate's frames stay in order).
  function void release_gates(const ref int gi[$]);
    omr_link_event ev;
    bit            more = 1'b1;
    for (int k = 0; more; k++) begin
      more = 1'b0;
      foreach (gi[j]) begin
        if (!gated.exists(gi[j]) || k >= gated[gi[j]].size()) continue;
        more      = 1'b1;
        ev        = new();
        ev.from   = rules[gi[j]].d;
        ev.frame  = gated[gi[j]][k];
        ev.action = "released";
        deliver(rules[gi[j]].d, gated[gi[j]][k], ev);
        ev_pub.write(ev);
      end
    end
    foreach (gi[j]) if (gated.exists(gi[j])) gated[gi[j]].delete();
  endfunction

  // Frames rule i dropped so far.
  function int unsigned rule_dropped(int i);
    return rules[i].dropped;
  endfunction

  // Stops rule i: it matches nothing more.
  function void end_drop(int i);
    rules[i].count = rules[i].dropped;
    if (rules[i].count == 0) rules[i].d = -1;
  endfunction

  // Whether a targeted drop (take 1) or gate (take 2) takes frame f from instance d (counting
  // it in the first rule that matches and still takes frames).
  protected function bit rule_take(int d, omr_frame f, output int take);
    omr_pkt p;
    bit     k;
    take = 0;
    if (rules.size() == 0) return 1'b0;
    p = omr_wire::parse(f.data);
    if (!p.is_transport) return 1'b0;
    foreach (rules[i]) begin
      if (rules[i].d != d || (rules[i].qpn >= 0 && p.dqpn != 32'(rules[i].qpn))) continue;
      if (rules[i].psn >= 0 && p.psn[23:0] != 24'(rules[i].psn)) continue;
      case (rules[i].kind)
        DROP_DATA: k = p.opcode != `OMR_OPC_ACK;
        DROP_ACK:  k = p.opcode == `OMR_OPC_ACK && p.syndrome == `OMR_SYN_ACK;
        DROP_NAK:  k = p.opcode == `OMR_OPC_ACK && p.syndrome != `OMR_SYN_ACK;
        default:   k = 1'b1;
      endcase
      if (!k) continue;
      rules[i].seen++;
      if (rules[i].seen <= rules[i].skip) continue;
      if (rules[i].every != 0) begin
        int unsigned pos = (rules[i].seen - rules[i].skip - 1) % rules[i].every;
        if (pos == 0) rules[i].pick = rng.range(0, rules[i].every - 1);
        if (pos != rules[i].pick) continue;
      end
      if (rules[i].count != 0 && rules[i].dropped >= rules[i].count) continue;
      rules[i].dropped++;
      take = rules[i].gate ? 2 : 1;
      if (rules[i].gate) gated[i].push_back(f);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  protected function void deliver(int d, omr_frame f, omr_link_event ev);
    mac[1-d].send_rx(f.copy());
    ev.delivered++;
  endfunction

  // One more copy of frame f, sent by instance d, to the other instance now (behind the
  // frames already queued at its RX port): counted and published as a duplicate.
  function void deliver_copy(int d, omr_frame f);
    omr_link_event ev = new();
    ev.from   = d;
    ev.frame  = f;
    ev.action = "dup";
    n_dup[d]++;
    deliver(d, f, ev);
    info(ev.convert2string(), 3);
    ev_pub.write(ev);
  endfunction

  protected task direction(int d);
    omr_channel #(omr_frame) ch = mac[d].tx_pub.subscribe($sformatf("%s.in%0d", name, d));
    omr_frame                f;
    omr_frame                g;
    omr_frame                held;
    omr_link_event           held_ev;
    omr_link_event           ev;
    longint unsigned         held_at;
    longint unsigned         now = 0;
    int unsigned             at;
    int                      take;
    forever begin
      @(posedge mac[d].tx_vif.clk);
      now++;
      if (held != null && now - held_at >= 64'(hold_cycles)) begin
        deliver(d, held, held_ev);
        held = null;
      end
      if (!ch.try_get(f)) continue;
      n_frames[d]++;
      ev       = new();
      ev.from  = d;
      ev.frame = f;
      if (f.aborted) begin
        n_aborted[d]++;
        ev.action = "aborted";
      end else if (!enabled[d]) begin
        n_off[d]++;
        ev.action = "off";
      end else if (rule_take(d, f, take)) begin
        if (take == 1) n_dropped[d]++;
        ev.action = (take == 1) ? "drop" : "gate";
      end else if (rng.chance_pm(drop_pm)) begin
        n_dropped[d]++;
        ev.action = "drop";
      end else if (rng.chance_pm(dup_pm)) begin
        n_dup[d]++;
        ev.action = "dup";
        deliver(d, f, ev);
        deliver(d, f, ev);
      end else if (held == null && rng.chance_pm(reorder_pm)) begin
        n_reordered[d]++;
        ev.action = "reorder";
        held      = f;
        held_ev   = ev;
        held_at   = now;
      end else if (rng.chance_pm(corrupt_pm) && f.data.size() > corrupt_from) begin
        n_corrupted[d]++;
        ev.action       = "corrupt";
        g               = f.copy();
        at              = rng.range(corrupt_from, g.data.size() - 1);
        g.data[at]      = g.data[at] ^ (8'h01 << rng.range(0, 7));
        g.note          = $sformatf("corrupted at byte %0d", at);
        ev.corrupt_byte = int'(at);
        deliver(d, g, ev);
      end else begin
        ev.action = "pass";
        deliver(d, f, ev);
      end
      // A held frame goes after the frame that overtook it.
      if (held != null && held != f) begin
        deliver(d, held, held_ev);
        held = null;
      end
      info(ev.convert2string(), 3);
      ev_pub.write(ev);
    end
  endtask

  virtual function void end_check();
    for (int d = 0; d < 2; d++)
    info($sformatf(
         {
           "from %0d: %0d frames, %0d dropped, %0d duplicated, %0d reordered, %0d corrupted, ",
           "%0d aborted, %0d not delivered (off)"
         },
         d,
         n_frames[d],
         n_dropped[d],
         n_dup[d],
         n_reordered[d],
         n_corrupted[d],
         n_aborted[d],
         n_off[d]
         ));
  endfunction
endclass
