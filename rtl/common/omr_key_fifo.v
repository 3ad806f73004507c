// omr_key_fifo: FIFO of distinct keys (a small report queue that merges repeats).
// Function: DEPTH entries in arrival order. A key offered on s_ is pushed unless an entry
//   already holds it (s_hit: merged, nothing stored) or every entry is held (s_full: the
//   caller either waits or drops, as its protocol says). Entries are compared in parallel:
//   DEPTH is a few entries, never a RAM.
// Latency: a pushed key is on m_ in the next cycle at the earliest.
// Handshakes: s_valid is a pulse or a held request (the cell never stalls it; s_hit and s_full
//   are combinational from s_key and the entries); m_valid/m_ready.
// Reset: rst empties the FIFO; the key registers are not reset.
module omr_key_fifo #(
    parameter integer KEY_W = 15,
    parameter integer DEPTH = 4
) (
    input  wire             clk,      // clock
    input  wire             rst,      // synchronous reset, active high
    // keys offered
    input  wire             s_valid,  // key offered
    input  wire [KEY_W-1:0] s_key,    // key
    output wire             s_hit,    // an entry holds this key (nothing pushed)
    output wire             s_full,   // every entry held (nothing pushed unless s_hit)
    // keys in arrival order
    output wire             m_valid,  // oldest key offered
    input  wire             m_ready,  // taken
    output wire [KEY_W-1:0] m_key     // oldest key
);

  localparam integer PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  generate
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
      $error("omr_key_fifo: DEPTH must be a power of two, at least 2");
    end
    if (KEY_W < 1) begin : g_bad_key_w
      $error("omr_key_fifo: KEY_W must be at least 1");
    end
  endgenerate

  reg  [KEY_W-1:0] key_reg   [0:DEPTH-1];
  reg  [DEPTH-1:0] v_reg;
  reg  [   PW-1:0] wr_reg;
  reg  [   PW-1:0] rd_reg;
  wire [DEPTH-1:0] hit_vec;
  wire             push;
  wire             pop;
  wire [DEPTH-1:0] push_mask;
  wire [DEPTH-1:0] pop_mask;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_hit
      assign hit_vec[i] = v_reg[i] && (key_reg[i] == s_key);
    end
  endgenerate

  assign s_hit     = |hit_vec;
  assign s_full    = &v_reg;
  assign push      = s_valid && !s_hit && !s_full;
  assign pop       = m_valid && m_ready;
  assign push_mask = push ? ({{(DEPTH - 1) {1'b0}}, 1'b1} << wr_reg) : {DEPTH{1'b0}};
  assign pop_mask  = pop ? ({{(DEPTH - 1) {1'b0}}, 1'b1} << rd_reg) : {DEPTH{1'b0}};

  // Entries are valid from the read to the write pointer; a push and a pop in one cycle touch
  // different entries unless the FIFO is full, when no push happens.
  always @(posedge clk) begin
    if (rst) begin
      v_reg  <= {DEPTH{1'b0}};
      wr_reg <= {PW{1'b0}};
      rd_reg <= {PW{1'b0}};
    end else begin
      if (push) begin
        wr_reg <= wr_reg + 1'b1;
      end
      if (pop) begin
        rd_reg <= rd_reg + 1'b1;
      end
      v_reg <= (v_reg | push_mask) & ~pop_mask;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      key_reg[wr_reg] <= s_key;
    end
  end

  assign m_valid = v_reg[rd_reg];
  assign m_key   = key_reg[rd_reg];

endmodule
