// omr_sync_chk: bound checker of omr_sync.
// The output changes only to a value the input held at some earlier cycle: each bit of q at a
// clock edge equals the bit of d sampled STAGES edges before (the model of the chain), so no
// bit is lost, invented or reordered. Checked only for STAGES cycles of run after reset.
module omr_sync_chk #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input logic             clk,
    input logic             rst,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  int unsigned run_cycles;

  always_ff @(posedge clk) begin
    if (rst) begin
      run_cycles <= 0;
    end else if (run_cycles < STAGES) begin
      run_cycles <= run_cycles + 1;
    end
  end

  a_chain :
  assert property (@(posedge clk) disable iff (rst) run_cycles >= STAGES |-> q == $past(d, STAGES))
  else $error("omr_sync_chk: q is not d delayed by STAGES cycles");

endmodule

bind omr_sync omr_sync_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_omr_sync_chk (
    .clk(clk),
    .rst(rst),
    .d  (d),
    .q  (q)
);
