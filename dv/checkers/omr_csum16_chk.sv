// omr_csum16_chk: bound checker of omr_csum16.
// Beat framing (a beat outside a frame carries s_first; s_first only outside a frame),
// s_keep all ones except on the last beat, where it is contiguous from bit 0 and not zero,
// and m_valid exactly LATENCY cycles after each last beat and at no other time.
module omr_csum16_chk #(
    parameter int DATA_W  = 512,
    parameter int LATENCY = 4
) (
    input logic                clk,
    input logic                rst,
    input logic                s_valid,
    input logic [DATA_W/8-1:0] s_keep,
    input logic                s_first,
    input logic                s_last,
    input logic                m_valid
);

  localparam int N = DATA_W / 8;

  logic               in_frame;
  logic [LATENCY-1:0] done_pipe;
  logic [      N-1:0] keep_plus;

  // A contiguous mask from bit 0 plus one is a power of two.
  assign keep_plus = s_keep + 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame  <= 1'b0;
      done_pipe <= '0;
    end else begin
      if (s_valid) begin
        in_frame <= !s_last;
      end
      done_pipe <= {done_pipe[LATENCY-2:0], s_valid && s_last};
    end
  end

  a_first :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> (s_first == !in_frame))
  else $error("omr_csum16_chk: s_first must mark exactly the first beat of a frame");

  a_keep_full :
  assert property (@(posedge clk) disable iff (rst) s_valid && !s_last |-> &s_keep)
  else $error("omr_csum16_chk: s_keep not all ones on a beat before the last");

  a_keep_last :
  assert property (@(posedge clk) disable iff (rst) s_valid && s_last |-> s_keep != '0 && (
      &s_keep || $onehot(
      keep_plus
  )))
  else $error("omr_csum16_chk: last-beat s_keep empty or not contiguous from bit 0");

  a_latency :
  assert property (@(posedge clk) disable iff (rst) m_valid == done_pipe[LATENCY-1])
  else $error("omr_csum16_chk: result not exactly LATENCY cycles after the last beat");

endmodule

bind omr_csum16 omr_csum16_chk #(
    .DATA_W (DATA_W),
    .LATENCY(LATENCY)
) u_omr_csum16_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_keep (s_keep),
    .s_first(s_first),
    .s_last (s_last),
    .m_valid(m_valid)
);
