// txb_pair_mon: monitor of the request class's descriptor table (omr_txb_pair, TX frame
// builder chapter, Structure), on its ports (omr_txb_tb_pair_if). It keeps, from the
// descriptor writes, each handle's descriptor and sums and whether its frame waits (written,
// not started), and checks from the chapter and the table's valid/ready contract (m_ data held
// while waiting):
//   * a frame offered (m_valid) is a waiting frame, offered with the descriptor and sums
//     written at its handle;
//   * a frame offered and not taken (m_ready low) is offered in the next cycle with the same
//     handle, descriptor and sums: an offered frame is held until it starts.
// It also counts the early offers (payload stream empty, the offered frame's first beat
// announced on s_next) refused by the ingress (m_ready low), and among them the two windows of
// the directed test txb_pair_hold_test, in the cycle of the refused early offer:
//   new_desc   a descriptor of the class is written (the bypass register's frame changes);
//   nopay_rdy  that descriptor is a frame without payload whose queue has no frame waiting,
//              so it is ready to start in the next cycle.
// A hit counts in exactly one of the two. The first of each is printed with its time.
class txb_pair_mon extends omr_component;
  pair_vif_t                       vif;
  bit                              waiting         [2**`OMR_TXH_W];
  bit              [`OMR_HD_W-1:0] desc_h          [2**`OMR_TXH_W];
  bit              [         15:0] ip_h            [2**`OMR_TXH_W];
  bit              [         15:0] udp_h           [2**`OMR_TXH_W];
  longint unsigned                 n_writes;
  longint unsigned                 n_starts;
  longint unsigned                 n_offer_cycles;
  longint unsigned                 n_early;
  longint unsigned                 n_early_refused;
  longint unsigned                 n_new_desc;
  longint unsigned                 n_nopay_rdy;
  longint unsigned                 n_bad;

  function new(string name, omr_component parent, pair_vif_t vif);
    super.new(name, parent);
    this.vif = vif;
  endfunction

  protected function bit [QID_W-1:0] qid_of(bit [`OMR_HD_W-1:0] d);
    return d[`OMR_HD_QID+:QID_W];
  endfunction

  protected function bit nopay_of(bit [`OMR_HD_W-1:0] d);
    return d[`OMR_HD_PAYLEN+:`OMR_FLEN_W] == '0;
  endfunction

  // A frame of queue q waits in the table.
  protected function bit queue_waits(bit [QID_W-1:0] q);
    foreach (waiting[h]) if (waiting[h] && qid_of(desc_h[h]) == q) return 1'b1;
    return 1'b0;
  endfunction

  virtual task run();
    bit                     p_refused = 1'b0;
    bit    [`OMR_TXH_W-1:0] p_hdl;
    bit    [ `OMR_HD_W-1:0] p_desc;
    bit    [          15:0] p_ip;
    bit    [          15:0] p_udp;
    bit                     early;
    bit                     refused;
    bit                     ok;
    string                  why;
    forever begin
      @(posedge vif.clk);
      if (vif.rst !== 1'b0) begin
        foreach (waiting[h]) waiting[h] = 1'b0;
        p_refused = 1'b0;
        continue;
      end
      // The frame refused in the previous cycle is still offered, unchanged.
      if (p_refused) begin
        ok = (vif.m_valid === 1'b1) && (vif.m_hdl === p_hdl) && (vif.m_desc === p_desc) &&
            (vif.m_ip_csum === p_ip) && (vif.m_udp_sum === p_udp);
        why = "";
        if (vif.m_valid === 1'b1 && vif.m_hdl === p_hdl) why = " (descriptor or sums changed)";
        if (!check(
                ok,
                $sformatf(
                    {
                      "offered frame %0d withdrawn or changed before it started: ",
                      "now m_valid %0b, handle %0d%s"
                    },
                    p_hdl,
                    vif.m_valid,
                    vif.m_hdl,
                    why)
            ))
          n_bad++;
      end
      if (vif.m_valid === 1'b1) begin
        n_offer_cycles++;
        void'(check(
            waiting[vif.m_hdl],
            $sformatf(
                "frame %0d offered without a descriptor waiting", vif.m_hdl)
        ));
        void'(check(
            vif.m_desc === desc_h[vif.m_hdl] && vif.m_ip_csum === ip_h[vif.m_hdl] &&
                vif.m_udp_sum === udp_h[vif.m_hdl],
            $sformatf(
                "frame %0d offered with other descriptor or sums than those written at its handle",
                vif.m_hdl)
        ));
      end
      early = (vif.m_valid === 1'b1) && (vif.s_data_valid === 1'b0) &&
          (vif.s_next_valid === 1'b1) && (vif.s_next_hdl === vif.m_hdl);
      refused = (vif.m_valid === 1'b1) && (vif.m_ready === 1'b0);
      if (early) n_early++;
      if (early && refused) begin
        n_early_refused++;
        if (vif.s_valid === 1'b1) begin
          if (nopay_of(vif.s_desc) && !queue_waits(qid_of(vif.s_desc))) begin
            n_nopay_rdy++;
            if (n_nopay_rdy == 1)
              info($sformatf(
                   {
                     "first early offer of frame %0d refused in the cycle before frame %0d ",
                     "(no payload, queue %0d) is ready"
                   },
                   vif.m_hdl,
                   vif.s_hdl,
                   qid_of(
                       vif.s_desc
                   )
                   ));
          end else begin
            n_new_desc++;
            if (n_new_desc == 1)
              info($sformatf(
                   "first early offer of frame %0d refused in the cycle descriptor %0d is written",
                   vif.m_hdl,
                   vif.s_hdl
                   ));
          end
        end
      end
      p_refused = refused;
      p_hdl     = vif.m_hdl;
      p_desc    = vif.m_desc;
      p_ip      = vif.m_ip_csum;
      p_udp     = vif.m_udp_sum;
      // The table's state after this cycle: a start, then a write (a handle can be written in
      // the cycle its frame starts).
      if (vif.m_valid === 1'b1 && vif.m_ready === 1'b1) begin
        n_starts++;
        waiting[vif.m_hdl] = 1'b0;
      end
      if (vif.s_valid === 1'b1) begin
        n_writes++;
        void'(check(
            !waiting[vif.s_hdl], $sformatf("handle %0d written while its frame waits", vif.s_hdl)
        ));
        waiting[vif.s_hdl] = 1'b1;
        desc_h[vif.s_hdl]  = vif.s_desc;
        ip_h[vif.s_hdl]    = vif.s_ip_csum;
        udp_h[vif.s_hdl]   = vif.s_udp_sum;
      end
    end
  endtask

  virtual function void end_check();
    info($sformatf(
         {
           "pair table: %0d descriptors written, %0d frames started, %0d early offers (%0d ",
           "refused; in the cycle of a new descriptor %0d, before a frame without payload is ",
           "ready %0d), %0d offers withdrawn or changed"
         },
         n_writes,
         n_starts,
         n_early,
         n_early_refused,
         n_new_desc,
         n_nopay_rdy,
         n_bad
         ));
    void'(check(
        n_writes == n_starts,
        $sformatf(
            "pair table: %0d descriptors written, %0d frames started", n_writes, n_starts)
    ));
  endfunction
endclass
