// ctx_fill_rec: one DMA read (fill) of a context line as the DRAM model saw it.
class ctx_fill_rec;
  int     qid;
  longint acc_cycle;  // read request accepted
  longint done_cycle;  // last data beat taken by the DUT
  bit     done;
  bit     err;  // the DRAM model answered it with an error
  bit     voided;  // a reset came while it was in flight
  int     n_err_rsp;  // responses with rsp_err attributed to it
endclass
