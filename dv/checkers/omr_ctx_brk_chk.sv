// omr_ctx_brk_chk: bound checker of omr_ctx_brk (broken-queue set of the context cache).
// A qid is held in at most one entry; the count output is the number of valid entries; an
// entry is cleared only by a removal of its qid without an insert of the same qid in that
// cycle; an insert of a qid not held into a set with a free entry records it; the overflow
// flag rises only on an insert of a new qid into a full set and never falls; the query hit is
// exactly whether a valid entry holds the queried qid.
module omr_ctx_brk_chk #(
    parameter int QID_W = 15,
    parameter int BRK_N = 8
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       ins_valid,
    input logic [          QID_W-1:0] ins_qid,
    input logic                       rm_valid,
    input logic [          QID_W-1:0] rm_qid,
    input logic [          QID_W-1:0] q_qid,
    input logic                       q_hit,
    input logic [$clog2(BRK_N+1)-1:0] count,
    input logic                       ovf,
    input logic [          BRK_N-1:0] v_reg,
    input logic [          QID_W-1:0] qids     [BRK_N]
);

  function automatic bit held(logic [BRK_N-1:0] v, logic [QID_W-1:0] q[BRK_N], logic [QID_W-1:0] x);
    for (int i = 0; i < BRK_N; i++) if (v[i] && q[i] == x) return 1'b1;
    return 1'b0;
  endfunction

  logic [QID_W-1:0] qids_q    [BRK_N];
  logic [BRK_N-1:0] v_q;
  logic             ins_q;
  logic [QID_W-1:0] ins_qid_q;
  logic             rm_q;
  logic [QID_W-1:0] rm_qid_q;
  logic             new_ins_q;
  logic             full_q;

  always_ff @(posedge clk) begin
    qids_q    <= qids;
    v_q       <= v_reg;
    ins_q     <= ins_valid;
    ins_qid_q <= ins_qid;
    rm_q      <= rm_valid;
    rm_qid_q  <= rm_qid;
    new_ins_q <= ins_valid && !held(v_reg, qids, ins_qid);
    full_q    <= &v_reg;
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      a_count :
      assert (count == $countones(v_reg))
      else $error("omr_ctx_brk_chk: count %0d, %0d entries valid", count, $countones(v_reg));
      a_query :
      assert (q_hit == held(v_reg, qids, q_qid))
      else $error("omr_ctx_brk_chk: query of qid %0d answered %0b", q_qid, q_hit);
      for (int i = 0; i < BRK_N; i++) begin
        for (int j = i + 1; j < BRK_N; j++) begin
          a_distinct :
          assert (!(v_reg[i] && v_reg[j] && qids[i] == qids[j]))
          else $error("omr_ctx_brk_chk: qid %0d held twice", qids[i]);
        end
      end
    end
  end

  // Checks of the cycle after an update (the registered copies above are that cycle's state).
  always_ff @(posedge clk) begin
    if (!rst && !$past(rst)) begin
      for (int i = 0; i < BRK_N; i++) begin
        a_clear_by_rm :
        assert (!(v_q[i] && !v_reg[i]) || (rm_q && rm_qid_q == qids_q[i] &&
                                           !(ins_q && ins_qid_q == rm_qid_q)))
        else $error("omr_ctx_brk_chk: qid %0d left the set without its INVAL", qids_q[i]);
      end
      a_recorded :
      assert (!(new_ins_q && !full_q) || held(v_reg, qids, ins_qid_q))
      else $error("omr_ctx_brk_chk: write-back error of qid %0d not recorded", ins_qid_q);
      a_ovf_rise :
      assert ($rose(ovf) -> (new_ins_q && full_q))
      else $error("omr_ctx_brk_chk: overflow flag without an insert into a full set");
      a_ovf_sticky :
      assert (!$fell(ovf))
      else $error("omr_ctx_brk_chk: overflow flag cleared without reset");
    end
  end

endmodule

bind omr_ctx_brk omr_ctx_brk_chk #(
    .QID_W(QID_W),
    .BRK_N(BRK_N)
) u_omr_ctx_brk_chk (
    .clk      (clk),
    .rst      (rst),
    .ins_valid(ins_valid),
    .ins_qid  (ins_qid),
    .rm_valid (rm_valid),
    .rm_qid   (rm_qid),
    .q_qid    (q_qid),
    .q_hit    (q_hit),
    .count    (count),
    .ovf      (ovf),
    .v_reg    (v_reg),
    .qids     (qid_reg)
);
