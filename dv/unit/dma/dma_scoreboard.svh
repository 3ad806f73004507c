// dma_scoreboard: compares what the engine does with the reference model. The memory model
// reports every AXI burst and beat; the agents report every client transfer. Checks:
//   reads   - every AR burst lies inside the extent of exactly one in-flight read transaction
//             and never reads an err-marked gather fragment; no beat is requested twice;
//             every beat of a transaction's extent was returned before its last response beat;
//             read client responses: beat count, tag, last, data realigned to lane 0 with zero
//             lanes past the end, err from the first beat holding a byte of the first burst
//             that returned SLVERR/DECERR on to the last (data not compared on err beats);
//             gather packets: beat count, keep, last, data concatenated byte-contiguously
//             (zeros for err-marked fragments, bytes of error beats not compared, zero lanes
//             past the end), err only on the last beat, set iff a fragment was marked or a
//             burst of the packet returned an error;
//   writes  - every strobed byte belongs to one in-flight write transaction and carries its
//             data; a burst carries bytes of one transaction only; no byte is written twice;
//             a completion comes in request order per client, with its tag, after every byte
//             was written and every burst answered, err iff a burst returned an error;
//   scatter - sequence numbers consecutive at acceptance across both ports, at most one
//             acceptance per cycle; the retirement pointer never moves back, never passes the
//             count and never passes a scatter whose writes are not all answered; it reaches
//             the count at the end;
//   memory  - at the end, the memory model's store equals the expected image byte for byte.
class dma_scoreboard extends dma_component;
  dma_ref_model           refm;
  dma_cover               cov;
  dma_axi_mem             mem;

  // Scatter numbering and retirement (unwrapped counts since the last reset).
  longint unsigned        seq_next;
  longint unsigned        retired;
  logic            [15:0] retire_last;
  dma_sc_req              by_seq[longint unsigned];
  int                     acc_this_cycle;
  longint                 acc_cycle;

  // Counts since the last reset, for the event checks.
  longint unsigned        ar_bursts[string];
  longint unsigned        rd_err_bursts;
  longint unsigned        err_frag_windows         [     2];
  longint unsigned        wr_accepted              [     2];
  longint unsigned        sc_accepted;
  // Totals over the test, for the summary.
  longint unsigned        n_rd_checked             [NUM_RD];
  longint unsigned        n_rd_beats;
  longint unsigned        n_pkt_checked            [     2];
  longint unsigned        n_gat_beats;
  longint unsigned        n_wr_checked             [     2];
  longint unsigned        n_sc_checked             [     2];
  longint unsigned        n_w_bytes;
  longint unsigned        n_mem_bytes_compared;

  function new(dma_ref_model refm, dma_cover cov);
    super.new("sb");
    this.refm = refm;
    this.cov  = cov;
    reset_state();
  endfunction

  virtual function void reset_state();
    seq_next    = 0;
    retired     = 0;
    retire_last = '0;
    by_seq.delete();
    ar_bursts.delete();
    ar_bursts["desc"] = 0;
    ar_bursts["ctx"]  = 0;
    ar_bursts["ktu"]  = 0;
    ar_bursts["greq"] = 0;
    ar_bursts["grsp"] = 0;
    rd_err_bursts     = 0;
    err_frag_windows  = '{0, 0};
    wr_accepted       = '{0, 0};
    sc_accepted       = 0;
  endfunction

  // ---- AXI side (called by the memory model) ----------------------------------------------
  function void on_ar(dma_axi_burst b);
    dma_rd_txn found[$];
    dma_rd_txn t;
    int        idx;
    refm.rd_touching(b.addr, b.end_addr(), found);
    if (!check(
            found.size() == 1,
            $sformatf(
                "%s touches %0d in-flight read transactions (expected exactly one)",
                b.str(),
                found.size())
        ))
      return;
    t = found[0];
    if (!check(!t.no_read, $sformatf("%s reads err-marked gather fragment %s", b.str(), t.str())))
      return;
    if (!check(
            t.ext_holds(
                b.addr, b.end_addr()
            ),
            $sformatf(
                "%s reads beats outside the extent of %s", b.str(), t.str())
        ))
      return;
    for (int k = 0; k < b.beats; k++) begin
      idx = int'((b.addr + longint'(k * KEEP_W) - t.ext_lo) / KEEP_L);
      void'(check(
          !t.beat_req[idx],
          $sformatf(
              "%s requests beat %h of %s a second time",
              b.str(),
              b.addr + longint'(k * KEEP_W),
              t.str())
      ));
      t.beat_req[idx] = 1'b1;
    end
    b.rd_owner = t;
    t.bursts.push_back(b);
    if (ar_bursts.exists(t.who)) ar_bursts[t.who]++;
  endfunction

  function void on_r(dma_axi_burst b, int k, logic [1:0] resp);
    dma_rd_txn t = b.rd_owner;
    int        idx;
    if (t == null) return;
    idx             = int'((b.addr + longint'(k * KEEP_W) - t.ext_lo) / KEEP_L);
    t.beat_ret[idx] = 1'b1;
    if (resp[1]) t.beat_err[idx] = 1'b1;
    if (k == b.beats - 1 && b.any_err) rd_err_bursts++;
  endfunction

  // One W beat at bus address a.
  function void on_w(dma_axi_burst b, longint unsigned a, data_t data, keep_t strb);
    dma_wr_txn       t;
    longint unsigned ba;
    int              o;
    int              n_bad = 0;
    int              n_stray = 0;
    string           first_bad;
    for (int i = 0; i < KEEP_W; i++) begin
      if (!strb[i]) continue;
      ba = a + longint'(i);
      t  = refm.wr_find(ba);
      if (t == null) begin
        if (n_stray == 0)
          error($sformatf("%s: strobed byte %h belongs to no in-flight write", b.str(), ba));
        n_stray++;
        continue;
      end
      if (b.wr_owner == null) begin
        b.wr_owner = t;
        t.n_bursts++;
        t.open_bursts++;
      end else if (b.wr_owner != t) begin
        error($sformatf("%s carries bytes of %s and of %s", b.str(), b.wr_owner.str(), t.str()));
        continue;
      end
      o = int'(ba - t.addr);
      if (t.written[o]) begin
        error($sformatf("%s: byte %h of %s written a second time", b.str(), ba, t.str()));
        continue;
      end
      t.written[o] = 1'b1;
      t.n_written++;
      n_w_bytes++;
      if (data[8*i+:8] != t.src_byte(o)) begin
        if (n_bad == 0)
          first_bad = $sformatf(
              "byte %h (offset %0d) is %h, expected %h", ba, o, data[8*i+:8], t.src_byte(o)
          );
        n_bad++;
      end
    end
    dma_log::n_checks++;
    if (n_bad > 0)
      error($sformatf(
            "%s of %s: %0d wrong bytes in the W beat at %h; first: %s",
            b.str(),
            b.wr_owner.str(),
            n_bad,
            a,
            first_bad
            ));
  endfunction

  function void on_b(dma_axi_burst b);
    dma_wr_txn t = b.wr_owner;
    if (!check(t != null, $sformatf("%s answered but carried no byte of any write", b.str())))
      return;
    t.open_bursts--;
    if (b.any_err) t.b_err = 1'b1;
    if (t.answered()) t.answered_cycle = longint'(dma_log::cycle);
  endfunction

  // ---- read client responses ---------------------------------------------------------------
  function void check_rd(dma_rd_req t, data_t d[$], bit e[$], bit l[$], logic [7:0] g[$]);
    int           nb = (t.len + KEEP_W - 1) / KEEP_W;
    int           fe = t.first_err_offset();
    int           feb = (fe < 0) ? nb : fe / KEEP_W;
    int           o;
    int           n_bad = 0;
    string        first_bad;
    byte unsigned want;
    n_rd_checked[t.client]++;
    n_rd_beats += 64'(d.size());
    void'(check(
        d.size() == nb, $sformatf("%s: %0d response beats, expected %0d", t.str(), d.size(), nb)
    ));
    void'(check(
        t.all_returned(),
        $sformatf(
            "%s: last response beat before every beat of its extent was read", t.str())
    ));
    for (int k = 0; k < d.size() && k < nb; k++) begin
      void'(check(
          g[k] == t.tag, $sformatf("%s beat %0d: tag %h, expected %h", t.str(), k, g[k], t.tag)
      ));
      void'(check(l[k] == (k == nb - 1), $sformatf("%s beat %0d: last %0d", t.str(), k, l[k])));
      void'(check(
          e[k] == (k >= feb),
          $sformatf(
              "%s beat %0d: err %0d, expected %0d (first errored burst starts at offset %0d)",
              t.str(),
              k,
              e[k],
              k >= feb,
              fe)
      ));
      if (k >= feb) continue;
      for (int i = 0; i < KEEP_W; i++) begin
        o    = k * KEEP_W + i;
        want = (o < t.len) ? refm.rd_byte(t.addr + longint'(o)) : 8'h00;
        if (d[k][8*i+:8] != want) begin
          if (n_bad == 0)
            first_bad = $sformatf(
                "beat %0d lane %0d (offset %0d): %h, expected %h", k, i, o, d[k][8*i+:8], want
            );
          n_bad++;
        end
      end
    end
    void'(check(
        n_bad == 0, $sformatf("%s: %0d wrong data bytes; first: %s", t.str(), n_bad, first_bad)
    ));
    if (fe >= 0) cov.hit({rd_name(t.client), "_response_with_err"});
    refm.rd_remove(t);
  endfunction

  // ---- gather packets ----------------------------------------------------------------------
  function void check_pkt(dma_gat_pkt p, data_t d[$], keep_t kp[$], bit e[$], bit l[$]);
    int          nb = p.n_beats();
    int          rem = p.total - (nb - 1) * KEEP_W;
    bit          want_err = p.any_marked() || p.any_axi_err();
    keep_t       want_keep;
    data_t       want_d                                       [];
    data_t       care                                         [];
    int          fi = 0;
    int          fo = 0;
    int          n_bad = 0;
    string       first_bad;
    dma_gat_frag f;
    n_pkt_checked[p.stream]++;
    n_gat_beats += 64'(d.size());
    want_d = new[nb];
    care   = new[nb];
    foreach (want_d[k]) begin
      want_d[k] = '0;
      care[k]   = '1;
    end
    // Expected payload: the fragments' bytes back to back from lane 0 of the first beat.
    for (int o = 0; o < p.total; o++) begin
      while (fo >= p.frags[fi].len) begin
        fi++;
        fo = 0;
      end
      f = p.frags[fi];
      if (!f.err) begin
        if (f.byte_err(f.addr + longint'(fo))) care[o/KEEP_W][8*(o%KEEP_W)+:8] = '0;
        else want_d[o/KEEP_W][8*(o%KEEP_W)+:8] = refm.rd_byte(f.addr + longint'(fo));
      end
      fo++;
    end
    foreach (p.frags[i]) begin
      if (!p.frags[i].err)
        void'(check(
            p.frags[i].all_returned(),
            $sformatf(
                "%s: last payload beat before every beat of fragment %0d was read", p.str(), i)
        ));
    end
    void'(check(
        d.size() == nb, $sformatf("%s: %0d payload beats, expected %0d", p.str(), d.size(), nb)
    ));
    for (int k = 0; k < d.size() && k < nb; k++) begin
      want_keep = (k == nb - 1) ? keep_t'((longint'(1) << rem) - 1) : '1;
      if (rem == KEEP_W && k == nb - 1) want_keep = '1;
      void'(check(
          kp[k] == want_keep,
          $sformatf(
              "%s beat %0d: keep %h, expected %h", p.str(), k, kp[k], want_keep)
      ));
      void'(check(l[k] == (k == nb - 1), $sformatf("%s beat %0d: last %0d", p.str(), k, l[k])));
      void'(check(
          e[k] == (k == nb - 1 && want_err),
          $sformatf(
              "%s beat %0d: err %0d, expected %0d (marked %0d, AXI error %0d)",
              p.str(),
              k,
              e[k],
              k == nb - 1 && want_err,
              p.any_marked(),
              p.any_axi_err())
      ));
      if (((d[k] ^ want_d[k]) & care[k]) != '0) begin
        for (int i = 0; i < KEEP_W; i++) begin
          if (care[k][8*i] && d[k][8*i+:8] != want_d[k][8*i+:8]) begin
            if (n_bad == 0)
              first_bad = $sformatf(
                  "beat %0d lane %0d: %h, expected %h", k, i, d[k][8*i+:8], want_d[k][8*i+:8]
              );
            n_bad++;
          end
        end
      end
    end
    void'(check(
        n_bad == 0, $sformatf("%s: %0d wrong payload bytes; first: %s", p.str(), n_bad, first_bad)
    ));
    if (want_err) cov.hit({gat_name(p.stream), "_packet_with_err"});
    foreach (p.frags[i]) refm.rd_remove(p.frags[i]);
  endfunction

  // ---- write completions -------------------------------------------------------------------
  function void check_wr_done(dma_wr_txn t, logic [7:0] want_tag, logic [7:0] tag, bit err);
    void'(check(
        tag == want_tag, $sformatf("%s: completion tag %h, expected %h", t.str(), tag, want_tag)
    ));
    void'(check(
        t.n_written == t.len,
        $sformatf(
            "%s: completed with %0d of its %0d bytes written", t.str(), t.n_written, t.len)
    ));
    void'(check(
        t.open_bursts == 0,
        $sformatf(
            "%s: completed with %0d bursts without write response", t.str(), t.open_bursts)
    ));
    void'(check(
        err == t.b_err, $sformatf("%s: completion err %0d, expected %0d", t.str(), err, t.b_err)
    ));
    if (t.b_err) cov.hit({t.who, "_completion_with_err"});
    refm.apply_write(t);
    refm.wr_remove(t);
  endfunction

  // ---- scatter numbering and retirement ----------------------------------------------------
  function void sc_accept(dma_sc_req t, logic [15:0] seq_seen);
    longint cyc = longint'(dma_log::cycle);
    if (acc_cycle == cyc) acc_this_cycle++;
    else begin
      acc_cycle      = cyc;
      acc_this_cycle = 1;
    end
    void'(check(acc_this_cycle == 1, "two scatters accepted in one cycle"));
    void'(check(
        seq_seen == seq_next[15:0],
        $sformatf(
            "%s accepted with sequence number %0d, expected %0d", t.str(), seq_seen, seq_next[15:0])
    ));
    t.seq            = seq_next;
    by_seq[seq_next] = t;
    seq_next++;
    sc_accepted++;
  endfunction

  // Called every cycle with m_scat_retire, after the cycle's write responses were taken.
  function void retire_sample(logic [15:0] r);
    logic            [15:0] delta = r - retire_last;
    longint unsigned        upto;
    if (!check(
            delta < 16'h8000,
            $sformatf(
                "retirement pointer moved back from %0d to %0d", retire_last, r)
        ))
      return;
    if (delta == 0) return;
    upto = retired + longint'(delta);
    if (!check(
            upto <= seq_next,
            $sformatf(
                "retirement pointer %0d passed the sequence count %0d", r, seq_next[15:0])
        )) begin
      retire_last = r;
      retired     = upto;
      return;
    end
    for (longint unsigned s = retired; s < upto; s++) begin
      if (by_seq.exists(s)) begin
        void'(check(
            by_seq[s].answered(),
            $sformatf(
                {
                  "retirement pointer %0d passed %s, whose writes are not all answered ",
                  "(%0d of %0d bytes written, %0d bursts open)"
                },
                r,
                by_seq[s].str_sc(),
                by_seq[s].n_written,
                by_seq[s].len,
                by_seq[s].open_bursts)
        ));
        by_seq.delete(s);
      end
    end
    cov.max_of("scatter_retire_lag_max", seq_next - upto);
    retire_last = r;
    retired     = upto;
  endfunction

  // ---- end of test -------------------------------------------------------------------------
  virtual function void end_check();
    dma_mem          actual = mem.store;
    longint unsigned a;
    int              n_bad = 0;
    longint unsigned keys               [$];
    void'(check(
        retired == seq_next,
        $sformatf(
            "retirement pointer ended at %0d scatters, %0d were accepted", retired, seq_next)
    ));
    void'(check(
        refm.rd_fly.size() == 0,
        $sformatf(
            "%0d read transactions still in flight at the end", refm.rd_fly.size())
    ));
    void'(check(
        refm.wr_fly.size() == 0,
        $sformatf(
            "%0d write transactions still in flight at the end", refm.wr_fly.size())
    ));
    // Memory: every line either side holds.
    foreach (actual.line[k]) keys.push_back(k);
    foreach (refm.exp.line[k]) if (!actual.line.exists(k)) keys.push_back(k);
    foreach (keys[j]) begin
      for (int i = 0; i < 64; i++) begin
        a = (keys[j] << 6) | longint'(i);
        if (refm.is_dc(a)) continue;
        n_mem_bytes_compared++;
        if (actual.get(a) != refm.exp.get(a)) begin
          if (n_bad < 10)
            error($sformatf("memory byte %h is %h, expected %h", a, actual.get(a), refm.exp.get(a)
                  ));
          n_bad++;
        end
      end
    end
    void'(check(n_bad == 0, $sformatf("%0d memory bytes differ from the expected image", n_bad)));
  endfunction

  function string counts();
    return $sformatf(
        {
          "reads desc %0d ctx %0d ktu %0d (%0d beats); gather packets req %0d ",
          "rsp %0d (%0d beats); writes ctx %0d cpl %0d; scatters scr %0d sct %0d; ",
          "%0d W bytes; %0d memory bytes compared"
        },
        n_rd_checked[0],
        n_rd_checked[1],
        n_rd_checked[2],
        n_rd_beats,
        n_pkt_checked[0],
        n_pkt_checked[1],
        n_gat_beats,
        n_wr_checked[0],
        n_wr_checked[1],
        n_sc_checked[0],
        n_sc_checked[1],
        n_w_bytes,
        n_mem_bytes_compared
    );
  endfunction

  function longint unsigned n_txn();
    return n_rd_checked[0] + n_rd_checked[1] + n_rd_checked[2] + n_pkt_checked[0] +
        n_pkt_checked[1] + n_wr_checked[0] + n_wr_checked[1] + n_sc_checked[0] + n_sc_checked[1];
  endfunction
endclass
