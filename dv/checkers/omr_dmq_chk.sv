// omr_dmq_chk: bound checker of omr_dmq.
// Channel rules on the three request channels, at most one dequeue or peek accepted per cycle,
// no request accepted before init_done, exactly one response LATENCY cycles after each
// accepted dequeue or peek with the request's queue id, the empty flag against per-queue
// element counts (dequeue and peek ordered before the enqueue of the same cycle), and a link
// write and a first-slot write never both for one enqueue.
module omr_dmq_chk #(
    parameter int NUM_Q   = 64,
    parameter int DEPTH   = 256,
    parameter int WIDTH   = 32,
    parameter int LATENCY = 2
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_enq_valid,
    input logic                       s_enq_ready,
    input logic [  $clog2(NUM_Q)-1:0] s_enq_qid,
    input logic [          WIDTH-1:0] s_enq_data,
    input logic                       s_deq_valid,
    input logic                       s_deq_ready,
    input logic [  $clog2(NUM_Q)-1:0] s_deq_qid,
    input logic                       m_deq_valid,
    input logic                       m_deq_empty,
    input logic [  $clog2(NUM_Q)-1:0] m_deq_qid,
    input logic                       s_peek_valid,
    input logic                       s_peek_ready,
    input logic [  $clog2(NUM_Q)-1:0] s_peek_qid,
    input logic                       m_peek_valid,
    input logic                       m_peek_empty,
    input logic [  $clog2(NUM_Q)-1:0] m_peek_qid,
    input logic [$clog2(DEPTH+1)-1:0] free_count,
    input logic                       init_done,
    input logic                       link_we,
    input logic                       fslot_we
);

  localparam int QW = $clog2(NUM_Q);

  typedef struct packed {
    logic          valid;
    logic          peek;
    logic [QW-1:0] qid;
    logic          empty;
  } rsp_t;

  int unsigned count     [  NUM_Q];
  int unsigned total;
  rsp_t        pipe      [LATENCY];
  rsp_t        acc;
  logic        enq_fire;
  logic        deq_fire;
  logic        peek_fire;

  assign enq_fire  = s_enq_valid && s_enq_ready;
  assign deq_fire  = s_deq_valid && s_deq_ready;
  assign peek_fire = s_peek_valid && s_peek_ready;

  logic                enq_wait;
  logic                deq_wait;
  logic                peek_wait;
  logic                enq_same;
  logic                any_ready;
  logic                rsp_valid;
  logic                rsp_empty;
  logic [      QW-1:0] rsp_qid;
  logic [QW+WIDTH-1:0] enq_prev;
  rsp_t                due;

  always_ff @(posedge clk) enq_prev <= {s_enq_qid, s_enq_data};

  assign enq_wait  = s_enq_valid && !s_enq_ready;
  assign deq_wait  = s_deq_valid && !s_deq_ready;
  assign peek_wait = s_peek_valid && !s_peek_ready;
  assign enq_same  = (enq_prev == {s_enq_qid, s_enq_data});
  assign any_ready = s_enq_ready || s_deq_ready || s_peek_ready;
  assign rsp_valid = m_deq_valid || m_peek_valid;
  assign rsp_empty = m_deq_valid ? m_deq_empty : m_peek_empty;
  assign rsp_qid   = m_deq_valid ? m_deq_qid : m_peek_qid;
  // The request whose response is due in this cycle.
  assign due       = pipe[LATENCY-1];

  always_comb begin
    acc.valid = deq_fire || peek_fire;
    acc.peek  = peek_fire;
    acc.qid   = peek_fire ? s_peek_qid : s_deq_qid;
    acc.empty = (count[acc.qid] == 0);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int q = 0; q < NUM_Q; q++) begin
        count[q] <= 0;
      end
      for (int i = 0; i < LATENCY; i++) begin
        pipe[i] <= '0;
      end
      total <= 0;
    end else begin
      automatic int unsigned d_q = 32'(acc.qid);
      automatic int unsigned e_q = 32'(s_enq_qid);
      automatic int unsigned d_cnt = count[d_q];
      automatic bit          taken = deq_fire && (d_cnt != 0);
      pipe[0] <= acc;
      for (int i = 1; i < LATENCY; i++) begin
        pipe[i] <= pipe[i-1];
      end
      if (taken) begin
        count[d_q] <= d_cnt - 1;
      end
      if (enq_fire) begin
        count[e_q] <= ((e_q == d_q) && taken ? d_cnt - 1 : count[e_q]) + 1;
      end
      total <= total + (enq_fire ? 1 : 0) - (taken ? 1 : 0);
    end
  end

  a_enq_hold :
  assert property (@(posedge clk) disable iff (rst) enq_wait |=> s_enq_valid && enq_same)
  else $error("omr_dmq_chk: enqueue request changed before acceptance");

  a_deq_hold :
  assert property (@(posedge clk) disable iff (rst) deq_wait |=> s_deq_valid && $stable(s_deq_qid))
  else $error("omr_dmq_chk: dequeue request changed before acceptance");

  a_peek_hold :
  assert property (@(posedge clk) disable iff (rst) peek_wait |=> s_peek_valid && $stable(
      s_peek_qid
  ))
  else $error("omr_dmq_chk: peek request changed before acceptance");

  a_one_read :
  assert property (@(posedge clk) disable iff (rst) !(deq_fire && peek_fire))
  else $error("omr_dmq_chk: dequeue and peek accepted in one cycle");

  a_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !any_ready)
  else $error("omr_dmq_chk: ready before init_done");

  a_one_rsp :
  assert property (@(posedge clk) disable iff (rst) !(m_deq_valid && m_peek_valid))
  else $error("omr_dmq_chk: two responses in one cycle");

  a_rsp_deq :
  assert property (@(posedge clk) disable iff (rst) m_deq_valid == (due.valid && !due.peek))
  else $error("omr_dmq_chk: dequeue response not exactly LATENCY after its request");

  a_rsp_peek :
  assert property (@(posedge clk) disable iff (rst) m_peek_valid == (due.valid && due.peek))
  else $error("omr_dmq_chk: peek response not exactly LATENCY after its request");

  a_rsp_qid :
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> rsp_qid == due.qid)
  else $error("omr_dmq_chk: response queue id differs from the request");

  a_rsp_empty :
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> rsp_empty == due.empty)
  else $error("omr_dmq_chk: empty flag disagrees with the element count");

  a_enq_space :
  assert property (@(posedge clk) disable iff (rst) enq_fire |-> total < DEPTH)
  else $error("omr_dmq_chk: enqueue accepted with all slots in use");

  a_link_or_first :
  assert property (@(posedge clk) disable iff (rst) !(link_we && fslot_we))
  else $error("omr_dmq_chk: enqueue both linked and started a queue");

  a_free_count :
  assert property (@(posedge clk) disable iff (rst) 32'(free_count) <= DEPTH)
  else $error("omr_dmq_chk: free_count above DEPTH");

endmodule

bind omr_dmq omr_dmq_chk #(
    .NUM_Q  (NUM_Q),
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .LATENCY(LATENCY)
) u_omr_dmq_chk (
    .clk         (clk),
    .rst         (rst),
    .s_enq_valid (s_enq_valid),
    .s_enq_ready (s_enq_ready),
    .s_enq_qid   (s_enq_qid),
    .s_enq_data  (s_enq_data),
    .s_deq_valid (s_deq_valid),
    .s_deq_ready (s_deq_ready),
    .s_deq_qid   (s_deq_qid),
    .m_deq_valid (m_deq_valid),
    .m_deq_empty (m_deq_empty),
    .m_deq_qid   (m_deq_qid),
    .s_peek_valid(s_peek_valid),
    .s_peek_ready(s_peek_ready),
    .s_peek_qid  (s_peek_qid),
    .m_peek_valid(m_peek_valid),
    .m_peek_empty(m_peek_empty),
    .m_peek_qid  (m_peek_qid),
    .free_count  (free_count),
    .init_done   (init_done),
    .link_we     (link_we),
    .fslot_we    (fslot_we)
);
