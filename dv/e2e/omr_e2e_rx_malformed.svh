// omr_e2e_rx_malformed (+test=rx_malformed): malformed frames injected into B's RX port, each
// to be dropped with its reason, from dv/tests/cases/malformed_rx_<config>.txt (+cases=PATH),
// written by dv/py/gen_malformed_rx.py for the addresses below; the file's last frame is a
// valid one-packet Write (the positive control). The link is off while they are injected.
// Setup on B (the generator's constants): B 02:00:00:00:00:02, 10.0.0.2; A 02:00:00:00:00:01,
// 10.0.0.1; UDP port 0x4F52; QP 9 (remote QPN 5, expected PSN 0x000100, PD 0x42); a 64 KB
// region at VA 0x5500_0000_0000, remote write, key index 3, tag 0x5A. QP 11 is not created.
// The model knows QP 9 and its peer QP 5 (not created on A), the region (to stay unchanged)
// and the control frame's payload (to be placed); the scoreboard checks every write burst,
// B's ACK and, at the end, the region. Directed checks: each drop counter (RX parser chapter,
// DROP_r) moved by its frames and no other, PASS_REQ by one, LOG_COUNT by the drops; B sent
// one frame, the ACK of PSN 0x000100 (syndrome 0) to QP 5. Then the link is switched on and a
// Write with two SGEs on a second connection runs, so that a CQE is expected and compared.
class omr_e2e_rx_malformed extends omr_e2e_base;
  localparam bit [63:0] REGION_VA = 64'h0000_5500_0000_0000;
  localparam int unsigned REGION_LEN = 65536;
  localparam int unsigned KEY_INDEX = 3;
  localparam bit [7:0] KEY_TAG = 8'h5A;
  localparam int unsigned QPN_B = 9;
  localparam int unsigned QPN_A = 5;
  localparam bit [23:0] EPSN = 24'h00_0100;
  localparam bit [15:0] PD = 16'h0042;

  omr_frame frames[$];

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  static function bit in_region(bit [63:0] a, int unsigned n);
    return a >= REGION_VA && a + 64'(n) <= REGION_VA + 64'(REGION_LEN);
  endfunction

  virtual function void configure();
    super.configure();
    env.link.enabled[0] = 1'b0;
    env.link.enabled[1] = 1'b0;
  endfunction

  // Reads the case file: `frame <kind> <reason> <mac_err> <hex bytes>` lines, `#` comments.
  function bit load(string path);
    int       fd;
    string    line;
    string    kw;
    string    kind;
    string    reason;
    string    hex;
    int       mac_err;
    omr_frame f;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error({"cannot open the case file ", path});
      return 1'b0;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(
              line, "%s %s %s %d %s", kw, kind, reason, mac_err, hex
          ) != 5 || kw != "frame") begin
        error({"unparsed case line: ", line});
        continue;
      end
      f             = new();
      f.expect_drop = (reason == "none") ? "" : reason;
      f.mac_err     = (mac_err != 0);
      f.note        = kind;
      for (int i = 0; i + 1 < hex.len(); i += 2)
      f.data.push_back(8'(hex.substr(i, i + 1).atohex()));
      frames.push_back(f);
    end
    $fclose(fd);
    info($sformatf("%0d frames from %s", frames.size(), path));
    return frames.size() != 0;
  endfunction

  virtual task body();
    omr_fw_agent fb = env.node[1].fw;
    omr_cq cqb;
    omr_qp qb;
    omr_qp qa;
    omr_mr mr;
    omr_cq cqa;
    omr_wqe w;
    omr_ref_msg m;
    omr_frame sent[$];
    omr_pkt p;
    omr_pkt ctl;
    int unsigned cnt0[string];
    int unsigned cnt1[string];
    int unsigned expect_n[string];
    string reasons[$];
    byte unsigned g[$];
    int n_acks = 0;
    int unsigned n_drops = 0;
    string path = plusarg_str(
        "cases", {"dv/tests/cases/malformed_rx_", omr_tb_cfg_pkg::CFG_NAME, ".txt"}
    );
    if (!check(load(path), "case file loaded")) return;
    make_cq(0, 0, 6, 1'b1, cqa);
    make_cq(1, 0, 6, 1'b1, cqb);
    qb           = new();
    qb.qid       = QPN_B;
    qb.rqpn      = 24'(QPN_A);
    qb.rmac      = env.node[0].fw.mac;
    qb.rip       = env.node[0].fw.ip;
    qb.epsn0     = EPSN;
    qb.npsn0     = 24'h00_0800;
    qb.pd        = PD;
    qb.udp_sport = 16'hC000 + 16'(QPN_B);
    fb.create_qp(qb);
    // QP 5 of A exists in the model only: it names the peer whose ACKs the checker expects.
    qa           = new();
    qa.qid       = QPN_A;
    qa.rqpn      = 24'(QPN_B);
    qa.rmac      = fb.mac;
    qa.rip       = fb.ip;
    qa.npsn0     = EPSN;
    qa.epsn0     = qb.npsn0;
    qa.pd        = PD;
    qa.udp_sport = 16'hC000 + 16'(QPN_A);
    model.add_conn(0, qa, qb);
    mr = fb.register_region(
        REGION_VA,
        64'(REGION_LEN),
        PD,
        8'(1 << `OMR_KR_REMOTE_WRITE),
        1'b0,
        KEY_INDEX,
        int'(KEY_TAG)
    );
    repeat (REGION_LEN) g.push_back(8'hA5);
    mr.write_va(env.node[1].mem, REGION_VA, g);
    model.track_va(1, mr, REGION_VA, REGION_LEN, "B's RX region");
    foreach (frames[i]) begin
      p = omr_wire::parse(frames[i].data);
      if (frames[i].expect_drop == "" && p.is_transport && in_region(p.raddr, p.payload.size()))
        model.expect_placed(1, mr, p.raddr, p.payload, "control frame payload");
    end
    env.enable();
    fb.drop_reasons(reasons);
    fb.rx_drop_counters(cnt0);
    foreach (reasons[i]) expect_n[reasons[i]] = 0;
    foreach (frames[i]) begin
      if (frames[i].expect_drop == "") continue;
      if (!expect_n.exists(frames[i].expect_drop))
        error({"case file names an unknown drop reason ", frames[i].expect_drop});
      else expect_n[frames[i].expect_drop]++;
    end
    env.wd.set_note("injecting malformed frames into B");
    foreach (frames[i]) env.node[1].mac.inject_rx(frames[i]);
    env.node[1].mac.wait_rx_idle();
    env.wait_core(3000);
    fb.rx_drop_counters(cnt1);
    foreach (reasons[i]) begin
      string r = reasons[i];
      void'(check(
          cnt1[r] - cnt0[r] == expect_n[r],
          $sformatf(
              "drop counter %s moved by %0d, expected %0d", r, cnt1[r] - cnt0[r], expect_n[r])
      ));
      n_drops += expect_n[r];
    end
    void'(check(
        cnt1["PASS_REQ"] - cnt0["PASS_REQ"] == 1,
        $sformatf(
            "PASS_REQ moved by %0d, expected 1 (the valid frame)",
            cnt1["PASS_REQ"] - cnt0["PASS_REQ"])
    ));
    void'(check(
        cnt1["LOG_COUNT"] - cnt0["LOG_COUNT"] == n_drops,
        $sformatf(
            "LOG_COUNT moved by %0d, expected %0d", cnt1["LOG_COUNT"] - cnt0["LOG_COUNT"], n_drops)
    ));
    // Memory: the control frame's payload placed, every other target untouched.
    foreach (frames[i]) begin
      p = omr_wire::parse(frames[i].data);
      if (!p.is_transport || p.payload.size() == 0) continue;
      if (frames[i].expect_drop == "") begin
        ctl = p;
        void'(compare_va(1, mr, p.raddr, p.payload, "control frame payload in B's memory"));
      end else if (in_region(p.raddr, p.payload.size())) begin
        void'(check_guard(
            1,
            mr,
            p.raddr,
            p.payload.size(),
            8'hA5,
            $sformatf(
                "target of the dropped %s frame untouched", frames[i].expect_drop)
        ));
      end
    end
    drain(tx[1], sent);
    foreach (sent[i]) begin
      p = omr_wire::parse(sent[i].data);
      if (p.is_transport && p.opcode == `OMR_OPC_ACK) begin
        n_acks++;
        void'(check(
            p.psn == 32'(EPSN) && p.syndrome == `OMR_SYN_ACK && p.dqpn == 32'(QPN_A),
            $sformatf(
                "ACK of the control frame: PSN 0x%0h syndrome 0x%02h QPN %0d",
                p.psn,
                p.syndrome,
                p.dqpn)
        ));
      end
    end
    void'(check(ctl != null, "the case file has a control frame"));
    void'(check(n_acks == 1, $sformatf("B sent %0d ACKs, expected 1", n_acks)));
    void'(check(
        sent.size() == 1, $sformatf("B sent %0d frames, expected 1 (the ACK)", sent.size())
    ));
    if (sent.size() != 1 || n_acks != 1) diagnose();
    // Second part: the link on, a Write from A to B on a connection of its own.
    env.link.enabled[0] = 1'b1;
    env.link.enabled[1] = 1'b1;
    connect(1, int'(`OMR_MTU_1024), 1'b0, 0, 0);
    src[0].push_back(env.node[0].fw.register_region(
                     64'h0000_7F00_0000_0000, 65536, pd, 8'(1 << `OMR_KR_LOCAL_READ), 1'b0, 20));
    fill_random(0, src[0][0], src[0][0].va, 65536, g);
    dst[1].push_back(env.node[1].fw.register_region(
                     64'h0000_5600_0000_0000,
                     65536,
                     pd,
                     8'((1 << `OMR_KR_REMOTE_WRITE) | (1 << `OMR_KR_LOCAL_WRITE)),
                     1'b0,
                     21
                     ));
    dst_used[1].push_back(0);
    w = write_wqe(conns[0], 0, 1'b0, 3000, 2, 1'b1);
    w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
    post(conns[0], 0, w, 1'b0, m);
    ring(conns[0], 0);
    drain_traffic("Write after the malformed frames");
    finish_e2e();
  endtask
endclass
