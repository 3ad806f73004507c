// omr_seg_sge: SGE walker of the segmenter's packet engine.
// Function: holds the active message's current SGE (address, bytes left, key, index, offset
//   reached), a two-entry prefetch queue of the next SGEs and the reader that fills it from the
//   WQE store (SGEs 2 on; SGEs 0 and 1 come with the load), and the resume seek that skips
//   whole SGEs from the message start until the resume offset falls inside one. The engine
//   cuts pieces from the current SGE (piece_go, piece_len) and the walker advances.
// Latency: an SGE read lands one cycle after it is issued; a used-up SGE is replaced by the
//   queue head in the same cycle; the seek skips one SGE per cycle.
// Handshakes: none; swap loads a new message, fin drops the walker state (a read landing in
//   the finishing cycle is dropped with it; no read is issued in a finishing cycle).
`include "omr_defs.vh"
module omr_seg_sge #(
    parameter PAY_W = 13  // piece length width
) (
    input  wire                   clk,           // clock
    input  wire                   rst,           // synchronous reset
    // message control from the engine
    input  wire                   swap,          // the next message is loaded
    input  wire                   fin,           // the active message finishes
    input  wire                   ac_v,          // a message is active
    input  wire                   run,           // the message emits (not seeking)
    input  wire [            4:0] ac_nsge,       // SGEs of the active message
    input  wire [            4:0] nx_nsge,       // SGEs of the message being loaded
    input  wire [`OMR_MLEN_W-1:0] nx_off,        // its resume offset
    input  wire [          127:0] nx_sge0,       // its SGE 0
    input  wire [          127:0] nx_sge1,       // its SGE 1
    // this cycle's piece
    input  wire                   piece_go,      // a piece is cut from the current SGE
    input  wire [      PAY_W-1:0] piece_len,     // its bytes
    input  wire                   cur_le,        // it uses the rest of the SGE
    // current SGE
    output reg                    cur_v_reg,     // valid
    output reg  [  `OMR_VA_W-1:0] cur_va_reg,    // address of its next byte
    output reg  [`OMR_MLEN_W-1:0] cur_rem_reg,   // bytes left
    output reg  [ `OMR_KEY_W-1:0] cur_key_reg,   // local key
    output reg  [            3:0] cur_idx_reg,   // SGE index
    output reg  [`OMR_MLEN_W-1:0] cur_off_next,  // offset reached in it after this cycle
    output reg                    seek_reg,      // the resume seek is running
    // SGE reads from the WQE store (port B)
    input  wire                   sa_busy,       // the load reads banks 0, 1
    output wire                   sb_en,         // single SGE read
    output wire [            3:0] sb_idx,        // SGE index
    input  wire [          127:0] sb_sge         // the SGE, one cycle later
);

  localparam SGE_W = 128;
  localparam SGE_LEN_LSB = 64;
  localparam SGE_KEY_LSB = 96;

  generate
    if (PAY_W < 1 || PAY_W > `OMR_MLEN_W) begin : g_bad_pay_w
      $error("omr_seg_sge: PAY_W must be 1 to OMR_MLEN_W");
    end
  endgenerate

  reg                    cur_v_next;
  reg  [  `OMR_VA_W-1:0] cur_va_next;
  reg  [`OMR_MLEN_W-1:0] cur_rem_next;
  reg  [ `OMR_KEY_W-1:0] cur_key_next;
  reg  [            3:0] cur_idx_next;
  reg  [`OMR_MLEN_W-1:0] cur_off_reg;
  reg  [      SGE_W-1:0] q0_reg;
  reg  [      SGE_W-1:0] q1_reg;
  reg  [      SGE_W-1:0] q0_next;
  reg  [      SGE_W-1:0] q1_next;
  reg  [            1:0] qn_reg;
  reg  [            1:0] qn_next;
  reg  [            4:0] rd_next_reg;
  reg  [            4:0] rd_next_next;
  reg                    rd_fly_reg;
  reg                    seek_next;
  reg  [`OMR_MLEN_W-1:0] skip_reg;
  reg  [`OMR_MLEN_W-1:0] skip_next;
  wire                   skip_adv;

  // Seek on resume: skip whole SGEs while the skip covers them.
  assign skip_adv = seek_reg && cur_v_reg && (cur_rem_reg <= skip_reg);

  // ------------------------------------------------------------------------------------------
  // SGE walker. The reader keeps the prefetch queue filled (at most two entries plus one read
  // in flight); a read returning after its message ended is stale and dropped.
  // ------------------------------------------------------------------------------------------
  wire             cur_adv;
  wire             pop;
  wire             rd_go;
  wire             rd_land;
  wire [SGE_W-1:0] q_head;

  // The current SGE is used up by this cycle's piece, or is empty (zero length), or is skipped.
  assign cur_adv  = (piece_go && cur_le) ||
      (run && cur_v_reg && cur_rem_reg == {`OMR_MLEN_W{1'b0}}) || skip_adv;
  assign pop = (cur_adv || (ac_v && !cur_v_reg)) && (qn_reg != 2'd0) && !fin;
  // SGEs 0 and 1 come with the load; the reader fetches SGE 2 on. Port A (the load) takes
  // banks 0 and 1 in an LD0 cycle, so the reader waits for those banks then.
  assign rd_go    = ac_v && !fin && (rd_next_reg < ac_nsge) &&
      ({1'b0, qn_reg} + {2'b00, rd_fly_reg} < 3'd2) && !(sa_busy && !rd_next_reg[1]);
  // A read lands one cycle after it was issued; one landing in the cycle its message finishes
  // is dropped with the walker state (rd_go is never high in a finishing cycle).
  assign rd_land = rd_fly_reg;
  assign q_head = q0_reg;
  assign sb_en = rd_go;
  assign sb_idx = rd_next_reg[3:0];

  always @* begin
    cur_v_next   = cur_v_reg;
    cur_va_next  = cur_va_reg;
    cur_rem_next = cur_rem_reg;
    cur_key_next = cur_key_reg;
    cur_idx_next = cur_idx_reg;
    cur_off_next = cur_off_reg;
    skip_next    = skip_reg;
    seek_next    = seek_reg;
    if (piece_go) begin
      cur_va_next  = cur_va_reg + {{(`OMR_VA_W - PAY_W) {1'b0}}, piece_len};
      cur_rem_next = cur_rem_reg - {{(`OMR_MLEN_W - PAY_W) {1'b0}}, piece_len};
      cur_off_next = cur_off_reg + {{(`OMR_MLEN_W - PAY_W) {1'b0}}, piece_len};
    end
    if (seek_reg && cur_v_reg) begin
      if (skip_adv) begin
        skip_next = skip_reg - cur_rem_reg;
      end else begin
        cur_va_next  = cur_va_reg + {{(`OMR_VA_W - `OMR_MLEN_W) {1'b0}}, skip_reg};
        cur_rem_next = cur_rem_reg - skip_reg;
        cur_off_next = skip_reg;
        skip_next    = {`OMR_MLEN_W{1'b0}};
        seek_next    = 1'b0;
      end
    end
    if (cur_adv || (ac_v && !cur_v_reg)) begin
      if (pop) begin
        cur_v_next   = 1'b1;
        cur_va_next  = q_head[0+:`OMR_VA_W];
        cur_rem_next = q_head[SGE_LEN_LSB+:`OMR_MLEN_W];
        cur_key_next = q_head[SGE_KEY_LSB+:`OMR_KEY_W];
        cur_idx_next = cur_idx_reg + 4'd1;
        cur_off_next = {`OMR_MLEN_W{1'b0}};
      end else begin
        cur_v_next = 1'b0;
      end
    end
  end

  // Prefetch queue: pop from the head, push the landing read at the tail.
  always @* begin
    q0_next = q0_reg;
    q1_next = q1_reg;
    qn_next = qn_reg;
    if (pop) begin
      q0_next = q1_reg;
      qn_next = qn_reg - 2'd1;
    end
    if (rd_land && !fin) begin
      if (qn_next == 2'd0) begin
        q0_next = sb_sge;
      end else begin
        q1_next = sb_sge;
      end
      qn_next = qn_next + 2'd1;
    end
  end

  always @* begin
    rd_next_next = rd_next_reg;
    if (rd_go) begin
      rd_next_next = rd_next_reg + 5'd1;
    end
  end


  // ------------------------------------------------------------------------------------------
  // Registers: control state reset and cleared at a finish; SGE data loaded at a swap.
  // ------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      seek_reg   <= 1'b0;
      cur_v_reg  <= 1'b0;
      qn_reg     <= 2'd0;
      rd_fly_reg <= 1'b0;
    end else if (swap) begin
      seek_reg   <= (nx_off != {`OMR_MLEN_W{1'b0}});
      cur_v_reg  <= (nx_nsge != 5'd0);
      qn_reg     <= (nx_nsge > 5'd1) ? 2'd1 : 2'd0;
      rd_fly_reg <= 1'b0;
    end else if (fin) begin
      seek_reg   <= 1'b0;
      cur_v_reg  <= 1'b0;
      qn_reg     <= 2'd0;
      rd_fly_reg <= 1'b0;
    end else begin
      seek_reg   <= seek_next;
      cur_v_reg  <= cur_v_next;
      qn_reg     <= qn_next;
      rd_fly_reg <= rd_go;
    end
  end

  always @(posedge clk) begin
    if (swap) begin
      skip_reg    <= nx_off;
      cur_va_reg  <= nx_sge0[0+:`OMR_VA_W];
      cur_rem_reg <= nx_sge0[SGE_LEN_LSB+:`OMR_MLEN_W];
      cur_key_reg <= nx_sge0[SGE_KEY_LSB+:`OMR_KEY_W];
      cur_idx_reg <= 4'd0;
      cur_off_reg <= {`OMR_MLEN_W{1'b0}};
      q0_reg      <= nx_sge1;
      rd_next_reg <= 5'd2;
    end else if (ac_v) begin
      skip_reg    <= skip_next;
      cur_va_reg  <= cur_va_next;
      cur_rem_reg <= cur_rem_next;
      cur_key_reg <= cur_key_next;
      cur_idx_reg <= cur_idx_next;
      cur_off_reg <= cur_off_next;
      q0_reg      <= q0_next;
      q1_reg      <= q1_next;
      rd_next_reg <= rd_next_next;
    end
  end

endmodule
