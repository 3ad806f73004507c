// dma_wr_req: one request of a write client (context write-back or completion) with its data.
class dma_wr_req extends dma_wr_txn;
  int                 client;
  bit           [7:0] tag;
  byte unsigned       data   [];

  virtual function byte unsigned src_byte(int o);
    return data[o];
  endfunction

  function int n_beats();
    return (len + KEEP_W - 1) / KEEP_W;
  endfunction

  // Data beat k as the client sends it: packed from lane 0; lanes past the end carry random
  // filler, which the engine must not write.
  function data_t beat(int k, data_t filler);
    data_t d = filler;
    for (int i = 0; i < KEEP_W; i++) begin
      if (k * KEEP_W + i < len) d[8*i+:8] = data[k*KEEP_W+i];
    end
    return d;
  endfunction
endclass
