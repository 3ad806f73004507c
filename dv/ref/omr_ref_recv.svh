// omr_ref_recv: a receive WQE as the reference model knows it: the QP and node it was posted
// on, its RQ block index and block count, its SGEs (the omr_wqe) and their total length, and
// the message that consumed it (null while it waits).
class omr_ref_recv extends omr_transaction;
  int                     node;
  omr_qp                  qp;
  omr_wqe                 wqe;
  bit              [15:0] rq_idx;
  int unsigned            nblocks;
  longint unsigned        cap;
  omr_ref_msg             msg;

  function new(int node, omr_qp qp, omr_wqe wqe, bit [15:0] rq_idx);
    super.new();
    this.node   = node;
    this.qp     = qp;
    this.wqe    = wqe;
    this.rq_idx = rq_idx;
    nblocks     = wqe.nblocks();
    cap         = 0;
    foreach (wqe.sge_len[i]) cap += 64'(wqe.sge_len[i]);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "node %0d QP %0d RQ[%0d] wrid 0x%0h %0d SGEs, %0d bytes",
        node,
        qp.qid,
        rq_idx,
        wqe.wrid,
        wqe.sge_addr.size(),
        cap
    );
  endfunction
endclass
