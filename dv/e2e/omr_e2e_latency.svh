// omr_e2e_latency (+test=latency): the two latency targets of the requirements (Architecture,
// Targets and their measurement), on one connection with single-packet 64-byte Writes from A
// to B, each a pushed WQE (descriptor hit) on a QP whose context is hot (warm-up messages
// first), one at a time: the next is posted once the previous one's CQE was matched.
//   doorbell to first TX beat: A's doorbell write to A's first TX beat of the packet; target
//     at most 40 core_clk cycles plus the memory model's read latency (+rd_lat);
//   last RX beat to the ACK's first TX beat: B's last RX beat of the packet to B's first TX
//     beat of its ACK; target at most 60 core_clk cycles.
// Each sample is split at the unit boundaries of omr_top (omr_unit_stamps: the first handshake
// of each boundary at or after the previous one) and printed with the architecture's budget
// per step. +path=db|ack names the target that decides the verdict (the worst sample against
// it, at enclosure-100g only; at boot-25g the figures are printed beside, with no verdict);
// both figures are printed. +samples=N [8] measured messages after +warm=N [4] warm-up ones.
//   MEASURE lat_doorbell_to_tx_max_<config>, lat_rx_to_ack_max_<config>   (core_clk cycles)
class omr_e2e_latency extends omr_e2e_base;
  string       path;
  int unsigned samples;
  int unsigned warm;

  function new(string name, omr_env env);
    super.new(name, env);
    path    = plusarg_str("path", "db");
    samples = plusarg_int("samples", 8);
    warm    = plusarg_int("warm", 4);
  endfunction

  // Waits until message m's requester CQE was matched by the scoreboard.
  task wait_done(omr_ref_msg m, string what);
    int unsigned n = 0;
    env.wd.set_note(what);
    while (m.t_cqe == 0 && !stall_seen) begin
      @(posedge env.core.clk);
      n++;
      if (sb.stalled(stall_cycles) || n > drain_cycles) stalled_now(what);
    end
  endtask

  // Cycles from a to b, or -1 when either stamp is missing.
  static function longint span(longint unsigned a, longint unsigned b);
    if (a == 0 || b == 0 || b < a) return -1;
    return longint'(b - a);
  endfunction

  // The samples as decimal figures, "-" for a sample with a stamp missing.
  static function string fmt_list(const ref longint v[$]);
    string r = "";
    foreach (v[i]) r = {r, (v[i] < 0) ? " -" : $sformatf(" %0d", v[i])};
    return r;
  endfunction

  // One step of a split: its cycles and the architecture's budget (-1: none).
  function void step(string what, longint unsigned a, longint unsigned b, int budget);
    longint d = span(a, b);
    info($sformatf(
         "    %-58s %5s cycles  (budget %s)",
         what,
         (d < 0) ? "-" : $sformatf(
             "%0d", d
         ),
         (budget < 0) ? "-" : $sformatf(
             "%0d", budget
         )
         ));
  endfunction

  // Doorbell to first TX beat of message m, split at the unit boundaries of A.
  function longint split_db(omr_ref_msg m, int unsigned rd_lat, bit show);
    longint unsigned t_db = m.t_db;
    longint unsigned sqdb = omr_unit_stamps::first_at(0, omr_unit_stamps::SQDB, t_db);
    longint unsigned dsp = omr_unit_stamps::first_at(0, omr_unit_stamps::DSP, sqdb);
    longint unsigned ctx = omr_unit_stamps::first_at(0, omr_unit_stamps::CTX_SEG_RSP, dsp);
    longint unsigned wqe = omr_unit_stamps::first_at(0, omr_unit_stamps::DRSP, dsp);
    longint unsigned both = (ctx > wqe) ? ctx : wqe;
    longint unsigned gat = omr_unit_stamps::first_at(0, omr_unit_stamps::GAT, both);
    longint unsigned greq = omr_unit_stamps::first_at(0, omr_unit_stamps::GREQ, gat);
    longint unsigned ar = omr_unit_stamps::first_at(0, omr_unit_stamps::AR, greq);
    longint unsigned r = omr_unit_stamps::first_at(0, omr_unit_stamps::R, ar);
    longint unsigned gd = omr_unit_stamps::first_at(0, omr_unit_stamps::GDATA, r);
    longint unsigned gdl = omr_unit_stamps::first_at(0, omr_unit_stamps::GDATA_LAST, gd);
    longint          total = span(t_db, m.t_tx_first);
    if (ctx == 0 || wqe == 0) both = 0;
    if (show) begin
      info($sformatf("  doorbell to first TX beat, %s: %0d cycles", m.convert2string(), total));
      step("doorbell write to doorbell FIFO (csr -> sched)", t_db, sqdb, 2);
      step("FIFO to dispatch (sched -> seg)", sqdb, dsp, 4);
      step("context and descriptor hit, both answered (ctx, desc -> seg)", dsp, both, 5);
      step("first packet command (seg -> ktu)", both, gat, 3);
      step("key and page hit (ktu -> dma)", gat, greq, 5);
      step("DMA issue to AR (dma -> AXI4)", greq, ar, 3);
      step($sformatf("memory read latency (model, +rd_lat %0d; not budgeted)", rd_lat), ar, r, -1);
      step("read data through the ROB into the TX buffer (dma -> txb)", r, gd, 4);
      step("rest of the packet's gather data (dma -> txb)", gd, gdl, -1);
      step("frame to egress and TX asynchronous FIFO (txb -> MAC)", gdl, m.t_tx_first, 10);
    end
    return total;
  endfunction

  // B's last RX beat of message m to the ACK's first TX beat, split at B's unit boundaries.
  function longint split_ack(omr_ref_msg m, bit show);
    longint unsigned rl = m.t_rx_last;
    longint unsigned rxreq = omr_unit_stamps::first_at(1, omr_unit_stamps::RXREQ, rl);
    longint unsigned ctx = omr_unit_stamps::first_at(1, omr_unit_stamps::CTX_RESP_RSP, rxreq);
    longint unsigned ackhd = omr_unit_stamps::first_at(1, omr_unit_stamps::ACKHD, ctx);
    longint          total = span(rl, m.t_ack);
    if (show) begin
      info($sformatf(
           "  last RX beat to the ACK's first TX beat, %s: %0d cycles", m.convert2string(), total));
      step("RX FIFO, CRC check, parse and dispatch (MAC -> rxp -> resp)", rl, rxreq, 14);
      step("responder context hit (resp -> ctx -> resp)", rxreq, ctx, -1);
      step("PSN check and ACK descriptor (resp -> txb; 12 with the step above)", ctx, ackhd, 12);
      step("ACK frame build and TX asynchronous FIFO (txb -> MAC)", ackhd, m.t_ack, 14);
    end
    return total;
  endfunction

  virtual task body();
    omr_cq       cq;
    omr_wqe      w;
    omr_ref_msg  m;
    omr_ref_msg  got                                                  [$];
    longint      db                                                   [$];
    longint      ack                                                  [$];
    longint      db_max = -1;
    longint      ack_max = -1;
    int          db_worst = -1;
    int          ack_worst = -1;
    int unsigned rd_lat = env.node[0].mem.rd_lat;
    bit          enc = (omr_tb_cfg_pkg::CFG_NAME == "enclosure_100g");
    info($sformatf(
         "latency: %0d warm-up and %0d measured one-packet pushed Writes, memory read latency %0d",
         warm,
         samples,
         rd_lat
         ));
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 8, 1'b1, cq);
      make_cq(i, 1, 8, 1'b1, cq);
    end
    connect(1, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    make_regions(0, 1, 65536, 0, 0);
    make_regions(1, 0, 0, 1, 1 << 20);
    env.enable();
    for (int unsigned k = 0; k < warm + samples; k++) begin
      w = write_wqe(conns[0], 0, 1'b0, 64, 1, 1'b0);
      w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
      post(conns[0], 0, w, 1'b1, m);
      ring(conns[0], 0);
      wait_done(m, $sformatf("latency message %0d: its CQE", k));
      env.wait_core(300);
      if (k >= warm) got.push_back(m);
    end
    drain_traffic("latency");
    finish_e2e();
    foreach (got[i]) begin
      db.push_back(split_db(got[i], rd_lat, 1'b0));
      ack.push_back(split_ack(got[i], 1'b0));
      if (db[i] < 0 || ack[i] < 0) continue;
      if (db[i] > db_max) begin
        db_max   = db[i];
        db_worst = i;
      end
      if (ack[i] > ack_max) begin
        ack_max   = ack[i];
        ack_worst = i;
      end
    end
    info({"doorbell to first TX beat per sample:", fmt_list(db)});
    info({"last RX beat to the ACK's first TX beat per sample:", fmt_list(ack)});
    void'(check(
        db_worst >= 0 && ack_worst >= 0,
        $sformatf(
            "latency: every stamp seen for at least one of %0d samples", got.size())
    ));
    if (db_worst < 0 || ack_worst < 0) return;
    info("worst sample of each path, split at the unit boundaries:");
    void'(split_db(got[db_worst], rd_lat, 1'b1));
    void'(split_ack(got[ack_worst], 1'b1));
    omr_report::measure($sformatf("lat_doorbell_to_tx_max_%s", omr_tb_cfg_pkg::CFG_NAME),
                        real'(db_max), "core_cycles");
    omr_report::measure($sformatf("lat_rx_to_ack_max_%s", omr_tb_cfg_pkg::CFG_NAME), real'(ack_max),
                        "core_cycles");
    if (!enc) begin
      info({
           "targets are stated for enclosure-100g: the boot-25g figures are printed beside, ",
           "with no verdict"
           });
    end else if (path == "db") begin
      void'(check(
          db_max <= 64'(40) + longint'(rd_lat),
          $sformatf(
              "doorbell to first TX beat: worst %0d cycles, target at most 40 + %0d",
              db_max,
              rd_lat)
      ));
    end else begin
      void'(check(
          ack_max <= 60,
          $sformatf(
              "last RX beat to the ACK's first TX beat: worst %0d cycles, target at most 60",
              ack_max)
      ));
    end
  endtask
endclass
