// dma_rxb_frame: one frame of the RX buffer model: its handle, its generation (counts the
// times the handle was allocated; the content depends on it), its size, the accepted scatters
// that read it and have not been released, how many of them carry free, and the reads taken
// whose data has not yet returned.
class dma_rxb_frame;
  int          handle;
  int unsigned gen;
  bit          alloc;
  int          size;
  dma_sc_req   frags        [$];
  int          free_pending;
  int          reads_out;
endclass
