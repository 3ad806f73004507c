// omr_axil_driver: AXI4-Lite manager on one instance's s_axil_* port. One access at a time
// (accesses from several threads are serialised). write() and read() return the response;
// write32() and read32() also count anything but OKAY as an error. An access that is not
// answered within `timeout` cycles is an error (response reported as 2'b11) and is abandoned.
// Each write records the core_clk cycle on which its address and data had both been taken
// (last_wr_cycle), the time a doorbell reached the instance.
class omr_axil_driver extends omr_component;
  virtual omr_axil_if vif;
  virtual omr_clk_if  core;
  int unsigned        timeout        = 5000;
  longint unsigned    last_wr_cycle;
  longint unsigned    n_writes;
  longint unsigned    n_reads;
  longint unsigned    n_bad_resp;
  protected bit       busy;

  function new(string name, omr_component parent, virtual omr_axil_if vif, virtual omr_clk_if core);
    super.new(name, parent);
    this.vif  = vif;
    this.core = core;
  endfunction

  task init();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endtask

  protected task lock();
    while (busy) @(posedge vif.clk);
    busy = 1'b1;
  endtask

  task write(bit [23:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp);
    bit          aw_done = 0;
    bit          w_done = 0;
    bit          stamped = 0;
    int unsigned n = 0;
    lock();
    @(posedge vif.clk);
    vif.awaddr  <= addr;
    vif.awvalid <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= strb;
    vif.wvalid  <= 1'b1;
    vif.bready  <= 1'b1;
    resp = 2'b11;
    forever begin
      @(posedge vif.clk);
      n++;
      if (aw_done && w_done && vif.bvalid && vif.bready) begin
        resp = vif.bresp;
        break;
      end
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        vif.wvalid <= 1'b0;
      end
      if (aw_done && w_done && !stamped) begin
        last_wr_cycle = core.cycle;
        stamped       = 1'b1;
      end
      if (n >= timeout) begin
        error(
            $sformatf(
            "write 0x%06h: no response in %0d cycles (aw %0d w %0d)", addr, timeout, aw_done, w_done
            ));
        break;
      end
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    n_writes++;
    busy = 1'b0;
  endtask

  task read(bit [23:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bit          ar_done = 0;
    int unsigned n = 0;
    lock();
    @(posedge vif.clk);
    vif.araddr  <= addr;
    vif.arvalid <= 1'b1;
    vif.rready  <= 1'b1;
    resp = 2'b11;
    data = '0;
    forever begin
      @(posedge vif.clk);
      n++;
      if (ar_done && vif.rvalid && vif.rready) begin
        resp = vif.rresp;
        data = vif.rdata;
        break;
      end
      if (vif.arvalid && vif.arready) begin
        ar_done = 1'b1;
        vif.arvalid <= 1'b0;
      end
      if (n >= timeout) begin
        error($sformatf("read 0x%06h: no response in %0d cycles (ar %0d)", addr, timeout, ar_done));
        break;
      end
    end
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    n_reads++;
    busy = 1'b0;
  endtask

  task write32(bit [23:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, 4'hF, resp);
    info($sformatf("write 0x%06h = 0x%08h: response %0d", addr, data, resp), 4);
    if (resp != 2'b00) begin
      n_bad_resp++;
      error($sformatf("write 0x%06h = 0x%08h: response %0d", addr, data, resp));
    end
  endtask

  task read32(bit [23:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    info($sformatf("read 0x%06h = 0x%08h: response %0d", addr, data, resp), 4);
    if (resp != 2'b00) begin
      n_bad_resp++;
      error($sformatf("read 0x%06h: response %0d", addr, resp));
    end
  endtask
endclass
