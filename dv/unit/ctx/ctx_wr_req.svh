// ctx_wr_req: a DMA write (write-back) accepted by the DRAM model.
class ctx_wr_req;
  int              qid;  // -1: the address was not a context line
  bit     [   7:0] tag;
  bit     [1023:0] data;
  int              beats;  // data beats received
  bit              err;  // answered with an error: DRAM is not written
  longint          acc_cycle;
  longint          cpl_cycle;  // completion is sent from this cycle on
endclass
