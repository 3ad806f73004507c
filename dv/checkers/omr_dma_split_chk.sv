// omr_dma_split_chk: bound checker of omr_dma_split.
// Request channel held until taken; bursts of at most 1 KB inside one 1 KB window, beat count
// from the bus-aligned start, bursts of a request contiguous from its address and summing to
// its length, first and last flags on the first and last burst, the request's side data on
// every burst.
module omr_dma_split_chk #(
    parameter int DATA_W     = 512,
    parameter int SIDE_W     = 8,
    parameter int ZERO_BURST = 0
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         s_valid,
    input logic                         s_ready,
    input logic [                 47:0] s_addr,
    input logic [                 12:0] s_len,
    input logic [           SIDE_W-1:0] s_side,
    input logic                         m_valid,
    input logic                         m_ready,
    input logic [                 47:0] m_addr,
    input logic [                 10:0] m_bytes,
    input logic [$clog2(8192/DATA_W):0] m_beats,
    input logic                         m_first,
    input logic                         m_last,
    input logic [           SIDE_W-1:0] m_side
);

  localparam int KEEP_W = DATA_W / 8;

  typedef struct {
    longint            addr;
    int                len;
    logic [SIDE_W-1:0] side;
  } req_t;

  req_t   req_q                     [$];
  longint next_addr;
  int     rem;
  logic   in_req;

  wire    s_hs = s_valid && s_ready;
  wire    m_hs = m_valid && m_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      req_q.delete();
      in_req <= 1'b0;
    end else begin
      if (m_hs) begin
        if (m_last) begin
          in_req <= 1'b0;
          void'(req_q.pop_front());
        end else begin
          in_req    <= 1'b1;
          next_addr <= longint'(m_addr) + longint'(m_bytes);
          rem       <= (m_first ? req_q[0].len : rem) - int'(m_bytes);
        end
      end
      if (s_hs && (s_len != 0 || ZERO_BURST != 0)) begin
        req_q.push_back('{longint'(s_addr), int'(s_len), s_side});
      end
    end
  end

  omr_stream_chk #(
      .W  ($bits({s_addr, s_len, s_side})),
      .MSG("omr_dma_split_chk: request dropped or changed before s_ready")
  ) a_s_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_valid),
      .ready(s_ready),
      .data ({s_addr, s_len, s_side})
  );

  a_window :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> m_bytes <= 1024 &&
      int'(m_addr[9:0]) + int'(m_bytes) <= 1024)
  else $error("omr_dma_split_chk: burst over 1 KB or across a 1 KB boundary");

  a_beats :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> int'(m_beats) ==
      (m_bytes == 0 ? 0 : (int'(m_addr[9:0]) % KEEP_W + int'(m_bytes) + KEEP_W - 1) / KEEP_W))
  else $error("omr_dma_split_chk: beat count %0d wrong", m_beats);

  a_has_req :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> req_q.size() > 0)
  else $error("omr_dma_split_chk: burst without a request");

  a_first :
  assert property (@(posedge clk) disable iff (rst) m_valid && req_q.size() > 0 |->
      (m_first == !in_req) && m_side == req_q[0].side &&
      (m_first ? longint'(m_addr) == req_q[0].addr : longint'(m_addr) == next_addr))
  else $error("omr_dma_split_chk: burst not contiguous with its request");

  a_sum :
  assert property (@(posedge clk) disable iff (rst) m_valid && m_last && req_q.size() > 0 |->
      int'(m_bytes) == (m_first ? req_q[0].len : rem))
  else $error("omr_dma_split_chk: bursts do not sum to the request length");

  a_nonzero :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_last |-> m_bytes != 0)
  else $error("omr_dma_split_chk: empty burst inside a request");

endmodule

bind omr_dma_split omr_dma_split_chk #(
    .DATA_W    (DATA_W),
    .SIDE_W    (SIDE_W),
    .ZERO_BURST(ZERO_BURST)
) u_omr_dma_split_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_addr (s_addr),
    .s_len  (s_len),
    .s_side (s_side),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_addr (m_addr),
    .m_bytes(m_bytes),
    .m_beats(m_beats),
    .m_first(m_first),
    .m_last (m_last),
    .m_side (m_side)
);
