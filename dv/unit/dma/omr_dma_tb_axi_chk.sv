// omr_dma_tb_axi_chk: the testbench's own AXI4 protocol checker on the engine's manager port,
// written from the interface chapter (Top-level ports, AXI4 manager; DMA client ports, AXI4
// manager) and the DMA chapter (ID scheme, AXI constants). Manager side: AR, AW and W held
// with their payload until ready; INCR bursts of full bus width, bus-aligned, at most 1 KB,
// never crossing 4 KB; cache and prot constants; IDs inside the read and write ID ranges and
// distinct among outstanding bursts; at most AXI_RD_OUT reads and AXI_WR_OUT writes
// outstanding; wlast on the last beat of each burst in AW order (also when W runs ahead of
// AW); the read beats requested on AR and not yet returned on R never above ROB_BYTES (read
// reorder space is reserved before a burst is issued; a beat already returned may have been
// drained and its space reused). Subordinate side (the bench's memory model): R and B
// held until ready. A burst is outstanding from its address handshake to its last R beat or
// its B.
module omr_dma_tb_axi_chk
  import omr_dma_tb_cfg_pkg::*;
(
    input logic                clk,
    input logic                rst,
    input logic [AXI_ID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic [         3:0] awcache,
    input logic [         2:0] awprot,
    input logic                awvalid,
    input logic                awready,
    input logic [  DATA_W-1:0] wdata,
    input logic [  KEEP_W-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    input logic [AXI_ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready,
    input logic [AXI_ID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic                arvalid,
    input logic                arready,
    input logic [AXI_ID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready
);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;
  localparam int NID = 1 << AXI_ID_W;

  wire ar_hs = arvalid && arready;
  wire r_hs = rvalid && rready;
  wire aw_hs = awvalid && awready;
  wire w_hs = wvalid && wready;
  wire b_hs = bvalid && bready;

  // Shadow state, updated at each rising edge outside reset.
  bit rd_busy[NID];
  bit wr_busy[NID];
  int rd_cnt;
  int wr_cnt;
  int rd_bytes;
  int aw_beats_q[$];  // beats of AW bursts whose W beats have not all been matched
  int w_done_q[$];  // beat counts of W bursts that ended before their AW was seen
  int w_beat;  // beats of the current W burst so far
  int aw_need;

  always @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < NID; i++) begin
        rd_busy[i] = 1'b0;
        wr_busy[i] = 1'b0;
      end
      rd_cnt   = 0;
      wr_cnt   = 0;
      rd_bytes = 0;
      aw_beats_q.delete();
      w_done_q.delete();
      w_beat = 0;
    end else begin
      if (ar_hs) begin
        a_ar_id_free :
        assert (!rd_busy[arid])
        else begin
          $display("TEST FAILED: AXI: read ID %0d issued while outstanding", arid);
          $error("omr_dma_tb_axi_chk: read ID reuse");
        end
        rd_busy[arid] = 1'b1;
        rd_cnt++;
        rd_bytes += (int'(arlen) + 1) * KEEP_W;
      end
      if (r_hs && rd_busy[rid]) rd_bytes -= KEEP_W;
      if (r_hs && rlast && rd_busy[rid]) begin
        rd_busy[rid] = 1'b0;
        rd_cnt--;
      end
      if (aw_hs) begin
        a_aw_id_free :
        assert (!wr_busy[awid])
        else begin
          $display("TEST FAILED: AXI: write ID %0d issued while outstanding", awid);
          $error("omr_dma_tb_axi_chk: write ID reuse");
        end
        wr_busy[awid] = 1'b1;
        wr_cnt++;
        aw_beats_q.push_back(int'(awlen) + 1);
      end
      if (b_hs && wr_busy[bid]) begin
        wr_busy[bid] = 1'b0;
        wr_cnt--;
      end
      a_rd_out :
      assert (rd_cnt <= AXI_RD_OUT)
      else begin
        $display("TEST FAILED: AXI: %0d reads outstanding, at most %0d", rd_cnt, AXI_RD_OUT);
        $error("omr_dma_tb_axi_chk: reads outstanding");
      end
      a_wr_out :
      assert (wr_cnt <= AXI_WR_OUT)
      else begin
        $display("TEST FAILED: AXI: %0d writes outstanding, at most %0d", wr_cnt, AXI_WR_OUT);
        $error("omr_dma_tb_axi_chk: writes outstanding");
      end
      a_rob_bytes :
      assert (rd_bytes <= ROB_BYTES)
      else begin
        $display("TEST FAILED: AXI: %0d bytes of read beats not yet returned, ROB holds %0d",
                 rd_bytes, ROB_BYTES);
        $error("omr_dma_tb_axi_chk: read bytes outstanding above the ROB size");
      end
      // wlast: each W burst ends on the beat count of the AW burst of the same rank.
      if (w_hs) begin
        w_beat++;
        if (aw_beats_q.size() > w_done_q.size()) begin
          aw_need = aw_beats_q[w_done_q.size()];
          a_wlast :
          assert (wlast == (w_beat == aw_need))
          else begin
            $display("TEST FAILED: AXI: wlast %0d on W beat %0d of a %0d-beat burst", wlast,
                     w_beat, aw_need);
            $error("omr_dma_tb_axi_chk: wlast");
          end
        end
        if (wlast) begin
          w_done_q.push_back(w_beat);
          w_beat = 0;
        end
      end
      while (aw_beats_q.size() > 0 && w_done_q.size() > 0) begin
        a_wlen :
        assert (aw_beats_q[0] == w_done_q[0])
        else begin
          $display("TEST FAILED: AXI: W burst of %0d beats for an AW of %0d beats", w_done_q[0],
                   aw_beats_q[0]);
          $error("omr_dma_tb_axi_chk: W burst length");
        end
        void'(aw_beats_q.pop_front());
        void'(w_done_q.pop_front());
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Manager channels
  // ------------------------------------------------------------------------------------------
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else begin
    $display("TEST FAILED: AXI: AR dropped or changed before arready");
    $error("omr_dma_tb_axi_chk: AR hold");
  end

  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else begin
    $display("TEST FAILED: AXI: AW dropped or changed before awready");
    $error("omr_dma_tb_axi_chk: AW hold");
  end

  a_w_hold :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else begin
    $display("TEST FAILED: AXI: W dropped or changed before wready");
    $error("omr_dma_tb_axi_chk: W hold");
  end

  a_ar_form :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> arburst == BURST_INCR &&
      arsize == 3'(LANE_W) && araddr[LANE_W-1:0] == '0 &&
      (int'(arlen) + 1) * KEEP_W <= BURST_MAX_BYTES &&
      int'(araddr[11:0]) + (int'(arlen) + 1) * KEEP_W <= PAGE_BYTES)
  else begin
    $display("TEST FAILED: AXI: read burst addr %h len %0d size %0d burst %0d breaks the rules",
             araddr, arlen, arsize, arburst);
    $error("omr_dma_tb_axi_chk: AR burst form");
  end

  a_aw_form :
  assert property (@(posedge clk) disable iff (rst) awvalid |-> awburst == BURST_INCR &&
      awsize == 3'(LANE_W) && awaddr[LANE_W-1:0] == '0 &&
      (int'(awlen) + 1) * KEEP_W <= BURST_MAX_BYTES &&
      int'(awaddr[11:0]) + (int'(awlen) + 1) * KEEP_W <= PAGE_BYTES)
  else begin
    $display("TEST FAILED: AXI: write burst addr %h len %0d size %0d burst %0d breaks the rules",
             awaddr, awlen, awsize, awburst);
    $error("omr_dma_tb_axi_chk: AW burst form");
  end

  a_ar_const :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> arcache == CACHE_NORMAL &&
      arprot == 3'b000 && int'(arid) < AXI_RD_OUT)
  else begin
    $display("TEST FAILED: AXI: AR cache %b prot %b id %0d", arcache, arprot, arid);
    $error("omr_dma_tb_axi_chk: AR constants or ID range");
  end

  a_aw_const :
  assert property (@(posedge clk) disable iff (rst) awvalid |-> awcache == CACHE_NORMAL &&
      awprot == 3'b000 && int'(awid) < AXI_WR_OUT)
  else begin
    $display("TEST FAILED: AXI: AW cache %b prot %b id %0d", awcache, awprot, awid);
    $error("omr_dma_tb_axi_chk: AW constants or ID range");
  end

  // ------------------------------------------------------------------------------------------
  // Subordinate channels (the bench's memory model)
  // ------------------------------------------------------------------------------------------
  a_r_hold :
  assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else begin
    $display("TEST FAILED: AXI: the memory model dropped or changed R before rready");
    $error("omr_dma_tb_axi_chk: R hold");
  end

  a_b_hold :
  assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else begin
    $display("TEST FAILED: AXI: the memory model dropped or changed B before bready");
    $error("omr_dma_tb_axi_chk: B hold");
  end
endmodule
