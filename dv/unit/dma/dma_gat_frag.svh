// dma_gat_frag: one gather fragment: a physical range inside one 4 KB page, with the packet's
// first and last marks and err (not read; it stands for len zero bytes).
class dma_gat_frag extends dma_rd_txn;
  bit first;
  bit last;
  bit err;
endclass
