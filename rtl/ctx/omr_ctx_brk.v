// omr_ctx_brk: broken-queue set of the context cache.
// Function: BRK_N entries, each a valid bit and a qid. A write-back that completes with an
//   error inserts its qid (DRAM then holds an older context than the one the cache had, and
//   the line has left the cache); an INVAL decided for a qid removes it. The fill path asks
//   whether the qid of the fill it issues is in the set; such a fill answers a fill error to
//   every request queued on its line, so no unit runs on the older context. An insert that
//   finds the qid present changes nothing; one that finds every entry valid is not recorded
//   and sets the sticky overflow flag (cleared by reset only).
// Latency: an insert or removal is seen by a query in the next cycle. In one cycle an insert
//   and a removal of the same qid leave it in the set (the write-back error is the newer fact).
// Handshakes: none; insert and removal are pulses.
module omr_ctx_brk #(
    parameter QID_W = 15,
    parameter BRK_N = 8
) (
    input  wire                       clk,        // clock
    input  wire                       rst,        // synchronous reset, active high
    // updates
    input  wire                       ins_valid,  // a write-back of ins_qid failed
    input  wire [          QID_W-1:0] ins_qid,    // its qid
    input  wire                       rm_valid,   // an INVAL of rm_qid was decided
    input  wire [          QID_W-1:0] rm_qid,     // its qid
    // query of the fill path
    input  wire [          QID_W-1:0] q_qid,      // qid of the fill being issued
    output wire                       q_hit,      // it is in the set
    // status
    output wire [$clog2(BRK_N+1)-1:0] count,      // valid entries
    output wire                       ovf         // an insert found the set full (sticky)
);

  localparam CNT_W = $clog2(BRK_N + 1);

  generate
    if (BRK_N < 1 || BRK_N > 32) begin : g_bad_n
      $error("omr_ctx_brk: BRK_N must be 1 to 32");
    end
  endgenerate

  reg  [BRK_N-1:0] v_reg;
  reg  [QID_W-1:0] qid_reg  [0:BRK_N-1];
  reg              ovf_reg;
  wire [BRK_N-1:0] ins_m;
  wire [BRK_N-1:0] rm_m;
  wire [BRK_N-1:0] q_m;
  reg  [BRK_N-1:0] free_sel;
  reg  [CNT_W-1:0] cnt;

  genvar i;
  generate
    for (i = 0; i < BRK_N; i = i + 1) begin : g_cmp
      assign ins_m[i] = v_reg[i] && (qid_reg[i] == ins_qid);
      assign rm_m[i]  = v_reg[i] && (qid_reg[i] == rm_qid);
      assign q_m[i]   = v_reg[i] && (qid_reg[i] == q_qid);
    end
  endgenerate

  wire    ins_new = ins_valid && !(|ins_m);
  wire    full = &v_reg;

  // Lowest free entry, one-hot.
  integer k;
  always @* begin
    free_sel = {BRK_N{1'b0}};
    for (k = BRK_N - 1; k >= 0; k = k - 1) begin
      if (!v_reg[k]) begin
        free_sel    = {BRK_N{1'b0}};
        free_sel[k] = 1'b1;
      end
    end
  end

  generate
    for (i = 0; i < BRK_N; i = i + 1) begin : g_ent
      always @(posedge clk) begin
        if (rst) begin
          v_reg[i] <= 1'b0;
        end else if (ins_new && free_sel[i]) begin
          v_reg[i] <= 1'b1;
        end else if (rm_valid && rm_m[i] && !(ins_valid && ins_qid == rm_qid)) begin
          v_reg[i] <= 1'b0;
        end
      end
      always @(posedge clk) begin
        if (ins_new && free_sel[i]) begin
          qid_reg[i] <= ins_qid;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      ovf_reg <= 1'b0;
    end else if (ins_new && full) begin
      ovf_reg <= 1'b1;
    end
  end

  // A loop variable of its own per block: one shared integer would have two drivers.
  integer m;
  always @* begin
    cnt = {CNT_W{1'b0}};
    for (m = 0; m < BRK_N; m = m + 1) begin
      cnt = cnt + {{(CNT_W - 1) {1'b0}}, v_reg[m]};
    end
  end

  assign q_hit = |q_m;
  assign count = cnt;
  assign ovf   = ovf_reg;

endmodule
