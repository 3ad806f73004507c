// ktu_scoreboard: checks every result piece against the reference model's expectation, in
// the order the key unit chapter promises (Ordering decision; Ordering guarantee). Placement
// clients (rplr, rtxr): pieces leave in that client's acceptance order, one expected queue per
// client. Gather clients (greq, grsp): per queue in acceptance order, across queues in any
// order, a packet's pieces consecutive. A gather piece that starts a packet is identified by
// its frame handle (the bench gives each outstanding packet of a client its own handle, as the
// senders do) and must belong to the oldest outstanding request of its queue; the pieces after
// it, up to the packet's last, must belong to that packet, each with its handle. Clients may
// overtake each other. Error reports on m_err carry no order across clients and are matched as
// a multiset of (qid, syndrome). Latencies, from acceptance to the transfer of a request's last
// piece, are kept per client and for the requests marked hot.
class ktu_scoreboard extends omr_component;
  ktu_req          pend            [NCL] [$];
  int unsigned     rep_exp[string];
  longint unsigned n_pieces;
  longint unsigned n_reqs;
  longint unsigned n_reps;
  longint unsigned n_err_pieces;
  ktu_lat_stat     lat             [NCL];
  ktu_lat_stat     lat_hot;
  // Hot requests that completed while the window was open, and their latencies
  bit              win_on;
  ktu_lat_stat     lat_win;
  // Gather clients: the request whose pieces are being released (null between packets), and
  // the frame handles free for new packets.
  ktu_req          cur             [NCL];
  int unsigned     hdl_free        [NCL] [$];

  function new(string name, omr_component parent);
    super.new(name, parent);
    for (int c = 0; c < NCL; c++) lat[c] = new($sformatf("latency %s", client_name(c)));
    lat_hot = new("latency hot");
    lat_win = new("latency hot during the walk");
    fill_handles();
  endfunction

  function void fill_handles();
    for (int c = CL_GAT; c <= CL_RRD; c++) begin
      hdl_free[c].delete();
      for (int h = 0; h < (1 << `OMR_TXH_W); h++) hdl_free[c].push_back(h);
    end
  endfunction

  // A frame handle for a new packet of gather client c; 0 when every handle is outstanding.
  function bit take_handle(int c, output bit [`OMR_TAG_W-1:0] hdl);
    if (hdl_free[c].size() == 0) return 1'b0;
    hdl = `OMR_TAG_W'(hdl_free[c].pop_front());
    return 1'b1;
  endfunction

  static function string rep_key(int qid, bit [`OMR_ERR_W-1:0] code);
    return $sformatf("%0d:%02h", qid, code);
  endfunction

  function void accepted(ktu_req r, longint unsigned cycle);
    r.acc_cycle = cycle;
    pend[r.client].push_back(r);
    if (r.exp_rep) rep_exp[rep_key(int'(r.qid), r.exp_code)]++;
  endfunction

  function void piece(int c, ktu_piece o, longint unsigned cycle);
    ktu_req r;
    n_pieces++;
    if (o.err) n_err_pieces++;
    if (pend[c].size() == 0) begin
      error($sformatf("%s: unexpected piece %s (no request outstanding)", client_name(c), o.str(c)
            ));
      return;
    end
    if (c >= CL_RPL) r = pend[c][0];
    else r = gather_owner(c, o);
    if (r == null) return;
    compare(c, r, o, cycle);
  endfunction

  function int index_of(int c, ktu_req r);
    foreach (pend[c][i]) if (pend[c][i] == r) return i;
    return -1;
  endfunction

  // The request a gather piece belongs to. Inside a packet: the current request, and the
  // piece must carry its handle (a packet's pieces are consecutive). Otherwise the piece starts
  // a packet: the outstanding packet-first request with the piece's handle, which must be the
  // oldest outstanding request of its queue (per-queue request order). Returns null, after an
  // error, when no request owns the piece.
  function ktu_req gather_owner(int c, ktu_piece o);
    ktu_req r = cur[c];
    int     k = -1;
    int     older = -1;
    if (r != null) begin
      void'(check(
          o.tag == r.tag,
          $sformatf(
              {
                "%s: piece %s with handle %0d inside the packet of handle %0d (%s): ",
                "a packet's pieces must be consecutive"
              },
              client_name(
                  c
              ),
              o.str(
                  c
              ),
              o.tag,
              r.tag,
              r.convert2string())
      ));
      return r;
    end
    foreach (pend[c][i]) begin
      if (pend[c][i].tag == o.tag && pend[c][i].first && pend[c][i].n_seen == 0) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      error($sformatf(
            "%s: piece %s with handle %0d starts no outstanding packet",
            client_name(
                c
            ),
            o.str(
                c
            ),
            o.tag
            ));
      return null;
    end
    r = pend[c][k];
    for (int i = 0; i < k; i++) begin
      if (pend[c][i].qid == r.qid) begin
        older = i;
        break;
      end
    end
    void'(check(
        older < 0,
        $sformatf(
            "%s: piece %s of %s overtakes %s of the same queue",
            client_name(
                c
            ),
            o.str(
                c
            ),
            r.convert2string(),
            (older < 0) ? "" : pend[c][older].convert2string())
    ));
    cur[c] = r;
    return r;
  endfunction

  // Compares piece o with the next expected piece of request r and retires r after its last.
  function void compare(int c, ktu_req r, ktu_piece o, longint unsigned cycle);
    ktu_piece e;
    string    d;
    int       k;
    e = r.exp[r.n_seen];
    d = e.diff(o, c);
    void'(check(
        d == "",
        $sformatf(
            "%s: piece %0d of %s: %s differs: got %s, expected %s%s; %s",
            client_name(
                c
            ),
            r.n_seen,
            r.convert2string(),
            d,
            o.str(
                c
            ),
            e.str(
                c
            ),
            (r.why == "") ? "" : {" (", r.why, ")"},
            r.entry)
    ));
    info($sformatf("%s piece %s for %s", client_name(c), o.str(c), r.convert2string()), 2);
    r.n_seen++;
    // Resynchronisation after a mismatch: a placement piece with last, or an errored piece
    // (which covers its whole request), ends the request whatever was expected.
    if (r.n_seen < r.exp.size() && ((c >= CL_RPL && o.last) || o.err)) begin
      error($sformatf(
            "%s: %s ended after %0d of its %0d expected pieces",
            client_name(
                c
            ),
            r.convert2string(),
            r.n_seen,
            r.exp.size()
            ));
      r.n_seen = r.exp.size();
    end
    if (r.n_seen == r.exp.size()) begin
      r.done_cycle = cycle;
      lat[c].add(cycle - r.acc_cycle);
      if (r.hot) begin
        lat_hot.add(cycle - r.acc_cycle);
        if (win_on) lat_win.add(cycle - r.acc_cycle);
      end
      k = index_of(c, r);
      pend[c].delete(k);
      n_reqs++;
      if (c <= CL_RRD) next_of_packet(c, r);
    end
  endfunction

  // After gather request r is complete: the packet continues with the oldest outstanding
  // request of its queue (its requests were accepted back to back), or it ended and its handle
  // is free again. The unit releases a packet only once all its requests have their results,
  // so that next request must already be accepted.
  function void next_of_packet(int c, ktu_req r);
    cur[c] = null;
    if (r.last) begin
      hdl_free[c].push_back(int'(r.tag));
      return;
    end
    foreach (pend[c][i]) begin
      if (pend[c][i].qid == r.qid) begin
        cur[c] = pend[c][i];
        break;
      end
    end
    void'(check(
        cur[c] != null && cur[c].tag == r.tag && !cur[c].first,
        $sformatf(
            "%s: %s, not its packet's last, released with no next request of its packet accepted",
            client_name(
                c
            ),
            r.convert2string())
    ));
    if (cur[c] != null && (cur[c].tag != r.tag || cur[c].first)) cur[c] = null;
  endfunction

  function void report(int qid, bit [`OMR_ERR_W-1:0] code);
    string k = rep_key(qid, code);
    n_reps++;
    if (check(
            rep_exp.exists(
                k
            ) && rep_exp[k] > 0,
            $sformatf(
                "m_err: unexpected report qid %0d code %02h", qid, code)
        )) begin
      rep_exp[k]--;
      if (rep_exp[k] == 0) rep_exp.delete(k);
    end
  endfunction

  function int unsigned n_pending();
    int unsigned n = 0;
    for (int c = 0; c < NCL; c++) n += pend[c].size();
    return n;
  endfunction

  function bit empty();
    return n_pending() == 0 && rep_exp.size() == 0;
  endfunction

  function void on_reset();
    for (int c = 0; c < NCL; c++) begin
      pend[c].delete();
      cur[c] = null;
    end
    fill_handles();
    rep_exp.delete();
  endfunction

  virtual function void end_check();
    for (int c = 0; c < NCL; c++) begin
      void'(check(
          pend[c].size() == 0,
          $sformatf(
              "%s: %0d requests without their results%s",
              client_name(
                  c
              ),
              pend[c].size(),
              (pend[c].size() == 0) ? "" : {"; oldest ", pend[c][0].convert2string()})
      ));
    end
    foreach (rep_exp[k])
    error($sformatf("m_err: %0d expected reports %s never came", rep_exp[k], k));
    void'(check(n_reqs > 0, "no request completed"));
  endfunction
endclass
