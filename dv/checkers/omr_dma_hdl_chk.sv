// omr_dma_hdl_chk: bound checker of the DMA engine's gather frame handles.
// Per gather stream, a shadow queue of the handles of packets with payload (first fragment
// accepted, not a zero-length packet) is matched against the payload beats: every beat of a
// packet carries the handle its fragments were accepted with, packets in acceptance order.
module omr_dma_hdl_chk #(
    parameter int HW = 6
) (
    input logic            clk,
    input logic            rst,
    input logic [     1:0] g_valid,
    input logic [     1:0] g_ready,
    input logic [     1:0] g_first,
    input logic [     1:0] g_last,
    input logic [2*13-1:0] g_len,
    input logic [2*HW-1:0] g_hdl,
    input logic [     1:0] go_valid,
    input logic [     1:0] go_ready,
    input logic [     1:0] go_last,
    input logic [2*HW-1:0] go_hdl
);

  for (genvar c = 0; c < 2; c++) begin : g_stream
    logic [HW-1:0] q                                                              [$];
    wire           acc = g_valid[c] && g_ready[c];
    wire           zero_pkt = g_first[c] && g_last[c] && g_len[c*13+:13] == 13'd0;
    wire           take = go_valid[c] && go_ready[c];

    always_ff @(posedge clk) begin
      if (rst) begin
        q.delete();
      end else begin
        if (acc && g_first[c] && !zero_pkt) q.push_back(g_hdl[c*HW+:HW]);
        if (acc && !g_first[c]) begin
          a_same_pkt_hdl :
          assert (q.size() > 0 && g_hdl[c*HW+:HW] == q[q.size()-1])
          else $error("omr_dma_hdl_chk: stream %0d fragment handle differs from its packet's", c);
        end
        if (take) begin
          a_beat_hdl :
          assert (q.size() > 0 && go_hdl[c*HW+:HW] == q[0])
          else
            $error(
                "omr_dma_hdl_chk: stream %0d beat handle %0d, expected %0d",
                c,
                go_hdl[c*HW+:HW],
                (q.size() > 0) ? q[0] : '0
            );
          if (go_last[c] && q.size() > 0) void'(q.pop_front());
        end
      end
    end
  end

endmodule

bind omr_dma omr_dma_hdl_chk #(
    .HW(`OMR_TXH_W)
) u_omr_dma_hdl_chk (
    .clk     (clk),
    .rst     (rst),
    .g_valid ({s_grsp_valid, s_greq_valid}),
    .g_ready ({s_grsp_ready, s_greq_ready}),
    .g_first ({s_grsp_first, s_greq_first}),
    .g_last  ({s_grsp_last, s_greq_last}),
    .g_len   ({s_grsp_len, s_greq_len}),
    .g_hdl   ({s_grsp_hdl, s_greq_hdl}),
    .go_valid({m_grsp_data_valid, m_greq_data_valid}),
    .go_ready({m_grsp_data_ready, m_greq_data_ready}),
    .go_last ({m_grsp_data_last, m_greq_data_last}),
    .go_hdl  ({m_grsp_data_hdl, m_greq_data_hdl})
);
