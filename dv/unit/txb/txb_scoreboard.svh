// txb_scoreboard: expected frames per class, in header order, and the checks on what leaves
// the builder, in the order the TX frame builder chapter promises (Arbitration and ordering):
// frames of one queue in descriptor order, across queues of a payload class in the order
// their payload arrives, which pairing by frame handle leaves free. A frame on the MAC port
// must equal, byte for byte, the oldest expected frame of one queue in one payload class, or
// the head of the ACK class (ACKs have no payload and no handle: their class keeps descriptor
// order). The model's frame covers every header field, both checksums, payload and CRC
// trailer; on a mismatch each differing field is reported against the closest candidate
// (same length), which is consumed. A dropped frame (gather error) must not appear; its report
// (queue, OMR_ERR_AXI_GATHER) must come on m_err and is matched with the oldest dropped frame
// of that queue. While `logging` is set, the class of each frame sent is recorded (the test's
// priority check reads it).
class txb_scoreboard extends omr_component;
  txb_item         exp_q                              [3] [$];
  txb_item         err_q                              [3] [$];
  int unsigned     n_frames                           [3];
  int unsigned     n_raw;
  int unsigned     n_vlan;
  int unsigned     n_empty;  // frames without payload
  longint unsigned n_bytes;
  int unsigned     n_err_reports;
  int unsigned     n_bad_frames;
  bit              logging;
  int              log_cls                            [$];

  function new(string name, omr_component parent);
    super.new(name, parent);
  endfunction

  function void add(txb_item it);
    if (it.dropped()) err_q[it.cls].push_back(it);
    else exp_q[it.cls].push_back(it);
  endfunction

  function bit empty();
    for (int c = 0; c < 3; c++) if (exp_q[c].size() != 0 || err_q[c].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function int unsigned pending();
    int unsigned n = 0;
    for (int c = 0; c < 3; c++) n += exp_q[c].size() + err_q[c].size();
    return n;
  endfunction

  // Reports the fields in which got differs from the expected frame of it (up to 6).
  function void report_diff(txb_item it, const ref byte unsigned got[$]);
    string       last = "";
    string       f;
    int unsigned shown = 0;
    if (got.size() != it.exp.size())
      error($sformatf(
            "%s: frame of %0d bytes, expected %0d", it.convert2string(), got.size(), it.exp.size()
            ));
    for (int unsigned i = 0; i < got.size() && i < it.exp.size() && shown < 6; i++) begin
      if (got[i] == it.exp[i]) continue;
      f = txb_frame_model::field_at(it, i);
      if (f == last) continue;
      last = f;
      shown++;
      error($sformatf(
            "%s: %s differs at byte %0d: 0x%02h, expected 0x%02h",
            it.convert2string(),
            f,
            i,
            got[i],
            it.exp[i]
            ));
    end
  endfunction

  // The candidates for the next frame of class k: the ACK head, or the oldest expected frame
  // of each queue (indices into exp_q[k]).
  function void candidates(int k, ref int idx[$]);
    bit seen[int];
    idx.delete();
    if (k == CLS_ACK) begin
      if (exp_q[k].size() != 0) idx.push_back(0);
      return;
    end
    foreach (exp_q[k][i]) begin
      if (seen.exists(int'(exp_q[k][i].qid))) continue;
      seen[int'(exp_q[k][i].qid)] = 1'b1;
      idx.push_back(i);
    end
  endfunction

  // A frame taken from the MAC port.
  function void frame(const ref byte unsigned got[$], input bit tuser);
    int      c = -1;
    int      ci = -1;
    int      best = -1;
    int      bi = -1;
    int      idx       [$];
    txb_item it;
    void'(check(!tuser, "a frame ended with tuser set (no reset was applied)"));
    for (int k = 0; k < 3 && c < 0; k++) begin
      candidates(k, idx);
      foreach (idx[j]) begin
        txb_item e = exp_q[k][idx[j]];
        if (e.exp.size() == got.size() && e.exp == got) begin
          c  = k;
          ci = idx[j];
          break;
        end
        if (best < 0 || (exp_q[best][bi].exp.size() != got.size() && e.exp.size() == got.size()))
        begin
          best = k;
          bi   = idx[j];
        end
      end
    end
    if (c < 0) begin
      n_bad_frames++;
      if (best < 0) begin
        error($sformatf("unexpected frame of %0d bytes: no frame is expected", got.size()));
        void'(check(1'b0, "frame matches an expected frame"));
        return;
      end
      it = exp_q[best][bi];
      exp_q[best].delete(bi);
      error($sformatf(
            "frame of %0d bytes matches no queue's oldest expected frame; compared with %s",
            got.size(),
            it.convert2string()
            ));
      report_diff(it, got);
      void'(check(1'b0, "frame matches an expected frame"));
      if (logging) log_cls.push_back(best);
      return;
    end
    it = exp_q[c][ci];
    exp_q[c].delete(ci);
    void'(check(1'b1, "frame matches an expected frame"));
    n_frames[c]++;
    n_bytes += 64'(got.size());
    if (it.raw) n_raw++;
    if (it.vlan && !it.raw) n_vlan++;
    if (it.paylen() == 0) n_empty++;
    if (logging) log_cls.push_back(c);
    info($sformatf("frame %s ok (%0d bytes)", it.convert2string(), got.size()), 3);
  endfunction

  // A report taken from m_err.
  function void err_report(bit [15:0] qid, bit [7:0] code);
    int c = -1;
    int i = -1;
    n_err_reports++;
    void'(check(
        code == `OMR_ERR_AXI_GATHER,
        $sformatf(
            "error report code 0x%02h, expected OMR_ERR_AXI_GATHER", code)
    ));
    for (int k = 1; k < 3 && c < 0; k++) begin
      foreach (err_q[k][j]) begin
        if (err_q[k][j].qid == qid) begin
          c = k;
          i = j;
          break;
        end
      end
    end
    if (!check(c >= 0, $sformatf("error report for queue %0d matches no dropped frame", qid)))
      return;
    err_q[c].delete(i);
  endfunction

  virtual function void end_check();
    for (int c = 0; c < 3; c++) begin
      void'(check(
          exp_q[c].size() == 0,
          $sformatf(
              "%0d %s frames never appeared on the MAC port%s",
              exp_q[c].size(),
              txb_item::cls_name(
                  c
              ),
              (exp_q[c].size() != 0) ? {"; first: ", exp_q[c][0].convert2string()} : "")
      ));
      void'(check(
          err_q[c].size() == 0,
          $sformatf(
              "%0d dropped %s frames were not reported on m_err",
              err_q[c].size(),
              txb_item::cls_name(
                  c
              ))
      ));
    end
    info($sformatf(
         {
           "frames checked: %0d ACK, %0d RSP, %0d REQ (%0d raw, %0d tagged, %0d without ",
           "payload, %0d bytes); %0d dropped frames reported; %0d frames mismatched"
         },
         n_frames[CLS_ACK],
         n_frames[CLS_RSP],
         n_frames[CLS_REQ],
         n_raw,
         n_vlan,
         n_empty,
         n_bytes,
         n_err_reports,
         n_bad_frames
         ));
  endfunction
endclass
