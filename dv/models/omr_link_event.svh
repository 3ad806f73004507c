// omr_link_event: what the link model did with one TX frame: passed, dropped, duplicated,
// delayed behind the next frame (reordered) or corrupted (one bit flipped at byte
// corrupt_byte). `frame` is the frame as sent; `delivered` the copies given to the peer.
class omr_link_event extends omr_transaction;
  int       from;
  omr_frame frame;
  string    action;
  int       corrupt_byte = -1;
  int       delivered;

  virtual function string convert2string();
    return $sformatf("%0d->%0d %s %s", from, 1 - from, action, frame.convert2string());
  endfunction
endclass
