// omr_dma_wr_ctl_chk: bound checker of omr_dma_wr_ctl.
// Grants one-hot and only with splitter and data-queue space; data queue pushes find space;
// burst queue entries reserved only with a credit and pushed after their reservation, with at
// most the AW output buffer's two bursts reserved and not pushed; AW held until accepted; B
// only for an issued write ID and only to a ring entry with bursts outstanding; the ring count
// within its size; a retirement only of a complete entry; at most one completion per cycle.
// Scatter retirement pointer, against the checker's own count of retired scatters and queue
// of failing responder scatters: it equals the oldest failing one not yet acknowledged, else
// the count of retired scatters; at most four are held; an acknowledge only while one is.
module omr_dma_wr_ctl_chk #(
    parameter int AXI_ID_W   = 6,
    parameter int AXI_WR_OUT = 32
) (
    input logic                            clk,
    input logic                            rst,
    input logic [                     2:0] grant,
    input logic                            spl_ready,
    input logic                            wq_valid,
    input logic                            wq_ready,
    input logic                            bb_rsv,
    input logic                            bb_ready,
    input logic                            bb_valid,
    input logic                            awvalid,
    input logic                            awready,
    input logic [                    63:0] aw_payload,
    input logic                            b0_valid,
    input logic [  $clog2(AXI_WR_OUT)-1:0] b0_id,
    input logic [                     2:0] b0_outst,
    input logic                            bh_take,
    input logic                            bh_nonzero,
    input logic [  $clog2(AXI_WR_OUT)-1:0] wid_idx,
    input logic [$clog2(AXI_WR_OUT+1)-1:0] cnt,
    input logic                            retire,
    input logic                            h_valid,
    input logic                            h_all,
    input logic [                     2:0] h_outst,
    input logic [                     3:0] cv,
    input logic [                     1:0] h_client,
    input logic                            h_err,
    input logic [                    15:0] scat_retire,
    input logic                            scat_err_ack
);

  localparam logic [1:0] CL_SCR = 2'd2;
  logic [15:0] scat_n;
  logic [15:0] held_q  [$];
  logic [15:0] ptr_exp;
  assign ptr_exp = (held_q.size() != 0) ? held_q[0] : scat_n;

  always_ff @(posedge clk) begin
    if (rst) begin
      scat_n <= 16'd0;
      held_q.delete();
    end else begin
      if (scat_err_ack && held_q.size() != 0) void'(held_q.pop_front());
      if (retire && h_client == CL_SCR && h_err) held_q.push_back(scat_n);
      if (retire && h_client[1]) scat_n <= scat_n + 16'd1;
    end
  end

  a_retire_ptr :
  assert property (@(posedge clk) disable iff (rst) scat_retire == ptr_exp)
  else
    $error(
        "omr_dma_wr_ctl_chk: scatter retirement pointer %0d, expected %0d (%0d errors held)",
        scat_retire,
        ptr_exp,
        held_q.size()
    );

  a_held_max :
  assert property (@(posedge clk) disable iff (rst)
      retire && h_client == CL_SCR && h_err |-> held_q.size() < 4)
  else $error("omr_dma_wr_ctl_chk: a fifth failing responder scatter retired while four held");

  a_ack_held :
  assert property (@(posedge clk) disable iff (rst) scat_err_ack |-> held_q.size() != 0)
  else $error("omr_dma_wr_ctl_chk: scatter error acknowledged while none is held");

  bit wid_live [AXI_WR_OUT];
  int rsv_pend;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < AXI_WR_OUT; i++) wid_live[i] <= 1'b0;
      rsv_pend <= 0;
    end else begin
      rsv_pend <= rsv_pend + int'(bb_rsv) - int'(bb_valid);
      if (b0_valid) wid_live[b0_id] <= 1'b0;
      if (bh_take && bh_nonzero) wid_live[wid_idx] <= 1'b1;
    end
  end

  a_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      grant
  ) && ((|grant) -> (spl_ready && wq_ready)))
  else $error("omr_dma_wr_ctl_chk: grant not one-hot or without space");

  a_wq :
  assert property (@(posedge clk) disable iff (rst) wq_valid |-> wq_ready)
  else $error("omr_dma_wr_ctl_chk: data request queue overflow");

  a_bb :
  assert property (@(posedge clk) disable iff (rst) bb_rsv |-> bb_ready)
  else $error("omr_dma_wr_ctl_chk: burst queue entry reserved without a credit");

  // Reserved bursts not yet pushed wait in the two-entry AW output buffer.
  a_bb_push :
  assert property (@(posedge clk) disable iff (rst) rsv_pend <= 2 && (bb_valid -> rsv_pend >= 1))
  else $error("omr_dma_wr_ctl_chk: burst queue push without a reservation, or too many pending");

  omr_stream_chk #(
      .W  ($bits(aw_payload)),
      .MSG("omr_dma_wr_ctl_chk: AW dropped or changed before awready")
  ) a_aw_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(awvalid),
      .ready(awready),
      .data (aw_payload)
  );

  a_wid_alloc :
  assert property (@(posedge clk) disable iff (rst) bh_take && bh_nonzero |-> !wid_live[wid_idx])
  else $error("omr_dma_wr_ctl_chk: write ID %0d allocated while in flight", wid_idx);

  a_b_live :
  assert property (@(posedge clk) disable iff (rst) b0_valid |-> wid_live[b0_id] && b0_outst != 0)
  else $error("omr_dma_wr_ctl_chk: B for write ID %0d not in flight", b0_id);

  a_cnt :
  assert property (@(posedge clk) disable iff (rst) int'(cnt) <= AXI_WR_OUT)
  else $error("omr_dma_wr_ctl_chk: request ring count %0d above its size", cnt);

  a_retire :
  assert property (@(posedge clk) disable iff (rst) retire |-> h_valid && h_all && h_outst == 0)
  else $error("omr_dma_wr_ctl_chk: retirement of an incomplete request");

  a_cv :
  assert property (@(posedge clk) disable iff (rst) $onehot0(cv))
  else $error("omr_dma_wr_ctl_chk: two completions in one cycle");

endmodule

bind omr_dma_wr_ctl omr_dma_wr_ctl_chk #(
    .AXI_ID_W  (AXI_ID_W),
    .AXI_WR_OUT(AXI_WR_OUT)
) u_omr_dma_wr_ctl_chk (
    .clk         (clk),
    .rst         (rst),
    .grant       (grant),
    .spl_ready   (spl_ready),
    .wq_valid    (wq_valid),
    .wq_ready    (wq_ready),
    .bb_rsv      (bb_rsv),
    .bb_ready    (bb_ready),
    .bb_valid    (bb_valid),
    .awvalid     (m_axi_awvalid),
    .awready     (m_axi_awready),
    .aw_payload  (64'({m_axi_awid, m_axi_awaddr, m_axi_awlen})),
    .b0_valid    (b0_valid_reg),
    .b0_id       (b0_id_reg),
    .b0_outst    (rg_outst[b0_idx]),
    .bh_take     (bh_take),
    .bh_nonzero  (bh_nonzero),
    .wid_idx     (wid_idx),
    .cnt         (cnt_reg),
    .retire      (retire),
    .h_valid     (rg_valid[head_reg]),
    .h_all       (rg_all[head_reg]),
    .h_outst     (rg_outst[head_reg]),
    .cv          (cv_reg),
    .h_client    (rg_client[head_reg]),
    .h_err       (rg_err[head_reg]),
    .scat_retire (m_scat_retire),
    .scat_err_ack(scat_err_ack)
);
