// txb_env: the TX frame builder bench's components: per class a header driver, per payload
// class a payload driver and a credit account, the credit and error monitors, the MAC
// monitor, the request class's descriptor table monitor, the scoreboard and the cycle
// watchdog. submit() hands an item to its drivers and the scoreboard; idle() says every
// submitted item has been seen through.
class txb_env extends omr_component;
  vif_t              vif;
  virtual omr_clk_if core;
  virtual omr_clk_if macc;
  txb_cfg            cfg;
  txb_credit         cr      [3];
  txb_hd_driver      hd      [3];
  txb_pay_driver     pay     [3];
  txb_cr_mon         crm;
  txb_err_mon        errm;
  txb_mac_mon        mac;
  txb_pair_mon       pm;
  txb_scoreboard     sb;
  omr_watchdog       wd;
  bit                want_ooo     = 1'b1;  // end_check: payload out of descriptor order seen

  function new(string name, vif_t vif, pair_vif_t pvif, virtual omr_clk_if core,
               virtual omr_clk_if macc);
    super.new(name, null);
    this.vif    = vif;
    this.core   = core;
    this.macc   = macc;
    cfg         = new();
    cr[CLS_RSP] = new(CLS_RSP, EXP_RSP_CREDITS);
    cr[CLS_REQ] = new(CLS_REQ, EXP_REQ_CREDITS);
    sb          = new("sb", this);
    for (int c = 0; c < 3; c++) begin
      hd[c] = new($sformatf("hd_%s", txb_item::cls_name(c)), this, vif, c, cr[c]);
      if (c != CLS_ACK) pay[c] = new($sformatf("pay_%s", txb_item::cls_name(c)), this, vif, c);
    end
    crm  = new("cr_mon", this, vif, cr[CLS_RSP], cr[CLS_REQ]);
    errm = new("err_mon", this, vif, sb);
    mac  = new("mac", this, vif, core, sb);
    pm   = new("pair_req", this, pvif);
    wd   = new("watchdog", this, core, 3_000_000);
  endfunction

  function void drive_cfg();
    vif.cfg_local_mac <= cfg.mac;
    vif.cfg_local_ip  <= cfg.ip;
    vif.cfg_udp_port  <= cfg.udp_port;
    vif.cfg_ttl       <= cfg.ttl;
  endfunction

  task start();
    vif.hd_valid[CLS_ACK]      <= 1'b0;
    vif.pay_valid[CLS_ACK]     <= 1'b0;
    vif.pay_nxt_valid[CLS_ACK] <= 1'b0;
    drive_cfg();
    fork
      wd.run();
      sb.run();
      for (int c = 0; c < 3; c++) begin
        automatic int k = c;
        fork
          hd[k].run();
        join_none
        if (k != CLS_ACK) begin
          fork
            pay[k].run();
          join_none
        end
      end
      crm.run();
      errm.run();
      mac.run();
      pm.run();
    join_none
  endtask

  // Both resets for 16 cycles of their clocks, released synchronously.
  task reset();
    vif.rst     <= 1'b1;
    vif.mac_rst <= 1'b1;
    fork
      begin
        repeat (16) @(posedge vif.clk);
        vif.rst <= 1'b0;
      end
      begin
        repeat (16) @(posedge vif.mac_clk);
        vif.mac_rst <= 1'b0;
      end
    join
  endtask

  function void submit(txb_item it);
    txb_frame_model::build(it, cfg, it.exp);
    if (it.dropped()) it.exp.delete();
    sb.add(it);
    hd[it.cls].q.push_back(it);
    if (it.cls != CLS_ACK && it.paylen() != 0) pay[it.cls].q.push_back(it);
  endfunction

  function bit idle();
    if (!sb.empty()) return 1'b0;
    for (int c = 0; c < 3; c++) begin
      if (!hd[c].idle()) return 1'b0;
      if (c != CLS_ACK && !pay[c].idle()) return 1'b0;
      if (c != CLS_ACK && cr[c].owed.size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Waits until idle() and then 64 more cycles (nothing more may appear).
  task wait_idle(string what);
    wd.set_note(what);
    while (!idle()) @(posedge vif.clk);
    repeat (64) @(posedge vif.clk);
  endtask

  virtual function void end_check();
    sb.end_check();
    crm.end_check();
    mac.end_check();
    pm.end_check();
    // The payload drivers must have used the freedom of pairing by handle (a directed test
    // that drives payload in descriptor order clears want_ooo).
    if (!want_ooo) return;
    for (int c = CLS_RSP; c <= CLS_REQ; c++) begin
      void'(check(
          pay[c].n_ooo > 0,
          $sformatf(
              "%s payload: no frame's payload was sent before an earlier descriptor's",
              txb_item::cls_name(
                  c
              ))
      ));
      info($sformatf(
           "%s payload: %0d frames sent before an earlier descriptor's frame",
           txb_item::cls_name(
               c
           ),
           pay[c].n_ooo
           ));
    end
  endfunction
endclass
