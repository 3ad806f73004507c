// omr_key_fifo_chk: bound checker of omr_key_fifo (FIFO of distinct keys).
// A shadow queue of the keys held: s_hit says whether it holds the offered key, s_full whether
// it holds DEPTH keys, and the cell's output is the shadow's oldest key; an offered key is
// pushed exactly when neither holds; m_ held until taken.
module omr_key_fifo_chk #(
    parameter int KEY_W = 15,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic [KEY_W-1:0] s_key,
    input logic             s_hit,
    input logic             s_full,
    input logic             m_valid,
    input logic             m_ready,
    input logic [KEY_W-1:0] m_key
);

  logic [KEY_W-1:0] model_q   [$];
  logic             model_hit;

  always_comb begin
    model_hit = 1'b0;
    foreach (model_q[i]) begin
      if (model_q[i] == s_key) model_hit = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      model_q.delete();
    end else begin
      if (m_valid && m_ready) begin
        void'(model_q.pop_front());
      end
      if (s_valid && !model_hit && model_q.size() < DEPTH) begin
        model_q.push_back(s_key);
      end
    end
  end

  a_hit :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> s_hit == model_hit)
  else
    $error(
        "omr_key_fifo_chk: s_hit %0b, the shadow queue %s key %0h",
        s_hit,
        model_hit ? "holds" : "does not hold",
        s_key
    );

  a_full :
  assert property (@(posedge clk) disable iff (rst) s_full == (model_q.size() == DEPTH))
  else $error("omr_key_fifo_chk: s_full %0b with %0d keys held", s_full, model_q.size());

  a_valid :
  assert property (@(posedge clk) disable iff (rst) m_valid == (model_q.size() > 0))
  else $error("omr_key_fifo_chk: m_valid %0b with %0d keys held", m_valid, model_q.size());

  a_order :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> m_key == model_q[0])
  else $error("omr_key_fifo_chk: m_key %0h is not the oldest key held", m_key);

  omr_stream_chk #(
      .W  ($bits(m_key)),
      .MSG("omr_key_fifo_chk: m_valid dropped or m_key changed before m_ready")
  ) a_m_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_key)
  );

endmodule

bind omr_key_fifo omr_key_fifo_chk #(
    .KEY_W(KEY_W),
    .DEPTH(DEPTH)
) u_omr_key_fifo_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_key  (s_key),
    .s_hit  (s_hit),
    .s_full (s_full),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_key  (m_key)
);
