// omr_dma_wr_ctl: write request arbitration, AW issue, write response routing, completions.
// Function: weighted round-robin over the context write-back, scatter and completion write
//   clients, one request per grant. A granted request goes to the burst splitter and, with a
//   non-zero length, to the data engine's request queue (omr_dma_wr_data), so both see the
//   requests in the same order. Each burst takes a write ID and a burst queue entry of the
//   data engine (reserved) and goes to the AW output buffer; its beat count is pushed to that
//   queue in the first cycle its AW is presented on the port, which keeps W in AW order and
//   never ahead of its AW. Every request holds an entry of the request ring, in AW order: the
//   count of its bursts without B, its error and whether all bursts are issued. B looks the
//   entry up by ID. The ring head retires when all its bursts have B responses, which gives
//   completions in request order per client, and the scatter retirement pointer in sequence
//   order, since scatters enter the ring in sequence order.
// Scatter errors: a responder scatter that retires with an error is held in a four-entry
//   queue of sequence numbers; the retirement pointer stops at the oldest of them until
//   scat_err_ack says its error report has reached the completion unit, so no CQE after it is
//   released before the error is known. With the queue full, a further failing responder
//   scatter waits at the ring head. Requester RX scatters are not held.
// Latency: request to AW valid four cycles at the earliest; B to completion two cycles.
// Handshakes: request channels and AW valid/ready; bready is always high; completions and
//   queue pushes are strobes (their space is checked before the grant or the burst).
`include "omr_defs.vh"

module omr_dma_wr_ctl #(
    parameter DATA_W     = 512,
    parameter AXI_ID_W   = 6,
    parameter AXI_WR_OUT = 32
) (
    input  wire                            clk,              // clock
    input  wire                            rst,              // synchronous reset
    // context write-back requests
    input  wire                            s_ctx_wr_valid,   // request offered
    output wire                            s_ctx_wr_ready,   // request taken
    input  wire [                    47:0] s_ctx_wr_addr,    // destination address
    input  wire [                    12:0] s_ctx_wr_len,     // length, 1 to 4096
    input  wire [                     7:0] s_ctx_wr_tag,     // client tag
    // completion write requests
    input  wire                            s_cpl_wr_valid,   // request offered
    output wire                            s_cpl_wr_ready,   // request taken
    input  wire [                    47:0] s_cpl_wr_addr,    // destination address
    input  wire [                    12:0] s_cpl_wr_len,     // length, 1 to 4096
    input  wire [                     7:0] s_cpl_wr_tag,     // client tag
    // scatter write requests from omr_dma_scat
    input  wire                            s_swr_valid,      // request offered
    output wire                            s_swr_ready,      // request taken
    input  wire [                    47:0] s_swr_addr,       // destination address
    input  wire [                    12:0] s_swr_len,        // length, 0 to 4096
    input  wire [                     7:0] s_swr_tag,        // client tag
    input  wire                            s_swr_port,       // 0 responder, 1 requester RX
    input  wire [    $clog2(DATA_W/8)-1:0] s_swr_lane0,      // source lane of the first byte
    // weights of context, scatter and completion, 4 bits each
    input  wire [                    11:0] cfg_weight,       // weights, 0 counts as 1
    // request queue of omr_dma_wr_data
    output wire                            wq_valid,         // request pushed
    input  wire                            wq_ready,         // space (registered)
    output wire [                     1:0] wq_src,           // 0 context, 1 completion, 2 scatter
    output wire [    $clog2(DATA_W/8)-1:0] wq_slane,         // source lane of the first byte
    output wire [    $clog2(DATA_W/8)-1:0] wq_dlane,         // destination lane of the first byte
    output wire [                    12:0] wq_len,           // length
    // burst queue of omr_dma_wr_data
    output wire                            bb_rsv,           // entry reserved, burst taken
    input  wire                            bb_ready,         // an entry free (registered)
    output wire                            bb_valid,         // beat count pushed, AW presented
    output wire [   $clog2(8192/DATA_W):0] bb_beats,         // beats of the burst
    // AXI write address channel
    output wire                            m_axi_awvalid,    // address valid
    input  wire                            m_axi_awready,    // address taken
    output wire [            AXI_ID_W-1:0] m_axi_awid,       // write ID
    output wire [                    47:0] m_axi_awaddr,     // bus-aligned address
    output wire [                     7:0] m_axi_awlen,      // beats minus one
    // AXI write response channel
    input  wire                            m_axi_bvalid,     // response valid
    output wire                            m_axi_bready,     // always high
    input  wire [            AXI_ID_W-1:0] m_axi_bid,        // write ID
    input  wire [                     1:0] m_axi_bresp,      // response
    // completions (no ready)
    output wire                            m_ctx_wrc_valid,  // context write-back done
    output wire [                     7:0] m_ctx_wrc_tag,    // its tag
    output wire                            m_ctx_wrc_err,    // SLVERR or DECERR on a burst
    output wire                            m_cpl_wrc_valid,  // completion write done
    output wire [                     7:0] m_cpl_wrc_tag,    // its tag
    output wire                            m_cpl_wrc_err,    // SLVERR or DECERR on a burst
    output wire                            m_scr_cpl_valid,  // responder scatter done
    output wire [                     7:0] m_scr_cpl_tag,    // its tag
    output wire                            m_scr_cpl_err,    // SLVERR or DECERR on a burst
    output wire                            m_sct_cpl_valid,  // requester RX scatter done
    output wire [                     7:0] m_sct_cpl_tag,    // its tag
    output wire                            m_sct_cpl_err,    // SLVERR or DECERR on a burst
    output wire [                    15:0] m_scat_retire,    // scatters before this are done
    input  wire                            scat_err_ack,     // oldest held scatter error known
    // status and events
    output wire [$clog2(AXI_WR_OUT+1)-1:0] wr_outstanding,   // write bursts outstanding
    output wire                            ev_wr_err,        // B handshake, SLVERR/DECERR
    output wire                            ev_id_stall,      // a burst waits for a write ID
    output wire [                     2:0] ev_grant          // context, scatter, completion
);

  localparam KEEP_W = DATA_W / 8;
  localparam LANE_W = $clog2(KEEP_W);
  localparam MAX_BEATS = `OMR_AXI_MAX_BURST_BYTES / KEEP_W;
  localparam BEATS_W = $clog2(MAX_BEATS) + 1;
  localparam WID_W = $clog2(AXI_WR_OUT);
  localparam WIDC_W = WID_W + 1;
  localparam RING_N = AXI_WR_OUT;
  localparam RG_W = $clog2(RING_N);
  localparam RGC_W = RG_W + 1;
  localparam OST_W = 3;
  localparam REQ_W = 48 + 13 + 8;
  localparam SIDE_W = 10;
  localparam CL_CTX = 2'd0;
  localparam CL_CPL = 2'd1;
  localparam CL_SCR = 2'd2;
  localparam CL_SCT = 2'd3;
  localparam SRC_CTX = 2'd0;
  localparam SRC_CPL = 2'd1;
  localparam SRC_SCAT = 2'd2;
  localparam AW_W = WID_W + 48 + 8;

  generate
    if (AXI_WR_OUT < 2 || AXI_WR_OUT > (1 << AXI_ID_W) ||
        (AXI_WR_OUT & (AXI_WR_OUT - 1)) != 0) begin : g_bad_wr_out
      $error("omr_dma_wr_ctl: AXI_WR_OUT must be a power of two, 2 to 2**AXI_ID_W");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Request arbitration
  // ------------------------------------------------------------------------------------------
  wire              ctx_v;
  wire [ REQ_W-1:0] ctx_d;
  wire              cpl_v;
  wire [ REQ_W-1:0] cpl_d;
  wire [       2:0] req;
  wire [       2:0] grant;
  wire [       1:0] grant_idx;
  wire              any_grant;
  wire              spl_ready;
  reg  [      47:0] g_addr;
  reg  [      12:0] g_len;
  reg  [       7:0] g_tag;
  reg  [       1:0] g_client;
  reg  [       1:0] g_src;
  reg  [LANE_W-1:0] g_slane;

  omr_skid_buf #(
      .WIDTH(REQ_W)
  ) u_ctx_skid (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_ctx_wr_valid),
      .s_ready(s_ctx_wr_ready),
      .s_data ({s_ctx_wr_addr, s_ctx_wr_len, s_ctx_wr_tag}),
      .m_valid(ctx_v),
      .m_ready(grant[0]),
      .m_data (ctx_d)
  );

  omr_skid_buf #(
      .WIDTH(REQ_W)
  ) u_cpl_skid (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_cpl_wr_valid),
      .s_ready(s_cpl_wr_ready),
      .s_data ({s_cpl_wr_addr, s_cpl_wr_len, s_cpl_wr_tag}),
      .m_valid(cpl_v),
      .m_ready(grant[2]),
      .m_data (cpl_d)
  );

  // Both the splitter and the data engine's request queue must take the request.
  assign req         = {cpl_v, s_swr_valid, ctx_v} & {3{spl_ready && wq_ready}};
  assign any_grant   = |grant;
  assign s_swr_ready = grant[1];

  omr_wrr_arb #(
      .N       (3),
      .WEIGHT_W(4)
  ) u_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (req),
      .weight   (cfg_weight),
      .grant    (grant),
      .grant_idx(grant_idx),
      .accept   (any_grant)
  );

  always @* begin
    g_addr   = ctx_d[REQ_W-1-:48];
    g_len    = ctx_d[20:8];
    g_tag    = ctx_d[7:0];
    g_client = CL_CTX;
    g_src    = SRC_CTX;
    g_slane  = {LANE_W{1'b0}};
    if (grant[1]) begin
      g_addr   = s_swr_addr;
      g_len    = s_swr_len;
      g_tag    = s_swr_tag;
      g_client = s_swr_port ? CL_SCT : CL_SCR;
      g_src    = SRC_SCAT;
      g_slane  = s_swr_lane0;
    end else if (grant[2]) begin
      g_addr   = cpl_d[REQ_W-1-:48];
      g_len    = cpl_d[20:8];
      g_tag    = cpl_d[7:0];
      g_client = CL_CPL;
      g_src    = SRC_CPL;
    end
  end

  assign wq_valid = any_grant && (g_len != 13'd0);
  assign wq_src   = g_src;
  assign wq_slane = g_slane;
  assign wq_dlane = g_addr[LANE_W-1:0];
  assign wq_len   = g_len;

  // ------------------------------------------------------------------------------------------
  // Bursts and AW
  // ------------------------------------------------------------------------------------------
  wire               bh_valid;
  wire               bh_take;
  wire [       47:0] bh_addr;
  wire [       10:0] bh_bytes;
  wire [BEATS_W-1:0] bh_beats;
  wire               bh_first;
  wire               bh_last;
  wire [ SIDE_W-1:0] bh_side;
  wire               bh_nonzero;
  wire               wid_valid;
  wire [  WID_W-1:0] wid_idx;
  wire               aw_ready_in;
  wire               aw_valid;
  wire [   AW_W-1:0] aw_out;
  wire [  WID_W-1:0] aw_id;
  wire [BEATS_W-1:0] bh_beats_m1;
  reg                aw_pend_reg;
  wire               aw_new;
  wire               ring_ok;
  wire [   RG_W-1:0] cur_idx;
  reg  [   RG_W-1:0] cur_reg;
  reg  [   RG_W-1:0] tail_reg;
  reg  [   RG_W-1:0] head_reg;
  reg  [  RGC_W-1:0] cnt_reg;
  reg  [  RGC_W-1:0] cnt_next;
  wire               retire;
  reg                b0_valid_reg;
  reg  [  WID_W-1:0] b0_id_reg;
  reg                b0_err_reg;
  reg  [   RG_W-1:0] widt_reg       [0:AXI_WR_OUT-1];
  wire [   RG_W-1:0] b0_idx;
  // The free list's own count is not needed: wid_valid paces the bursts.
  // verilator lint_off UNUSEDSIGNAL
  wire [ WIDC_W-1:0] wid_free_count;
  wire               wid_init_done;
  // verilator lint_on UNUSEDSIGNAL

  omr_dma_split #(
      .DATA_W    (DATA_W),
      .SIDE_W    (SIDE_W),
      .ZERO_BURST(1)
  ) u_split (
      .clk    (clk),
      .rst    (rst),
      .s_valid(any_grant),
      .s_ready(spl_ready),
      .s_addr (g_addr),
      .s_len  (g_len),
      .s_side ({g_client, g_tag}),
      .m_valid(bh_valid),
      .m_ready(bh_take),
      .m_addr (bh_addr),
      .m_bytes(bh_bytes),
      .m_beats(bh_beats),
      .m_first(bh_first),
      .m_last (bh_last),
      .m_side (bh_side)
  );

  assign bh_nonzero = (bh_bytes != 11'd0);
  assign ring_ok = !bh_first || (cnt_reg != RING_N[RGC_W-1:0]);
  assign bh_take = bh_valid && ring_ok && (!bh_nonzero || (wid_valid && bb_ready && aw_ready_in));
  assign cur_idx = bh_first ? tail_reg : cur_reg;
  assign bh_beats_m1 = bh_beats - 1'b1;

  omr_free_list #(
      .DEPTH(AXI_WR_OUT)
  ) u_wid_fl (
      .clk        (clk),
      .rst        (rst),
      .alloc_valid(wid_valid),
      .alloc_ready(bh_take && bh_nonzero),
      .alloc_idx  (wid_idx),
      .free_valid (b0_valid_reg),
      .free_idx   (b0_id_reg),
      .free_count (wid_free_count),
      .init_done  (wid_init_done)
  );

  omr_skid_buf #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(bh_take && bh_nonzero),
      .s_ready(aw_ready_in),
      .s_data({wid_idx, bh_addr[47:LANE_W], {LANE_W{1'b0}}, {{(8 - BEATS_W) {1'b0}}, bh_beats_m1}}),
      .m_valid(aw_valid),
      .m_ready(m_axi_awready),
      .m_data(aw_out)
  );

  assign aw_id    = aw_out[AW_W-1-:WID_W];

  // The burst queue entry is reserved when the burst enters the AW output buffer and filled
  // in the first cycle its AW is on the port (aw_new), so wvalid, which needs the entry, never
  // comes before the AW is presented, also when the memory takes W ahead of AW. A burst has at
  // most MAX_BEATS beats, so awlen fits in BEATS_W - 1 bits.
  assign aw_new   = aw_valid && !aw_pend_reg;
  assign bb_rsv   = bh_take && bh_nonzero;
  assign bb_valid = aw_new;
  assign bb_beats = {1'b0, aw_out[BEATS_W-2:0]} + 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      aw_pend_reg <= 1'b0;
    end else begin
      aw_pend_reg <= aw_valid && !m_axi_awready;
    end
  end

  always @(posedge clk) begin
    if (bh_take && bh_first) begin
      cur_reg <= tail_reg;
    end
  end

  // ------------------------------------------------------------------------------------------
  // B channel
  // ------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst) begin
      b0_valid_reg <= 1'b0;
    end else begin
      b0_valid_reg <= m_axi_bvalid;
    end
  end

  // IDs at or above AXI_WR_OUT are never issued; EXOKAY is not requested.
  always @(posedge clk) begin
    if (m_axi_bvalid) begin
      b0_id_reg  <= m_axi_bid[WID_W-1:0];
      b0_err_reg <= m_axi_bresp[1];
    end
  end

  always @(posedge clk) begin
    if (bh_take && bh_nonzero) begin
      widt_reg[wid_idx] <= cur_idx;
    end
  end

  assign b0_idx = widt_reg[b0_id_reg];

  // ------------------------------------------------------------------------------------------
  // Request ring
  // ------------------------------------------------------------------------------------------
  wire [RING_N-1:0] rg_valid;
  wire [RING_N-1:0] rg_all;
  wire [RING_N-1:0] rg_err;
  wire [       1:0] rg_client[0:RING_N-1];
  wire [       7:0] rg_tag   [0:RING_N-1];
  wire [ OST_W-1:0] rg_outst [0:RING_N-1];

  genvar e;
  generate
    for (e = 0; e < RING_N; e = e + 1) begin : g_ring
      localparam [RG_W-1:0] EIDX = e;
      wire             alloc_e;
      wire             issue_e;
      wire             last_e;
      wire             b_e;
      wire             retire_e;
      reg              valid_reg;
      reg              all_reg;
      reg              err_reg;
      reg  [      1:0] client_reg;
      reg  [      7:0] tag_reg;
      reg  [OST_W-1:0] outst_reg;

      assign alloc_e  = bh_take && bh_first && (tail_reg == EIDX);
      assign issue_e  = bh_take && bh_nonzero && (cur_idx == EIDX);
      assign last_e   = bh_take && bh_last && (cur_idx == EIDX);
      assign b_e      = b0_valid_reg && (b0_idx == EIDX);
      assign retire_e = retire && (head_reg == EIDX);

      // An entry is allocated only while free, so no B and no retirement meets its allocation.
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
          all_reg   <= 1'b0;
          err_reg   <= 1'b0;
          outst_reg <= {OST_W{1'b0}};
        end else begin
          if (alloc_e) begin
            valid_reg <= 1'b1;
          end else if (retire_e) begin
            valid_reg <= 1'b0;
          end
          if (alloc_e) begin
            all_reg <= bh_last;
            err_reg <= 1'b0;
          end else begin
            all_reg <= all_reg || last_e;
            err_reg <= err_reg || (b_e && b0_err_reg);
          end
          outst_reg <= (alloc_e ? {OST_W{1'b0}} : outst_reg) +
              {{(OST_W - 1) {1'b0}}, issue_e} - {{(OST_W - 1) {1'b0}}, b_e};
        end
      end

      always @(posedge clk) begin
        if (alloc_e) begin
          client_reg <= bh_side[SIDE_W-1-:2];
          tag_reg    <= bh_side[7:0];
        end
      end

      assign rg_valid[e]  = valid_reg;
      assign rg_all[e]    = all_reg;
      assign rg_err[e]    = err_reg;
      assign rg_client[e] = client_reg;
      assign rg_tag[e]    = tag_reg;
      assign rg_outst[e]  = outst_reg;
    end
  endgenerate

  // A failing responder scatter retires only while the error queue has room.
  wire eh_full;
  wire h_scr_err = (rg_client[head_reg] == CL_SCR) && rg_err[head_reg];
  assign retire = rg_valid[head_reg] && rg_all[head_reg] &&
      (rg_outst[head_reg] == {OST_W{1'b0}}) && !(h_scr_err && eh_full);

  always @* begin
    cnt_next = cnt_reg;
    if (bh_take && bh_first) begin
      cnt_next = cnt_next + 1'b1;
    end
    if (retire) begin
      cnt_next = cnt_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tail_reg <= {RG_W{1'b0}};
      head_reg <= {RG_W{1'b0}};
      cnt_reg  <= {RGC_W{1'b0}};
    end else begin
      if (bh_take && bh_first) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (retire) begin
        head_reg <= head_reg + 1'b1;
      end
      cnt_reg <= cnt_next;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Completions and the scatter retirement pointer
  // ------------------------------------------------------------------------------------------
  reg  [ 3:0] cv_reg;
  reg  [ 7:0] ctag_reg;
  reg         cerr_reg;
  reg  [15:0] retire_cnt_reg;
  wire [ 1:0] h_client;

  assign h_client = rg_client[head_reg];

  always @(posedge clk) begin
    if (rst) begin
      cv_reg         <= 4'd0;
      retire_cnt_reg <= 16'd0;
    end else begin
      cv_reg[CL_CTX] <= retire && (h_client == CL_CTX);
      cv_reg[CL_CPL] <= retire && (h_client == CL_CPL);
      cv_reg[CL_SCR] <= retire && (h_client == CL_SCR);
      cv_reg[CL_SCT] <= retire && (h_client == CL_SCT);
      if (retire && h_client[1]) begin
        retire_cnt_reg <= retire_cnt_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (retire) begin
      ctag_reg <= rg_tag[head_reg];
      cerr_reg <= rg_err[head_reg];
    end
  end

  // Held responder scatter errors: sequence numbers in retirement order. The sequence number
  // of the scatter retiring now is retire_cnt_reg (scatters retire in sequence order).
  localparam EH_D = 4;
  localparam EH_W = $clog2(EH_D);
  reg  [    15:0] eh_seq_reg                                    [0:EH_D-1];
  reg  [EH_W-1:0] eh_wr_reg;
  reg  [EH_W-1:0] eh_rd_reg;
  reg  [  EH_W:0] eh_cnt_reg;
  wire            eh_push = retire && h_scr_err;
  wire            eh_held = (eh_cnt_reg != {(EH_W + 1) {1'b0}});
  wire            eh_pop = scat_err_ack && eh_held;

  assign eh_full = (eh_cnt_reg == EH_D[EH_W:0]);

  always @(posedge clk) begin
    if (rst) begin
      eh_wr_reg  <= {EH_W{1'b0}};
      eh_rd_reg  <= {EH_W{1'b0}};
      eh_cnt_reg <= {(EH_W + 1) {1'b0}};
    end else begin
      if (eh_push) begin
        eh_wr_reg <= eh_wr_reg + 1'b1;
      end
      if (eh_pop) begin
        eh_rd_reg <= eh_rd_reg + 1'b1;
      end
      eh_cnt_reg <= eh_cnt_reg + {{EH_W{1'b0}}, eh_push} - {{EH_W{1'b0}}, eh_pop};
    end
  end

  always @(posedge clk) begin
    if (eh_push) begin
      eh_seq_reg[eh_wr_reg] <= retire_cnt_reg;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outstanding bursts, outputs
  // ------------------------------------------------------------------------------------------
  localparam OUT_W = $clog2(AXI_WR_OUT + 1);
  reg [OUT_W-1:0] outst_reg;
  reg [OUT_W-1:0] outst_next;

  always @* begin
    outst_next = outst_reg;
    if (aw_valid && m_axi_awready) begin
      outst_next = outst_next + 1'b1;
    end
    if (b0_valid_reg) begin
      outst_next = outst_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      outst_reg <= {OUT_W{1'b0}};
    end else begin
      outst_reg <= outst_next;
    end
  end

  generate
    if (AXI_ID_W > WID_W) begin : g_id_ext
      assign m_axi_awid = {{(AXI_ID_W - WID_W) {1'b0}}, aw_id};
      // IDs at or above AXI_WR_OUT are never issued.
      // verilator lint_off UNUSEDSIGNAL
      wire unused_bid = |m_axi_bid[AXI_ID_W-1:WID_W];
      // verilator lint_on UNUSEDSIGNAL
    end else begin : g_id_same
      assign m_axi_awid = aw_id;
    end
  endgenerate

  // EXOKAY is not requested, so bresp[0] carries no information; the grant is used one-hot;
  // AW carries the bus-aligned address (the data engine has the destination lane).
  // verilator lint_off UNUSEDSIGNAL
  wire unused_ctl = m_axi_bresp[0] | (|grant_idx) | (|bh_addr[LANE_W-1:0]);
  // verilator lint_on UNUSEDSIGNAL

  assign m_axi_awvalid   = aw_valid;
  assign m_axi_awaddr    = aw_out[55:8];
  assign m_axi_awlen     = aw_out[7:0];
  assign m_axi_bready    = 1'b1;

  assign m_ctx_wrc_valid = cv_reg[CL_CTX];
  assign m_ctx_wrc_tag   = ctag_reg;
  assign m_ctx_wrc_err   = cerr_reg;
  assign m_cpl_wrc_valid = cv_reg[CL_CPL];
  assign m_cpl_wrc_tag   = ctag_reg;
  assign m_cpl_wrc_err   = cerr_reg;
  assign m_scr_cpl_valid = cv_reg[CL_SCR];
  assign m_scr_cpl_tag   = ctag_reg;
  assign m_scr_cpl_err   = cerr_reg;
  assign m_sct_cpl_valid = cv_reg[CL_SCT];
  assign m_sct_cpl_tag   = ctag_reg;
  assign m_sct_cpl_err   = cerr_reg;
  // The pointer stops at the oldest held error (that scatter and every later one count as
  // not retired).
  assign m_scat_retire   = eh_held ? eh_seq_reg[eh_rd_reg] : retire_cnt_reg;

  assign wr_outstanding  = outst_reg;
  assign ev_wr_err       = m_axi_bvalid && m_axi_bready && m_axi_bresp[1];
  assign ev_id_stall     = bh_valid && bh_nonzero && !wid_valid;
  assign ev_grant        = grant;

endmodule
