// omr_ram_fifo_chk: bound checker of omr_ram_fifo.
// Channel rules on both sides, count bounds and update, registered flags consistent with the
// count, no overflow or underflow, and data order against a shadow queue; with SYNC_TIMING = 1,
// m_valid exactly while a word is held (the timing of omr_sync_fifo).
module omr_ram_fifo_chk #(
    parameter int WIDTH       = 32,
    parameter int DEPTH       = 64,
    parameter int SYNC_TIMING = 0
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic                       out_s_valid,
    input logic                       out_s_ready,
    input logic                       ram_read,
    input logic                       ram_write,
    input logic [$clog2(DEPTH+1)-1:0] ram_cnt_reg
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
      .MSG("omr_ram_fifo_chk: s_valid dropped or s_data changed before s_ready")
  ) a_s_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_valid),
      .ready(s_ready),
      .data (s_data)
  );

  omr_stream_chk #(
      .W  ($bits(m_data)),
      .MSG("omr_ram_fifo_chk: m_valid dropped or m_data changed before m_ready")
  ) a_m_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_data)
  );

  a_count_max :
  assert property (@(posedge clk) disable iff (rst) 32'(count) <= DEPTH)
  else $error("omr_ram_fifo_chk: count %0d above DEPTH", count);

  a_count_step :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> 32'(count) == 32'($past(
      count
  )) + 32'($past(
      push
  )) - 32'($past(
      pop
  )))
  else $error("omr_ram_fifo_chk: count did not follow pushes and pops");

  a_full :
  assert property (@(posedge clk) disable iff (rst) s_ready == (32'(count) != DEPTH))
  else $error("omr_ram_fifo_chk: s_ready inconsistent with count (overflow risk)");

  a_empty :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> count != '0)
  else $error("omr_ram_fifo_chk: m_valid with an empty count (underflow)");

  a_sync_valid :
  assert property (@(posedge clk) disable iff (rst) SYNC_TIMING == 0 || m_valid == (count != '0))
  else $error("omr_ram_fifo_chk: SYNC_TIMING = 1 but m_valid is not high exactly while held");

  a_order :
  assert property (@(posedge clk) disable iff (rst) pop |-> head_ok)
  else $error("omr_ram_fifo_chk: popped data out of order or from an empty FIFO");

  // Internal: the prefetch accounting never offers the output FIFO a word it cannot take, and
  // the RAM is never read empty or written full.
  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (rst) out_s_valid |-> out_s_ready)
  else $error("omr_ram_fifo_chk: output stage refused a prefetched word");

  a_ram_no_underflow :
  assert property (@(posedge clk) disable iff (rst) ram_read |-> ram_cnt_reg != '0)
  else $error("omr_ram_fifo_chk: RAM read while empty");

  a_ram_no_overflow :
  assert property (@(posedge clk) disable iff (rst) ram_write |-> 32'(ram_cnt_reg) < DEPTH)
  else $error("omr_ram_fifo_chk: RAM written while full");

endmodule

bind omr_ram_fifo omr_ram_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .SYNC_TIMING(SYNC_TIMING)
) u_omr_ram_fifo_chk (
    .clk        (clk),
    .rst        (rst),
    .s_valid    (s_valid),
    .s_ready    (s_ready),
    .s_data     (s_data),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_data     (m_data),
    .count      (count),
    .out_s_valid(out_s_valid),
    .out_s_ready(out_s_ready),
    .ram_read   (ram_read),
    .ram_write  (ram_write),
    .ram_cnt_reg(ram_cnt_reg)
);
