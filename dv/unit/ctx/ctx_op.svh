// ctx_op: one context cache request and, once it arrives, its response.
class ctx_op;
  // Request
  int                client;
  bit     [OP_W-1:0] op;
  int                qid;  // line index; for DBG_WAY the {set, way} value driven on req_qid
  bit     [     7:0] tag;
  bit     [  1023:0] wdata;
  bit     [   127:0] wmask;
  // Bench bookkeeping
  longint            seq;  // global acceptance order
  longint            acc_cycle;
  longint            rsp_cycle;
  // No INSTALL, FLUSH or INVAL of this qid was ahead of it when it was accepted.
  bit                chain_clean;
  // A write-back of this qid returned an error while this request was outstanding.
  bit                tainted;
  // A fill of this qid was in flight when it was accepted (merge candidate).
  bit                fill_inflight_at_acc;
  // A write-back of this qid was without its write response when it was accepted.
  bit                wb_pending_at_acc;
  // A fill of this qid was issued between acceptance and response.
  bit                saw_fill;
  // Response
  bit     [  1023:0] rsp_data;
  bit                rsp_err;
  bit     [    15:0] rsp_info;

  static function string op_name(bit [OP_W-1:0] op);
    case (op)
      `OMR_CTX_OP_READ:    return "READ";
      `OMR_CTX_OP_WRITE:   return "WRITE";
      `OMR_CTX_OP_INSTALL: return "INSTALL";
      `OMR_CTX_OP_FLUSH:   return "FLUSH";
      `OMR_CTX_OP_INVAL:   return "INVAL";
      `OMR_CTX_OP_DBG_WAY: return "DBG_WAY";
      default:             return "UNDEFINED";
    endcase
  endfunction

  function bit needs_data();
    return op == `OMR_CTX_OP_READ || op == `OMR_CTX_OP_WRITE;
  endfunction

  function string str();
    return $sformatf(
        "%s qid=%0d client=%s tag=%0d seq=%0d accepted=%0d",
        op_name(
            op
        ),
        qid,
        client_name(
            client
        ),
        tag,
        seq,
        acc_cycle
    );
  endfunction
endclass
