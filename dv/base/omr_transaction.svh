// omr_transaction: base of every item passed between components. Each item gets a unique
// id and the time it was created; convert2string() is for messages.
virtual class omr_transaction;
  static longint unsigned next_id;
  longint unsigned        id;
  time                    created;

  function new();
    id      = next_id++;
    created = $time;
  endfunction

  virtual function string convert2string();
    return $sformatf("#%0d", id);
  endfunction
endclass
