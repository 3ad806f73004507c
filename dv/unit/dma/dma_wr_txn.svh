// dma_wr_txn: base of every transaction the engine writes memory for (a write client's request
// or a scatter). The scoreboard attributes each strobed W byte to the in-flight transaction
// whose range holds it (in-flight write ranges never overlap) and each write burst to the
// transaction of its strobes. A transaction is answered once each of its bytes was written
// exactly once and every burst that carried them has its B.
virtual class dma_wr_txn;
  static int unsigned next_id;
  int unsigned        id;
  string              who;
  longint unsigned    addr;
  int                 len;
  bit                 written        [];
  int                 n_written;
  int                 n_bursts;
  int                 open_bursts;
  bit                 b_err;
  longint             created;
  longint             accept_cycle;
  longint             answered_cycle;

  function void init_wr(string who, longint unsigned addr, int len, longint cycle);
    this.id      = next_id++;
    this.who     = who;
    this.addr    = addr;
    this.len     = len;
    this.created = cycle;
    written      = new[len];
  endfunction

  // Byte o of the data the engine must write at addr + o.
  pure virtual function byte unsigned src_byte(int o);

  function bit answered();
    return n_written == len && open_bursts == 0;
  endfunction

  function bit holds(longint unsigned a);
    return a >= addr && a < addr + longint'(len);
  endfunction

  function string str();
    return $sformatf("%s #%0d addr %h len %0d", who, id, addr, len);
  endfunction
endclass
