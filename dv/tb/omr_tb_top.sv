// omr_tb_top: top-level testbench. Two instances of the configuration wrapper (boot-25g with
// -DCFG_BOOT, enclosure-100g otherwise) with core_clk at 400 MHz and mac_clk at 312.5 MHz
// (asynchronous: the mac_clk edges start 0.7 ns in and never line up with core_clk's), each
// instance with its own resets, memory model, MAC model and firmware agent; the link model
// joins their MAC ports. Every test is a class of omr_e2e_pkg, checked by the reference model
// and the end-to-end scoreboard. Plusargs: +test=NAME (omr_e2e_pkg::create_e2e_test), +seed=N,
// and those of the environment (omr_env) and of the test.
`include "omr_defs.vh"
module omr_tb_top;
  import omr_base_pkg::*;
  import omr_dv_pkg::*;
  import omr_e2e_pkg::*;
  localparam int DATA_W = omr_tb_cfg_pkg::DATA_W;
  localparam int ID_W = omr_tb_cfg_pkg::AXI_ID_W;

  logic core_clk = 1'b0;
  logic mac_clk = 1'b0;
  always #1.25 core_clk = ~core_clk;
  initial begin
    #0.7;
    forever #1.6 mac_clk = ~mac_clk;
  end

  omr_clk_if core_if (.clk(core_clk));
  omr_clk_if mac_if (.clk(mac_clk));

  omr_rst_if rst_a (
      .core_clk(core_clk),
      .mac_clk (mac_clk)
  );
  omr_rst_if rst_b (
      .core_clk(core_clk),
      .mac_clk (mac_clk)
  );
  omr_axi4_if #(
      .DATA_W(DATA_W),
      .ID_W  (ID_W)
  ) axi_a (
      .clk(core_clk),
      .rst(rst_a.core_rst)
  );
  omr_axi4_if #(
      .DATA_W(DATA_W),
      .ID_W  (ID_W)
  ) axi_b (
      .clk(core_clk),
      .rst(rst_b.core_rst)
  );
  omr_axil_if axil_a (
      .clk(core_clk),
      .rst(rst_a.core_rst)
  );
  omr_axil_if axil_b (
      .clk(core_clk),
      .rst(rst_b.core_rst)
  );
  omr_axis_if #(
      .DATA_W(DATA_W)
  ) tx_a (
      .clk(mac_clk),
      .rst(rst_a.mac_rst)
  );
  omr_axis_if #(
      .DATA_W(DATA_W)
  ) rx_a (
      .clk(mac_clk),
      .rst(rst_a.mac_rst)
  );
  omr_axis_if #(
      .DATA_W(DATA_W)
  ) tx_b (
      .clk(mac_clk),
      .rst(rst_b.mac_rst)
  );
  omr_axis_if #(
      .DATA_W(DATA_W)
  ) rx_b (
      .clk(mac_clk),
      .rst(rst_b.mac_rst)
  );

  // Resets are high from time 0 until the environment releases them.
  initial begin
    rst_a.core_rst = 1'b1;
    rst_a.mac_rst  = 1'b1;
    rst_b.core_rst = 1'b1;
    rst_b.mac_rst  = 1'b1;
  end

  omr_tb_dut #(
      .NODE(0)
  ) u_a (
      .cycle   (core_if.cycle),
      .core_clk(core_clk),
      .mac_clk (mac_clk),
      .rst     (rst_a),
      .axi     (axi_a),
      .axil    (axil_a),
      .tx      (tx_a),
      .rx      (rx_a)
  );
  omr_tb_dut #(
      .NODE(1)
  ) u_b (
      .cycle   (core_if.cycle),
      .core_clk(core_clk),
      .mac_clk (mac_clk),
      .rst     (rst_b),
      .axi     (axi_b),
      .axil    (axil_b),
      .tx      (tx_b),
      .rx      (rx_b)
  );

  // Instance A's requester retransmission: timer-wheel links and expiries and ACK descriptors,
  // for the test of an ACK arriving in the cycle its timer fires (omr_retx_probe_data).
  omr_tb_retx_probe #(
      .QP_W ($clog2(omr_tb_cfg_pkg::NUM_QP)),
      .QID_W(omr_tb_cfg_pkg::QID_W)
  ) u_retx_probe_a (
      .clk(core_clk),
      .cycle(core_if.cycle),
      .cfg_tick(u_a.u_dut.u_top.u_retx.cfg_tick),
      .now_tick(u_a.u_dut.u_top.u_retx.u_wheel.now_tick),
      .arm_go   (u_a.u_dut.u_top.u_retx.u_wheel.s_arm_valid &&
                 u_a.u_dut.u_top.u_retx.u_wheel.s_arm_ready),
      .arm_ent(u_a.u_dut.u_top.u_retx.u_wheel.s_arm_qid),
      .arm_dl(u_a.u_dut.u_top.u_retx.u_wheel.s_arm_dl),
      .exp_valid(u_a.u_dut.u_top.u_retx.u_wheel.m_exp_valid),
      .exp_ent(u_a.u_dut.u_top.u_retx.u_wheel.m_exp_qid),
      .ack_valid(u_a.u_dut.u_top.u_retx.s_ack_valid),
      .ack_desc(u_a.u_dut.u_top.u_retx.s_ack_desc)
  );

  // Instance A's ACK path, event by event with its cycle, for the ACK-path rate tests
  // (omr_ack_path_data).
  omr_tb_ack_path_probe #(
      .QP_W($clog2(omr_tb_cfg_pkg::NUM_QP))
  ) u_ack_path_a (
      .clk           (core_clk),
      .cycle         (core_if.cycle),
      .rst           (rst_a.core_rst),
      .ack_valid     (u_a.u_dut.u_top.u_retx.s_ack_valid),
      .ack_ready     (u_a.u_dut.u_top.u_retx.s_ack_ready),
      .ack_desc      (u_a.u_dut.u_top.u_retx.s_ack_desc),
      .exp_valid     (u_a.u_dut.u_top.u_retx.u_wheel.m_exp_valid),
      .exp_ready     (u_a.u_dut.u_top.u_retx.u_wheel.m_exp_ready),
      .exp_ent       (u_a.u_dut.u_top.u_retx.u_wheel.m_exp_qid),
      .arm_valid     (u_a.u_dut.u_top.u_retx.u_adm.s_arm_valid),
      .arm_ready     (u_a.u_dut.u_top.u_retx.u_adm.s_arm_ready),
      .ev_retx       (u_a.u_dut.u_top.u_retx.ev_pulse),
      .ev_rxp        (u_a.u_dut.u_top.u_rxp.ev_pulse),
      .ev_ctx        (u_a.u_dut.u_top.u_ctx.ev_pulse),
      .ctx_retx_valid(u_a.u_dut.u_top.u_ctx.s_retx_req_valid),
      .ctx_retx_ready(u_a.u_dut.u_top.u_ctx.s_retx_req_ready),
      .ctx_seg_valid (u_a.u_dut.u_top.u_ctx.s_seg_req_valid),
      .ctx_seg_ready (u_a.u_dut.u_top.u_ctx.s_seg_req_ready)
  );

  // Instance A's segmenter and requester retransmission at the context cache, the kicks,
  // dispatches and reports of the queues a test watches, for the requester wake-up tests
  // (omr_wake_probe_data).
  omr_tb_wake_probe #(
      .QID_W(omr_tb_cfg_pkg::QID_W)
  ) u_wake_probe_a (
      .clk(core_clk),
      .cycle(core_if.cycle),
      .rst(rst_a.core_rst),
      .seg_valid(u_a.u_dut.u_top.ctx_seg_req_valid),
      .seg_ready(u_a.u_dut.u_top.ctx_seg_req_ready),
      .seg_qid(u_a.u_dut.u_top.ctx_seg_req_qid),
      .seg_op(u_a.u_dut.u_top.ctx_seg_req_op),
      .retx_valid(u_a.u_dut.u_top.ctx_retx_req_valid),
      .retx_ready(u_a.u_dut.u_top.ctx_retx_req_ready),
      .retx_qid(u_a.u_dut.u_top.ctx_retx_req_qid),
      .retx_op(u_a.u_dut.u_top.ctx_retx_req_op),
      .wq_push(u_a.u_dut.u_top.u_retx.u_adm.s_wq_push && u_a.u_dut.u_top.u_retx.u_adm.s_wq_ready),
      .wq_qid(u_a.u_dut.u_top.u_retx.u_adm.s_wq_qid),
      .wq_mode(u_a.u_dut.u_top.u_retx.u_adm.s_wq_mode),
      .kick_valid(u_a.u_dut.u_top.kick_valid),
      .kick_ready(u_a.u_dut.u_top.kick_ready),
      .kick_qid(u_a.u_dut.u_top.kick_qid),
      .dsp_valid(u_a.u_dut.u_top.dsp_valid),
      .dsp_ready(u_a.u_dut.u_top.dsp_ready),
      .dsp_qid(u_a.u_dut.u_top.dsp_qid),
      .rpt_valid(u_a.u_dut.u_top.rpt_valid),
      .rpt_ready(u_a.u_dut.u_top.rpt_ready),
      .rpt_qid(u_a.u_dut.u_top.rpt_qid),
      .rpt_reason(u_a.u_dut.u_top.rpt_reason)
  );

  // Instance A's requester retransmission, event by event, with +retx_trace=1 (a diagnostic:
  // omr_tb_retx_trace prints and checks nothing).
  omr_tb_retx_trace #(
      .QP_W ($clog2(omr_tb_cfg_pkg::NUM_QP)),
      .QID_W(omr_tb_cfg_pkg::QID_W)
  ) u_retx_trace_a (
      .clk(core_clk),
      .cycle(core_if.cycle),
      .now_tick(u_a.u_dut.u_top.u_retx.u_wheel.now_tick),
      .wrec_go(u_a.u_dut.u_top.u_retx.s_wrec_valid && u_a.u_dut.u_top.u_retx.s_wrec_ready),
      .wrec_qid(u_a.u_dut.u_top.u_retx.s_wrec_qid),
      .wrec_first(u_a.u_dut.u_top.u_retx.s_wrec_first_psn),
      .wrec_last(u_a.u_dut.u_top.u_retx.s_wrec_last_psn),
      .wrec_opc(u_a.u_dut.u_top.u_retx.s_wrec_wqe_opc),
      .ack_go(u_a.u_dut.u_top.u_retx.s_ack_valid && u_a.u_dut.u_top.u_retx.s_ack_ready),
      .ack_desc(u_a.u_dut.u_top.u_retx.s_ack_desc),
      .tev_go((u_a.u_dut.u_top.u_retx.u_adm.s_tev_valid && u_a.u_dut.u_top.u_retx.u_adm.s_tev_ready)
              || (u_a.u_dut.u_top.u_retx.u_adm.s_arm_valid &&
                  u_a.u_dut.u_top.u_retx.u_adm.s_arm_ready)),
      .tev_arm(u_a.u_dut.u_top.u_retx.u_adm.s_arm_valid && u_a.u_dut.u_top.u_retx.u_adm.s_arm_ready),
      .tev_nopsn(u_a.u_dut.u_top.u_retx.afq_m_nopsn),
      .tev_qid(u_a.u_dut.u_top.u_retx.u_adm.s_arm_ready ? u_a.u_dut.u_top.u_retx.u_adm.s_arm_qid :
               u_a.u_dut.u_top.u_retx.u_adm.s_tev_qid),
      .fin(u_a.u_dut.u_top.u_retx.u_proc.fin),
      .fin_kind(u_a.u_dut.u_top.u_retx.u_proc.f_kind_reg),
      .fin_qid(u_a.u_dut.u_top.u_retx.u_proc.f_qid_reg),
      .fin_a(u_a.u_dut.u_top.u_retx.u_proc.f_a_reg),
      .fin_grp_old(u_a.u_dut.u_top.u_retx.u_proc.f_grp_reg),
      .fin_we(u_a.u_dut.u_top.u_retx.u_proc.p_we),
      .fin_grp_new(u_a.u_dut.u_top.u_retx.u_proc.p_wst),
      .fin_rwd(u_a.u_dut.u_top.u_retx.u_proc.m_rwd_push),
      .fin_rwd_psn(u_a.u_dut.u_top.u_retx.u_proc.m_rwd_psn),
      .fin_tmo(u_a.u_dut.u_top.u_retx.u_proc.ev_timeout),
      .fin_idle(u_a.u_dut.u_top.u_retx.u_proc.tmo_idle),
      .link_go    (u_a.u_dut.u_top.u_retx.u_wheel.s_arm_valid && u_a.u_dut.u_top.u_retx.u_wheel.s_arm_ready),
      .link_ent(u_a.u_dut.u_top.u_retx.u_wheel.s_arm_qid),
      .link_dl(u_a.u_dut.u_top.u_retx.u_wheel.s_arm_dl),
      .kick_go(u_a.u_dut.u_top.u_retx.kick_push && u_a.u_dut.u_top.u_retx.kick_s_ready),
      .kick_qid(u_a.u_dut.u_top.u_retx.kick_qid)
  );

  // Instance A's request packets, those carrying the retransmission flag, and its requester's
  // NAK sequences, RNR NAKs, retransmit timeouts and rewinds, counted only while A's core_rst
  // is low: before the first reset the event registers hold the random initial state, whose
  // pulses are no events. Printed when the run ends (MEASURE a_retx_*); the counts are kept
  // in omr_retx_probe_data, where the loss-free check (omr_e2e_lossfree_chk) reads them. The
  // releases of each instance's resets are counted there too (a reset under traffic loses
  // frames), and so are the frames each RX parser dropped (the random tests run the MAC models
  // above the port rate, so RX drops happen there by design of the test).
  logic [1:0] core_rst_q = 2'b00;
  logic [1:0] mac_rst_q = 2'b00;
  always @(posedge core_clk) begin
    if (!rst_a.core_rst) begin
      if (u_a.u_dut.u_top.reqhd_valid && u_a.u_dut.u_top.reqhd_ready &&
          !u_a.u_dut.u_top.reqhd_desc[`OMR_HD_RAW]) begin
        omr_retx_probe_data::a_req_pkts++;
        if (u_a.u_dut.u_top.reqhd_desc[`OMR_HD_TH+8*`OMR_TH_FLAGS+`OMR_THF_RETRY]) begin
          omr_retx_probe_data::a_retx_pkts++;
        end
      end
      if (u_a.u_dut.u_top.u_retx.ev_pulse[1]) omr_retx_probe_data::a_nak_seqs++;
      if (u_a.u_dut.u_top.u_retx.ev_pulse[2]) omr_retx_probe_data::a_rnr_naks++;
      if (u_a.u_dut.u_top.u_retx.ev_pulse[14]) omr_retx_probe_data::a_timeouts++;
      if (u_a.u_dut.u_top.u_retx.ev_pulse[6]) omr_retx_probe_data::a_rewinds++;
    end
    if (!rst_a.core_rst && (u_a.u_dut.u_top.u_cq.ev_pulse[7] || u_a.u_dut.u_top.u_cq.ev_pulse[8]))
      omr_retx_probe_data::qp_errors[0]++;
    if (!rst_b.core_rst && (u_b.u_dut.u_top.u_cq.ev_pulse[7] || u_b.u_dut.u_top.u_cq.ev_pulse[8]))
      omr_retx_probe_data::qp_errors[1]++;
    if (!rst_a.core_rst && u_a.u_dut.u_top.u_rxp.ev_pulse[4]) omr_retx_probe_data::rx_drops[0]++;
    if (!rst_b.core_rst && u_b.u_dut.u_top.u_rxp.ev_pulse[4]) omr_retx_probe_data::rx_drops[1]++;
    if (core_rst_q[0] && !rst_a.core_rst) omr_retx_probe_data::core_rst_releases[0]++;
    if (core_rst_q[1] && !rst_b.core_rst) omr_retx_probe_data::core_rst_releases[1]++;
    core_rst_q <= {rst_b.core_rst, rst_a.core_rst};
  end
  always @(posedge mac_clk) begin
    if (mac_rst_q[0] && !rst_a.mac_rst) omr_retx_probe_data::mac_rst_releases[0]++;
    if (mac_rst_q[1] && !rst_b.mac_rst) omr_retx_probe_data::mac_rst_releases[1]++;
    mac_rst_q <= {rst_b.mac_rst, rst_a.mac_rst};
  end
  // Instance A's vector fires (omr_e2e_irq_probe), for the interrupt test's monitor.
  always @(posedge core_clk) begin
    if (!rst_a.core_rst && u_a.u_dut.u_top.vec_fire != 8'h00)
      omr_e2e_irq_probe::put(core_if.cycle, u_a.u_dut.u_top.vec_fire);
  end
  final begin
    $write("MEASURE a_retx_packets %0d of %0d request packets, ", omr_retx_probe_data::a_retx_pkts,
           omr_retx_probe_data::a_req_pkts);
    $display("%0d NAK sequences, %0d RNR NAKs, %0d timeouts, %0d rewinds",
             omr_retx_probe_data::a_nak_seqs, omr_retx_probe_data::a_rnr_naks,
             omr_retx_probe_data::a_timeouts, omr_retx_probe_data::a_rewinds);
  end

  initial begin
    omr_env              env;
    omr_test_base        test;
    string               name;
    omr_e2e_lossfree_chk lossfree;
    if (!$value$plusargs("test=%s", name)) name = "traffic";
    env = new("env");
    env.set_node_vifs(0, axi_a, axil_a, tx_a, rx_a, rst_a);
    env.set_node_vifs(1, axi_b, axil_b, tx_b, rx_b, rst_b);
    env.set_clk_vifs(core_if, mac_if);
    env.build(name);
    lossfree = new("lossfree", env, env);
    env.add_extension(lossfree);
    test = create_e2e_test(name, env);
    if (test == null) begin
      $display("TEST FAILED: unknown test %s", name);
      $fatal(1, "unknown test");
    end
    test.run_test();
  end
endmodule
