// ktu_scoreboard: checks every result piece against the reference model's expectation, in
// the order the key unit chapter promises: each client's results leave in that client's
// request order (Non-blocking behaviour and ordering; Unit interfaces: greq and grsp in
// order). Clients may overtake each other, so there is one expected queue per client. Error
// reports on m_err carry no order across clients and are matched as a multiset of
// (qid, syndrome). Latencies, from acceptance to the transfer of a request's last piece, are
// kept per client and for the requests marked hot.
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

  function new(string name, omr_component parent);
    super.new(name, parent);
    for (int c = 0; c < NCL; c++) lat[c] = new($sformatf("latency %s", client_name(c)));
    lat_hot = new("latency hot");
    lat_win = new("latency hot during the walk");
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
    ktu_req   r;
    ktu_piece e;
    string    d;
    n_pieces++;
    if (o.err) n_err_pieces++;
    if (pend[c].size() == 0) begin
      error($sformatf("%s: unexpected piece %s (no request outstanding)", client_name(c), o.str(c)
            ));
      return;
    end
    r = pend[c][0];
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
      void'(pend[c].pop_front());
      n_reqs++;
    end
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
    for (int c = 0; c < NCL; c++) pend[c].delete();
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
