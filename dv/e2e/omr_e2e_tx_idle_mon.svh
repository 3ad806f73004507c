// omr_e2e_tx_idle_mon: TX idle measurement on one instance's MAC port (Architecture targets:
// mac_clk cycles with tready high, work pending and tvalid low, over the cycles with tready
// high and work pending). Work is pending while a message whose doorbell was rung has a packet
// not yet taken by the MAC: the test adds each rung message's packets to `posted`, and the
// monitor counts data frames as the MAC model publishes them. Counting runs while `active`
// is set (the test's steady-state window).
class omr_e2e_tx_idle_mon extends omr_component;
  omr_mac_model    mac;
  longint unsigned posted;
  longint unsigned sent;
  bit              active;
  longint unsigned cyc_ready_pending;
  longint unsigned cyc_idle;
  longint unsigned cyc_total;

  function new(string name, omr_component parent, omr_mac_model mac);
    super.new(name, parent);
    this.mac = mac;
  endfunction

  function bit pending();
    return posted > sent;
  endfunction

  virtual task run();
    omr_channel #(omr_frame) ch = mac.tx_pub.subscribe({full_name(), ".tx"});
    omr_frame                f;
    omr_pkt                  p;
    forever begin
      @(posedge mac.tx_vif.clk);
      // tready and tvalid as sampled at this edge; a frame counts as sent once published.
      if (active) begin
        cyc_total++;
        if (mac.tx_vif.tready && pending()) begin
          cyc_ready_pending++;
          if (!mac.tx_vif.tvalid) cyc_idle++;
        end
      end
      while (ch.try_get(
          f
      )) begin
        p = omr_wire::parse(f.data);
        if (p.is_transport && p.opcode != `OMR_OPC_ACK) sent++;
      end
    end
  endtask

  function real idle_pct();
    return (cyc_ready_pending == 0) ? 100.0 : 100.0 * real'(cyc_idle) / real'(cyc_ready_pending);
  endfunction
endclass
