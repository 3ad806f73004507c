// omr_mac_model: the MAC client side of one instance.
// TX sink (m_axis_tx_*): drives tready and collects every frame, published on tx_pub once
// its last beat is taken. tready is high on tx_ready_pct percent of cycles (default all);
// with tx_pace_gbps set it is also paced to that wire rate: a credit of tx_pace_gbps bits per
// ns is earned every mac_clk cycle (capped at one beat), each beat taken spends its bytes and
// each frame spends ifg_bytes more (preamble and inter-frame gap, default 20), and tready is
// high while the credit is not negative.
// RX source (s_axis_rx_*, no tready): drives the frames queued by send_rx() (the link model)
// or inject_rx() (a test's own frames), one beat per cycle, or paced likewise with
// rx_pace_gbps; frames are separated by at least rx_gap_cycles idle cycles (default 1).
// Each frame driven is published on rx_pub after its last beat, stamped.
// Stamps are core_clk cycle counts (of the instance's core_clk interface) at the mac_clk edge
// on which the beat was taken (TX) or sampled (RX).
class omr_mac_model extends omr_component;
  typedef virtual omr_axis_if #(.DATA_W(omr_tb_cfg_pkg::DATA_W)) vif_t;
  localparam int BUS_BYTES = omr_tb_cfg_pkg::KEEP_W;

  vif_t                      tx_vif;
  vif_t                      rx_vif;
  virtual omr_clk_if         core;
  int                        node;
  // Knobs
  int unsigned               tx_ready_pct                                            = 100;
  int unsigned               tx_pace_gbps                                            = 0;
  int unsigned               rx_pace_gbps                                            = 0;
  int unsigned               ifg_bytes                                               = 20;
  int unsigned               rx_gap_cycles                                           = 1;
  // Observers
  omr_publisher #(omr_frame) tx_pub;
  omr_publisher #(omr_frame) rx_pub;
  // Statistics (mac_clk cycles)
  longint unsigned           n_tx_frames;
  longint unsigned           n_tx_aborted;
  longint unsigned           n_tx_beats;
  longint unsigned           n_rx_frames;
  longint unsigned           n_rx_injected;
  longint unsigned           cyc;
  longint unsigned           cyc_ready;
  longint unsigned           cyc_ready_idle;
  longint unsigned           cyc_underrun;
  bit                        tx_in_frame;

  protected omr_frame        tx_cur;
  protected omr_frame        rx_q                                               [$];
  protected omr_frame        rx_cur;
  protected int unsigned     rx_pos;
  protected omr_frame        rx_sampled;  // frame whose last beat is on the bus
  protected bit              rx_busy;

  function new(string name, omr_component parent, int node, vif_t tx_vif, vif_t rx_vif,
               virtual omr_clk_if core);
    super.new(name, parent);
    this.node   = node;
    this.tx_vif = tx_vif;
    this.rx_vif = rx_vif;
    this.core   = core;
    tx_pub      = new({name, ".tx"});
    rx_pub      = new({name, ".rx"});
  endfunction

  // Queues a frame from the link for the RX port.
  function void send_rx(omr_frame f);
    f.node = node;
    rx_q.push_back(f);
  endfunction

  // A test's own frame for the RX port (malformed frames and the like).
  function void inject_rx(omr_frame f);
    n_rx_injected++;
    send_rx(f);
  endfunction

  function bit rx_idle();
    return rx_q.size() == 0 && rx_cur == null && !rx_busy;
  endfunction

  task wait_rx_idle();
    while (!rx_idle()) @(posedge rx_vif.clk);
  endtask

  virtual task run();
    rx_vif.tvalid <= 1'b0;
    rx_vif.tlast  <= 1'b0;
    rx_vif.tuser  <= 1'b0;
    rx_vif.tkeep  <= '0;
    rx_vif.tdata  <= '0;
    tx_vif.tready <= 1'b0;
    fork
      tx_loop();
      rx_loop();
    join
  endtask

  protected function longint rate_mbytes(int unsigned gbps);
    // milli-bytes per mac_clk cycle: gbps bits/ns * period ps / 8
    return longint'(gbps) * omr_tb_cfg_pkg::MAC_PERIOD_PS / 8;
  endfunction

  protected task tx_loop();
    longint credit = 0;
    int     nb;
    forever begin
      @(posedge tx_vif.clk);
      cyc++;
      if (tx_vif.rst) begin
        tx_cur      = null;
        tx_in_frame = 1'b0;
      end
      if (tx_vif.tready) begin
        cyc_ready++;
        if (!tx_vif.tvalid) begin
          cyc_ready_idle++;
          if (tx_in_frame) cyc_underrun++;
        end
      end
      if (tx_vif.tvalid && tx_vif.tready && !tx_vif.rst) begin
        if (tx_cur == null) begin
          tx_cur             = new();
          tx_cur.node        = node;
          tx_cur.first_cycle = core.cycle;
          tx_cur.first_time  = $time;
          tx_in_frame        = 1'b1;
        end
        nb = 0;
        for (int i = 0; i < BUS_BYTES; i++) begin
          if (tx_vif.tkeep[i]) begin
            tx_cur.data.push_back(tx_vif.tdata[8*i+:8]);
            nb++;
          end
        end
        n_tx_beats++;
        credit -= longint'(nb) * 1000;
        if (tx_vif.tlast) begin
          credit -= longint'(ifg_bytes) * 1000;
          tx_cur.aborted    = tx_vif.tuser;
          tx_cur.last_cycle = core.cycle;
          tx_cur.last_time  = $time;
          n_tx_frames++;
          if (tx_cur.aborted) n_tx_aborted++;
          info($sformatf("TX %s", tx_cur.convert2string()), 3);
          tx_pub.write(tx_cur);
          tx_cur      = null;
          tx_in_frame = 1'b0;
        end
      end
      if (tx_pace_gbps == 0) begin
        credit = 0;
      end else begin
        credit += rate_mbytes(tx_pace_gbps);
        if (credit > BUS_BYTES * 1000) credit = BUS_BYTES * 1000;
      end
      tx_vif.tready <= (credit >= 0) && rng.chance(tx_ready_pct);
    end
  endtask

  protected task rx_loop();
    longint                                   credit = 0;
    int unsigned                              gap = 0;
    logic        [omr_tb_cfg_pkg::DATA_W-1:0] d;
    logic        [             BUS_BYTES-1:0] k;
    bit                                       last;
    forever begin
      @(posedge rx_vif.clk);
      // The beat driven on the previous edge is sampled on this one.
      if (rx_sampled != null) begin
        rx_sampled.last_cycle = core.cycle;
        rx_sampled.last_time  = $time;
        n_rx_frames++;
        info($sformatf("RX %s", rx_sampled.convert2string()), 3);
        rx_pub.write(rx_sampled);
        rx_sampled = null;
        rx_busy    = 1'b0;
      end
      if (rx_pace_gbps == 0) begin
        credit = 0;
      end else begin
        credit += rate_mbytes(rx_pace_gbps);
        if (credit > BUS_BYTES * 1000) credit = BUS_BYTES * 1000;
      end
      if (gap != 0) gap--;
      if (rx_cur == null && gap == 0 && rx_q.size() != 0 && credit >= 0) begin
        rx_cur = rx_q.pop_front();
        rx_pos = 0;
        if (rx_cur.data.size() == 0) rx_cur = null;
      end
      if (rx_cur != null && credit >= 0) begin
        d = '0;
        k = '0;
        for (int i = 0; i < BUS_BYTES; i++) begin
          if (rx_pos + i < rx_cur.data.size()) begin
            d[8*i+:8] = rx_cur.data[rx_pos+i];
            k[i]      = 1'b1;
          end
        end
        last = (rx_pos + BUS_BYTES >= rx_cur.data.size());
        if (rx_pos == 0) begin
          rx_cur.first_cycle = core.cycle + 1;
          rx_cur.first_time  = $time;
          rx_busy            = 1'b1;
        end
        credit -= longint'($countones(k)) * 1000;
        rx_vif.tvalid <= 1'b1;
        rx_vif.tdata  <= d;
        rx_vif.tkeep  <= k;
        rx_vif.tlast  <= last;
        rx_vif.tuser  <= last && rx_cur.mac_err;
        rx_pos += BUS_BYTES;
        if (last) begin
          credit -= longint'(ifg_bytes) * 1000;
          rx_sampled = rx_cur;
          rx_cur     = null;
          gap        = rx_gap_cycles + 1;
        end
      end else begin
        rx_vif.tvalid <= 1'b0;
        rx_vif.tlast  <= 1'b0;
        rx_vif.tuser  <= 1'b0;
      end
    end
  endtask

  virtual function void end_check();
    info($sformatf(
         "TX %0d frames (%0d aborted, %0d beats), RX %0d frames (%0d injected)",
         n_tx_frames,
         n_tx_aborted,
         n_tx_beats,
         n_rx_frames,
         n_rx_injected
         ));
    void'(check(tx_cur == null, "a TX frame was begun and not finished"));
  endfunction
endclass
