// dma_sc_req: one scatter: destination range, payload source (RX buffer frame and offset,
// with the frame's generation at the time), free flag, tag, and the sequence number given at
// acceptance. beat_ret marks the frame beats of [off, off+len) returned by the RX buffer
// after the scatter was accepted.
class dma_sc_req extends dma_wr_txn;
  int                    port;
  int                    handle;
  int unsigned           gen;
  int                    off;
  bit                    free;
  bit              [7:0] tag;
  longint unsigned       seq;
  bit                    accepted;
  bit                    beat_ret [];

  virtual function byte unsigned src_byte(int o);
    return dma_rxb_model::frame_byte(handle, gen, off + o);
  endfunction

  function int first_beat();
    return off / KEEP_W;
  endfunction

  function int n_src_beats();
    return (len == 0) ? 0 : (off + len - 1) / KEEP_W - off / KEEP_W + 1;
  endfunction

  function bit all_read();
    foreach (beat_ret[i]) if (!beat_ret[i]) return 1'b0;
    return 1'b1;
  endfunction

  function string str_sc();
    return $sformatf(
        "%s #%0d seq %0d addr %h len %0d frame %0d off %0d%s",
        who,
        id,
        seq,
        addr,
        len,
        handle,
        off,
        free ? string'(" free") : string'("")
    );
  endfunction
endclass
