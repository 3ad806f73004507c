// omr_resp_eng_walk: WQE block and SGE walk datapath of the responder placement engine. Holds
//   the receive WQE block last returned by the descriptor cache, decodes the WQE's SGE and block
//   counts from its control block, and for SGE k computes its message range [s, s + len), its
//   overlap with the packet's payload range [lo, hi) and the resulting piece (address, length,
//   payload offset). The engine's state machine sequences it with one strobe per phase:
//   w_clr (new packet), w_blk (block returned), w_sge_a (end offset, coverage), w_sge_b
//   (overlap, offsets, length), w_next (step to SGE k + 1), w_fl_next (next flushed WQE);
//   w_rec loads the counts and wrid of a control block decoded on prefetch; w_resume sets the
//   walk at SGE 1 of it (its end, whether it reaches the payload's end), so that w_next goes
//   on to SGE 2 in the first continuation block.
// Latency: a strobe's result is registered and visible the next cycle; the decode of a
//   returned block (s_blk_data) is combinational for the cycle it arrives.
// Handshakes: none; the engine issues a strobe only in the phase that owns it.
`include "omr_defs.vh"

module omr_resp_eng_walk (
    input  wire                  clk,         // clock
    // phase strobes from the engine
    input  wire                  w_clr,       // engine idle: restart at SGE 0, block 0
    input  wire                  w_blk,       // s_blk_data holds the awaited block
    input  wire                  w_sge_a,     // end offset and coverage of SGE k
    input  wire                  w_sge_b,     // overlap, offsets and length of SGE k
    input  wire                  w_next,      // step to SGE k + 1
    input  wire                  w_fl_next,   // flush: next WQE starts at block 0
    input  wire                  w_rec,       // take the decoded control block's fields
    input  wire [           4:0] rec_nsge,    // its SGE count, clipped
    input  wire [           2:0] rec_nblk,    // its block count
    input  wire [          63:0] rec_wrid,    // its work request id
    input  wire                  w_resume,    // continue the walk after SGE 1 of the record
    input  wire [          32:0] rec_e1,      // message offset of SGE 1's end
    input  wire                  rec_cov1,    // SGE 1 reaches the payload's end
    // returned block
    input  wire [`OMR_BLK_W-1:0] s_blk_data,  // the block
    // payload of the packet in its message
    input  wire [          31:0] pay_off,     // message offset of the payload
    input  wire [          12:0] pay_len,     // payload bytes
    // decode of the returned block (control block of a WQE)
    output wire                  blk_bad,     // SGE count above the maximum
    output wire [           4:0] blk_nsge,    // SGE count, clipped to the maximum
    output wire [           2:0] blk_cnt,     // blocks of the WQE
    // walk state
    output wire [           2:0] cur_blk,     // block number held
    output wire [           2:0] wqe_nblk,    // blocks of the WQE being walked
    output wire [          63:0] wqe_wrid,    // work request id of the WQE being walked
    output wire                  cov,         // SGE k reaches the end of the payload
    output wire                  ov,          // SGE k overlaps the payload
    output wire                  walk_end,    // SGE k is the WQE's last
    output wire                  k_newblk,    // SGE k + 1 starts a continuation block
    // the piece of SGE k
    output wire [`OMR_KEY_W-1:0] pc_key,      // lkey
    output wire [ `OMR_VA_W-1:0] pc_va,       // virtual address
    output wire [          12:0] pc_len,      // bytes
    output wire [          12:0] pc_prel      // offset of the piece in the payload
);

  localparam [4:0] MAX_SGE = `OMR_WQE_MAX_SGE;

  reg  [           2:0] blk_n_reg;  // blocks of the WQE
  reg  [           2:0] cur_blk_reg;  // block number held in blk_reg
  reg  [`OMR_BLK_W-1:0] blk_reg;  // the block
  reg  [           4:0] nsge_reg;
  reg  [           4:0] k_reg;  // SGE being walked
  reg  [          32:0] s_reg;  // message offset of SGE k
  reg  [          32:0] e_reg;  // end offset of SGE k
  reg                   cov_reg;  // SGE k reaches the end of the payload
  reg                   ov_reg;  // SGE k overlaps the payload
  reg  [          31:0] offin_reg;  // offset inside SGE k of the piece
  reg  [          12:0] prel_reg;  // payload offset of the piece
  reg  [          12:0] plen_reg;  // piece length
  reg  [          63:0] wrid_reg;

  // Payload range of the packet in the message
  wire [          32:0] pay_lo = {1'b0, pay_off};
  wire [          32:0] pay_hi = {1'b0, pay_off} + {20'd0, pay_len};

  // SGE k in the held block: block 0 holds SGEs 0 and 1 in slots 2 and 3, continuation block
  // j holds SGEs 2 + 4(j-1) .. 5 + 4(j-1) in slots 0 to 3.
  wire [           1:0] slot = (k_reg < 5'd2) ? (k_reg[1:0] + 2'd2) : (k_reg[1:0] - 2'd2);
  wire [         127:0] sge = blk_reg[128*slot+:128];
  wire [          63:0] sge_addr = sge[8*`OMR_SGE_ADDR+:64];
  wire [          31:0] sge_len = sge[8*`OMR_SGE_LEN+:32];
  wire [          31:0] sge_key = sge[8*`OMR_SGE_KEY+:32];
  // SGE count and block count of a WQE from its control block
  wire [           7:0] nsge_raw = s_blk_data[8*`OMR_WQE_NSGE+:8];
  wire                  nsge_bad = (nsge_raw > {3'd0, MAX_SGE});
  wire [           4:0] nsge_c = nsge_bad ? MAX_SGE : nsge_raw[4:0];
  // 1 + ceil((n - 2) / 4) for n above 2: (n + 1) / 4 rounded down, plus one.
  /* verilator lint_off UNUSEDSIGNAL */
  // The low two bits are the remainder of the division by four.
  wire [           4:0] nsge_p1 = nsge_c + 5'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           2:0] nblk = (nsge_c > 5'd2) ? (3'd1 + nsge_p1[4:2]) : 3'd1;
  // Next SGE starts a continuation block
  wire [           4:0] k_inc = k_reg + 5'd1;
  wire                  k_nb = (k_inc >= 5'd2) && (k_inc[1:0] == 2'd2);
  wire                  k_last = (k_inc == nsge_reg);

  // Walk position
  always @(posedge clk) begin
    if (w_clr) begin
      cur_blk_reg <= 3'd0;
      k_reg       <= 5'd0;
      s_reg       <= 33'd0;
    end else begin
      if (w_next && k_nb && !cov_reg && !k_last) begin
        cur_blk_reg <= cur_blk_reg + 3'd1;
      end
      if (w_fl_next) begin
        cur_blk_reg <= 3'd0;
      end
      if (w_next) begin
        k_reg <= k_inc;
        s_reg <= e_reg;
      end
      if (w_resume) begin
        k_reg <= 5'd1;
      end
    end
  end

  // Block register; the control block also gives the SGE count, block count and wrid.
  always @(posedge clk) begin
    if (w_rec) begin
      nsge_reg  <= rec_nsge;
      blk_n_reg <= rec_nblk;
      wrid_reg  <= rec_wrid;
    end else if (w_blk) begin
      blk_reg <= s_blk_data;
      if (cur_blk_reg == 3'd0) begin
        nsge_reg  <= nsge_c;
        blk_n_reg <= nblk;
        wrid_reg  <= s_blk_data[8*`OMR_WQE_WRID+:64];
      end
    end
  end

  // w_sge_a: end offset and coverage; w_sge_b: overlap, offsets and length. The address add
  // is in the piece output (the engine's third walk cycle).
  always @(posedge clk) begin
    if (w_resume) begin
      e_reg   <= rec_e1;
      cov_reg <= rec_cov1;
    end else if (w_sge_a) begin
      e_reg   <= s_reg + {1'b0, sge_len};
      cov_reg <= ((s_reg + {1'b0, sge_len}) >= pay_hi);
    end
  end

  always @(posedge clk) begin
    if (w_sge_b) begin
      ov_reg <= (sge_len != 32'd0) && (e_reg > pay_lo) && (s_reg < pay_hi);
      offin_reg <= (pay_lo > s_reg) ? (pay_lo[31:0] - s_reg[31:0]) : 32'd0;
      prel_reg <= (s_reg > pay_lo) ? (s_reg[12:0] - pay_lo[12:0]) : 13'd0;
      plen_reg  <= ((e_reg < pay_hi) ? e_reg[12:0] : pay_hi[12:0]) -
          ((s_reg > pay_lo) ? s_reg[12:0] : pay_lo[12:0]);
    end
  end

  assign blk_bad  = nsge_bad;
  assign blk_nsge = nsge_c;
  assign blk_cnt  = nblk;
  assign cur_blk  = cur_blk_reg;
  assign wqe_nblk = blk_n_reg;
  assign wqe_wrid = wrid_reg;
  assign cov      = cov_reg;
  assign ov       = ov_reg;
  assign walk_end = k_last;
  assign k_newblk = k_nb;
  assign pc_key   = sge_key;
  assign pc_va    = sge_addr + {32'd0, offin_reg};
  assign pc_len   = plen_reg;
  assign pc_prel  = prel_reg;

endmodule
