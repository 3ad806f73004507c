// omr_ctx_lines: per-line state of the context cache and the restart requests of its sets.
// Function: flops per line: state (INV, VALID, WAIT, FILL), dirty, write-back wait and NRU bit,
//   all reset. The lookup stage (U) updates one line of its set per cycle and the NRU bits of
//   that set; a drain end moves its line out of FILL; a write-back completion clears a WAIT
//   line's write-back wait bit. The three never target one line in one cycle (U does not update
//   FILL lines or waiting WAIT lines), so no priority is needed between them. From the state,
//   a registered vector marks the sets with no fill in flight and a WAIT line free to start; a
//   round-robin arbiter over the sets offers one of them as a restart to the arbitration stage,
//   and a per-set pointer names the way a restart starts first.
// Latency: updates land at the end of their cycle; the restart vector is one cycle behind the
//   state, and a granted restart holds the requests for two cycles until the vector shows it.
// Handshakes: rs_req/rs_grant (grant in the cycle of the request).
`include "omr_defs.vh"

module omr_ctx_lines #(
    parameter QID_W = 15,
    parameter SET_W = 7,
    parameter WAY_W = 2
) (
    input  wire                            clk,            // clock
    input  wire                            rst,            // synchronous reset, active high
    // lookup stage update
    input  wire [               SET_W-1:0] u_set,          // set of the request in U
    input  wire                            upd_en,         // update one line
    input  wire [         SET_W+WAY_W-1:0] upd_line,       // that line, in set u_set
    input  wire                            upd_st_en,      // write its state
    input  wire [                     1:0] upd_st,         // new state
    input  wire                            upd_dirty_en,   // write its dirty bit
    input  wire                            upd_dirty,      // new dirty bit
    input  wire                            upd_wbw_en,     // write its write-back wait bit
    input  wire                            upd_wbw,        // new write-back wait bit
    input  wire                            ref_en,         // write the NRU bits of u_set
    input  wire [          (1<<WAY_W)-1:0] ref_new,        // new NRU bits
    // drain end and write-back completion
    input  wire                            term_valid,     // a drained line leaves FILL
    input  wire [         SET_W+WAY_W-1:0] term_line,      // that line
    input  wire                            term_ok,        // 1: VALID, 0: INV (fill error)
    input  wire                            term_dirty,     // a drained WRITE made it dirty
    input  wire                            wbc_clr_valid,  // clear a write-back wait bit
    input  wire [         SET_W+WAY_W-1:0] wbc_clr_line,   // that line
    // state of every line
    output wire [2*(1<<(SET_W+WAY_W))-1:0] st_flat,        // state, line l at [2l+:2]
    output wire [  (1<<(SET_W+WAY_W))-1:0] dirty_flat,     // dirty
    output wire [  (1<<(SET_W+WAY_W))-1:0] wbw_flat,       // write-back wait
    output wire [  (1<<(SET_W+WAY_W))-1:0] ref_flat,       // NRU bit
    // restarts
    input  wire                            rs_start,       // U starts a WAIT fill in u_set
    input  wire [               WAY_W-1:0] rs_way,         // the way it starts
    output reg  [               WAY_W-1:0] rs_ptr,         // restart pointer of u_set
    output wire                            rs_req,         // a set may start a WAIT fill
    output wire [               QID_W-1:0] rs_qid,         // the set, in the low bits
    input  wire                            rs_grant        // the restart was granted
);

  localparam WAYS = 1 << WAY_W;
  localparam SETS = 1 << SET_W;
  localparam LINES = SETS * WAYS;
  localparam LINE_W = SET_W + WAY_W;
  // Line states
  localparam [1:0] ST_INV = 2'd0;
  localparam [1:0] ST_VALID = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_FILL = 2'd3;

  genvar l;
  generate
    for (l = 0; l < LINES; l = l + 1) begin : g_line
      localparam [LINE_W-1:0] LIDX = l;
      reg [1:0] st_reg;
      reg [1:0] st_next;
      reg       dirty_reg;
      reg       dirty_next;
      reg       wbw_reg;
      reg       wbw_next;
      reg       ref_reg;
      reg       ref_next;

      always @* begin
        st_next    = st_reg;
        dirty_next = dirty_reg;
        if (upd_en && (upd_line == LIDX)) begin
          if (upd_st_en) begin
            st_next = upd_st;
          end
          if (upd_dirty_en) begin
            dirty_next = upd_dirty;
          end
        end
        if (term_valid && (term_line == LIDX)) begin
          st_next    = term_ok ? ST_VALID : ST_INV;
          dirty_next = term_ok && term_dirty;
        end
      end

      always @* begin
        wbw_next = wbw_reg;
        if (upd_en && upd_wbw_en && (upd_line == LIDX)) begin
          wbw_next = upd_wbw;
        end
        if (wbc_clr_valid && (wbc_clr_line == LIDX)) begin
          wbw_next = 1'b0;
        end
      end

      always @* begin
        ref_next = ref_reg;
        if (ref_en && (u_set == LIDX[LINE_W-1:WAY_W])) begin
          ref_next = ref_new[LIDX[WAY_W-1:0]];
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          st_reg    <= ST_INV;
          dirty_reg <= 1'b0;
          wbw_reg   <= 1'b0;
          ref_reg   <= 1'b0;
        end else begin
          st_reg    <= st_next;
          dirty_reg <= dirty_next;
          wbw_reg   <= wbw_next;
          ref_reg   <= ref_next;
        end
      end

      assign st_flat[2*l+:2] = st_reg;
      assign dirty_flat[l]   = dirty_reg;
      assign wbw_flat[l]     = wbw_reg;
      assign ref_flat[l]     = ref_reg;
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Restart requests: sets with no fill in flight and a WAIT line free to start. The vector is
  // registered, so a set picked here may already be started when its restart reaches U; U then
  // does nothing. A granted restart blocks the next two cycles, until the vector reflects it.
  // ------------------------------------------------------------------------------------------
  localparam RS_HOLD = 2;
  reg     [ SETS-1:0] rs_vec;
  reg     [ SETS-1:0] rs_vec_reg;
  reg     [      1:0] rs_hold_reg;
  reg     [      1:0] rs_hold_next;
  wire    [SET_W-1:0] rs_arb_idx;
  // The restart carries the granted index; the one-hot grant is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ SETS-1:0] rs_arb_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                 set_fill;
  reg                 set_start;
  integer             s1;
  integer             sw1;
  always @* begin
    for (s1 = 0; s1 < SETS; s1 = s1 + 1) begin
      set_fill  = 1'b0;
      set_start = 1'b0;
      for (sw1 = 0; sw1 < WAYS; sw1 = sw1 + 1) begin
        set_fill = set_fill || (st_flat[2*(s1*WAYS+sw1)+:2] == ST_FILL);
        set_start = set_start ||
            ((st_flat[2*(s1*WAYS+sw1)+:2] == ST_WAIT) && !wbw_flat[s1*WAYS+sw1]);
      end
      rs_vec[s1] = !set_fill && set_start;
    end
  end

  always @* begin
    rs_hold_next = rs_hold_reg;
    if (rs_grant) begin
      rs_hold_next = RS_HOLD[1:0];
    end else if (rs_hold_reg != 2'd0) begin
      rs_hold_next = rs_hold_reg - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rs_vec_reg  <= {SETS{1'b0}};
      rs_hold_reg <= 2'd0;
    end else begin
      rs_vec_reg  <= rs_vec;
      rs_hold_reg <= rs_hold_next;
    end
  end

  omr_rr_arb #(
      .N(SETS)
  ) u_rs_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (rs_vec_reg),
      .grant    (rs_arb_grant),
      .grant_idx(rs_arb_idx),
      .accept   (rs_grant)
  );

  // Per-set restart pointer: moves past the way a restart started.
  reg [WAY_W-1:0] rs_ptr_reg[0:SETS-1];
  always @* begin
    rs_ptr = rs_ptr_reg[u_set];
  end
  integer p1;
  always @(posedge clk) begin
    if (rst) begin
      for (p1 = 0; p1 < SETS; p1 = p1 + 1) begin
        rs_ptr_reg[p1] <= {WAY_W{1'b0}};
      end
    end else if (rs_start) begin
      rs_ptr_reg[u_set] <= rs_way + 1'b1;
    end
  end

  assign rs_req = (rs_vec_reg != {SETS{1'b0}}) && (rs_hold_reg == 2'd0);
  assign rs_qid = {{(QID_W - SET_W) {1'b0}}, rs_arb_idx};

endmodule
