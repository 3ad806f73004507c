// omr_ktu: key and translation unit. Checks a buffer range against its key entry (protection
//   domain, bounds, rights, key tag) and translates it to physical pieces that never cross 4 KB,
//   for four clients: gather (segmenter, local read), read-response gather (responder, remote
//   read), placement (responder, remote or local write), read-response placement (requester RX).
// Structure: a request queue of four entries per client with a replay pointer; a four-stage
//   lookup pipeline shared by the clients (P0 key cache read, P1 key compare and offsets, P2
//   checks, 4 KB split and page cache read, P3 page compare and result); a walk engine
//   (omr_ktu_walk) for key-entry and page-list misses through the DMA context client.
// Non-blocking: a miss parks only its own client (its later requests in the pipeline are
//   discarded by an epoch change and replayed after the fill), so hits of other clients proceed
//   while up to WALKS walks are pending. Each client's results leave in its request order.
// Handshakes: s_<client> valid/ready; gather outputs m_greq/m_grsp valid/ready; placement results
//   m_rplr/m_rtxr have no ready (the client reserved space). m_err valid/ready.
// Latency: a hit leaves 5 cycles after its request is accepted; a piece that crosses 4 KB adds one
//   cycle. Throughput: one piece per cycle over all clients while they hit.
`include "omr_defs.vh"

module omr_ktu #(
    parameter integer DATA_W       = 512,
    parameter integer QID_W        = 15,
    parameter integer KEY_ENTRIES  = 128,
    parameter integer PAGE_ENTRIES = 256,
    parameter integer KTU_WALKS    = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    // Gather pieces from the segmenter (local read)
    input  wire                       s_gat_valid,
    output wire                       s_gat_ready,
    input  wire [          QID_W-1:0] s_gat_qid,
    input  wire [      `OMR_PD_W-1:0] s_gat_pd,
    input  wire [     `OMR_KEY_W-1:0] s_gat_key,
    input  wire [      `OMR_VA_W-1:0] s_gat_va,
    input  wire [    `OMR_FLEN_W-1:0] s_gat_len,
    input  wire                       s_gat_first,
    input  wire                       s_gat_last,
    // Read-response gather pieces from the responder (remote read)
    input  wire                       s_rrd_valid,
    output wire                       s_rrd_ready,
    input  wire [          QID_W-1:0] s_rrd_qid,
    input  wire [      `OMR_PD_W-1:0] s_rrd_pd,
    input  wire [     `OMR_KEY_W-1:0] s_rrd_key,
    input  wire [      `OMR_VA_W-1:0] s_rrd_va,
    input  wire [    `OMR_FLEN_W-1:0] s_rrd_len,
    input  wire                       s_rrd_first,
    input  wire                       s_rrd_last,
    // Placement requests from the responder
    input  wire                       s_rpl_valid,
    output wire                       s_rpl_ready,
    input  wire [          QID_W-1:0] s_rpl_qid,
    input  wire [      `OMR_PD_W-1:0] s_rpl_pd,
    input  wire [     `OMR_KEY_W-1:0] s_rpl_key,
    input  wire [      `OMR_VA_W-1:0] s_rpl_va,
    input  wire [    `OMR_FLEN_W-1:0] s_rpl_len,
    input  wire [                1:0] s_rpl_acc,
    input  wire [     `OMR_TAG_W-1:0] s_rpl_tag,
    // Placement requests from requester retransmission (read responses)
    input  wire                       s_rtx_valid,
    output wire                       s_rtx_ready,
    input  wire [          QID_W-1:0] s_rtx_qid,
    input  wire [      `OMR_PD_W-1:0] s_rtx_pd,
    input  wire [     `OMR_KEY_W-1:0] s_rtx_key,
    input  wire [      `OMR_VA_W-1:0] s_rtx_va,
    input  wire [    `OMR_FLEN_W-1:0] s_rtx_len,
    input  wire [                1:0] s_rtx_acc,
    input  wire [     `OMR_TAG_W-1:0] s_rtx_tag,
    // Gather request stream to the DMA engine
    output wire                       m_greq_valid,
    input  wire                       m_greq_ready,
    output wire [    `OMR_ADDR_W-1:0] m_greq_addr,
    output wire [    `OMR_FLEN_W-1:0] m_greq_len,
    output wire                       m_greq_first,
    output wire                       m_greq_last,
    output wire                       m_greq_err,
    // Gather response stream to the DMA engine
    output wire                       m_grsp_valid,
    input  wire                       m_grsp_ready,
    output wire [    `OMR_ADDR_W-1:0] m_grsp_addr,
    output wire [    `OMR_FLEN_W-1:0] m_grsp_len,
    output wire                       m_grsp_first,
    output wire                       m_grsp_last,
    output wire                       m_grsp_err,
    // Placement results to the responder (no ready)
    output wire                       m_rplr_valid,
    output wire [     `OMR_TAG_W-1:0] m_rplr_tag,
    output wire [    `OMR_ADDR_W-1:0] m_rplr_addr,
    output wire [    `OMR_FLEN_W-1:0] m_rplr_len,
    output wire                       m_rplr_last,
    output wire                       m_rplr_err,
    output wire [     `OMR_ERR_W-1:0] m_rplr_syn,
    // Placement results to requester retransmission (no ready)
    output wire                       m_rtxr_valid,
    output wire [     `OMR_TAG_W-1:0] m_rtxr_tag,
    output wire [    `OMR_ADDR_W-1:0] m_rtxr_addr,
    output wire [    `OMR_FLEN_W-1:0] m_rtxr_len,
    output wire                       m_rtxr_last,
    output wire                       m_rtxr_err,
    output wire [     `OMR_ERR_W-1:0] m_rtxr_syn,
    // Walk reads through the DMA context client
    output wire                       m_dma_rd_valid,
    input  wire                       m_dma_rd_ready,
    output wire [    `OMR_ADDR_W-1:0] m_dma_rd_addr,
    output wire [ `OMR_DMA_LEN_W-1:0] m_dma_rd_len,
    output wire [     `OMR_TAG_W-1:0] m_dma_rd_tag,
    input  wire                       s_dma_rd_valid,
    output wire                       s_dma_rd_ready,
    input  wire [         DATA_W-1:0] s_dma_rd_data,
    input  wire [     `OMR_TAG_W-1:0] s_dma_rd_tag,
    input  wire                       s_dma_rd_last,
    input  wire                       s_dma_rd_err,
    // Error reports to the error controller (gather-path violations and walk errors)
    output wire                       m_err_valid,
    input  wire                       m_err_ready,
    output wire [          QID_W-1:0] m_err_qid,
    output wire [     `OMR_ERR_W-1:0] m_err_code,
    // Register bus of the key unit block
    input  wire                       s_reg_valid,
    input  wire                       s_reg_we,
    input  wire [`OMR_RB_BLOCK_W-1:0] s_reg_addr,
    input  wire [               31:0] s_reg_wdata,
    output wire                       m_reg_ack,
    output wire [               31:0] m_reg_rdata,
    output wire                       m_reg_err,
    // Configuration
    input  wire [    `OMR_ADDR_W-1:0] cfg_key_base,
    input  wire [               23:0] cfg_key_count,
    // Events
    output wire [      `OMR_EV_W-1:0] ev_pulse
);

  localparam integer NCL = 4;
  localparam [1:0] CL_GAT = 2'd0;
  localparam [1:0] CL_RRD = 2'd1;
  localparam [1:0] CL_RPL = 2'd2;
  localparam [1:0] CL_RTX = 2'd3;
  localparam integer KIDX_W = $clog2(KEY_ENTRIES);
  localparam integer PIDX_W = $clog2(PAGE_ENTRIES);
  localparam integer GEN_W = 4;
  localparam integer EPOCH_W = 2;
  localparam integer QD = 4;
  localparam integer OUT_DEPTH = 8;
  // Key cache entry: key, base VA, length (48 bits), PD, rights, paged, valid, physical address
  localparam integer KE_W = 32 + 64 + 48 + 16 + 4 + 1 + 1 + 48;
  // Page cache entry: tag {key index, page index} and the physical page number
  localparam integer PE_W = 24 + 36 + 36;
  // Output piece: addr, len, first, last, err, syn, tag
  localparam integer OUT_W = `OMR_ADDR_W + `OMR_FLEN_W + 3 + `OMR_ERR_W + `OMR_TAG_W;

  // Events
  localparam integer EV_KEY_HIT = 0;
  localparam integer EV_KEY_MISS = 1;
  localparam integer EV_PAGE_HIT = 2;
  localparam integer EV_PAGE_MISS = 3;
  localparam integer EV_WALK = 4;
  localparam integer EV_WALK_ERR = 5;
  localparam integer EV_VIOLATION = 6;
  localparam integer EV_REPLAY = 7;
  localparam integer EV_SPLIT = 8;

  // Register block
  localparam [11:0] R_CMD = 12'h000;
  localparam [11:0] R_ARG = 12'h004;
  localparam [11:0] R_DBG_STATUS = 12'h00C;
  localparam [11:0] R_DBG_DATA = 12'h010;
  localparam [2:0] CMD_INVAL_KEY = 3'd1;
  localparam [2:0] CMD_INVAL_ALL = 3'd2;
  localparam [2:0] CMD_INVAL_PAGES = 3'd3;
  localparam [2:0] CMD_DBG_READ = 3'd4;

  generate
    if (KEY_ENTRIES < 2 || (KEY_ENTRIES & (KEY_ENTRIES - 1)) != 0) begin : g_bad_keys
      $error("omr_ktu: KEY_ENTRIES must be a power of two");
    end
    if (PAGE_ENTRIES < 2 || (PAGE_ENTRIES & (PAGE_ENTRIES - 1)) != 0) begin : g_bad_pages
      $error("omr_ktu: PAGE_ENTRIES must be a power of two");
    end
    if (KTU_WALKS < 1 || KTU_WALKS > NCL) begin : g_bad_walks
      $error("omr_ktu: KTU_WALKS must be 1 to 4 (one walk per client at most)");
    end
    if (QID_W > `OMR_QIDF_W) begin : g_bad_qid
      $error("omr_ktu: QID_W exceeds the 16-bit queue field");
    end
  endgenerate

  // -------------------------------------------------------------------------------------------
  // Client request queues: QD entries each, head (oldest unresolved), issue pointer, tail.
  // -------------------------------------------------------------------------------------------
  wire [        NCL-1:0] in_valid = {s_rtx_valid, s_rpl_valid, s_rrd_valid, s_gat_valid};
  wire [      QID_W-1:0] in_qid                                                          [0:NCL-1];
  wire [  `OMR_PD_W-1:0] in_pd                                                           [0:NCL-1];
  wire [ `OMR_KEY_W-1:0] in_key                                                          [0:NCL-1];
  wire [  `OMR_VA_W-1:0] in_va                                                           [0:NCL-1];
  wire [`OMR_FLEN_W-1:0] in_len                                                          [0:NCL-1];
  wire [        NCL-1:0] in_first = {1'b1, 1'b1, s_rrd_first, s_gat_first};
  wire [        NCL-1:0] in_last = {1'b1, 1'b1, s_rrd_last, s_gat_last};
  wire [            1:0] in_acc                                                          [0:NCL-1];
  wire [ `OMR_TAG_W-1:0] in_tag                                                          [0:NCL-1];

  assign in_qid[0] = s_gat_qid;
  assign in_qid[1] = s_rrd_qid;
  assign in_qid[2] = s_rpl_qid;
  assign in_qid[3] = s_rtx_qid;
  assign in_pd[0]  = s_gat_pd;
  assign in_pd[1]  = s_rrd_pd;
  assign in_pd[2]  = s_rpl_pd;
  assign in_pd[3]  = s_rtx_pd;
  assign in_key[0] = s_gat_key;
  assign in_key[1] = s_rrd_key;
  assign in_key[2] = s_rpl_key;
  assign in_key[3] = s_rtx_key;
  assign in_va[0]  = s_gat_va;
  assign in_va[1]  = s_rrd_va;
  assign in_va[2]  = s_rpl_va;
  assign in_va[3]  = s_rtx_va;
  assign in_len[0] = s_gat_len;
  assign in_len[1] = s_rrd_len;
  assign in_len[2] = s_rpl_len;
  assign in_len[3] = s_rtx_len;
  assign in_acc[0] = `OMR_ACC_LOCAL_READ;
  assign in_acc[1] = `OMR_ACC_REMOTE_READ;
  assign in_acc[2] = s_rpl_acc;
  assign in_acc[3] = s_rtx_acc;
  assign in_tag[0] = {`OMR_TAG_W{1'b0}};
  assign in_tag[1] = {`OMR_TAG_W{1'b0}};
  assign in_tag[2] = s_rpl_tag;
  assign in_tag[3] = s_rtx_tag;

  reg     [      QID_W-1:0] q_qid         [0:NCL*QD-1];
  reg     [  `OMR_PD_W-1:0] q_pd          [0:NCL*QD-1];
  reg     [ `OMR_KEY_W-1:0] q_key         [0:NCL*QD-1];
  reg     [  `OMR_VA_W-1:0] q_va          [0:NCL*QD-1];
  reg     [`OMR_FLEN_W-1:0] q_len         [0:NCL*QD-1];
  reg                       q_first       [0:NCL*QD-1];
  reg                       q_last        [0:NCL*QD-1];
  reg     [            1:0] q_acc         [0:NCL*QD-1];
  reg     [ `OMR_TAG_W-1:0] q_tag         [0:NCL*QD-1];
  reg                       q_done_a      [0:NCL*QD-1];
  reg                       q_walk_err    [0:NCL*QD-1];
  // Set once a walk for the entry completed: a key that still misses is then a violation.
  reg                       q_walked      [0:NCL*QD-1];

  reg     [            2:0] head_reg      [   0:NCL-1];
  reg     [            2:0] iss_reg       [   0:NCL-1];
  reg     [            2:0] tail_reg      [   0:NCL-1];
  reg     [    EPOCH_W-1:0] epoch_reg     [   0:NCL-1];
  reg     [        NCL-1:0] wait_walk_reg;
  reg     [        NCL-1:0] in_ready;

  integer                   c1;
  integer                   c2;
  integer                   c3;
  integer                   c4;
  always @* begin
    for (c1 = 0; c1 < NCL; c1 = c1 + 1) begin
      in_ready[c1] = ((tail_reg[c1] - head_reg[c1]) != QD[2:0]);
    end
  end

  assign s_gat_ready = in_ready[0];
  assign s_rrd_ready = in_ready[1];
  assign s_rpl_ready = in_ready[2];
  assign s_rtx_ready = in_ready[3];

  genvar g;
  generate
    for (g = 0; g < NCL; g = g + 1) begin : g_q_write
      localparam [1:0] GI = g;
      always @(posedge clk) begin
        if (in_valid[g] && in_ready[g]) begin
          q_qid[{GI, tail_reg[g][1:0]}]   <= in_qid[g];
          q_pd[{GI, tail_reg[g][1:0]}]    <= in_pd[g];
          q_key[{GI, tail_reg[g][1:0]}]   <= in_key[g];
          q_va[{GI, tail_reg[g][1:0]}]    <= in_va[g];
          q_len[{GI, tail_reg[g][1:0]}]   <= in_len[g];
          q_first[{GI, tail_reg[g][1:0]}] <= in_first[g];
          q_last[{GI, tail_reg[g][1:0]}]  <= in_last[g];
          q_acc[{GI, tail_reg[g][1:0]}]   <= in_acc[g];
          q_tag[{GI, tail_reg[g][1:0]}]   <= in_tag[g];
        end
      end
    end
  endgenerate

  // -------------------------------------------------------------------------------------------
  // Output queues (one per client): reserve two pieces per issued request.
  // -------------------------------------------------------------------------------------------
  wire [  NCL-1:0] out_push;
  // Output queue space is reserved at issue (credit_ok), so the write side is never refused.
  wire [  NCL-1:0] out_in_ready;
  wire [OUT_W-1:0] out_data;
  wire [  NCL-1:0] out_valid;
  wire [  NCL-1:0] out_ready;
  wire [OUT_W-1:0] out_q        [0:NCL-1];
  wire [      3:0] out_count    [0:NCL-1];
  reg  [  NCL-1:0] credit_ok;

  always @* begin
    for (c2 = 0; c2 < NCL; c2 = c2 + 1) begin
      credit_ok[c2] = ({1'b0, out_count[c2]} + {1'b0, (iss_reg[c2] - head_reg[c2]), 1'b0} +
                      5'd2) <= OUT_DEPTH[4:0];
    end
  end

  generate
    for (g = 0; g < NCL; g = g + 1) begin : g_out
      omr_sync_fifo #(
          .WIDTH(OUT_W),
          .DEPTH(OUT_DEPTH)
      ) u_out (
          .clk    (clk),
          .rst    (rst),
          .s_valid(out_push[g]),
          .s_ready(out_in_ready[g]),
          .s_data (out_data),
          .m_valid(out_valid[g]),
          .m_ready(out_ready[g]),
          .m_data (out_q[g]),
          .count  (out_count[g])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------------------------
  // Key and page caches: data in single-port RAMs, valid bits in flops cleared at reset.
  // -------------------------------------------------------------------------------------------
  reg  [ KEY_ENTRIES-1:0] kvalid_reg;
  reg  [PAGE_ENTRIES-1:0] pvalid_reg;
  reg  [       GEN_W-1:0] gen_reg;
  wire                    k_en;
  wire                    k_we;
  wire [      KIDX_W-1:0] k_addr;
  wire [        KE_W-1:0] k_wdata;
  wire [        KE_W-1:0] k_rdata;
  wire                    p_en;
  wire                    p_we;
  wire [      PIDX_W-1:0] p_addr;
  wire [        PE_W-1:0] p_wdata;
  wire [        PE_W-1:0] p_rdata;

  omr_ram_1rw #(
      .WIDTH(KE_W),
      .DEPTH(KEY_ENTRIES),
      .LANES(1)
  ) u_key_ram (
      .clk  (clk),
      .en   (k_en),
      .we   (k_we),
      .wmask(1'b1),
      .addr (k_addr),
      .wdata(k_wdata),
      .rdata(k_rdata)
  );

  omr_ram_1rw #(
      .WIDTH(PE_W),
      .DEPTH(PAGE_ENTRIES),
      .LANES(1)
  ) u_page_ram (
      .clk  (clk),
      .en   (p_en),
      .we   (p_we),
      .wmask(1'b1),
      .addr (p_addr),
      .wdata(p_wdata),
      .rdata(p_rdata)
  );

  // -------------------------------------------------------------------------------------------
  // Walk engine and fills
  // -------------------------------------------------------------------------------------------
  wire                   walk_valid;
  wire                   walk_ready;
  wire [            1:0] walk_client;
  wire                   walk_page;
  wire [           23:0] walk_kidx;
  wire [           35:0] walk_pidx;
  wire [`OMR_ADDR_W-1:0] walk_addr;
  wire                   fill_valid;
  wire [            1:0] fill_client;
  wire                   fill_page;
  wire [           23:0] fill_kidx;
  wire [           35:0] fill_pidx;
  wire [      GEN_W-1:0] fill_gen;
  wire [          255:0] fill_data;
  wire                   fill_err;

  omr_ktu_walk #(
      .DATA_W(DATA_W),
      .WALKS (KTU_WALKS),
      .GEN_W (GEN_W)
  ) u_walk (
      .clk           (clk),
      .rst           (rst),
      .s_walk_valid  (walk_valid),
      .s_walk_ready  (walk_ready),
      .s_walk_client (walk_client),
      .s_walk_page   (walk_page),
      .s_walk_kidx   (walk_kidx),
      .s_walk_pidx   (walk_pidx),
      .s_walk_addr   (walk_addr),
      .s_walk_gen    (gen_reg),
      .m_dma_rd_valid(m_dma_rd_valid),
      .m_dma_rd_ready(m_dma_rd_ready),
      .m_dma_rd_addr (m_dma_rd_addr),
      .m_dma_rd_len  (m_dma_rd_len),
      .m_dma_rd_tag  (m_dma_rd_tag),
      .s_dma_rd_valid(s_dma_rd_valid),
      .s_dma_rd_ready(s_dma_rd_ready),
      .s_dma_rd_data (s_dma_rd_data),
      .s_dma_rd_tag  (s_dma_rd_tag),
      .s_dma_rd_last (s_dma_rd_last),
      .s_dma_rd_err  (s_dma_rd_err),
      .m_fill_valid  (fill_valid),
      .m_fill_client (fill_client),
      .m_fill_page   (fill_page),
      .m_fill_kidx   (fill_kidx),
      .m_fill_pidx   (fill_pidx),
      .m_fill_gen    (fill_gen),
      .m_fill_data   (fill_data),
      .m_fill_err    (fill_err)
  );

  // A fill issued under an older generation (an invalidate came in between) is not installed:
  // the parked request replays, misses again and walks again.
  wire fill_install = fill_valid && !fill_err && (fill_gen == gen_reg);
  wire fill_key = fill_install && !fill_page;
  wire fill_pg = fill_install && fill_page;

  // Key entry fields as laid out in DRAM (DRAM structures chapter)
  wire [63:0] fe_va = fill_data[63:0];
  wire [47:0] fe_len = (fill_data[127:112] != 16'd0) ? 48'hFFFF_FFFF_FFFF : fill_data[111:64];
  wire [15:0] fe_pd = fill_data[143:128];
  wire [3:0] fe_rights = fill_data[147:144];
  wire fe_valid = fill_data[152];
  wire fe_paged = fill_data[153];
  wire [7:0] fe_tag = fill_data[167:160];
  wire [47:0] fe_pa = fill_data[239:192];
  wire [KE_W-1:0] fill_kentry = {
    fe_pa, fe_valid, fe_paged, fe_rights, fe_pd, fe_len, fe_va, fill_kidx, fe_tag
  };
  wire [PE_W-1:0] fill_pentry = {fill_data[47:12], fill_pidx, fill_kidx};
  wire [PIDX_W-1:0] fill_pslot = fill_pidx[PIDX_W-1:0] ^ fill_kidx[PIDX_W-1:0];

  // -------------------------------------------------------------------------------------------
  // Register commands
  // -------------------------------------------------------------------------------------------
  reg reg_ack_reg;
  reg [31:0] reg_rdata_reg;
  reg reg_err_reg;
  reg [23:0] arg_reg;
  reg dbg_pend_reg;
  reg dbg_rd_reg;
  reg dbg_valid_reg;
  reg [KE_W-1:0] dbg_entry_reg;

  wire reg_wr = s_reg_valid && s_reg_we;
  wire cmd_wr = reg_wr && (s_reg_addr == R_CMD);
  wire [2:0] cmd_op = s_reg_wdata[2:0];
  wire inval_key = cmd_wr && (cmd_op == CMD_INVAL_KEY);
  wire inval_all = cmd_wr && (cmd_op == CMD_INVAL_ALL);
  wire inval_pages = cmd_wr && (cmd_op == CMD_INVAL_PAGES);
  wire dbg_req = cmd_wr && (cmd_op == CMD_DBG_READ);

  // -------------------------------------------------------------------------------------------
  // Lookup pipeline
  // -------------------------------------------------------------------------------------------
  // Stage valid flags and request fields
  reg p1_valid;
  reg p2_valid;
  reg p3_valid;
  reg [1:0] p1_cl;
  reg [1:0] p2_cl;
  reg [1:0] p3_cl;
  reg [EPOCH_W-1:0] p1_epoch;
  reg [EPOCH_W-1:0] p2_epoch;
  reg [EPOCH_W-1:0] p3_epoch;
  reg [QID_W-1:0] p1_qid;
  reg [QID_W-1:0] p2_qid;
  reg [QID_W-1:0] p3_qid;
  reg [`OMR_PD_W-1:0] p1_pd;
  reg [`OMR_KEY_W-1:0] p1_key;
  reg [`OMR_VA_W-1:0] p1_va;
  reg [`OMR_VA_W-1:0] p2_va;
  reg [`OMR_FLEN_W-1:0] p1_len;
  reg [`OMR_FLEN_W-1:0] p2_len;
  reg p1_first;
  reg p2_first;
  reg p1_last;
  reg p2_last;
  reg [1:0] p1_acc;
  reg [1:0] p2_acc;
  reg [`OMR_TAG_W-1:0] p1_tag;
  reg [`OMR_TAG_W-1:0] p2_tag;
  reg [`OMR_TAG_W-1:0] p3_tag;
  reg p1_done_a;
  reg p2_done_a;
  reg p1_walk_err;
  reg p1_walked;
  reg p2_walk_err;
  reg p2_walked;
  reg [KIDX_W-1:0] p1_kslot;
  // P2 registers computed in P1
  reg p2_khit;
  reg p2_kidx_ok;
  reg p2_pd_ok;
  reg p2_rights_ok;
  reg p2_ent_valid;
  reg p2_paged;
  reg p2_borrow;
  reg [63:0] p2_off;
  reg [51:0] p2_pidx;
  reg [47:0] p2_klen;
  reg [47:0] p2_kpa;
  reg [23:0] p2_kidx;
  reg p2_nochk;
  // P3 registers computed in P2
  reg p3_nochk;
  reg p3_khit;
  reg p3_viol;
  reg [`OMR_ERR_W-1:0] p3_syn;
  reg p3_paged;
  reg [23:0] p3_kidx;
  reg [35:0] p3_pidx;
  reg [47:0] p3_kpa;
  reg [47:0] p3_addr;
  reg [`OMR_FLEN_W-1:0] p3_len;
  reg p3_first;
  reg p3_last;
  reg p3_req_last;
  reg p3_piece_a;
  reg p3_walk_err;
  reg p3_next_pg;
  reg [PIDX_W-1:0] p3_pslot;
  // Split state in P2: the second piece of a request that crosses 4 KB
  reg p2_second_reg;

  // P3 outcome
  wire p3_live = p3_valid && (p3_epoch == epoch_reg[p3_cl]);
  wire p3_phit = pvalid_reg[p3_pslot] && (p_rdata[59:0] == {p3_pidx, p3_kidx});
  wire p3_need_key = p3_live && !p3_nochk && !p3_viol && !p3_khit;
  wire p3_need_page = p3_live && !p3_nochk && !p3_viol && p3_khit && p3_paged && !p3_phit;
  wire p3_need_walk = p3_need_key || p3_need_page;
  wire p3_emit = p3_live && !p3_need_walk;
  wire p3_err_piece = p3_emit && !p3_nochk && p3_viol;
  wire p3_report = (p3_err_piece || (p3_emit && p3_walk_err)) &&
      (p3_cl == CL_GAT || p3_cl == CL_RRD);
  wire err_fifo_ready;
  // P3 cannot complete when it must report and the error queue is full.
  wire stall3 = p3_report && !err_fifo_ready;

  // P2 split decision
  wire [12:0] p2_lo_contig = {1'b0, p2_kpa[11:0]} + {1'b0, p2_off[11:0]};
  wire [12:0] p2_lo = p2_paged ? {1'b0, p2_va[11:0]} : {1'b0, p2_lo_contig[11:0]};
  wire [13:0] p2_end = {1'b0, p2_lo} + {1'b0, p2_len};
  wire p2_bounds_ok = !p2_borrow && (p2_off[63:48] == 16'd0) &&
      ({1'b0, p2_off[47:0]} + {36'd0, p2_len} <= {1'b0, p2_klen});
  wire p2_viol = !p2_nochk && p2_khit &&
      !(p2_kidx_ok && p2_ent_valid && p2_pd_ok && p2_rights_ok && p2_bounds_ok);
  // A key that misses after its walk completed does not match its entry's tag.
  wire p2_viol_any = !p2_nochk && (!p2_kidx_ok || p2_viol || (!p2_khit && p2_walked));
  wire p2_cross = p2_valid && !p2_nochk && !p2_viol_any && p2_khit && (p2_end > 14'd4096);
  wire [12:0] p2_len_a = 13'd4096 - {1'b0, p2_lo[11:0]};
  // A crossing request takes two cycles in P2 unless its first piece was already emitted.
  wire split_first = p2_cross && !p2_done_a && !p2_second_reg;
  wire p2_emit_b = p2_cross && (p2_done_a || p2_second_reg);
  wire [47:0] p2_pa = p2_kpa + p2_off[47:0];

  // P0 selection: round-robin over clients with an unissued request, no walk pending and output
  // space; the RAM port is taken by fills and debug reads first.
  // A page fill on the cycle P2 reads is a port conflict: P2 then waits a cycle.
  wire p2_page_blocked = fill_pg && p2_valid && p2_paged;
  // hold2: P2 cannot pass its piece on; stall01: P0 and P1 cannot advance.
  wire hold2 = stall3 || p2_page_blocked;
  wire stall01 = hold2 || split_first;
  // A debug read takes the key RAM port only while no lookup waits on the RAM output.
  wire dbg_rd = dbg_pend_reg && !fill_key && !stall01;
  wire ram_busy = fill_key || dbg_rd;
  reg [NCL-1:0] p0_req;
  always @* begin
    for (c3 = 0; c3 < NCL; c3 = c3 + 1) begin
      p0_req[c3] = (iss_reg[c3] != tail_reg[c3]) && !wait_walk_reg[c3] && credit_ok[c3] &&
          !(p3_need_walk && p3_cl == c3[1:0]);
    end
  end
  wire [NCL-1:0] p0_grant;
  wire [    1:0] p0_idx;
  wire           p0_go = !stall01 && !ram_busy && (|p0_req);

  omr_rr_arb #(
      .N(NCL)
  ) u_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (p0_req & {NCL{!stall01 && !ram_busy}}),
      .grant    (p0_grant),
      .grant_idx(p0_idx),
      .accept   (p0_go)
  );

  wire [ 3:0] p0_slot = {p0_idx, iss_reg[p0_idx][1:0]};
  wire [23:0] p0_kidx = q_key[p0_slot][31:8];

  // Key RAM port: fill writes, debug reads, then lookups
  assign k_en = fill_key || dbg_rd || p0_go;
  assign k_we = fill_key;
  assign k_addr = fill_key ? fill_kidx[KIDX_W-1:0] :
      (dbg_rd ? arg_reg[KIDX_W-1:0] : p0_kidx[KIDX_W-1:0]);
  assign k_wdata = fill_kentry;
  // Page RAM port: fills first, then the P2 lookup of the piece's page
  wire [35:0] p2_pidx_piece = p2_pidx[35:0] + {35'd0, p2_emit_b};
  wire        p2_go = p2_valid && !hold2;
  assign p_en    = fill_pg || (p2_go && p2_paged);
  assign p_we    = fill_pg;
  assign p_addr  = fill_pg ? fill_pslot : (p2_pidx_piece[PIDX_W-1:0] ^ p2_kidx[PIDX_W-1:0]);
  assign p_wdata = fill_pentry;

  // Pipeline registers
  wire adv1 = !stall01;

  // Key RAM output fields
  wire [7:0] kr_tag = k_rdata[7:0];
  wire [23:0] kr_kidx = k_rdata[31:8];
  wire [63:0] kr_va = k_rdata[95:32];
  wire [47:0] kr_len = k_rdata[143:96];
  wire [15:0] kr_pd = k_rdata[159:144];
  wire [3:0] kr_rights = k_rdata[163:160];
  wire kr_paged = k_rdata[164];
  wire kr_valid = k_rdata[165];
  wire [47:0] kr_pa = k_rdata[213:166];

  wire p1_khit = kvalid_reg[p1_kslot] && (kr_kidx == p1_key[31:8]) && (kr_tag == p1_key[7:0]);
  wire [64:0] p1_off = {1'b0, p1_va} - {1'b0, kr_va};
  wire [51:0] p1_pidx = p1_va[63:12] - kr_va[63:12];
  wire p1_rights_ok = kr_rights[(p1_acc == `OMR_ACC_LOCAL_READ) ? `OMR_KR_LOCAL_READ :
                                (p1_acc == `OMR_ACC_LOCAL_WRITE) ? `OMR_KR_LOCAL_WRITE :
                                (p1_acc == `OMR_ACC_REMOTE_READ) ? `OMR_KR_REMOTE_READ :
                                `OMR_KR_REMOTE_WRITE];

  always @(posedge clk) begin
    if (rst) begin
      p1_valid <= 1'b0;
    end else if (adv1) begin
      p1_valid <= p0_go;
    end
  end

  always @(posedge clk) begin
    if (adv1 && p0_go) begin
      p1_cl       <= p0_idx;
      p1_epoch    <= epoch_reg[p0_idx];
      p1_qid      <= q_qid[p0_slot];
      p1_pd       <= q_pd[p0_slot];
      p1_key      <= q_key[p0_slot];
      p1_va       <= q_va[p0_slot];
      p1_len      <= q_len[p0_slot];
      p1_first    <= q_first[p0_slot];
      p1_last     <= q_last[p0_slot];
      p1_acc      <= q_acc[p0_slot];
      p1_tag      <= q_tag[p0_slot];
      p1_done_a   <= q_done_a[p0_slot];
      p1_walk_err <= q_walk_err[p0_slot];
      p1_walked   <= q_walked[p0_slot];
      p1_kslot    <= p0_kidx[KIDX_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      p2_valid <= 1'b0;
    end else if (adv1) begin
      p2_valid <= p1_valid;
    end
  end

  always @(posedge clk) begin
    if (adv1 && p1_valid) begin
      p2_cl        <= p1_cl;
      p2_epoch     <= p1_epoch;
      p2_qid       <= p1_qid;
      p2_va        <= p1_va;
      p2_len       <= p1_len;
      p2_first     <= p1_first;
      p2_last      <= p1_last;
      p2_acc       <= p1_acc;
      p2_tag       <= p1_tag;
      p2_done_a    <= p1_done_a;
      p2_walk_err  <= p1_walk_err;
      p2_walked    <= p1_walked;
      p2_nochk     <= (p1_len == {`OMR_FLEN_W{1'b0}}) || p1_walk_err;
      p2_khit      <= p1_khit;
      p2_kidx_ok   <= (p1_key[31:8] < cfg_key_count);
      p2_pd_ok     <= (kr_pd == p1_pd);
      p2_rights_ok <= p1_rights_ok;
      p2_ent_valid <= kr_valid;
      p2_paged     <= kr_paged;
      p2_borrow    <= p1_off[64];
      p2_off       <= p1_off[63:0];
      p2_pidx      <= p1_pidx;
      p2_klen      <= kr_len;
      p2_kpa       <= kr_pa;
      p2_kidx      <= p1_key[31:8];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      p2_second_reg <= 1'b0;
    end else if (!hold2) begin
      p2_second_reg <= split_first;
    end
  end

  // Violation syndrome: local accesses fail with a local protection error, remote ones with a
  // remote access error.
  wire [`OMR_ERR_W-1:0] p2_syn = (p2_acc == `OMR_ACC_LOCAL_READ ||
                                  p2_acc == `OMR_ACC_LOCAL_WRITE) ? `OMR_ERR_LOC_PROT :
      `OMR_ERR_REM_ACC;

  always @(posedge clk) begin
    if (rst) begin
      p3_valid <= 1'b0;
    end else if (!stall3) begin
      p3_valid <= p2_valid && !p2_page_blocked;
    end
  end

  always @(posedge clk) begin
    if (!stall3 && p2_valid && !p2_page_blocked) begin
      p3_cl       <= p2_cl;
      p3_epoch    <= p2_epoch;
      p3_qid      <= p2_qid;
      p3_tag      <= p2_tag;
      p3_nochk    <= p2_nochk;
      p3_khit     <= p2_khit || !p2_kidx_ok || p2_walked;
      p3_viol     <= p2_viol_any;
      p3_syn      <= p2_walk_err ? `OMR_ERR_KEY_WALK : p2_syn;
      p3_paged    <= p2_paged;
      p3_kidx     <= p2_kidx;
      p3_pidx     <= p2_pidx_piece;
      p3_kpa      <= p2_kpa;
      p3_walk_err <= p2_walk_err;
      p3_pslot    <= p2_pidx_piece[PIDX_W-1:0] ^ p2_kidx[PIDX_W-1:0];
      p3_piece_a  <= split_first;
      p3_next_pg  <= p2_emit_b && !p2_paged;
      p3_req_last <= !split_first;
      if (p2_nochk || p2_viol_any || !p2_khit) begin
        p3_addr  <= 48'd0;
        p3_len   <= p2_len;
        p3_first <= p2_first;
        p3_last  <= p2_last;
      end else if (split_first) begin
        p3_addr  <= p2_paged ? {36'd0, p2_va[11:0]} : p2_pa;
        p3_len   <= p2_len_a;
        p3_first <= p2_first;
        p3_last  <= 1'b0;
      end else if (p2_emit_b) begin
        p3_addr  <= p2_paged ? 48'd0 : p2_pa;
        p3_len   <= p2_len - p2_len_a;
        p3_first <= 1'b0;
        p3_last  <= p2_last;
      end else begin
        p3_addr  <= p2_paged ? {36'd0, p2_va[11:0]} : p2_pa;
        p3_len   <= p2_len;
        p3_first <= p2_first;
        p3_last  <= p2_last;
      end
    end
  end

  // P3 result piece; a paged piece takes its page number from the page cache.
  // The second piece of a contiguous crossing starts at the next 4 KB page.
  wire [47:0] p3_pa = p3_paged ? {p_rdata[95:60], p3_addr[11:0]} :
      (p3_next_pg ? {p3_addr[47:12] + 36'd1, 12'd0} : p3_addr);
  wire p3_errbit = p3_viol || p3_walk_err;
  assign out_data = {
    p3_tag,
    (p3_errbit && !p3_nochk) || p3_walk_err ? p3_syn : `OMR_ERR_NONE,
    (p3_errbit && !p3_nochk) || p3_walk_err,
    p3_last,
    p3_first,
    p3_len,
    (p3_errbit || p3_nochk) ? 48'd0 : p3_pa
  };
  generate
    for (g = 0; g < NCL; g = g + 1) begin : g_out_push
      assign out_push[g] = p3_emit && !stall3 && (p3_cl == g[1:0]);
    end
  endgenerate

  // Walk request from P3
  wire [47:0] page_list_addr = p3_kpa + {9'd0, p3_pidx, 3'd0};
  wire [47:0] key_entry_addr = cfg_key_base + {19'd0, p3_kidx, 5'd0};
  assign walk_valid  = p3_need_walk && !stall3;
  assign walk_client = p3_cl;
  assign walk_page   = p3_need_page;
  assign walk_kidx   = p3_kidx;
  assign walk_pidx   = p3_pidx;
  assign walk_addr   = p3_need_page ? page_list_addr : key_entry_addr;

  // -------------------------------------------------------------------------------------------
  // Queue pointers, epochs and walk waits
  // -------------------------------------------------------------------------------------------
  wire [3:0] p3_head_slot = {p3_cl, head_reg[p3_cl][1:0]};
  wire       p3_dequeue = p3_emit && !stall3 && p3_req_last;
  wire       p3_mark_a = p3_emit && !stall3 && p3_piece_a;
  // A miss replays the client from its head; a full walk queue replays it without waiting.
  wire       p3_replay = p3_need_walk && !stall3;
  wire       fill_err_mark = fill_valid && fill_err;
  wire       fill_done_mark = fill_valid && (fill_err || fill_gen == gen_reg);

  always @(posedge clk) begin
    if (rst) begin
      for (c4 = 0; c4 < NCL; c4 = c4 + 1) begin
        head_reg[c4]  <= 3'd0;
        iss_reg[c4]   <= 3'd0;
        tail_reg[c4]  <= 3'd0;
        epoch_reg[c4] <= {EPOCH_W{1'b0}};
      end
      wait_walk_reg <= {NCL{1'b0}};
    end else begin
      for (c4 = 0; c4 < NCL; c4 = c4 + 1) begin
        if (in_valid[c4] && in_ready[c4]) tail_reg[c4] <= tail_reg[c4] + 3'd1;
        if (p3_replay && p3_cl == c4[1:0]) begin
          epoch_reg[c4] <= epoch_reg[c4] + 1'b1;
          iss_reg[c4]   <= head_reg[c4];
        end else if (p0_go && p0_idx == c4[1:0]) begin
          iss_reg[c4] <= iss_reg[c4] + 3'd1;
        end
        if (p3_dequeue && p3_cl == c4[1:0]) head_reg[c4] <= head_reg[c4] + 3'd1;
        if (walk_valid && walk_ready && walk_client == c4[1:0]) wait_walk_reg[c4] <= 1'b1;
        else if (fill_valid && fill_client == c4[1:0]) wait_walk_reg[c4] <= 1'b0;
      end
    end
  end

  // Per-entry flags: first piece emitted; walk error to report when the entry replays.
  integer e;
  always @(posedge clk) begin
    for (e = 0; e < NCL * QD; e = e + 1) begin
      if (in_valid[e/QD] && in_ready[e/QD] && tail_reg[e/QD][1:0] == e[1:0]) begin
        q_done_a[e]   <= 1'b0;
        q_walk_err[e] <= 1'b0;
        q_walked[e]   <= 1'b0;
      end else begin
        if (p3_mark_a && p3_head_slot == e[3:0]) q_done_a[e] <= 1'b1;
        if (fill_done_mark && {fill_client, head_reg[fill_client][1:0]} == e[3:0]) begin
          q_walked[e] <= 1'b1;
        end
        if (fill_err_mark && {fill_client, head_reg[fill_client][1:0]} == e[3:0]) begin
          q_walk_err[e] <= 1'b1;
        end
      end
    end
  end

  // Cache valid bits and the generation
  always @(posedge clk) begin
    if (rst) begin
      kvalid_reg <= {KEY_ENTRIES{1'b0}};
      pvalid_reg <= {PAGE_ENTRIES{1'b0}};
      gen_reg    <= {GEN_W{1'b0}};
    end else begin
      if (inval_all) kvalid_reg <= {KEY_ENTRIES{1'b0}};
      else if (inval_key) kvalid_reg[arg_reg[KIDX_W-1:0]] <= 1'b0;
      else if (fill_key) kvalid_reg[fill_kidx[KIDX_W-1:0]] <= 1'b1;
      // Any key invalidation also drops every cached page: pages carry no key generation.
      if (inval_all || inval_key || inval_pages) pvalid_reg <= {PAGE_ENTRIES{1'b0}};
      else if (fill_pg) pvalid_reg[fill_pslot] <= 1'b1;
      if (inval_all || inval_key || inval_pages) gen_reg <= gen_reg + 1'b1;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Error reports
  // -------------------------------------------------------------------------------------------
  wire [QID_W+`OMR_ERR_W-1:0] err_q;
  wire [                 2:0] err_count;
  omr_sync_fifo #(
      .WIDTH(QID_W + `OMR_ERR_W),
      .DEPTH(4)
  ) u_err (
      .clk    (clk),
      .rst    (rst),
      .s_valid(p3_report && err_fifo_ready),
      .s_ready(err_fifo_ready),
      .s_data ({p3_qid, p3_syn}),
      .m_valid(m_err_valid),
      .m_ready(m_err_ready),
      .m_data (err_q),
      .count  (err_count)
  );
  assign m_err_qid  = err_q[QID_W+`OMR_ERR_W-1:`OMR_ERR_W];
  assign m_err_code = err_q[`OMR_ERR_W-1:0];

  // -------------------------------------------------------------------------------------------
  // Register bus
  // -------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      arg_reg       <= 24'd0;
      dbg_pend_reg  <= 1'b0;
      dbg_rd_reg    <= 1'b0;
      dbg_valid_reg <= 1'b0;
      reg_ack_reg   <= 1'b0;
      reg_err_reg   <= 1'b0;
      reg_rdata_reg <= 32'd0;
    end else begin
      if (reg_wr && s_reg_addr == R_ARG) arg_reg <= s_reg_wdata[23:0];
      // dbg_rd_reg marks the cycle the debug read's data is on the RAM output.
      dbg_rd_reg <= dbg_rd;
      if (dbg_req) dbg_pend_reg <= 1'b1;
      else if (dbg_rd) dbg_pend_reg <= 1'b0;
      if (dbg_rd_reg) dbg_valid_reg <= 1'b1;
      reg_ack_reg <= s_reg_valid;
      reg_err_reg <= 1'b0;
      if (s_reg_valid) begin
        reg_rdata_reg <= 32'd0;
        if (s_reg_we) begin
          reg_err_reg <= !(s_reg_addr == R_CMD || s_reg_addr == R_ARG);
        end else if (s_reg_addr == R_ARG) begin
          reg_rdata_reg <= {8'd0, arg_reg};
        end else if (s_reg_addr == R_DBG_STATUS) begin
          reg_rdata_reg <= {30'd0, dbg_pend_reg || dbg_rd_reg, dbg_valid_reg};
        end else if (s_reg_addr >= R_DBG_DATA && s_reg_addr < R_DBG_DATA + 12'd28) begin
          reg_rdata_reg <= dbg_word(s_reg_addr[4:2] - 3'd4);
        end else if (s_reg_addr != R_CMD) begin
          reg_err_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (dbg_rd_reg) dbg_entry_reg <= {k_rdata[KE_W-1:0]};
  end

  function [31:0] dbg_word;
    input [2:0] w;
    reg [223:0] padded;
    begin
      padded   = {{(224 - KE_W) {1'b0}}, dbg_entry_reg};
      dbg_word = padded[32*w+:32];
    end
  endfunction

  assign m_reg_ack   = reg_ack_reg;
  assign m_reg_rdata = reg_rdata_reg;
  assign m_reg_err   = reg_err_reg;

  // -------------------------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------------------------
  // Piece layout: {tag, syn, err, last, first, len, addr}
  localparam integer O_ADDR = 0;
  localparam integer O_LEN = `OMR_ADDR_W;
  localparam integer O_FIRST = O_LEN + `OMR_FLEN_W;
  localparam integer O_LAST = O_FIRST + 1;
  localparam integer O_ERR = O_LAST + 1;
  localparam integer O_SYN = O_ERR + 1;
  localparam integer O_TAG = O_SYN + `OMR_ERR_W;

  assign out_ready[0] = m_greq_ready;
  assign out_ready[1] = m_grsp_ready;
  assign out_ready[2] = 1'b1;
  assign out_ready[3] = 1'b1;

  assign m_greq_valid = out_valid[0];
  assign m_greq_addr  = out_q[0][O_ADDR+:`OMR_ADDR_W];
  assign m_greq_len   = out_q[0][O_LEN+:`OMR_FLEN_W];
  assign m_greq_first = out_q[0][O_FIRST];
  assign m_greq_last  = out_q[0][O_LAST];
  assign m_greq_err   = out_q[0][O_ERR];
  assign m_grsp_valid = out_valid[1];
  assign m_grsp_addr  = out_q[1][O_ADDR+:`OMR_ADDR_W];
  assign m_grsp_len   = out_q[1][O_LEN+:`OMR_FLEN_W];
  assign m_grsp_first = out_q[1][O_FIRST];
  assign m_grsp_last  = out_q[1][O_LAST];
  assign m_grsp_err   = out_q[1][O_ERR];
  assign m_rplr_valid = out_valid[2];
  assign m_rplr_tag   = out_q[2][O_TAG+:`OMR_TAG_W];
  assign m_rplr_addr  = out_q[2][O_ADDR+:`OMR_ADDR_W];
  assign m_rplr_len   = out_q[2][O_LEN+:`OMR_FLEN_W];
  assign m_rplr_last  = out_q[2][O_LAST];
  assign m_rplr_err   = out_q[2][O_ERR];
  assign m_rplr_syn   = out_q[2][O_SYN+:`OMR_ERR_W];
  assign m_rtxr_valid = out_valid[3];
  assign m_rtxr_tag   = out_q[3][O_TAG+:`OMR_TAG_W];
  assign m_rtxr_addr  = out_q[3][O_ADDR+:`OMR_ADDR_W];
  assign m_rtxr_len   = out_q[3][O_LEN+:`OMR_FLEN_W];
  assign m_rtxr_last  = out_q[3][O_LAST];
  assign m_rtxr_err   = out_q[3][O_ERR];
  assign m_rtxr_syn   = out_q[3][O_SYN+:`OMR_ERR_W];

  // Events
  reg [`OMR_EV_W-1:0] ev_reg;
  always @(posedge clk) begin
    if (rst) begin
      ev_reg <= {`OMR_EV_W{1'b0}};
    end else begin
      ev_reg               <= {`OMR_EV_W{1'b0}};
      ev_reg[EV_KEY_HIT]   <= p3_emit && !stall3 && !p3_nochk && p3_khit;
      ev_reg[EV_KEY_MISS]  <= p3_need_key && !stall3;
      ev_reg[EV_PAGE_HIT]  <= p3_emit && !stall3 && p3_paged && !p3_nochk && !p3_viol;
      ev_reg[EV_PAGE_MISS] <= p3_need_page && !stall3;
      ev_reg[EV_WALK]      <= walk_valid && walk_ready;
      ev_reg[EV_WALK_ERR]  <= fill_valid && fill_err;
      ev_reg[EV_VIOLATION] <= p3_err_piece && !stall3;
      ev_reg[EV_REPLAY]    <= p3_replay;
      ev_reg[EV_SPLIT]     <= split_first && !stall3;
    end
  end
  assign ev_pulse = ev_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Unused by construction: the arbiter's one-hot grant (its index is used), upper key-index
  // bits beyond the cache index, page-index bits above the 48-bit length bound, reserved DRAM
  // entry bytes, the staging count outputs and the byte 3 of register writes.
  wire unused_ktu = ^{p0_grant, p2_qid, p2_epoch, p2_first, p2_va[63:12], p2_pidx[51:36],
      p2_lo_contig[12], p0_kidx, fill_data, out_in_ready, err_count, s_reg_wdata[31:24],
      CL_RPL, CL_RTX};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
