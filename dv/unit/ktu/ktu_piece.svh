// ktu_piece: one result piece of the key unit: physical address, length, first/last (gather
// clients: of the packet; placement clients: last of the request), err and syndrome
// (placement clients only) and tag (placement clients only). addr_dc marks an expected piece
// whose address the specification leaves open (a zero-length piece).
class ktu_piece;
  bit          [`OMR_ADDR_W-1:0] addr;
  int unsigned                   len;
  bit                            first;
  bit                            last;
  bit                            err;
  bit          [ `OMR_ERR_W-1:0] syn;
  bit          [ `OMR_TAG_W-1:0] tag;
  bit                            addr_dc;

  function string str(int client);
    string s;
    s = $sformatf("addr %h len %0d last %0d err %0d", addr, len, last, err);
    if (client <= CL_RRD) s = {s, $sformatf(" first %0d", first)};
    else s = {s, $sformatf(" syn %02h tag %02h", syn, tag)};
    return s;
  endfunction

  // Compares an observed piece of client `client` with this expected one; returns a
  // description of the first mismatch, or "" when they agree on every field the client's
  // port carries.
  function string diff(ktu_piece o, int client);
    if (!addr_dc && !err && o.addr != addr) return "address";
    if (err && o.addr != 0) return "address of an errored piece (not zero)";
    if (o.len != len) return "length";
    if (o.last != last) return "last";
    if (o.err != err) return "err";
    if (client <= CL_RRD) begin
      if (o.first != first) return "first";
    end else begin
      if (o.tag != tag) return "tag";
      if (err && o.syn != syn) return "syndrome";
    end
    return "";
  endfunction
endclass
