// omr_ref_msg: one send WQE (Write, Write with immediate, Send, Send with immediate, Read) as
// the reference model predicts it: the requester (node, QP) and responder, the WQE and its SQ
// index, the payload gathered at post time (for a Read, the responder's bytes it returns), its
// packets (MTU, count, first PSN, MSN; a Read sends one request and takes a PSN per response),
// the receive WQE it consumes, and its fate:
//   OK         every packet placed, CQEs as for success;
//   REMOTE     packet fail_pkt refused by the responder (status the requester's syndrome; for
//              a Read, response fail_pkt and every later one are never sent);
//   GATHER     packet fail_pkt's gather answered SLVERR or DECERR at the requester;
//   LOCAL      packet fail_pkt holds the first byte of an SGE whose lkey check failed;
//   FLUSHED    posted behind a failed WQE, or on a QP in error: a flush CQE, nothing placed;
//   DESC       never sent: its descriptor fetch (SQ block read) answered SLVERR or DECERR, or
//              its QP's context fill failed.
// Packets below placed_pkts were placed at the responder. Stamps (core_clk cycles, 0: not
// seen) record how far the message got, for the diagnosis of a stopped test.
class omr_ref_msg extends omr_transaction;
  typedef enum int {
    OK,
    REMOTE,
    GATHER,
    LOCAL,
    FLUSHED,
    DESC
  } fate_e;

  int                     node;
  int                     peer;
  omr_qp                  qp;
  omr_qp                  pqp;
  omr_wqe                 wqe;
  bit              [15:0] sq_idx;
  int unsigned            nblocks;
  int unsigned            len;
  byte unsigned           data         [$];
  int unsigned            mtu;
  int unsigned            npkts;
  bit              [23:0] first_psn;
  bit              [23:0] msn;
  bit                     consumes;
  omr_ref_recv            rwqe;
  fate_e                  fate;
  int                     fail_pkt          = -1;
  int                     lkey_fail_off     = -1;
  bit              [ 7:0] status;
  int unsigned            placed_pkts;
  // Placed at the responder on arrival, out of order, while an RNR-refused message before it
  // was held (selective repeat; the model's rnr_defer): not placed again when delivered.
  bit                     sr_early;
  // Physical ranges: the gather pieces at the requester and the placements at the responder.
  longint unsigned        src_pa       [$];
  int unsigned            src_n        [$];
  longint unsigned        dst_pa       [$];
  int unsigned            dst_n        [$];
  // Progress stamps, core_clk cycles
  longint unsigned        t_post;
  longint unsigned        t_db;
  longint unsigned        t_sq_rd;
  longint unsigned        t_src_rd;
  longint unsigned        t_tx_first;
  longint unsigned        t_tx_last;
  longint unsigned        t_rx_first;
  longint unsigned        t_rx_last;
  longint unsigned        t_dst_wr;
  longint unsigned        t_ack;
  longint unsigned        t_cqe;
  longint unsigned        t_rcqe;
  bit                     pkt_tx       [$];
  bit                     pkt_rx       [$];
  // Read: responses the responder sent (per response packet), repeats, and their stamps
  bit                     rsp_tx       [$];
  int unsigned            n_rsp_repeat;
  longint unsigned        t_rsp_first;
  longint unsigned        t_rsp_last;

  function bit [7:0] opcode();
    return wqe.opcode;
  endfunction

  function bit has_imm();
    return wqe.opcode == `OMR_WOP_WRITE_IMM || wqe.opcode == `OMR_WOP_SEND_IMM;
  endfunction

  function bit is_send();
    return wqe.opcode == `OMR_WOP_SEND || wqe.opcode == `OMR_WOP_SEND_IMM;
  endfunction

  function bit is_read();
    return wqe.opcode == `OMR_WOP_READ;
  endfunction

  function bit fenced();
    return wqe.flags[`OMR_WQF_FENCE];
  endfunction

  function bit [23:0] last_psn();
    return 24'(first_psn + 24'(npkts - 1));
  endfunction

  // Payload bytes of packet k.
  function int unsigned pkt_len(int unsigned k);
    if (len == 0) return 0;
    return (k == npkts - 1) ? len - k * mtu : mtu;
  endfunction

  // Transport opcode of packet k (Transport format, Opcodes).
  function bit [7:0] pkt_opcode(int unsigned k);
    bit last = (k == npkts - 1);
    bit imm = has_imm();
    if (is_read()) return `OMR_OPC_READ_REQ;
    if (is_send()) begin
      if (npkts == 1) return imm ? `OMR_OPC_SEND_ONLY_IMM : `OMR_OPC_SEND_ONLY;
      if (k == 0) return `OMR_OPC_SEND_FIRST;
      if (last) return imm ? `OMR_OPC_SEND_LAST_IMM : `OMR_OPC_SEND_LAST;
      return `OMR_OPC_SEND_MIDDLE;
    end
    if (npkts == 1) return imm ? `OMR_OPC_WRITE_ONLY_IMM : `OMR_OPC_WRITE_ONLY;
    if (k == 0) return `OMR_OPC_WRITE_FIRST;
    if (last) return imm ? `OMR_OPC_WRITE_LAST_IMM : `OMR_OPC_WRITE_LAST;
    return `OMR_OPC_WRITE_MIDDLE;
  endfunction

  // Packets that must appear on the requester's TX: all for a message that succeeds; those up
  // to the refused one for a remote error; those before the failed gather (never that one);
  // none for a flushed message. Later packets may appear or not.
  function bit pkt_required(int unsigned k);
    if (is_read()) return k == 0 && fate != FLUSHED;
    case (fate)
      OK: return 1'b1;
      REMOTE: return int'(k) <= fail_pkt;
      GATHER, LOCAL: return int'(k) < fail_pkt;
      default: return 1'b0;
    endcase
  endfunction

  function bit pkt_forbidden(int unsigned k);
    return ((fate == GATHER || fate == LOCAL) && int'(k) == fail_pkt) || fate == DESC;
  endfunction

  // Transport opcode of read response k (Transport format, Opcodes).
  function bit [7:0] rsp_opcode(int unsigned k);
    if (npkts == 1) return `OMR_OPC_READ_RSP_ONLY;
    if (k == 0) return `OMR_OPC_READ_RSP_FIRST;
    if (k == npkts - 1) return `OMR_OPC_READ_RSP_LAST;
    return `OMR_OPC_READ_RSP_MIDDLE;
  endfunction

  // Read responses the responder must send: all for a Read that succeeds, those before the
  // refused one for a remote error. A response at or after a refused one must never be sent
  // (its data failed the responder's key check); a flushed Read's may appear, never placed.
  function bit rsp_required(int unsigned k);
    if (!is_read()) return 1'b0;
    case (fate)
      OK: return 1'b1;
      REMOTE: return int'(k) < fail_pkt;
      default: return 1'b0;
    endcase
  endfunction

  function bit rsp_forbidden(int unsigned k);
    return is_read() && fate == REMOTE && int'(k) >= fail_pkt;
  endfunction

  function string fate_name();
    return fate.name();
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "msg #%0d node %0d QP %0d->%0d SQ[%0d] opc %0d len %0d %0d SGEs %0d pkts PSN 0x%06h %s",
        id,
        node,
        qp.qid,
        pqp.qid,
        sq_idx,
        wqe.opcode,
        len,
        wqe.sge_addr.size(),
        npkts,
        first_psn,
        fate.name()
    );
  endfunction
endclass
