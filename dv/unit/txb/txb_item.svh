// txb_item: one frame offered to the builder: its class (CLS_ACK, CLS_RSP, CLS_REQ), the
// header descriptor's fields (Unit interfaces, Header descriptor), the payload bytes and
// whether its gather failed (err on the last payload beat: the frame is to be dropped and
// reported). exp holds the frame the model expects on the MAC port (empty for a dropped
// frame); credits the 64-byte blocks its sender took. Progress flags are set by the drivers.
class txb_item extends omr_transaction;
  int                               cls;
  int unsigned                      seq;  // position in its class
  bit              [         255:0] th;  // transport header, byte 0 in bits [7:0]
  bit              [          47:0] dmac;
  bit              [          31:0] dip;
  bit              [          15:0] sport;
  bit              [           7:0] tos;
  bit              [          15:0] vtci;
  bit                               vlan;
  bit                               raw;
  bit              [          12:0] paylen_field;  // PAYLEN as put in the descriptor
  bit              [          15:0] qid;
  byte unsigned                     payload                                          [$];
  bit                               err;
  int unsigned                      credits;
  byte unsigned                     exp                                              [$];
  // Progress
  bit                               cr_taken;
  bit                               hdr_done;
  bit                               pay_done;
  bit              [`OMR_TXH_W-1:0] hdl;  // the frame handle its descriptor took
  longint unsigned                  hdr_cycle;

  // Payload bytes the builder takes (ACKs: none, whatever PAYLEN says).
  function int unsigned paylen();
    return (cls == CLS_ACK) ? 0 : payload.size();
  endfunction

  function bit dropped();
    return err;
  endfunction

  function bit [`OMR_HD_W-1:0] desc();
    bit [`OMR_HD_W-1:0] d = '0;
    d[`OMR_HD_TH+:`OMR_TH_W]       = th;
    d[`OMR_HD_DMAC+:48]            = dmac;
    d[`OMR_HD_DIP+:32]             = dip;
    d[`OMR_HD_SPORT+:16]           = sport;
    d[`OMR_HD_TOS+:8]              = tos;
    d[`OMR_HD_VTCI+:16]            = vtci;
    d[`OMR_HD_VLAN]                = vlan;
    d[`OMR_HD_RAW]                 = raw;
    d[`OMR_HD_PAYLEN+:`OMR_FLEN_W] = paylen_field;
    d[`OMR_HD_QID+:`OMR_QIDF_W]    = qid;
    return d;
  endfunction

  static function string cls_name(int c);
    case (c)
      CLS_ACK: return "ACK";
      CLS_RSP: return "RSP";
      default: return "REQ";
    endcase
  endfunction

  virtual function string convert2string();
    string s = $sformatf(
        "%s #%0d qid %0d opc 0x%02h paylen %0d", cls_name(cls), seq, qid, th[7:0], paylen()
    );
    if (vlan) s = {s, " vlan"};
    if (raw) s = {s, " raw"};
    if (err) s = {s, " gather-error"};
    return s;
  endfunction
endclass
