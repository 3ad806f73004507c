// omr_dma_rd_issue_chk: bound checker of omr_dma_rd_issue.
// Grants one-hot and only to eligible streams, and only while the issue stage is free; the
// stream grants within the top-level grant; chunk pops only with an offered chunk and only up
// to the burst's need; an issue only once all chunks and, for an AXI burst, an ID are held;
// the chunk list of a burst free of duplicates; held chunks per stream within the caps; the
// wait token held by a requesting stream; no gather request burst granted while a gather
// response burst waits, and a response burst that waits for chunks never left behind a token
// held by the request stream; AR held until accepted; ROB and ID reservations never exceed
// what the credit counters hold (their own checkers check the counters).
module omr_dma_rd_issue_chk #(
    parameter int DATA_W     = 512,
    parameter int AXI_RD_OUT = 64,
    parameter int ROB_BYTES  = 16384
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic [                            4:0] ok,
    input logic [                            4:0] grant,
    input logic [                            2:0] top_grant,
    input logic                                   stage_free,
    input logic                                   st_valid,
    input logic                                   st_zero,
    input logic [                            2:0] st_need,
    input logic [                            2:0] st_got,
    input logic                                   pop_chunk,
    input logic                                   ch_alloc_valid,
    input logic                                   issue,
    input logic                                   id_alloc_valid,
    input logic [    4*$clog2(ROB_BYTES/256)-1:0] chunks_final,
    input logic                                   tok_v,
    input logic [                            2:0] tok_s,
    input logic [                            4:0] sb_valid,
    input logic [                            4:0] blocked,
    input logic [5*($clog2(ROB_BYTES/256)+1)-1:0] held,
    input logic                                   arvalid,
    input logic                                   arready,
    input logic [                           63:0] ar_payload
);

  localparam int CH_W = $clog2(ROB_BYTES / 256);
  localparam int ROB_CHUNKS = ROB_BYTES / 256;

  function automatic bit chunks_distinct(logic [4*CH_W-1:0] ch, int n);
    for (int i = 0; i < n; i++)
    for (int j = i + 1; j < n; j++) if (ch[CH_W*i+:CH_W] == ch[CH_W*j+:CH_W]) return 0;
    return 1;
  endfunction

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant) && $onehot0(top_grant))
  else $error("omr_dma_rd_issue_chk: grant not one-hot");

  a_grant_ok :
  assert property (@(posedge clk) disable iff (rst) (grant & ~ok) == '0 &&
      ((|grant) == (|top_grant)))
  else $error("omr_dma_rd_issue_chk: grant to a stream that is not eligible");

  a_grant_stage :
  assert property (@(posedge clk) disable iff (rst) (|grant) |-> stage_free)
  else $error("omr_dma_rd_issue_chk: grant while the issue stage is busy");

  a_pop :
  assert property (@(posedge clk) disable iff (rst) pop_chunk |-> ch_alloc_valid && st_valid &&
      !st_zero && st_got < st_need)
  else $error("omr_dma_rd_issue_chk: chunk popped without need or without an offer");

  a_issue :
  assert property (@(posedge clk) disable iff (rst) issue && !st_zero |-> id_alloc_valid &&
      (st_got + 3'(pop_chunk) == st_need) && chunks_distinct(
      chunks_final, int'(st_need)
  ))
  else $error("omr_dma_rd_issue_chk: burst issued without its chunks or its ID");

  a_need :
  assert property (@(posedge clk) disable iff (rst) st_valid && !st_zero |-> st_need >= 1 &&
      st_need <= 4)
  else $error("omr_dma_rd_issue_chk: chunk need out of range");

  genvar s;
  generate
    for (s = 0; s < 5; s++) begin : g_held
      a_cap :
      assert property (@(posedge clk) disable iff (rst) int'(held[(CH_W+1)*s+:CH_W+1]) <=
          ((s == 4) ? ROB_CHUNKS : ROB_CHUNKS - 4))
      else $error("omr_dma_rd_issue_chk: stream %0d holds too many chunks", s);
    end
  endgenerate

  a_tok :
  assert property (@(posedge clk) disable iff (rst) tok_v |-> tok_s < 5 && sb_valid[tok_s])
  else $error("omr_dma_rd_issue_chk: wait token held by a stream without a burst");

  // The gather response stream is served first (architecture, Ordering).
  a_rsp_first :
  assert property (@(posedge clk) disable iff (rst) grant[3] |-> !sb_valid[4])
  else $error("omr_dma_rd_issue_chk: gather request burst granted while a response burst waits");

  // A token of the request stream passes to a response burst that waits for chunks.
  a_tok_rsp :
  assert property (@(posedge clk) disable iff (rst) tok_v && tok_s == 3'd3 && blocked[4] |=>
      tok_v && tok_s == 3'd4)
  else $error("omr_dma_rd_issue_chk: request stream kept the wait token from the response");

  omr_stream_chk #(
      .W  ($bits(ar_payload)),
      .MSG("omr_dma_rd_issue_chk: AR dropped or changed before arready")
  ) a_ar_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(arvalid),
      .ready(arready),
      .data (ar_payload)
  );

endmodule

bind omr_dma_rd_issue omr_dma_rd_issue_chk #(
    .DATA_W    (DATA_W),
    .AXI_RD_OUT(AXI_RD_OUT),
    .ROB_BYTES (ROB_BYTES)
) u_omr_dma_rd_issue_chk (
    .clk(clk),
    .rst(rst),
    .ok(ok),
    .grant(grant),
    .top_grant(top_grant),
    .stage_free(stage_free),
    .st_valid(st_valid_reg),
    .st_zero(st_zero_reg),
    .st_need(st_need_reg),
    .st_got(st_got_reg),
    .pop_chunk(pop_chunk),
    .ch_alloc_valid(ch_alloc_valid),
    .issue(issue),
    .id_alloc_valid(id_alloc_valid),
    .chunks_final(chunks_final),
    .tok_v(tok_v_reg),
    .tok_s(tok_s_reg),
    .sb_valid(sb_valid),
    .blocked(blocked),
    .held({
      g_stream[4].held_reg,
      g_stream[3].held_reg,
      g_stream[2].held_reg,
      g_stream[1].held_reg,
      g_stream[0].held_reg
    }),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .ar_payload(64'({m_axi_arid, m_axi_araddr, m_axi_arlen}))
);
