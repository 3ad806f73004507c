// omr_axi_burst: one AXI4 burst seen by the memory model. Read bursts are published when their
// AR is accepted; write bursts when their last W beat is applied, with the data and strobes
// of every beat (bytes[i] and strb[i] are byte lane i of the whole burst, beat by beat).
class omr_axi_burst extends omr_transaction;
  bit                    is_write;
  int unsigned           id;
  longint unsigned       addr;
  int unsigned           beats;
  int unsigned           size_bytes;
  bit              [1:0] burst;
  bit              [1:0] resp;
  longint unsigned       accept_cycle;  // AR or AW handshake (core_clk cycle)
  longint unsigned       ready_cycle;  // first R beat or B may be sent from this cycle
  longint unsigned       done_cycle;  // last R beat or B handshake
  int unsigned           beat;  // beats sent (read) or received (write)
  byte unsigned          bytes                                                         [$];
  bit                    strb                                                          [$];

  // Address of the first byte of beat i (INCR: the first beat may be unaligned).
  function longint unsigned beat_addr(int unsigned i);
    longint unsigned aligned = addr & ~(64'(size_bytes) - 1);
    return (i == 0) ? addr : aligned + 64'(i) * 64'(size_bytes);
  endfunction

  function longint unsigned total_bytes();
    return 64'(beats) * 64'(size_bytes) - (addr & (64'(size_bytes) - 1));
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s id %0d addr 0x%0h beats %0d size %0d resp %0d",
        is_write ? "AW" : "AR",
        id,
        addr,
        beats,
        size_bytes,
        resp
    );
  endfunction
endclass
