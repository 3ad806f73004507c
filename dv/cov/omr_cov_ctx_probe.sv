// omr_cov_ctx_probe: bound into every omr_ctx of the top-level test builds; hands each cycle's
// event pulses (Unit interfaces, Context cache: ev_pulse) to omr_cov_ctx_sink for coverage.
// It reads only the unit's ports.
module omr_cov_ctx_probe (
    input logic        clk,
    input logic        rst,
    input logic [15:0] ev_pulse
);
  always @(posedge clk) begin
    if (!rst && ev_pulse != 16'h0) omr_cov_pkg::omr_cov_ctx_sink::put(ev_pulse);
  end
endmodule

bind omr_ctx omr_cov_ctx_probe u_omr_cov_ctx_probe (
    .clk     (clk),
    .rst     (rst),
    .ev_pulse(ev_pulse)
);
