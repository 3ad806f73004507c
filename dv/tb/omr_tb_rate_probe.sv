// omr_tb_rate_probe: counts the busy and stalled cycles of one instance's unit-boundary
// channels (valid and ready, one bit per omr_unit_rate channel, connected by hierarchical
// reference in omr_tb_dut) with the core_clk cycle count, for the rate test's per-unit report.
// It reads only; no RTL change.
module omr_tb_rate_probe #(
    parameter int NODE = 0,
    parameter int N_CH = omr_dv_pkg::omr_unit_rate::N_CH
) (
    input logic                       clk,
    input longint unsigned            cycle,
    input logic            [N_CH-1:0] v,
    input logic            [N_CH-1:0] r
);
  always @(posedge clk) begin
    for (int i = 0; i < N_CH; i++) omr_dv_pkg::omr_unit_rate::put(NODE, i, v[i], r[i], cycle);
  end
endmodule
