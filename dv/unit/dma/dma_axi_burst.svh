// dma_axi_burst: one AXI burst seen by the memory model: its address handshake, the
// response it is given (per beat for reads) and the client transaction it belongs to (found by
// the scoreboard from its addresses or its strobes).
class dma_axi_burst;
  bit is_wr;
  int id;
  longint unsigned addr;
  int beats;
  longint addr_cycle;  // cycle of the address handshake
  longint ready_cycle;  // first cycle its R data or B may be presented
  int next_beat;  // reads: next R beat; writes: W beats received
  logic [1:0] resp[];  // reads: per beat; writes: resp[0]
  bit any_err;
  dma_rd_txn rd_owner;
  dma_wr_txn wr_owner;

  function new(bit is_wr, int id, longint unsigned addr, int beats, longint cycle);
    this.is_wr      = is_wr;
    this.id         = id;
    this.addr       = addr;
    this.beats      = beats;
    this.addr_cycle = cycle;
    resp            = new[is_wr ? 1 : beats];
    foreach (resp[i]) resp[i] = RESP_OKAY;
  endfunction

  function longint unsigned end_addr();
    return addr + longint'(beats * KEEP_W);
  endfunction

  function string str();
    return $sformatf(
        "%s burst id %0d addr %h beats %0d",
        is_wr ? string'("write") : string'("read"),
        id,
        addr,
        beats
    );
  endfunction
endclass
