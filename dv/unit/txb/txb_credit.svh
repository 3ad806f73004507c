// txb_credit: one class's credit account, as a sender keeps it (TX frame builder chapter,
// Credits): avail starts at the class's initial credits; a sender takes
// ceil((74 + 4 + 4 + PAYLEN) / 64) blocks before it offers a header descriptor; owed lists the
// frames whose blocks are out, in class order, for the credit monitor's checks.
class txb_credit;
  int          cls;
  int unsigned init;
  int unsigned avail;
  txb_item     owed  [$];

  function new(int cls, int unsigned init);
    this.cls   = cls;
    this.init  = init;
    this.avail = init;
  endfunction

  static function int unsigned blocks(int unsigned paylen);
    return (`OMR_HDRS_LEN + 4 + 4 + paylen + 63) / 64;
  endfunction

  // Takes the item's blocks if they are available.
  function bit try_take(txb_item it);
    if (avail < it.credits) return 1'b0;
    avail -= it.credits;
    it.cr_taken = 1'b1;
    owed.push_back(it);
    return 1'b1;
  endfunction
endclass
