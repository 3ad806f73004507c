// omr_resp_nakq: responder ACK-class output with the tail's NAKs in read-response order.
// Function: passes the tail's ACK descriptors (s_hd) to the TX frame builder's ACK class,
//   except a NAK access, NAK invalid or NAK operational, which waits in one of SLOTS slots:
//   (1) until every Read that retired at the tail before it has left the Read path's release
//   FIFO (counts rd_push, rd_pop), so the read-request table sees those Reads first; (2) it is
//   offered to the table (m_op), which decides send now (its queue holds no entry), drop (its
//   queue has a deferred refusal) or a deferred job in the queue's read-response order; (3) for
//   a job, once the table reports it at the run FIFO head (s_tnj), until every response-class
//   frame issued before that point has returned its credits (rsp_iss, rsp_ret: the TX frame
//   builder returns a frame's credits, in class order, when its last row is read out). It then
//   leaves on the ACK class behind them. The table's own refusal NAKs (s_rf) are merged here.
// Latency: a pass-through descriptor is on m_hd in the cycle it is offered (no register).
// Handshakes: s_hd, s_rf, m_op, m_hd valid/ready (m_op registered; m_hd held, with its source,
//   until taken); s_tnd, s_tnj, rd_push, rd_pop, rsp_ret pulses and rsp_iss a count, no ready.
//   The tail waits only while every slot is taken and its head is such a NAK.
`include "omr_defs.vh"

module omr_resp_nakq #(
    parameter integer QID_W = 15,  // queue index width
    parameter integer SLOTS = 4,   // NAKs held at once
    parameter integer TSW   = 2    // slot index width
) (
    input  wire                 clk,          // clock
    input  wire                 rst,          // synchronous reset, active high
    // ACK descriptors of the tail
    input  wire                 s_hd_valid,   // descriptor offered
    output wire                 s_hd_ready,   // taken
    input  wire [`OMR_HD_W-1:0] s_hd_desc,    // header descriptor
    // refusal NAKs of the read-request table, sent now
    input  wire                 s_rf_valid,   // descriptor offered
    output wire                 s_rf_ready,   // taken
    input  wire [`OMR_HD_W-1:0] s_rf_desc,    // header descriptor
    // held NAKs to the read-request table, and its decisions
    output wire                 m_op_valid,   // NAK offered (registered)
    input  wire                 m_op_ready,   // taken
    output wire [    QID_W-1:0] m_op_qid,     // its queue
    output wire [      TSW-1:0] m_op_slot,    // its slot
    input  wire                 s_tnd_valid,  // decided without a job (pulse)
    input  wire [      TSW-1:0] s_tnd_slot,   // slot
    input  wire                 s_tnd_send,   // 1: send now; 0: drop
    input  wire                 s_tnj_valid,  // its job reached the run FIFO head (pulse)
    input  wire [      TSW-1:0] s_tnj_slot,   // slot
    // Read path and response class, counted
    input  wire                 rd_push,      // a Read (or RQ flush) retired into the release FIFO
    input  wire                 rd_pop,       // one left it (to the table, or dropped)
    input  wire [          1:0] rsp_iss,      // response-class descriptors issued this cycle
    input  wire                 rsp_ret,      // a response-class frame returned its credits
    // ACK descriptors to the TX frame builder
    output wire                 m_hd_valid,   // descriptor offered
    input  wire                 m_hd_ready,   // taken
    output wire [`OMR_HD_W-1:0] m_hd_desc     // header descriptor
);

  localparam integer CW = 12;
  localparam [2:0] S_FREE = 3'd0;
  localparam [2:0] S_RDW = 3'd1;  // waits for the Reads retired before it
  localparam [2:0] S_TBL = 3'd2;  // offered to or held by the table
  localparam [2:0] S_DRN = 3'd3;  // waits for the response frames issued before its turn
  localparam [2:0] S_RDY = 3'd4;  // ready to send
  localparam [1:0] O_PT = 2'd0;
  localparam [1:0] O_RF = 2'd1;
  localparam [1:0] O_SL = 2'd2;

  generate
    if (SLOTS < 1 || SLOTS > (1 << TSW) || TSW < 1) begin : g_bad_slots
      $error("omr_resp_nakq: SLOTS must be 1 to 2**TSW");
    end
    if (QID_W < 1 || QID_W > `OMR_QIDF_W) begin : g_bad_qid_w
      $error("omr_resp_nakq: QID_W must be 1 to OMR_QIDF_W");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Counts. Reads between the release FIFO's push and pop are at most its depth, response
  // frames between issue and credit return at most the response-class credits (1,023 blocks,
  // two per frame at least), so a distance's sign bit decides order.
  // ------------------------------------------------------------------------------------------
  reg [CW-1:0] rdp_cnt_reg;
  reg [CW-1:0] rdo_cnt_reg;
  reg [CW-1:0] iss_cnt_reg;
  reg [CW-1:0] ret_cnt_reg;

  always @(posedge clk) begin
    if (rst) begin
      rdp_cnt_reg <= {CW{1'b0}};
      rdo_cnt_reg <= {CW{1'b0}};
      iss_cnt_reg <= {CW{1'b0}};
      ret_cnt_reg <= {CW{1'b0}};
    end else begin
      rdp_cnt_reg <= rdp_cnt_reg + {{(CW - 1) {1'b0}}, rd_push};
      rdo_cnt_reg <= rdo_cnt_reg + {{(CW - 1) {1'b0}}, rd_pop};
      iss_cnt_reg <= iss_cnt_reg + {{(CW - 2) {1'b0}}, rsp_iss};
      ret_cnt_reg <= ret_cnt_reg + {{(CW - 1) {1'b0}}, rsp_ret};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Input: a NAK access, invalid or operational goes to a free slot, anything else passes.
  // ------------------------------------------------------------------------------------------
  wire [7:0] in_opc = s_hd_desc[`OMR_HD_TH+8*`OMR_TH_OPCODE+:8];
  wire [7:0] in_syn = s_hd_desc[`OMR_HD_TH+8*`OMR_TH_SYNDROME+:8];
  wire in_fatal = (in_opc == `OMR_OPC_ACK) && ((in_syn == `OMR_SYN_NAK_ACC) ||
      (in_syn == `OMR_SYN_NAK_INV) || (in_syn == `OMR_SYN_NAK_OP));

  reg [2:0] st_reg[0:SLOTS-1];
  reg [`OMR_HD_W-1:0] desc_reg[0:SLOTS-1];
  reg [CW-1:0] snap_reg[0:SLOTS-1];

  reg free_any;
  reg [TSW-1:0] free_idx;
  reg rdw_any;
  reg [TSW-1:0] rdw_idx;
  reg rdy_any;
  reg [TSW-1:0] rdy_idx;
  reg [SLOTS-1:0] rdw_ok;
  reg [SLOTS-1:0] drn_ok;
  reg [CW-1:0] rdw_dist;
  reg [CW-1:0] drn_dist;

  integer i;
  always @* begin
    free_any = 1'b0;
    free_idx = {TSW{1'b0}};
    rdw_any  = 1'b0;
    rdw_idx  = {TSW{1'b0}};
    rdy_any  = 1'b0;
    rdy_idx  = {TSW{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      rdw_dist  = rdo_cnt_reg - snap_reg[i];
      drn_dist  = ret_cnt_reg - snap_reg[i];
      rdw_ok[i] = (st_reg[i] == S_RDW) && !rdw_dist[CW-1];
      drn_ok[i] = (st_reg[i] == S_DRN) && !drn_dist[CW-1];
      if (st_reg[i] == S_FREE) begin
        free_any = 1'b1;
        free_idx = i[TSW-1:0];
      end
      if (rdw_ok[i]) begin
        rdw_any = 1'b1;
        rdw_idx = i[TSW-1:0];
      end
      if (st_reg[i] == S_RDY) begin
        rdy_any = 1'b1;
        rdy_idx = i[TSW-1:0];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Output: a slot ready to send first, then a table refusal, then the tail's descriptor; the
  // source and slot of a descriptor offered and not taken are kept until it is taken.
  // ------------------------------------------------------------------------------------------
  reg            lk_reg;
  reg  [    1:0] lk_src_reg;
  reg  [TSW-1:0] lk_slot_reg;
  wire [    1:0] o_src = lk_reg ? lk_src_reg : rdy_any ? O_SL : s_rf_valid ? O_RF : O_PT;
  wire [TSW-1:0] o_slot = lk_reg ? lk_slot_reg : rdy_idx;
  wire           pt_valid = s_hd_valid && !in_fatal;

  assign m_hd_valid = (o_src == O_SL) || (o_src == O_RF && s_rf_valid) ||
      (o_src == O_PT && pt_valid);
  assign m_hd_desc = (o_src == O_SL) ? desc_reg[o_slot] : (o_src == O_RF) ? s_rf_desc : s_hd_desc;
  assign s_rf_ready = (o_src == O_RF) && m_hd_ready;

  wire hold_go = s_hd_valid && in_fatal && free_any;
  assign s_hd_ready = in_fatal ? free_any : ((o_src == O_PT) && m_hd_ready);
  wire sl_sent = (o_src == O_SL) && m_hd_ready;

  always @(posedge clk) begin
    if (rst) begin
      lk_reg <= 1'b0;
    end else begin
      lk_reg <= m_hd_valid && !m_hd_ready;
    end
  end

  always @(posedge clk) begin
    if (m_hd_valid && !m_hd_ready) begin
      lk_src_reg  <= o_src;
      lk_slot_reg <= o_slot;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Offer to the table, registered: the lowest slot whose earlier Reads have left.
  // ------------------------------------------------------------------------------------------
  reg            op_v_reg;
  reg  [TSW-1:0] op_slot_reg;
  wire           op_load = rdw_any && (!op_v_reg || m_op_ready);

  always @(posedge clk) begin
    if (rst) begin
      op_v_reg <= 1'b0;
    end else begin
      op_v_reg <= op_load || (op_v_reg && !m_op_ready);
    end
  end

  always @(posedge clk) begin
    if (op_load) begin
      op_slot_reg <= rdw_idx;
    end
  end

  assign m_op_valid = op_v_reg;
  assign m_op_slot  = op_slot_reg;
  assign m_op_qid   = desc_reg[op_slot_reg][`OMR_HD_QID+:QID_W];

  // ------------------------------------------------------------------------------------------
  // Slot states
  // ------------------------------------------------------------------------------------------
  // The states side by side, for the bound checker.
  wire [3*SLOTS-1:0] st_flat;
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      wire [TSW-1:0] me = g[TSW-1:0];
      reg  [    2:0] st_next;

      always @* begin
        st_next = st_reg[g];
        case (st_reg[g])
          S_FREE:  if (hold_go && free_idx == me) st_next = S_RDW;
          S_RDW:   if (op_load && rdw_idx == me) st_next = S_TBL;
          S_TBL: begin
            if (s_tnd_valid && s_tnd_slot == me) begin
              st_next = s_tnd_send ? S_RDY : S_FREE;
            end else if (s_tnj_valid && s_tnj_slot == me) begin
              st_next = S_DRN;
            end
          end
          S_DRN:   if (drn_ok[g]) st_next = S_RDY;
          S_RDY:   if (sl_sent && o_slot == me) st_next = S_FREE;
          default: st_next = S_FREE;
        endcase
      end

      assign st_flat[3*g+:3] = st_reg[g];

      always @(posedge clk) begin
        if (rst) begin
          st_reg[g] <= S_FREE;
        end else begin
          st_reg[g] <= st_next;
        end
      end

      // The snapshot: at the hold, the Reads retired so far; at the job's turn, the response
      // descriptors issued so far.
      always @(posedge clk) begin
        if (hold_go && free_idx == me && st_reg[g] == S_FREE) begin
          desc_reg[g] <= s_hd_desc;
          snap_reg[g] <= rdp_cnt_reg;
        end else if (s_tnj_valid && s_tnj_slot == me && st_reg[g] == S_TBL) begin
          snap_reg[g] <= iss_cnt_reg;
        end
      end
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  // st_flat is read only by the bound checker.
  wire unused_nakq = &{1'b0, st_flat};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
