// dma_rxb_read: one RX buffer read taken by the model, with the cycle its data returns.
class dma_rxb_read;
  int          handle;
  int          off;
  int unsigned gen;
  bit          valid_frame;
  longint      accept_cycle;
  longint      ret_cycle;
endclass
