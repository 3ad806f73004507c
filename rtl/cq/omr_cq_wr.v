// omr_cq_wr: completion unit's DMA write client and interrupt moderation.
// Function: writes CQEs (32 bytes) and async event entries (16 bytes, served first) through
//   the DMA completion write client. A request register presents one write; when it is taken,
//   its data goes to a data FIFO (sent as ceil(len / KEEP_W) beats, packed from lane 0) and its
//   bookkeeping to a completion FIFO. Completions return in request order; for each:
//   - CQE, no error: a CQE of an armed CQ counts toward its vector;
//   - CQE, error: the CQ is marked in error (table) and a CQ error event is queued;
//   - event, no error: the event ring's vector fires;
//   - event, error: reported to the event queue's status.
//   Counting at the write response, not at issue, means an interrupt never announces a CQE
//   that is not yet in memory.
// Moderation, per vector: a count of CQEs since the last fire and a timer in cfg_tick ticks
//   that runs while the count is not zero. The vector fires when the count reaches VEC_CNT
//   (0 counts as 1) or the timer reaches VEC_TMR (0: no timer). A fire clears both and
//   advances the vector's epoch, which disarms every CQ that counted under the old epoch.
// Latency: a write is on m_dma_wr the cycle after it is chosen; its data beats follow from the
//   next cycle. Throughput: one write per cycle while the engine takes them.
// Handshakes: s_cw, s_ew valid/ready; m_dma_wr, m_dma_wrd valid/ready; s_dma_wrc without ready
//   (at most OUT_D writes outstanding, and the error FIFOs reserve space for all of them);
//   m_es, m_ce valid/ready.
`include "omr_defs.vh"

module omr_cq_wr #(
    parameter integer DATA_W = 512,
    parameter integer OUT_D  = 16
) (
    input  wire                       clk,              // clock
    input  wire                       rst,              // synchronous reset, active high
    input  wire                       cfg_tick,         // timer tick (pulse)
    // CQE writes from the table
    input  wire                       s_cw_valid,       // write offered
    output wire                       s_cw_ready,       // taken
    input  wire [    `OMR_ADDR_W-1:0] s_cw_addr,        // address
    input  wire [     `OMR_CQE_W-1:0] s_cw_data,        // CQE
    input  wire [     `OMR_CQN_W-1:0] s_cw_cqn,         // CQ
    input  wire [                2:0] s_cw_vec,         // vector
    input  wire                       s_cw_counted,     // counts toward the vector
    // event entry writes from the event queue
    input  wire                       s_ew_valid,       // write offered
    output wire                       s_ew_ready,       // taken
    input  wire [    `OMR_ADDR_W-1:0] s_ew_addr,        // address
    input  wire [              127:0] s_ew_data,        // event entry
    input  wire [                2:0] s_ew_vec,         // event ring vector
    // DMA completion write client
    output wire                       m_dma_wr_valid,   // request offered
    input  wire                       m_dma_wr_ready,   // taken
    output wire [    `OMR_ADDR_W-1:0] m_dma_wr_addr,    // address
    output wire [ `OMR_DMA_LEN_W-1:0] m_dma_wr_len,     // bytes
    output wire [     `OMR_TAG_W-1:0] m_dma_wr_tag,     // tag
    output wire                       m_dma_wrd_valid,  // data beat offered
    input  wire                       m_dma_wrd_ready,  // taken
    output wire [         DATA_W-1:0] m_dma_wrd_data,   // beat, packed from lane 0
    output wire                       m_dma_wrd_last,   // last beat of the request
    input  wire                       s_dma_wrc_valid,  // request done (no ready)
    input  wire [     `OMR_TAG_W-1:0] s_dma_wrc_tag,    // its tag
    input  wire                       s_dma_wrc_err,    // SLVERR or DECERR
    // moderation
    input  wire [16*`OMR_NUM_VEC-1:0] vec_cnt_thr,      // VEC_CNT of vector v in [16v +: 16]
    input  wire [16*`OMR_NUM_VEC-1:0] vec_tmr_thr,      // VEC_TMR of vector v
    output wire [16*`OMR_NUM_VEC-1:0] vec_epoch,        // epoch of vector v
    output wire [   `OMR_NUM_VEC-1:0] vec_fire,         // vector fired (pulse)
    // failed CQE writes: error marks to the table and events to the event queue
    output wire                       m_es_valid,       // mark offered
    input  wire                       m_es_ready,       // taken
    output wire [     `OMR_CQN_W-1:0] m_es_cqn,         // CQ
    output wire                       m_ce_valid,       // event offered
    input  wire                       m_ce_ready,       // taken
    output wire [     `OMR_CQN_W-1:0] m_ce_cqn,         // CQ
    // status and events
    output wire                       eq_werr,          // an event entry write failed
    output wire                       ev_cqe,           // a CQE was written
    output wire                       ev_cqe_err,       // a CQE write failed
    output wire                       ev_event,         // an event entry was written
    output wire                       ev_fire           // a vector fired
);

  localparam integer KEEP_W = DATA_W / 8;
  localparam integer NV = `OMR_NUM_VEC;
  localparam integer CQE_BEATS = (KEEP_W >= 32) ? 1 : (32 / KEEP_W);
  localparam integer EV_BEATS = (KEEP_W >= 16) ? 1 : (16 / KEEP_W);
  localparam integer OW = $clog2(OUT_D + 1);
  localparam [`OMR_DMA_LEN_W-1:0] CQE_LEN = `OMR_CQE_BYTES;
  localparam [`OMR_DMA_LEN_W-1:0] EV_LEN = `OMR_AEV_BYTES;
  // Completion FIFO entry: event flag, CQ, vector, counted
  localparam integer CF_W = 1 + `OMR_CQN_W + 3 + 1;
  // Data FIFO entry: 256-bit payload, event flag
  localparam integer DF_W = 256 + 1;

  generate
    if (DATA_W != 128 && DATA_W != 256 && DATA_W != 512) begin : g_bad_data_w
      $error("omr_cq_wr: DATA_W must be 128, 256 or 512");
    end
    if (OUT_D < 2 || OUT_D > 64) begin : g_bad_out_d
      $error("omr_cq_wr: OUT_D must be 2 to 64");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Request register
  // ------------------------------------------------------------------------------------------
  reg rq_v_reg;
  reg rq_ev_reg;
  reg [`OMR_ADDR_W-1:0] rq_addr_reg;
  reg [255:0] rq_data_reg;
  reg [`OMR_CQN_W-1:0] rq_cqn_reg;
  reg [2:0] rq_vec_reg;
  reg rq_cnt_reg;
  reg [`OMR_TAG_W-1:0] tag_reg;
  reg [OW-1:0] out_reg;
  reg [OW-1:0] out_next;

  wire df_s_ready;
  wire cf_s_ready;
  wire [$clog2(OUT_D+1)-1:0] es_count;
  wire [$clog2(OUT_D+1)-1:0] ce_count;
  wire rq_take = rq_v_reg && m_dma_wr_ready;
  wire rq_load_ok = (!rq_v_reg || rq_take);
  // Room for this write's completion, and for its possible error in both error FIFOs: the
  // writes outstanding, the one in the register (taken this cycle or not) and this one.
  wire [OW:0] out_after = {1'b0, out_reg} + {{OW{1'b0}}, rq_v_reg};
  wire                    room = (out_after + {1'b0, es_count} < OUT_D[OW:0]) &&
      (out_after + {1'b0, ce_count} < OUT_D[OW:0]);
  wire pick_ev = s_ew_valid;
  wire rq_load = rq_load_ok && room && (s_ew_valid || s_cw_valid);

  assign s_ew_ready = rq_load && pick_ev;
  assign s_cw_ready = rq_load && !pick_ev;

  always @(posedge clk) begin
    if (rst) begin
      rq_v_reg <= 1'b0;
      tag_reg  <= {`OMR_TAG_W{1'b0}};
    end else begin
      if (rq_load) begin
        rq_v_reg <= 1'b1;
      end else if (rq_take) begin
        rq_v_reg <= 1'b0;
      end
      if (rq_take) begin
        tag_reg <= tag_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rq_load) begin
      rq_ev_reg   <= pick_ev;
      rq_addr_reg <= pick_ev ? s_ew_addr : s_cw_addr;
      rq_data_reg <= pick_ev ? {128'd0, s_ew_data} : s_cw_data;
      rq_cqn_reg  <= s_cw_cqn;
      rq_vec_reg  <= pick_ev ? s_ew_vec : s_cw_vec;
      rq_cnt_reg  <= !pick_ev && s_cw_counted;
    end
  end

  // The data and completion FIFOs each hold OUT_D entries and one entry is pushed per write
  // taken, with at most OUT_D outstanding, so they always have room at rq_take.
  assign m_dma_wr_valid = rq_v_reg;
  assign m_dma_wr_addr  = rq_addr_reg;
  assign m_dma_wr_len   = rq_ev_reg ? EV_LEN : CQE_LEN;
  assign m_dma_wr_tag   = tag_reg;

  always @* begin
    out_next = out_reg;
    if (rq_take && !s_dma_wrc_valid) begin
      out_next = out_reg + 1'b1;
    end else if (s_dma_wrc_valid && !rq_take) begin
      out_next = out_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_reg <= {OW{1'b0}};
    end else begin
      out_reg <= out_next;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Data beats
  // ------------------------------------------------------------------------------------------
  wire            df_m_valid;
  wire [DF_W-1:0] df_m_data;
  wire            df_pop;
  reg  [     1:0] beat_reg;
  wire [     1:0] beats_m1 = df_m_data[0] ? (EV_BEATS[1:0] - 2'd1) : (CQE_BEATS[1:0] - 2'd1);
  wire            beat_last = (beat_reg == beats_m1);

  /* verilator lint_off PINCONNECTEMPTY */
  // Counts not needed: the FIFOs hold OUT_D entries, one per outstanding write.
  omr_sync_fifo #(
      .WIDTH(DF_W),
      .DEPTH(OUT_D)
  ) u_df (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rq_take),
      .s_ready(df_s_ready),
      .s_data ({rq_data_reg, rq_ev_reg}),
      .m_valid(df_m_valid),
      .m_ready(df_pop),
      .m_data (df_m_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign df_pop = df_m_valid && m_dma_wrd_ready && beat_last;

  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= 2'd0;
    end else if (df_m_valid && m_dma_wrd_ready) begin
      beat_reg <= beat_last ? 2'd0 : (beat_reg + 2'd1);
    end
  end

  generate
    if (DATA_W >= 256) begin : g_wide
      assign m_dma_wrd_data = {{(DATA_W - 256) {1'b0}}, df_m_data[DF_W-1:1]};
      /* verilator lint_off UNUSEDSIGNAL */
      // One beat per write: the beat counter stays at zero.
      wire unused_beat;
      assign unused_beat = &{1'b0, beat_reg};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_narrow
      assign m_dma_wrd_data = df_m_data[1+DATA_W*beat_reg+:DATA_W];
    end
  endgenerate

  assign m_dma_wrd_valid = df_m_valid;
  assign m_dma_wrd_last  = beat_last;

  // ------------------------------------------------------------------------------------------
  // Completions
  // ------------------------------------------------------------------------------------------
  wire            cf_m_valid;
  wire [CF_W-1:0] cf_m_data;

  /* verilator lint_off PINCONNECTEMPTY */
  omr_sync_fifo #(
      .WIDTH(CF_W),
      .DEPTH(OUT_D)
  ) u_cf (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rq_take),
      .s_ready(cf_s_ready),
      .s_data ({rq_ev_reg, rq_cqn_reg, rq_vec_reg, rq_cnt_reg}),
      .m_valid(cf_m_valid),
      .m_ready(s_dma_wrc_valid),
      .m_data (cf_m_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off UNUSEDSIGNAL */
  // Completions come in request order, so the tag is not needed to find the entry; the FIFO
  // readies are covered by the outstanding count (the checker asserts both).
  wire unused_cpl;
  assign unused_cpl = &{1'b0, s_dma_wrc_tag, df_s_ready, cf_s_ready, cf_m_valid};
  /* verilator lint_on UNUSEDSIGNAL */

  wire                  c_ev = cf_m_data[CF_W-1];
  wire [`OMR_CQN_W-1:0] c_cqn = cf_m_data[4+:`OMR_CQN_W];
  wire [           2:0] c_vec = cf_m_data[1+:3];
  wire                  c_cnt = cf_m_data[0];
  wire                  c_cqe_ok = s_dma_wrc_valid && !c_ev && !s_dma_wrc_err;
  wire                  c_cqe_err = s_dma_wrc_valid && !c_ev && s_dma_wrc_err;
  wire                  c_ev_ok = s_dma_wrc_valid && c_ev && !s_dma_wrc_err;

  /* verilator lint_off PINCONNECTEMPTY */
  // Error FIFOs: space for every outstanding write is reserved before the write is issued.
  omr_sync_fifo #(
      .WIDTH(`OMR_CQN_W),
      .DEPTH(OUT_D)
  ) u_es (
      .clk    (clk),
      .rst    (rst),
      .s_valid(c_cqe_err),
      .s_ready(),
      .s_data (c_cqn),
      .m_valid(m_es_valid),
      .m_ready(m_es_ready),
      .m_data (m_es_cqn),
      .count  (es_count)
  );

  omr_sync_fifo #(
      .WIDTH(`OMR_CQN_W),
      .DEPTH(OUT_D)
  ) u_ce (
      .clk    (clk),
      .rst    (rst),
      .s_valid(c_cqe_err),
      .s_ready(),
      .s_data (c_cqn),
      .m_valid(m_ce_valid),
      .m_ready(m_ce_ready),
      .m_data (m_ce_cqn),
      .count  (ce_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ------------------------------------------------------------------------------------------
  // Moderation
  // ------------------------------------------------------------------------------------------
  reg     [  15:0] pend_reg [0:NV-1];
  reg     [  15:0] tmr_reg  [0:NV-1];
  reg     [  15:0] epoch_reg[0:NV-1];
  reg     [NV-1:0] fire_reg;
  reg     [NV-1:0] fire_now;
  reg     [NV-1:0] inc_now;
  integer          v0;
  integer          v1;

  always @* begin
    for (v0 = 0; v0 < NV; v0 = v0 + 1) begin
      inc_now[v0] = c_cqe_ok && c_cnt && (c_vec == v0[2:0]);
      fire_now[v0] = (pend_reg[v0] != 16'd0) &&
          ((pend_reg[v0] >= ((vec_cnt_thr[16*v0+:16] == 16'd0) ? 16'd1 : vec_cnt_thr[16*v0+:16])) ||
           ((vec_tmr_thr[16*v0+:16] != 16'd0) && (tmr_reg[v0] >= vec_tmr_thr[16*v0+:16])));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (v1 = 0; v1 < NV; v1 = v1 + 1) begin
        pend_reg[v1]  <= 16'd0;
        tmr_reg[v1]   <= 16'd0;
        epoch_reg[v1] <= 16'd0;
      end
      fire_reg <= {NV{1'b0}};
    end else begin
      for (v1 = 0; v1 < NV; v1 = v1 + 1) begin
        if (fire_now[v1]) begin
          pend_reg[v1]  <= inc_now[v1] ? 16'd1 : 16'd0;
          tmr_reg[v1]   <= 16'd0;
          epoch_reg[v1] <= epoch_reg[v1] + 16'd1;
        end else begin
          if (inc_now[v1] && pend_reg[v1] != 16'hFFFF) begin
            pend_reg[v1] <= pend_reg[v1] + 16'd1;
          end
          if (cfg_tick && pend_reg[v1] != 16'd0 && tmr_reg[v1] != 16'hFFFF) begin
            tmr_reg[v1] <= tmr_reg[v1] + 16'd1;
          end
        end
      end
      for (v1 = 0; v1 < NV; v1 = v1 + 1) begin
        fire_reg[v1] <= fire_now[v1] || (c_ev_ok && c_vec == v1[2:0]);
      end
    end
  end

  genvar gv;
  generate
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_epoch
      assign vec_epoch[16*gv+:16] = epoch_reg[gv];
    end
  endgenerate

  assign vec_fire   = fire_reg;
  assign eq_werr    = s_dma_wrc_valid && c_ev && s_dma_wrc_err;
  assign ev_cqe     = c_cqe_ok;
  assign ev_cqe_err = c_cqe_err;
  assign ev_event   = c_ev_ok;
  assign ev_fire    = |fire_reg;

endmodule
