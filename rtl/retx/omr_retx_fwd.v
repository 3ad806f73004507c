// omr_retx_fwd: forwarding table of requester retransmission. One entry per queue with ACKs
//   in flight (admitted, not yet finished by the processing stage), holding the newest state
//   of the queue's requester RX group as written by the processing stage, so that an ACK
//   whose context read was issued before the previous ACK's context write landed uses the
//   newer state. Fields: qid, count of ACKs in flight, state-valid bit, and the state (UNA_PSN,
//   RETRY_CNT, RNR_CNT, CPL_IDX, RETX_COUNT, NAK_COUNT). The processing pipeline reads an
//   entry when it takes an ACK (p_idx) and writes and retires entries from its finish stage
//   (w_idx), so the two indices differ.
// Lookup: FE_N comparators on flops (no RAM); hit index or the lowest free entry. An entry is
//   freed when its count returns to zero; a lookup in that cycle still hits it.
// Fence lookup: a second set of comparators gives the entry and count of one more queue (the
//   error controller's fence counts the queue's events in flight).
// Latency: a state write is visible on the read port in the next cycle.
// Reset: rst invalidates every entry; the state fields have no reset.
module omr_retx_fwd #(
    parameter integer QID_W = 15,
    parameter integer FE_N  = 16,
    parameter integer ST_W  = 96
) (
    input  wire                      clk,      // clock
    input  wire                      rst,      // synchronous reset, active high
    // admission: lookup and count increment
    input  wire [         QID_W-1:0] lk_qid,   // queue looked up
    output wire                      lk_hit,   // an entry holds it
    output wire [  $clog2(FE_N)-1:0] lk_idx,   // hit entry or lowest free entry
    output wire                      lk_free,  // a free entry exists
    input  wire                      adm_inc,  // an ACK of lk_qid is admitted
    // fence lookup
    input  wire [         QID_W-1:0] fk_qid,   // queue looked up
    output wire                      fk_hit,   // an entry holds it
    output wire [  $clog2(FE_N)-1:0] fk_idx,   // that entry
    output wire [$clog2(FE_N+1)-1:0] fk_cnt,   // its count of ACKs in flight
    // processing: read at the take, write and retire at the finish
    input  wire [  $clog2(FE_N)-1:0] p_idx,    // entry of the ACK being taken
    output wire                      p_sv,     // state valid
    output wire [          ST_W-1:0] p_st,     // state
    input  wire [  $clog2(FE_N)-1:0] w_idx,    // entry of the ACK being finished
    input  wire                      p_we,     // write the state
    input  wire [          ST_W-1:0] p_wst,    // new state
    input  wire                      p_dec     // the ACK is finished
);

  localparam integer IDX_W = $clog2(FE_N);
  localparam integer CNT_W = $clog2(FE_N + 1);

  generate
    if (FE_N < 2 || (FE_N & (FE_N - 1)) != 0) begin : g_bad_fe_n
      $error("omr_retx_fwd: FE_N must be a power of two, at least 2");
    end
  endgenerate

  reg     [ FE_N-1:0] valid_reg;
  reg     [ FE_N-1:0] sv_reg;
  reg     [CNT_W-1:0] cnt_reg   [0:FE_N-1];
  reg     [CNT_W-1:0] cnt_next  [0:FE_N-1];
  reg     [QID_W-1:0] qid_reg   [0:FE_N-1];
  reg     [ ST_W-1:0] st_reg    [0:FE_N-1];
  reg     [ FE_N-1:0] match;
  reg     [IDX_W-1:0] hit_idx;
  reg     [IDX_W-1:0] free_idx;
  reg                 any_free;
  integer             i0;
  integer             i1;
  integer             i2;
  integer             i3;
  integer             i4;
  integer             i5;

  always @* begin
    for (i0 = 0; i0 < FE_N; i0 = i0 + 1) begin
      match[i0] = valid_reg[i0] && (qid_reg[i0] == lk_qid);
    end
  end

  always @* begin
    hit_idx = {IDX_W{1'b0}};
    for (i1 = 0; i1 < FE_N; i1 = i1 + 1) begin
      if (match[i1]) begin
        hit_idx = hit_idx | i1[IDX_W-1:0];
      end
    end
  end

  always @* begin
    free_idx = {IDX_W{1'b0}};
    any_free = 1'b0;
    for (i2 = FE_N - 1; i2 >= 0; i2 = i2 - 1) begin
      if (!valid_reg[i2]) begin
        free_idx = i2[IDX_W-1:0];
        any_free = 1'b1;
      end
    end
  end

  reg     [ FE_N-1:0] fk_match;
  reg     [IDX_W-1:0] fk_hit_idx;
  integer             i6;

  always @* begin
    fk_hit_idx = {IDX_W{1'b0}};
    for (i6 = 0; i6 < FE_N; i6 = i6 + 1) begin
      fk_match[i6] = valid_reg[i6] && (qid_reg[i6] == fk_qid);
      if (fk_match[i6]) begin
        fk_hit_idx = fk_hit_idx | i6[IDX_W-1:0];
      end
    end
  end

  assign fk_hit  = |fk_match;
  assign fk_idx  = fk_hit_idx;
  assign fk_cnt  = fk_hit ? cnt_reg[fk_hit_idx] : {CNT_W{1'b0}};

  assign lk_hit  = |match;
  assign lk_idx  = (|match) ? hit_idx : free_idx;
  assign lk_free = any_free;

  always @* begin
    for (i3 = 0; i3 < FE_N; i3 = i3 + 1) begin
      cnt_next[i3] = cnt_reg[i3];
      if (adm_inc && lk_idx == i3[IDX_W-1:0] && !(p_dec && w_idx == i3[IDX_W-1:0])) begin
        cnt_next[i3] = cnt_reg[i3] + 1'b1;
      end else if (p_dec && w_idx == i3[IDX_W-1:0] && !(adm_inc && lk_idx == i3[IDX_W-1:0])) begin
        cnt_next[i3] = cnt_reg[i3] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {FE_N{1'b0}};
      sv_reg    <= {FE_N{1'b0}};
      for (i4 = 0; i4 < FE_N; i4 = i4 + 1) begin
        cnt_reg[i4] <= {CNT_W{1'b0}};
      end
    end else begin
      for (i4 = 0; i4 < FE_N; i4 = i4 + 1) begin
        cnt_reg[i4]   <= cnt_next[i4];
        valid_reg[i4] <= (cnt_next[i4] != {CNT_W{1'b0}});
        if (cnt_next[i4] == {CNT_W{1'b0}}) begin
          sv_reg[i4] <= 1'b0;
        end else if (p_we && w_idx == i4[IDX_W-1:0]) begin
          sv_reg[i4] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i5 = 0; i5 < FE_N; i5 = i5 + 1) begin
      if (adm_inc && !lk_hit && lk_idx == i5[IDX_W-1:0]) begin
        qid_reg[i5] <= lk_qid;
      end
      if (p_we && w_idx == i5[IDX_W-1:0]) begin
        st_reg[i5] <= p_wst;
      end
    end
  end

  assign p_sv = sv_reg[p_idx];
  assign p_st = st_reg[p_idx];

endmodule
