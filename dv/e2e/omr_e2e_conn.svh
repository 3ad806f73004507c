// omr_e2e_conn: one reliable connection of an end-to-end test: QP qp[0] on A and qp[1] on B,
// and per side the messages it posted (in SQ order) and the receive WQEs posted on it (in RQ
// order), which the test's flow control walks. pend_db[d] holds the messages of side d posted
// since its last SQ doorbell.
class omr_e2e_conn;
  int unsigned index;
  omr_qp       qp      [2];
  omr_ref_msg  sent    [2] [$];
  omr_ref_recv recvs   [2] [$];
  omr_ref_msg  pend_db [2] [$];
  int unsigned n_posted[2];

  function string name();
    return $sformatf("connection %0d (A QP %0d, B QP %0d)", index, qp[0].qid, qp[1].qid);
  endfunction
endclass
