// omr_txb_pair: header descriptor table of one payload class of the TX frame builder.
// Function: header descriptors (with their header sums, from omr_txb_hsum) are written into a
//   table at their TX buffer frame handle; the next frame to start ingress is chosen by handle:
//   a frame without payload whose queue predecessor has started, or else the frame whose handle
//   is on the first beat at the head of the payload stream, once its descriptor is in the table
//   and its queue predecessor has started. The predecessor of a frame is the youngest frame of
//   the same queue that had not started when its descriptor was written (one compare per
//   handle, no search of a RAM), so the frames of one queue start, and leave, in descriptor
//   order, while frames of other queues start as their payload arrives.
// Latency: a descriptor written in cycle t can be chosen in t+1 and is on m_ in t+2 (table read);
//   one frame per cycle while m_ready is high. The last descriptor written is also held in a
//   bypass register: when m_ is empty and that frame's first beat reaches the payload head, it
//   is offered on m_ in the same cycle (no table read), or one cycle earlier when the stream is
//   empty and that beat is announced on s_next (the path of an idle TX).
// Handshakes: s_ is always ready (every handle has its table entry); s_data_valid/s_data_hdl is
//   the payload stream's head, observed only; m_valid/m_ready out. Every frame offered on m_ is
//   chosen in the cycle of its offer, so an offer not taken is held in the output register,
//   with its handle, descriptor and sums, until m_ready.
`include "omr_defs.vh"

module omr_txb_pair #(
    parameter NH    = 64,  // frame handles of the class
    parameter QID_W = 16   // queue field bits compared
) (
    input  wire                  clk,           // core clock
    input  wire                  rst,           // synchronous reset, active high
    // descriptors with their sums (omr_txb_hsum), always taken
    input  wire                  s_valid,       // descriptor
    input  wire [ `OMR_HD_W-1:0] s_desc,        // header descriptor
    input  wire [          15:0] s_ip_csum,     // IPv4 header checksum
    input  wire [          15:0] s_udp_sum,     // UDP header-part sum
    input  wire [$clog2(NH)-1:0] s_hdl,         // its frame handle
    // head of the payload stream (observed)
    input  wire                  s_data_valid,  // a payload beat at the head
    input  wire [$clog2(NH)-1:0] s_data_hdl,    // its frame handle
    input  wire                  s_next_valid,  // head beat of the next cycle (stream empty)
    input  wire [$clog2(NH)-1:0] s_next_hdl,    // its frame handle
    // next frame to start
    output wire                  m_valid,       // a frame chosen
    input  wire                  m_ready,       // it started
    output wire [ `OMR_HD_W-1:0] m_desc,        // its descriptor
    output wire [          15:0] m_ip_csum,     // IPv4 header checksum
    output wire [          15:0] m_udp_sum,     // UDP header-part sum
    output wire [$clog2(NH)-1:0] m_hdl          // its frame handle
);

  localparam HW = $clog2(NH);
  localparam TW = `OMR_HD_W + 32;
  localparam LEN_W = `OMR_FLEN_W;

  generate
    if (NH < 2 || (NH & (NH - 1)) != 0 || NH > 64) begin : g_bad_nh
      $error("omr_txb_pair: NH must be a power of two from 2 to 64");
    end
    if (QID_W < 1 || QID_W > `OMR_QIDF_W) begin : g_bad_qid
      $error("omr_txb_pair: QID_W must be 1 to the queue field width");
    end
  endgenerate

  // Per-handle state (control, reset): descriptor written and frame not started, youngest such
  // frame of its queue, predecessor not started, frame without payload.
  reg     [   NH-1:0] live_reg;
  reg     [   NH-1:0] qtail_reg;
  reg     [   NH-1:0] haspred_reg;
  reg     [   NH-1:0] nopay_reg;
  reg     [   HW-1:0] pred_mem                                                   [0:NH-1];
  reg     [QID_W-1:0] qid_mem                                                    [0:NH-1];
  reg                 o_valid_reg;
  reg     [   HW-1:0] o_hdl_reg;

  wire    [QID_W-1:0] s_qid = s_desc[`OMR_HD_QID+:QID_W];
  wire                s_nopay = (s_desc[`OMR_HD_PAYLEN+:LEN_W] == {LEN_W{1'b0}});
  wire    [   NH-1:0] ready_h;
  wire    [   NH-1:0] h_gnt;
  wire    [   HW-1:0] h_idx;
  wire                pay_ok;
  wire                byp_hit;
  wire                nxt_ok;
  wire                early_hit;
  wire                byp_offer;
  reg                 byp_valid_reg;
  reg     [   HW-1:0] byp_hdl_reg;
  reg     [   TW-1:0] byp_word_reg;
  wire                sel_en;
  wire                sel;
  wire                sel_h;
  wire    [   HW-1:0] sel_idx;
  wire    [   NH-1:0] match;
  reg     [   HW-1:0] match_idx;
  integer             km;
  integer             kl;

  // ------------------------------------------------------------------------------------------
  // Choice of the next frame: frames without payload first (they wait for nothing but their
  // predecessor), then the payload stream's head. A frame of the payload stream is live only
  // until it is chosen, so a live handle at the head is always a packet's first beat.
  // ------------------------------------------------------------------------------------------
  genvar i;
  generate
    for (i = 0; i < NH; i = i + 1) begin : g_cand
      assign ready_h[i] = live_reg[i] && nopay_reg[i] && !haspred_reg[i];
      assign match[i] = live_reg[i] && qtail_reg[i] && (qid_mem[i] == s_qid) &&
          !(sel && sel_idx == i[HW-1:0]);
    end
  endgenerate

  omr_rr_arb #(
      .N(NH)
  ) u_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (ready_h),
      .grant    (h_gnt),
      .grant_idx(h_idx),
      .accept   (sel_h)
  );

  assign pay_ok  = s_data_valid && live_reg[s_data_hdl] && !nopay_reg[s_data_hdl] &&
      !haspred_reg[s_data_hdl];
  assign sel_en = !o_valid_reg || m_ready;
  assign sel_h = sel_en && (ready_h != {NH{1'b0}});
  // Every frame offered from the bypass register is chosen in the cycle of its offer, taken or
  // not, so that one not taken is in the output register from the next cycle on.
  assign sel = sel_h || (sel_en && pay_ok) || byp_offer;
  assign sel_idx = sel_h ? h_idx : (s_data_valid ? s_data_hdl : s_next_hdl);
  // Bypass: the payload head is the last descriptor written and nothing is on m_.
  // (With m_ empty, sel_en is high and sel_h is the no-payload request alone: the bypass does
  // not depend on m_ready, which depends on m_valid.)
  assign byp_hit = !o_valid_reg && (ready_h == {NH{1'b0}}) && pay_ok && byp_valid_reg &&
      (byp_hdl_reg == s_data_hdl);
  // Early bypass: the stream is empty and the beat announced for the next cycle is the bypass
  // frame's first beat (its handle live: a frame is live only until it is chosen). The frame
  // then starts one cycle before its first beat is at the head, or, not taken, waits in the
  // output register while that beat is at the head.
  assign nxt_ok = s_next_valid && !s_data_valid && live_reg[s_next_hdl] &&
      !nopay_reg[s_next_hdl] && !haspred_reg[s_next_hdl];
  assign early_hit = !o_valid_reg && (ready_h == {NH{1'b0}}) && nxt_ok && byp_valid_reg &&
      (byp_hdl_reg == s_next_hdl);
  // Both bypass offers need no frame without payload ready, so sel_h is low with either and
  // sel_idx is the bypass handle.
  assign byp_offer = byp_hit || early_hit;

  // At most one handle matches: the OR of the matching indices is its index.
  always @* begin
    match_idx = {HW{1'b0}};
    for (km = 0; km < NH; km = km + 1) begin
      if (match[km]) match_idx = match_idx | km[HW-1:0];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-handle state
  // ------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (s_valid) begin
      pred_mem[s_hdl] <= match_idx;
      qid_mem[s_hdl]  <= s_qid;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      live_reg    <= {NH{1'b0}};
      qtail_reg   <= {NH{1'b0}};
      haspred_reg <= {NH{1'b0}};
      nopay_reg   <= {NH{1'b0}};
    end else begin
      for (kl = 0; kl < NH; kl = kl + 1) begin
        if (sel && sel_idx == kl[HW-1:0]) begin
          live_reg[kl]  <= 1'b0;
          qtail_reg[kl] <= 1'b0;
        end
        if (sel && haspred_reg[kl] && pred_mem[kl] == sel_idx) begin
          haspred_reg[kl] <= 1'b0;
        end
        if (s_valid && match[kl]) begin
          qtail_reg[kl] <= 1'b0;
        end
      end
      if (s_valid) begin
        live_reg[s_hdl]    <= 1'b1;
        qtail_reg[s_hdl]   <= 1'b1;
        haspred_reg[s_hdl] <= |match;
        nopay_reg[s_hdl]   <= s_nopay;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Descriptor table and output
  // ------------------------------------------------------------------------------------------
  wire [TW-1:0] rd_word;

  // The table is read in every cycle: at the frame chosen now, else again at the output
  // register's handle, so that the RAM needs no hold register (HOLD = 0) and rd_word is always
  // the word of the handle in the output register.
  omr_ram_1r1w #(
      .WIDTH(TW),
      .DEPTH(NH),
      .HOLD (0)
  ) u_tab (
      .clk    (clk),
      .wr_en  (s_valid),
      .wr_mask(1'b1),
      .wr_addr(s_hdl),
      .wr_data({s_udp_sum, s_ip_csum, s_desc}),
      .rd_en  (1'b1),
      .rd_addr(sel ? sel_idx : o_hdl_reg),
      .rd_data(rd_word)
  );

  // Output register: an offer not taken stays (the register's own, or a bypass offer, whose
  // frame was chosen and read from the table in its cycle); otherwise it takes the frame chosen
  // now, unless that frame was a bypass offer taken in its cycle. A hazard of the table read:
  // o_hdl_reg changes only with sel, which is low while the register's own offer waits (sel_en
  // low, and the bypass needs the register empty), and the table is then read again at
  // o_hdl_reg; the handle of a waiting frame is not written (it is freed only after the frame
  // has left), so rd_word stays its word.
  always @(posedge clk) begin
    if (rst) begin
      o_valid_reg <= 1'b0;
    end else begin
      o_valid_reg <= (m_valid && !m_ready) || (sel && !byp_offer);
    end
  end

  // Reset, since it addresses the table read in every cycle.
  always @(posedge clk) begin
    if (rst) begin
      o_hdl_reg <= {HW{1'b0}};
    end else if (sel) begin
      o_hdl_reg <= sel_idx;
    end
  end

  // The bypass register holds the last descriptor written while its frame has not been chosen.
  always @(posedge clk) begin
    if (rst) begin
      byp_valid_reg <= 1'b0;
    end else if (s_valid) begin
      byp_valid_reg <= 1'b1;
    end else if (sel && sel_idx == byp_hdl_reg) begin
      byp_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      byp_hdl_reg  <= s_hdl;
      byp_word_reg <= {s_udp_sum, s_ip_csum, s_desc};
    end
  end

  // The table word and the bypass register hold the same descriptor and sums for the bypass
  // frame, so a bypass offer held in the output register keeps its descriptor.
  wire [TW-1:0] m_word = byp_offer ? byp_word_reg : rd_word;

  assign m_valid                        = o_valid_reg || byp_offer;
  assign m_hdl                          = byp_offer ? byp_hdl_reg : o_hdl_reg;
  assign {m_udp_sum, m_ip_csum, m_desc} = m_word;

  /* verilator lint_off UNUSEDSIGNAL */
  // The round-robin grant is used through its index.
  wire unused_pair = ^h_gnt;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
