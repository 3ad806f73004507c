// ctx_rd_req: a DMA read accepted by the DRAM model, waiting for or sending its data beats.
class ctx_rd_req;
  int              qid;  // -1: the address was not a context line
  bit     [   7:0] tag;
  bit     [1023:0] data;  // DRAM contents when the read was accepted
  bit     [1023:0] garbage;  // sent instead of data on errored beats
  bit              err;
  int              err_beat;  // first beat with the error flag, when err
  longint          acc_cycle;
  longint          ready_cycle;  // first beat may be sent from this cycle on
  int              beat;  // next beat to send
  bit              err_reported;
endclass
