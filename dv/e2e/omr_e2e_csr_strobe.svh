// omr_e2e_csr_strobe: AXI4-Lite byte strobes on register writes (Register map, access rules:
// "Byte strobes apply to register writes"). On both instances, before any queue exists, for RW
// registers of the unit blocks (scheduler QUANTUM0..3, QT_QID, QT_DATA; key unit ARG;
// completion unit CQ_NUM, CQ_BASE_LO, CQ_BASE_HI, VEC_CNT0, EQ_BASE_LO; RX parser KEY_0,
// HASH_CTRL; observability DBG_INDEX, TRC_QPN, TRC_QMASK) and one global register as a
// control (MAC_LO, 0x000000 to 0x000FFF): the reset value where the unit's chapter gives one,
// then per strobe pattern (each single byte, the low and the high half): a full write of V0, a
// read back of V0, a write of ~V0 under the strobes, and a read back in which only the strobed
// bytes changed. Only the named fields of each register's chapter are compared (the chapters
// do not say what other bits read); QT_QID's field is taken as a queue number of the
// configuration's QID_W bits (the chapter's [14:0] is QID_W at enclosure-100g; boot-25g keeps
// 7 bits). Every register is written back to its value before the test, then one Write
// on one connection runs (the scoreboard's checks, and the block still works).
class omr_e2e_csr_strobe extends omr_e2e_base;
  localparam bit [31:0] V0 = 32'h5AC3_3CA5;

  typedef struct {
    string     name;
    bit [23:0] addr;
    bit [31:0] mask;
    bit        has_reset;
    bit [31:0] reset_val;
  } reg_t;

  reg_t regs[$];

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  protected function void add(string n, bit [23:0] a, bit [31:0] m, bit hr = 1'b0,
                              bit [31:0] rv = 0);
    reg_t r;
    r.name      = n;
    r.addr      = a;
    r.mask      = m;
    r.has_reset = hr;
    r.reset_val = rv;
    regs.push_back(r);
  endfunction

  // The registers and their fields (each unit chapter's Registers table).
  protected function void build_list(int node);
    bit [31:0] defq = 32'(omr_tb_cfg_pkg::NUM_RAW - 1) << 16;
    bit [31:0] qid_mask = (32'd1 << omr_tb_cfg_pkg::QID_W) - 1;
    regs.delete();
    add("MAC_LO (global)", `OMR_RB_GLOBAL | 24'h030, 32'hFFFF_FFFF, 1'b1,
        env.node[node].fw.mac[31:0]);
    for (int c = 0; c < 4; c++)
    add($sformatf("scheduler QUANTUM%0d", c), `OMR_RB_SCHED | 24'(12'h010 + 12'(4 * c)),
        32'h00FF_FFFF, 1'b1, 32'd8192);
    add("scheduler QT_QID", `OMR_RB_SCHED | 24'h040, qid_mask, 1'b1, 0);
    add("scheduler QT_DATA", `OMR_RB_SCHED | 24'h044, 32'h0001_03FF, 1'b1, 0);
    add("key unit ARG", `OMR_RB_KTU | 24'h004, 32'h00FF_FFFF);
    add("completion unit CQ_NUM", `OMR_RB_CQ | 24'h004, 32'h0000_FFFF, 1'b1, 0);
    add("completion unit CQ_BASE_LO", `OMR_RB_CQ | 24'h008, 32'hFFFF_FFFF, 1'b1, 0);
    add("completion unit CQ_BASE_HI", `OMR_RB_CQ | 24'h00C, 32'h0000_FFFF, 1'b1, 0);
    add("completion unit VEC_CNT0", `OMR_RB_CQ | 24'h040, 32'h0000_FFFF, 1'b1, 1);
    add("completion unit EQ_BASE_LO", `OMR_RB_CQ | 24'h080, 32'hFFFF_FFFF, 1'b1, 0);
    add("RX parser KEY_0", `OMR_RB_RXP | 24'h400, 32'hFFFF_FFFF, 1'b1, 0);
    add("RX parser HASH_CTRL", `OMR_RB_RXP | 24'h440, 32'h0000_0003 | defq, 1'b1, 0);
    add("observability DBG_INDEX", `OMR_RB_OBS | 24'h504, 32'h00FF_FFFF, 1'b1, 0);
    add("observability TRC_QPN", `OMR_RB_OBS | 24'h608, 32'h00FF_FFFF);
    add("observability TRC_QMASK", `OMR_RB_OBS | 24'h60C, 32'h00FF_FFFF);
  endfunction

  static function bit [31:0] bytes_of(bit [3:0] strb);
    bit [31:0] m = 0;
    for (int k = 0; k < 4; k++) if (strb[k]) m[8*k+:8] = 8'hFF;
    return m;
  endfunction

  protected task wr_strb(int node, bit [23:0] a, bit [31:0] d, bit [3:0] s, string what);
    bit [1:0] resp;
    env.node[node].axil.write(a, d, s, resp);
    void'(check(
        resp == 2'b00,
        $sformatf(
            "%s %s: write 0x%08h strobes %04b answered %0d, OKAY expected",
            env.node[node].label,
            what,
            d,
            s,
            resp)
    ));
  endtask

  // Reads a register and compares its named fields (mask) with exp.
  protected task rd_exp(int node, bit [23:0] a, bit [31:0] mask, bit [31:0] exp, string what);
    bit [ 1:0] resp;
    bit [31:0] v;
    env.node[node].axil.read(a, v, resp);
    void'(check(
        resp == 2'b00 && (v & mask) == (exp & mask),
        $sformatf(
            "%s %s (0x%06h) reads 0x%08h (response %0d), fields 0x%08h expected 0x%08h",
            env.node[node].label,
            what,
            a,
            v,
            resp,
            mask,
            exp & mask)
    ));
  endtask

  protected task strobe_checks(int node);
    bit [ 3:0] pats [$] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011, 4'b1100};
    bit [31:0] prev;
    bit [ 1:0] resp;
    bit [31:0] exp;
    build_list(node);
    foreach (regs[i]) begin
      env.node[node].axil.read(regs[i].addr, prev, resp);
      void'(check(
          resp == 2'b00,
          $sformatf(
              "%s %s: read answered %0d", env.node[node].label, regs[i].name, resp)
      ));
      if (regs[i].has_reset)
        void'(check(
            prev == regs[i].reset_val,
            $sformatf(
                "%s %s reads 0x%08h before the test, expected 0x%08h",
                env.node[node].label,
                regs[i].name,
                prev,
                regs[i].reset_val)
        ));
      foreach (pats[p]) begin
        wr_strb(node, regs[i].addr, V0, 4'hF, regs[i].name);
        rd_exp(node, regs[i].addr, regs[i].mask, V0, {regs[i].name, " after a full write"});
        wr_strb(node, regs[i].addr, ~V0, pats[p], regs[i].name);
        exp = (V0 & ~bytes_of(pats[p])) | (~V0 & bytes_of(pats[p]));
        rd_exp(node, regs[i].addr, regs[i].mask, exp, $sformatf(
               "%s after a write of 0x%08h with strobes %04b", regs[i].name, ~V0, pats[p]));
      end
      wr_strb(node, regs[i].addr, prev, 4'hF, regs[i].name);
      rd_exp(node, regs[i].addr, regs[i].mask, prev, {regs[i].name, " restored"});
    end
  endtask

  virtual task body();
    omr_cq      cq;
    omr_wqe     w;
    omr_ref_msg m;
    env.wd.set_note("byte strobes of register writes");
    for (int i = 0; i < 2; i++) strobe_checks(i);
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 8, 1'b1, cq);
      make_cq(i, 1, 8, 1'b1, cq);
      make_regions(i, 1, 16384, 1, 65536);
    end
    connect(1, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    env.enable();
    w       = write_wqe(conns[0], 0, 1'b0, 3000, 2, 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post(conns[0], 0, w, 1'b0, m);
    ring(conns[0], 0);
    drain_traffic("a Write after the register checks");
    finish_e2e();
  endtask
endclass
