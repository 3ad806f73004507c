// dma_rd_req: one request of a read client (descriptor, context cache or key unit).
class dma_rd_req extends dma_rd_txn;
  int           client;
  bit     [7:0] tag;
  longint       accept_cycle;
endclass
