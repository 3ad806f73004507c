// omr_e2e_sr_cqe_mon: a monitor of one instance's receive completions on selective-repeat
// queues (Responder, Selective repeat: completions stay in MSN order; a Send or Write with
// immediate completes only once every packet of it was taken in order). For every CQE the
// instance writes into its receive CQ (cqn) with status 0 and a receive opcode (RECV,
// RECV_IMM, WRITE_IMM_RECV), seen on the memory model's write bursts when the write is
// applied, it finds the message through the receive WQE's wrid in the reference model and
// checks:
//   * order: the message's MSN is the one after the previous receive CQE's of the same QP
//     (the first is MSN 0), in the order the CQEs are written;
//   * in-order arrival: every PSN of the requester from its first PSN up to the message's
//     last PSN was delivered to the instance's RX port (the MAC model's rx_pub, a frame's
//     last beat) before the cycle the CQE's write burst was accepted. A responder takes the
//     message's last packet in order only after all those PSNs arrived, so a CQE written
//     earlier completed a message not all of whose packets (or of an earlier message's) had
//     arrived. This is a necessary condition: a frame delivered may still have been dropped
//     by the RX parser, which this monitor does not see (the model's data and the scoreboard's
//     CQE comparison cover what was placed).
// A CQE write that covers a ring slot only in part, and a receive CQE whose wrid names no
// receive WQE of the model, are errors (never skipped). The scoreboard compares the same CQEs'
// fields and per-stream order at poll time; this monitor adds the timing against arrival.
class omr_e2e_sr_cqe_mon extends omr_component;
  omr_env              env;
  omr_ref_model        model;
  int                  node;
  int unsigned         cqn;
  int unsigned         n_checked;
  // Set by the test when receive CQEs of selective-repeat queues must come: none checked is
  // then an error at the end.
  bit                  expect_some;
  // Per requester QP (key: the requester's node and QPN): PSNs delivered, and the first PSN
  // not yet delivered (every PSN before it was).
  protected bit        got[string][bit [23:0]];
  protected bit [23:0] contig[string];
  protected longint unsigned contig_at[string][bit [23:0]];
  // Per responder QP: the MSN of the last receive CQE written.
  protected int        last_msn[int unsigned];

  function new(string name, omr_component parent, omr_env env, omr_ref_model model, int node,
               int unsigned cqn);
    super.new(name, parent);
    this.env   = env;
    this.model = model;
    this.node  = node;
    this.cqn   = cqn;
  endfunction

  virtual task run();
    fork
      watch_rx();
      watch_wr();
    join
  endtask

  // The requester QP of a frame arriving at this node: the model QP on this node whose QPN is
  // the frame's destination, and its peer.
  protected function omr_ref_qp requester_of(bit [31:0] dqpn);
    omr_ref_qp q = model.find_qp(node, int'(dqpn[23:0]));
    return (q == null) ? null : q.peer;
  endfunction

  protected function string rkey(omr_ref_qp r);
    return $sformatf("%0d/%0d", r.node, r.qp.qid);
  endfunction

  task watch_rx();
    omr_channel #(omr_frame) ch = env.node[node].mac.rx_pub.subscribe({name, ".rx"});
    omr_frame f;
    omr_pkt p;
    omr_ref_qp r;
    string k;
    forever begin
      ch.get(f);
      p = omr_wire::parse(f.data);
      if (!p.is_transport || p.opcode == `OMR_OPC_ACK || !p.crc_ok) continue;
      r = requester_of(p.dqpn);
      if (r == null) continue;
      k = rkey(r);
      if (!contig.exists(k)) contig[k] = r.qp.npsn0;
      got[k][p.psn[23:0]] = 1'b1;
      while (got[k].exists(contig[k])) begin
        contig_at[k][contig[k]] = f.last_cycle;
        contig[k]               = contig[k] + 24'd1;
      end
    end
  endtask

  // The message that consumed the receive WQE of responder QP q with this wrid.
  protected function omr_ref_msg msg_of(omr_ref_qp q, bit [63:0] wrid);
    foreach (q.rq_done[i]) if (q.rq_done[i].wqe.wrid == wrid) return q.rq_done[i].msg;
    foreach (q.rq[i]) if (q.rq[i].wqe.wrid == wrid) return q.rq[i].msg;
    return null;
  endfunction

  task watch_wr();
    omr_channel #(omr_axi_burst) ch = env.node[node].mem.wr_pub.subscribe({name, ".wr"});
    omr_axi_burst b;
    omr_cq cq;
    // Bytes of the ring written by one burst, by ring offset, and per slot their count.
    byte unsigned ring_b[longint unsigned];
    int unsigned slot_n[int unsigned];
    forever begin
      ch.get(b);
      if (!env.node[node].fw.cqs.exists(cqn)) continue;
      cq = env.node[node].fw.cqs[cqn];
      ring_b.delete();
      slot_n.delete();
      for (int unsigned i = 0; i < b.beats; i++) begin
        longint unsigned a0 = b.beat_addr(i) & ~(64'(b.size_bytes) - 1);
        for (int unsigned j = 0; j < b.size_bytes; j++) begin
          longint unsigned a = a0 + 64'(j);
          longint unsigned off;
          int unsigned     s;
          if (!b.strb[i*b.size_bytes+j]) continue;
          if (a < cq.base || a >= cq.base + 64'(cq.entries()) * `OMR_CQE_BYTES) continue;
          off         = a - cq.base;
          s           = 32'(off / `OMR_CQE_BYTES);
          ring_b[off] = b.bytes[i*b.size_bytes+j];
          if (!slot_n.exists(s)) slot_n[s] = 0;
          slot_n[s]++;
        end
      end
      foreach (slot_n[s]) begin
        byte unsigned eb[$];
        if (!check(
                slot_n[s] == `OMR_CQE_BYTES,
                $sformatf(
                    "%s CQ %0d slot %0d: a write of %0d bytes of a CQE (the whole entry expected)",
                    env.node[node].label,
                    cqn,
                    s,
                    slot_n[s])
            ))
          continue;
        for (int unsigned k = 0; k < `OMR_CQE_BYTES; k++)
          eb.push_back(ring_b[64'(s) * `OMR_CQE_BYTES + 64'(k)]);
        cqe_written(b, s, eb);
      end
    end
  endtask

  protected function void cqe_written(omr_axi_burst b, int unsigned s, byte unsigned eb[$]);
    omr_cqe     e = new();
    omr_ref_qp  q;
    omr_ref_msg m;
    string      k;
    string      t;
    e.from_bytes(eb);
    if (e.status != 0) return;
    if (e.opcode != `OMR_CQE_OPC_RECV && e.opcode != `OMR_CQE_OPC_RECV_IMM &&
        e.opcode != `OMR_CQE_OPC_WRITE_IMM_RECV)
      return;
    t = $sformatf("%s receive CQE (CQ %0d slot %0d, QPN %0d, wrid 0x%0h, AW cycle %0d)",
                  env.node[node].label, cqn, s, e.qpn, e.wrid, b.accept_cycle);
    q = model.find_qp(node, int'(e.qpn));
    m = (q == null) ? null : msg_of(q, e.wrid);
    if (!check(m != null && q.peer != null, {t, ": its receive WQE is known to the model"}))
      return;
    if (!q.qp.sr_mode) return;
    n_checked++;
    if (!last_msn.exists(q.qp.qid)) last_msn[q.qp.qid] = -1;
    void'(check(
        32'(m.msn) == 32'(24'(last_msn[q.qp.qid] + 1)),
        $sformatf(
            "%s: MSN %0d written after MSN %0d (MSN order)", t, m.msn, last_msn[q.qp.qid])
    ));
    last_msn[q.qp.qid] = int'(m.msn);
    k = rkey(q.peer);
    void'(check(
        contig.exists(
            k
        ) && omr_ref_psn::is_before(
            m.last_psn(), contig[k]
        ) && contig_at[k][m.last_psn()] < b.accept_cycle,
        $sformatf(
            "%s: message msg #%0d (PSNs 0x%06h..0x%06h) complete and in order at the RX port before the CQE (first PSN not yet arrived 0x%06h)",
            t,
            m.id,
            m.first_psn,
            m.last_psn(),
            contig.exists(
                k
            ) ? contig[k] : q.peer.qp.npsn0)
    ));
  endfunction

  virtual function void end_check();
    if (expect_some)
      void'(check(n_checked != 0, $sformatf(
                  "%s CQ %0d: receive CQEs of selective-repeat queues were checked",
                  env.node[node].label, cqn)));
    info($sformatf(
         "%s CQ %0d: %0d receive CQEs of selective-repeat queues checked against arrival",
         env.node[node].label,
         cqn,
         n_checked
         ));
  endfunction
endclass
