// omr_toeplitz_chk: bound checker of omr_toeplitz.
// One result exactly LATENCY cycles after each valid input and at no other time, and the key
// stable while inputs are in flight.
module omr_toeplitz_chk #(
    parameter int KEY_W   = 320,
    parameter int LATENCY = 2
) (
    input logic             clk,
    input logic             rst,
    input logic [KEY_W-1:0] key,
    input logic             s_valid,
    input logic             m_valid
);

  logic [LATENCY-1:0] pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      pipe <= '0;
    end else begin
      pipe <= {pipe[LATENCY-2:0], s_valid};
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (rst) m_valid == pipe[LATENCY-1])
  else $error("omr_toeplitz_chk: result not exactly LATENCY cycles after its input");

  a_key_stable :
  assert property (@(posedge clk) disable iff (rst) (pipe != '0 || s_valid) |-> $stable(key))
  else $error("omr_toeplitz_chk: key changed while a hash was in flight");

endmodule

bind omr_toeplitz omr_toeplitz_chk #(
    .KEY_W  (KEY_W),
    .LATENCY(LATENCY)
) u_omr_toeplitz_chk (
    .clk    (clk),
    .rst    (rst),
    .key    (key),
    .s_valid(s_valid),
    .m_valid(m_valid)
);
