// txb_cr_mon: the credit returns of the two payload classes (m_reqcr, m_rspcr). A frame's
// credits return when its last buffer row is read or it is dropped (TX frame builder chapter,
// Credits, Frame handles), or, for a frame without payload, at a time the chapter leaves open.
// The return port carries no handle, and two frames of different queues may have taken the
// same amount, so the bench cannot tell which frame a return belongs to and does not check the
// per-queue order of returns (the scoreboard checks per-queue order on the MAC port). A return
// is charged to the first frame of that amount whose descriptor and payload were taken and
// whose queue's earlier frames with payload were taken too. Checks, per return: some frame with
// blocks out took exactly that amount; the frame charged had its descriptor and every payload
// beat taken (its rows cannot have been read before); the account never rises above its
// initial credits; at the end every block is back.
class txb_cr_mon extends omr_component;
  vif_t        vif;
  txb_credit   cr       [3];
  int unsigned n_returns[3];

  function new(string name, omr_component parent, vif_t vif, txb_credit rsp, txb_credit req);
    super.new(name, parent);
    this.vif    = vif;
    cr[CLS_RSP] = rsp;
    cr[CLS_REQ] = req;
  endfunction

  // The index in owed of the frame a return of amt blocks is charged to: the first frame of
  // that amount whose descriptor and payload were taken and whose queue's earlier frames with
  // payload were all taken too (frames without payload hold no queue), else the first frame of
  // that amount, else the oldest frame of all (the checks then fail).
  function int pick(int c, int unsigned amt);
    bit open_q    [int];  // queues with an earlier frame with payload not yet taken
    int same = -1;
    foreach (cr[c].owed[i]) begin
      txb_item f = cr[c].owed[i];
      bit      done = f.hdr_done && f.pay_done;
      bit      held = (f.paylen() != 0) && open_q.exists(int'(f.qid));
      if (f.credits == amt && done && !held) return i;
      if (f.credits == amt && same < 0) same = i;
      if (f.paylen() != 0 && !done) open_q[int'(f.qid)] = 1'b1;
    end
    return (same < 0) ? 0 : same;
  endfunction

  // The oldest frame with blocks out of each queue, for messages.
  function string heads(int c);
    bit    seen   [int];
    string s = "";
    foreach (cr[c].owed[i]) begin
      txb_item f = cr[c].owed[i];
      if (seen.exists(int'(f.qid))) continue;
      seen[int'(f.qid)] = 1'b1;
      s = {
        s,
        $sformatf(
            " [#%0d q%0d len %0d %0d blk hd%0d pay%0d]",
            f.seq,
            f.qid,
            f.paylen(),
            f.credits,
            f.hdr_done,
            f.pay_done
        )
      };
    end
    return s;
  endfunction

  virtual task run();
    txb_item     it;
    int unsigned amt;
    int          k;
    forever begin
      @(posedge vif.clk);
      if (vif.rst) continue;
      for (int c = CLS_RSP; c <= CLS_REQ; c++) begin
        if (!vif.cr_valid[c]) continue;
        amt = int'(vif.cr_amt[c]);
        n_returns[c]++;
        if (!check(
                cr[c].owed.size() != 0,
                $sformatf(
                    "%s credit return of %0d blocks with no blocks out", txb_item::cls_name(c), amt)
            ))
          continue;
        k = pick(c, amt);
        if (cr[c].owed[k].credits != amt || !cr[c].owed[k].hdr_done || !cr[c].owed[k].pay_done)
          info($sformatf(
               "%s return of %0d blocks; oldest frames per queue:%s",
               txb_item::cls_name(
                   c
               ),
               amt,
               heads(
                   c
               )
               ), 0);
        it = cr[c].owed[k];
        cr[c].owed.delete(k);
        void'(check(
            amt == it.credits,
            $sformatf(
                "%s credit return of %0d blocks matches no frame with blocks out; %s took %0d",
                txb_item::cls_name(
                    c
                ),
                amt,
                it.convert2string(),
                it.credits)
        ));
        void'(check(
            it.hdr_done && it.pay_done,
            $sformatf(
                "credits of %s returned before its descriptor and payload were taken",
                it.convert2string())
        ));
        cr[c].avail += amt;
        void'(check(
            cr[c].avail <= cr[c].init,
            $sformatf(
                "%s credit account at %0d, above its initial %0d",
                txb_item::cls_name(
                    c
                ),
                cr[c].avail,
                cr[c].init)
        ));
      end
    end
  endtask

  virtual function void end_check();
    for (int c = CLS_RSP; c <= CLS_REQ; c++) begin
      void'(check(
          cr[c].owed.size() == 0 && cr[c].avail == cr[c].init,
          $sformatf(
              "%s credits: %0d of %0d available at the end, %0d frames' blocks not returned",
              txb_item::cls_name(
                  c
              ),
              cr[c].avail,
              cr[c].init,
              cr[c].owed.size())
      ));
    end
    info($sformatf(
         "credit returns checked: %0d RSP, %0d REQ", n_returns[CLS_RSP], n_returns[CLS_REQ]));
  endfunction
endclass
