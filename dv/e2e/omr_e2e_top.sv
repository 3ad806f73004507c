// omr_e2e_top: top of the end-to-end tests checked by the reference model (dv/e2e). The same
// bench as omr_tb_top (two instances of the configuration wrapper, boot-25g with -DCFG_BOOT,
// enclosure-100g otherwise, 400 MHz core_clk, 312.5 MHz mac_clk, per instance its resets,
// memory model, MAC model and firmware agent, the link model between the MAC ports), with the
// tests of omr_e2e_pkg: +test=NAME selects one (omr_e2e_pkg::create_e2e_test), +seed=N and the
// plusargs of the environment and of the test apply.
module omr_e2e_top;
  import omr_base_pkg::*;
  import omr_dv_pkg::*;
  import omr_tests_pkg::*;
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

  omr_tb_dut u_a (
      .core_clk(core_clk),
      .mac_clk (mac_clk),
      .rst     (rst_a),
      .axi     (axi_a),
      .axil    (axil_a),
      .tx      (tx_a),
      .rx      (rx_a)
  );
  omr_tb_dut u_b (
      .core_clk(core_clk),
      .mac_clk (mac_clk),
      .rst     (rst_b),
      .axi     (axi_b),
      .axil    (axil_b),
      .tx      (tx_b),
      .rx      (rx_b)
  );

  initial begin
    omr_env       env;
    omr_test_base test;
    string        name;
    if (!$value$plusargs("test=%s", name)) name = "traffic";
    env = new("env");
    env.set_node_vifs(0, axi_a, axil_a, tx_a, rx_a, rst_a);
    env.set_node_vifs(1, axi_b, axil_b, tx_b, rx_b, rst_b);
    env.set_clk_vifs(core_if, mac_if);
    env.build(name);
    test = create_e2e_test(name, env);
    if (test == null) begin
      $display("TEST FAILED: unknown test %s", name);
      $fatal(1, "unknown test");
    end
    test.run_test();
  end
endmodule
