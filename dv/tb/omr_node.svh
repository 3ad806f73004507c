// omr_node: everything the environment attaches to one instance: its memory model, MAC model,
// AXI4-Lite driver and firmware agent, its resets and its pcap dump of TX frames.
// Instance 0 is "A", instance 1 is "B".
class omr_node extends omr_component;
  int index;
  string label;
  omr_axi_mem mem;
  omr_mac_model mac;
  omr_axil_driver axil;
  omr_fw_agent fw;
  virtual omr_rst_if rst_vif;
  virtual omr_clk_if core;
  omr_pcap_writer pcap;
  string pcap_path;
  int unsigned pcap_aborted[$];  // dump indices of aborted frames
  int unsigned cfg_qps;  // QPs and aborted frames in the cfg file
  int unsigned cfg_aborted;
  // AXI4 bursts by the firmware structure they touched: count and first and last cycle.
  longint unsigned traffic_n[string];
  longint unsigned traffic_first[string];
  longint unsigned traffic_last[string];

  function new(string name, omr_component parent, int index, omr_axi_mem::vif_t axi_vif,
               virtual omr_axil_if axil_vif, omr_mac_model::vif_t tx_vif,
               omr_mac_model::vif_t rx_vif, virtual omr_rst_if rst_vif, virtual omr_clk_if core);
    super.new(name, parent);
    this.index   = index;
    this.label   = (index == 0) ? "A" : "B";
    this.rst_vif = rst_vif;
    this.core    = core;
    mem          = new("mem", this, axi_vif);
    mac          = new("mac", this, index, tx_vif, rx_vif, core);
    axil         = new("axil", this, axil_vif, core);
    fw           = new("fw", this, index, axil, mem, core);
    // Node addresses: locally administered MACs 02:00:00:00:00:0<n+1>, IPs 10.0.0.<n+1>.
    fw.mac       = 48'h02_00_00_00_00_01 + 48'(index);
    fw.ip        = 32'h0A00_0001 + 32'(index);
  endfunction

  // Opens the pcap dump (called by the environment once the path is known).
  function void open_pcap(string path);
    pcap_path = path;
    pcap      = new(path);
  endfunction

  virtual task run();
    omr_channel #(omr_frame)     tx_ch = mac.tx_pub.subscribe({full_name(), ".pcap"});
    omr_channel #(omr_axi_burst) rd_ch = mem.rd_pub.subscribe({full_name(), ".rd"});
    omr_channel #(omr_axi_burst) wr_ch = mem.wr_pub.subscribe({full_name(), ".wr"});
    omr_frame                    f;
    omr_axi_burst                b;
    axil.init();
    fork
      mem.run();
      mac.run();
      forever begin
        tx_ch.get(f);
        if (pcap != null) begin
          if (f.aborted) pcap_aborted.push_back(pcap.n_frames);
          pcap.write(f);
        end
      end
      // Keeps the dump's configuration file current, so that the dump of a run that stops
      // early (watchdog, $fatal) can still be checked.
      forever begin
        repeat (1000) @(posedge core.clk);
        if (fw.qps.size() != cfg_qps || pcap_aborted.size() != cfg_aborted) write_pcap_cfg();
      end
      forever begin
        rd_ch.get(b);
        count_traffic({"read ", fw.classify(b.addr)}, b.accept_cycle);
      end
      forever begin
        wr_ch.get(b);
        count_traffic({"write ", fw.classify(b.addr)}, b.accept_cycle);
      end
    join
  endtask

  protected function void count_traffic(string what, longint unsigned cyc);
    if (!traffic_n.exists(what)) begin
      traffic_n[what]     = 0;
      traffic_first[what] = cyc;
    end
    traffic_n[what]++;
    traffic_last[what] = cyc;
  endfunction

  function void print_traffic();
    foreach (traffic_n[w])
    info($sformatf(
         "  %-28s %6d bursts, cycles %0d..%0d", w, traffic_n[w], traffic_first[w], traffic_last[w]
         ));
  endfunction

  // Both resets asserted for `cycles` cycles of each clock, released synchronously. The
  // default holds them together for more than 32 cycles of the slower clock (Integration guide,
  // Clocks and resets: power-up).
  task reset(int unsigned cycles = 48);
    axil.init();
    rst_vif.core_rst <= 1'b1;
    rst_vif.mac_rst  <= 1'b1;
    fork
      begin
        repeat (cycles) @(posedge rst_vif.core_clk);
        rst_vif.core_rst <= 1'b0;
      end
      begin
        repeat (cycles) @(posedge rst_vif.mac_clk);
        rst_vif.mac_rst <= 1'b0;
      end
    join
  endtask

  // Writes the configuration the pcap check needs beside the dump: the node's addresses and,
  // per QP, the fields its frames carry (Transport format, Frame).
  function void write_pcap_cfg();
    int fd;
    if (pcap_path == "") return;
    cfg_qps     = fw.qps.size();
    cfg_aborted = pcap_aborted.size();
    fd          = $fopen({pcap_path, ".cfg"}, "w");
    if (fd == 0) begin
      error({"cannot write ", pcap_path, ".cfg"});
      return;
    end
    $fwrite(fd, "node %s mac=0x%012h ip=0x%08h udp_port=0x%04h ttl=%0d data_bytes=%0d\n", label,
            fw.mac, fw.ip, fw.udp_port, fw.ttl, omr_tb_cfg_pkg::KEEP_W);
    foreach (fw.qps[q]) begin
      $fwrite(fd, "qp qid=%0d rqpn=%0d rmac=0x%012h rip=0x%08h sport=0x%04h ", fw.qps[q].qid,
              fw.qps[q].rqpn, fw.qps[q].rmac, fw.qps[q].rip, fw.qps[q].udp_sport);
      $fwrite(fd, "tos=0x%02h vlan=%0d vid=%0d pcp=%0d mtu=%0d\n", fw.qps[q].tos,
              fw.qps[q].vlan_en, fw.qps[q].vlan_vid, fw.qps[q].vlan_pcp, fw.qps[q].mtu());
    end
    foreach (pcap_aborted[k]) $fwrite(fd, "aborted %0d\n", pcap_aborted[k]);
    $fclose(fd);
  endfunction

  virtual function void end_check();
    mem.end_check();
    mac.end_check();
    void'(check(
        axil.n_bad_resp == 0,
        $sformatf(
            "%0d AXI4-Lite accesses answered with an error", axil.n_bad_resp)
    ));
    if (pcap != null) pcap.close();
    write_pcap_cfg();
  endfunction
endclass
