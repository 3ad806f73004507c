// dma_gat_pkt: one gather packet: its fragments in order and its payload length.
class dma_gat_pkt;
  static int unsigned next_id;
  int unsigned        id;
  int                 stream;
  dma_gat_frag        frags             [$];
  int                 total;
  longint             created;
  longint             last_accept_cycle;

  function new(int stream, longint cycle);
    this.id      = next_id++;
    this.stream  = stream;
    this.created = cycle;
  endfunction

  function int n_beats();
    return (total + KEEP_W - 1) / KEEP_W;
  endfunction

  function bit any_marked();
    foreach (frags[i]) if (frags[i].err) return 1'b1;
    return 1'b0;
  endfunction

  function bit any_axi_err();
    foreach (frags[i]) if (frags[i].any_err()) return 1'b1;
    return 1'b0;
  endfunction

  function string str();
    return $sformatf("%s packet #%0d (%0d fragments, %0d bytes)", gat_name(stream), id,
                     frags.size(), total);
  endfunction
endclass
