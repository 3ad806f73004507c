// txb_cr_mon: the credit returns of the two payload classes (m_reqcr, m_rspcr). Checks, per
// return (TX frame builder chapter, Credits): the amount is exactly the blocks the oldest
// frame with blocks out took (frames of a class free their blocks in class order); that frame
// had its descriptor and every payload beat taken (its rows cannot have been read before); the
// account never rises above its initial credits.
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

  virtual task run();
    txb_item     it;
    int unsigned amt;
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
        it = cr[c].owed.pop_front();
        void'(check(
            amt == it.credits,
            $sformatf(
                "%s credit return of %0d blocks for %s, which took %0d",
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
