// omr_tb_lat_probe: records the unit-boundary handshakes of one instance's omr_top (ev, one
// bit per omr_unit_stamps event, connected by hierarchical reference in omr_tb_dut) with the
// core_clk cycle count, for the latency tests' per-unit split. It reads only; no RTL change.
module omr_tb_lat_probe #(
    parameter int NODE = 0,
    parameter int N_EV = omr_dv_pkg::omr_unit_stamps::N_EV
) (
    input logic                       clk,
    input longint unsigned            cycle,
    input logic            [N_EV-1:0] ev
);
  always @(posedge clk) begin
    for (int i = 0; i < N_EV; i++) if (ev[i]) omr_dv_pkg::omr_unit_stamps::put(NODE, i, cycle);
  end
endmodule
