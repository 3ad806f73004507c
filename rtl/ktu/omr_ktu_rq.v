// omr_ktu_rq: request queue of one key unit client.
// Function: DEPTH entries holding the request fields from acceptance until the request's last
//   piece is released. Three pointers: tail (next free entry), issue (oldest request not yet
//   sent into the lookup pipeline) and head (oldest request not yet released). The lookup
//   pipeline reads an entry's fields at rd_slot (its issue slot, or the entry a fill belongs
//   to); the result reorder buffer reads the head entry's fields.
// Latency: a request accepted in cycle t is offered for issue in cycle t+1. An entry freed by
//   pop in cycle t accepts a new request in cycle t+1.
// Handshakes: s_ valid/ready (ready depends on registered pointers only); m_iss_valid with
//   s_iss_take (take only while valid); s_pop only while the queue holds a request.
`include "omr_defs.vh"

module omr_ktu_rq #(
    parameter integer QID_W = 15,
    parameter integer DEPTH = 8
) (
    input  wire                     clk,           // clock
    input  wire                     rst,           // synchronous reset, active high
    // request in
    input  wire                     s_valid,       // request offered
    output wire                     s_ready,       // a free entry
    input  wire [        QID_W-1:0] s_qid,         // queue
    input  wire [    `OMR_PD_W-1:0] s_pd,          // protection domain
    input  wire [   `OMR_KEY_W-1:0] s_key,         // key {index, tag}
    input  wire [    `OMR_VA_W-1:0] s_va,          // virtual address
    input  wire [  `OMR_FLEN_W-1:0] s_len,         // bytes, 0 to 4096
    input  wire                     s_first,       // first piece of a packet
    input  wire                     s_last,        // last piece of a packet
    input  wire [              1:0] s_acc,         // OMR_ACC_* access
    input  wire [   `OMR_TAG_W-1:0] s_tag,         // client tag
    // issue to the lookup pipeline
    output wire                     m_iss_valid,   // an unissued request
    output wire [$clog2(DEPTH)-1:0] m_iss_slot,    // its entry
    input  wire                     s_iss_take,    // the pipeline took it
    // entry read port of the lookup pipeline (combinational)
    input  wire [$clog2(DEPTH)-1:0] s_rd_slot,     // entry to read
    output wire [    `OMR_PD_W-1:0] m_rd_pd,       // its protection domain
    output wire [   `OMR_KEY_W-1:0] m_rd_key,      // its key
    output wire [    `OMR_VA_W-1:0] m_rd_va,       // its virtual address
    output wire [  `OMR_FLEN_W-1:0] m_rd_len,      // its length
    output wire [              1:0] m_rd_acc,      // its access
    // head entry, for the release
    output wire [$clog2(DEPTH)-1:0] m_head_slot,   // head entry
    output wire [        QID_W-1:0] m_head_qid,    // its queue
    output wire                     m_head_first,  // its first flag
    output wire                     m_head_last,   // its last flag
    output wire [   `OMR_TAG_W-1:0] m_head_tag,    // its tag
    input  wire                     s_pop          // head released (last piece out)
);

  localparam integer SLOT_W = $clog2(DEPTH);
  localparam integer PTR_W = SLOT_W + 1;

  generate
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
      $error("omr_ktu_rq: DEPTH must be a power of two of at least 2");
    end
  endgenerate

  reg  [      QID_W-1:0] qid_mem                    [0:DEPTH-1];
  reg  [  `OMR_PD_W-1:0] pd_mem                     [0:DEPTH-1];
  reg  [ `OMR_KEY_W-1:0] key_mem                    [0:DEPTH-1];
  reg  [  `OMR_VA_W-1:0] va_mem                     [0:DEPTH-1];
  reg  [`OMR_FLEN_W-1:0] len_mem                    [0:DEPTH-1];
  reg                    first_mem                  [0:DEPTH-1];
  reg                    last_mem                   [0:DEPTH-1];
  reg  [            1:0] acc_mem                    [0:DEPTH-1];
  reg  [ `OMR_TAG_W-1:0] tag_mem                    [0:DEPTH-1];

  reg  [      PTR_W-1:0] tail_reg;
  reg  [      PTR_W-1:0] iss_reg;
  reg  [      PTR_W-1:0] head_reg;

  wire [      PTR_W-1:0] used = tail_reg - head_reg;
  wire                   push = s_valid && s_ready;

  assign s_ready     = (used != DEPTH[PTR_W-1:0]);
  assign m_iss_valid = (iss_reg != tail_reg);
  assign m_iss_slot  = iss_reg[SLOT_W-1:0];
  assign m_head_slot = head_reg[SLOT_W-1:0];

  // Entry write at acceptance (datapath, no reset)
  always @(posedge clk) begin
    if (push) begin
      qid_mem[tail_reg[SLOT_W-1:0]]   <= s_qid;
      pd_mem[tail_reg[SLOT_W-1:0]]    <= s_pd;
      key_mem[tail_reg[SLOT_W-1:0]]   <= s_key;
      va_mem[tail_reg[SLOT_W-1:0]]    <= s_va;
      len_mem[tail_reg[SLOT_W-1:0]]   <= s_len;
      first_mem[tail_reg[SLOT_W-1:0]] <= s_first;
      last_mem[tail_reg[SLOT_W-1:0]]  <= s_last;
      acc_mem[tail_reg[SLOT_W-1:0]]   <= s_acc;
      tag_mem[tail_reg[SLOT_W-1:0]]   <= s_tag;
    end
  end

  // Pointers
  always @(posedge clk) begin
    if (rst) begin
      tail_reg <= {PTR_W{1'b0}};
      iss_reg  <= {PTR_W{1'b0}};
      head_reg <= {PTR_W{1'b0}};
    end else begin
      if (push) tail_reg <= tail_reg + 1'b1;
      if (s_iss_take) iss_reg <= iss_reg + 1'b1;
      if (s_pop) head_reg <= head_reg + 1'b1;
    end
  end

  // Read ports
  assign m_rd_pd      = pd_mem[s_rd_slot];
  assign m_rd_key     = key_mem[s_rd_slot];
  assign m_rd_va      = va_mem[s_rd_slot];
  assign m_rd_len     = len_mem[s_rd_slot];
  assign m_rd_acc     = acc_mem[s_rd_slot];
  assign m_head_qid   = qid_mem[head_reg[SLOT_W-1:0]];
  assign m_head_first = first_mem[head_reg[SLOT_W-1:0]];
  assign m_head_last  = last_mem[head_reg[SLOT_W-1:0]];
  assign m_head_tag   = tag_mem[head_reg[SLOT_W-1:0]];

endmodule
