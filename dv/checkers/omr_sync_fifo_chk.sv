// omr_sync_fifo_chk: bound checker of omr_sync_fifo.
// Channel rules on both sides, count bounds and update, registered flags consistent with the
// count, no overflow or underflow, and data order against a shadow queue.
module omr_sync_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  logic             push;
  logic             pop;
  logic [WIDTH-1:0] model_q[$];

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  logic head_ok;
  always_comb begin
    head_ok = (model_q.size() > 0) && (m_data == model_q[0]);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      model_q.delete();
    end else begin
      if (pop) begin
        void'(model_q.pop_front());
      end
      if (push) begin
        model_q.push_back(s_data);
      end
    end
  end

  omr_stream_chk #(
      .W  ($bits(s_data)),
      .MSG("omr_sync_fifo_chk: s_valid dropped or s_data changed before s_ready")
  ) a_s_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_valid),
      .ready(s_ready),
      .data (s_data)
  );

  omr_stream_chk #(
      .W  ($bits(m_data)),
      .MSG("omr_sync_fifo_chk: m_valid dropped or m_data changed before m_ready")
  ) a_m_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_data)
  );

  a_count_max :
  assert property (@(posedge clk) disable iff (rst) 32'(count) <= DEPTH)
  else $error("omr_sync_fifo_chk: count %0d above DEPTH", count);

  a_count_step :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> 32'(count) == 32'($past(
      count
  )) + 32'($past(
      push
  )) - 32'($past(
      pop
  )))
  else $error("omr_sync_fifo_chk: count did not follow pushes and pops");

  a_full :
  assert property (@(posedge clk) disable iff (rst) s_ready == (32'(count) != DEPTH))
  else $error("omr_sync_fifo_chk: s_ready inconsistent with count (overflow risk)");

  a_empty :
  assert property (@(posedge clk) disable iff (rst) m_valid == (count != '0))
  else $error("omr_sync_fifo_chk: m_valid inconsistent with count (underflow risk)");

  a_order :
  assert property (@(posedge clk) disable iff (rst) pop |-> head_ok)
  else $error("omr_sync_fifo_chk: popped data out of order or from an empty FIFO");

endmodule

bind omr_sync_fifo omr_sync_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_omr_sync_fifo_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
