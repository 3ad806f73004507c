// omr_retx_qrec_chk: bound checker of omr_retx_qrec (per-queue record table).
// Write arbitration: at most one request granted per cycle, only a valid one, none while a
// request of higher priority is valid, none before the reset sweep ends, and a valid request
// 0 is always granted after it; wr_valid shows exactly the granted request. Contents: the
// checker keeps its own copy of every record (zero after the sweep, then each granted write)
// and compares every read after the sweep, in the cycle after rd_en, with the record as it
// stands after the writes of the read's cycle.
module omr_retx_qrec_chk #(
    parameter int QP_W  = 14,
    parameter int REC_W = 9,
    parameter int NW    = 3
) (
    input logic                clk,
    input logic                rst,
    input logic                rd_en,
    input logic [    QP_W-1:0] rd_qid,
    input logic [   REC_W-1:0] rd_data,
    input logic [      NW-1:0] s_wr_valid,
    input logic [      NW-1:0] s_wr_ready,
    input logic [ NW*QP_W-1:0] s_wr_qid,
    input logic [NW*REC_W-1:0] s_wr_data,
    input logic                wr_valid,
    input logic [    QP_W-1:0] wr_qid,
    input logic [   REC_W-1:0] wr_data,
    input logic                init_done
);

  a_grant_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_wr_ready))
  else $error("omr_retx_qrec_chk: more than one write granted");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (rst) (s_wr_ready & ~s_wr_valid) == '0)
  else $error("omr_retx_qrec_chk: write granted without its request");

  a_grant_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> s_wr_ready == '0)
  else $error("omr_retx_qrec_chk: write granted during the reset sweep");

  a_grant_zero :
  assert property (@(posedge clk) disable iff (rst) init_done && s_wr_valid[0] |-> s_wr_ready[0])
  else $error("omr_retx_qrec_chk: request 0 not granted");

  a_wr_shown :
  assert property (@(posedge clk) disable iff (rst) wr_valid == (|s_wr_ready))
  else $error("omr_retx_qrec_chk: granted write not shown on wr_valid");

  // Priority and the shown write, per request
  always_ff @(posedge clk) begin
    if (!rst) begin
      for (int i = 0; i < NW; i++) begin
        if (s_wr_ready[i]) begin
          for (int j = 0; j < i; j++) begin
            if (s_wr_valid[j]) begin
              $error("omr_retx_qrec_chk: request %0d granted over request %0d", i, j);
            end
          end
          if (wr_qid != s_wr_qid[i*QP_W+:QP_W] || wr_data != s_wr_data[i*REC_W+:REC_W]) begin
            $error("omr_retx_qrec_chk: shown write differs from granted request %0d", i);
          end
        end
      end
    end
  end

  // The checker's copy of the records: absent means zero.
  logic [REC_W-1:0] model     [int unsigned];
  logic             chk_reg;
  logic [REC_W-1:0] exp_reg;
  logic [ QP_W-1:0] exp_q_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      model.delete();
      chk_reg <= 1'b0;
    end else begin
      if (chk_reg && rd_data !== exp_reg) begin
        $error("omr_retx_qrec_chk: queue %0d read %0h, expected %0h", exp_q_reg, rd_data, exp_reg);
      end
      chk_reg <= rd_en && init_done;
      if (rd_en) begin
        exp_q_reg <= rd_qid;
        if (wr_valid && wr_qid == rd_qid) begin
          exp_reg <= wr_data;
        end else begin
          exp_reg <= model.exists(int'(rd_qid)) ? model[int'(rd_qid)] : '0;
        end
      end
      if (wr_valid) begin
        model[int'(wr_qid)] = wr_data;
      end
    end
  end

endmodule

bind omr_retx_qrec omr_retx_qrec_chk #(
    .QP_W (QP_W),
    .REC_W(REC_W),
    .NW   (NW)
) u_omr_retx_qrec_chk (
    .clk       (clk),
    .rst       (rst),
    .rd_en     (rd_en),
    .rd_qid    (rd_qid),
    .rd_data   (rd_data),
    .s_wr_valid(s_wr_valid),
    .s_wr_ready(s_wr_ready),
    .s_wr_qid  (s_wr_qid),
    .s_wr_data (s_wr_data),
    .wr_valid  (wr_valid),
    .wr_qid    (wr_qid),
    .wr_data   (wr_data),
    .init_done (init_done)
);
