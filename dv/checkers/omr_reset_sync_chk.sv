// omr_reset_sync_chk: bound checker of omr_reset_sync.
// rst_out is rst_in delayed by STAGES cycles of clk (after the first STAGES cycles), so it
// asserts within STAGES cycles of a request held for at least one cycle and is synchronous.
module omr_reset_sync_chk #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_in,
    input logic rst_out
);

  // A two-state variable: zero at time zero, as the cell has no reset of its own.
  int unsigned run_cycles;

  always_ff @(posedge clk) begin
    if (run_cycles < STAGES) begin
      run_cycles <= run_cycles + 1;
    end
  end

  a_delay :
  assert property (@(posedge clk) run_cycles >= STAGES |-> rst_out == $past(rst_in, STAGES))
  else $error("omr_reset_sync_chk: rst_out is not rst_in delayed by STAGES cycles");

endmodule

bind omr_reset_sync omr_reset_sync_chk #(
    .STAGES(STAGES)
) u_omr_reset_sync_chk (
    .clk    (clk),
    .rst_in (rst_in),
    .rst_out(rst_out)
);
