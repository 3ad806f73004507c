// txb_hd_driver: offers one class's header descriptors (s_reqhd, s_rsphd or s_ackhd). Before
// it offers a request or response descriptor it takes the frame's blocks from the class's
// credit account, waiting while they are not available; ACKs take none. Once offered, a
// descriptor is held until it is taken (channel handshake, Unit interfaces). gap_pct is the
// share of cycles on which no new descriptor is started; hold stops new ones. At acceptance the
// frame handle the descriptor took is recorded in the item (its payload beats carry it).
class txb_hd_driver extends omr_component;
  vif_t            vif;
  int              cls;
  txb_credit       cr;
  txb_item         q      [$];
  txb_item         cur;
  int unsigned     gap_pct     = 30;
  bit              hold;
  longint unsigned cycle;
  int unsigned     n_sent;

  function new(string name, omr_component parent, vif_t vif, int cls, txb_credit cr);
    super.new(name, parent);
    this.vif = vif;
    this.cls = cls;
    this.cr  = cr;
  endfunction

  function bit idle();
    return q.size() == 0 && cur == null;
  endfunction

  virtual task run();
    vif.hd_valid[cls] <= 1'b0;
    vif.hd_desc[cls]  <= '0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.rst) continue;
      if (cur != null && vif.hd_valid[cls] && vif.hd_ready[cls]) begin
        cur.hdr_done  = 1'b1;
        cur.hdr_cycle = cycle;
        cur.hdl       = vif.hd_hdl[cls];
        if (cur.paylen() == 0) cur.pay_done = 1'b1;
        n_sent++;
        cur = null;
      end
      if (cur == null && q.size() != 0 && !hold && !rng.chance(gap_pct)) begin
        if (cls == CLS_ACK || q[0].cr_taken || cr.try_take(q[0])) cur = q.pop_front();
      end
      vif.hd_valid[cls] <= (cur != null);
      if (cur != null) vif.hd_desc[cls] <= cur.desc();
    end
  endtask
endclass
