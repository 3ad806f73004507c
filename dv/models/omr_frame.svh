// omr_frame: one Ethernet frame on an AXI4-Stream port (without the MAC's FCS). On TX it is
// what the instance sent (aborted: tuser on its last beat); on RX what the MAC model drove
// (mac_err: tuser on the last beat). Stamps are core_clk cycles and times of the first and
// last beat. expect_drop names the reason an injected frame must be dropped for ("" none).
class omr_frame extends omr_transaction;
  byte unsigned    data                                                      [$];
  bit              aborted;
  bit              mac_err;
  int              node;  // sending instance (TX) or receiving instance (RX)
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  time             first_time;
  time             last_time;
  string           expect_drop;
  string           note;

  function omr_frame copy();
    omr_frame f = new();
    f.data        = data;
    f.aborted     = aborted;
    f.mac_err     = mac_err;
    f.node        = node;
    f.expect_drop = expect_drop;
    f.note        = note;
    return f;
  endfunction

  function int unsigned len();
    return data.size();
  endfunction

  virtual function string convert2string();
    string s = $sformatf("frame #%0d %0d bytes", id, data.size());
    if (aborted) s = {s, " aborted"};
    if (note != "") s = {s, " (", note, ")"};
    return s;
  endfunction
endclass
