// ktu_reg_driver: the key unit's register bus (Unit interfaces, Register bus): one access at a
// time, a one-cycle valid pulse, answered by an ack pulse within 64 cycles. Used for the
// invalidate commands of the key unit chapter (Registers: ARG, then CMD).
class ktu_reg_driver extends omr_component;
  vif_t vif;

  function new(string name, omr_component parent, vif_t vif);
    super.new(name, parent);
    this.vif = vif;
  endfunction

  task init();
    vif.reg_valid <= 1'b0;
    vif.reg_we    <= 1'b0;
    vif.reg_addr  <= '0;
    vif.reg_wdata <= '0;
    vif.reg_wstrb <= '0;
  endtask

  task write(bit [11:0] addr, bit [31:0] data);
    int n;
    @(posedge vif.clk);
    vif.reg_valid <= 1'b1;
    vif.reg_we    <= 1'b1;
    vif.reg_addr  <= addr;
    vif.reg_wdata <= data;
    vif.reg_wstrb <= 4'hF;
    @(posedge vif.clk);
    vif.reg_valid <= 1'b0;
    vif.reg_we    <= 1'b0;
    n = 0;
    while (vif.reg_ack !== 1'b1 && n < REG_ACK_LIMIT) begin
      @(posedge vif.clk);
      n++;
    end
    void'(check(
        vif.reg_ack === 1'b1,
        $sformatf(
            "register write %03h: no ack within %0d cycles", addr, REG_ACK_LIMIT)
    ));
    void'(check(vif.reg_err !== 1'b1, $sformatf("register write %03h: err", addr)));
  endtask

  task command(bit [2:0] cmd, int unsigned arg);
    write(REG_ARG, arg);
    write(REG_CMD, {29'b0, cmd});
  endtask
endclass
