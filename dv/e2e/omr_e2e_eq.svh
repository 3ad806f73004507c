// omr_e2e_eq: the async event ring of one instance, set up as firmware does (DRAM structures,
// Async event ring; completion unit chapter, Registers: EQ_BASE, EQ_PI, EQ_CI, then EQ_CFG
// with the enable), so that every test reads the events its faults raise and no other.
class omr_e2e_eq;
  localparam bit [11:0] R_EQ_BASE_LO = 12'h080;
  localparam bit [11:0] R_EQ_BASE_HI = 12'h084;
  localparam bit [11:0] R_EQ_CFG = 12'h088;
  localparam bit [11:0] R_EQ_PI = 12'h08C;
  localparam bit [11:0] R_EQ_CI = 12'h090;

  longint unsigned base;
  int unsigned     log_n;
  int unsigned     vec;

  task setup(omr_fw_agent fw, int unsigned log_n, int unsigned vec);
    this.log_n = log_n;
    this.vec   = vec;
    base       = fw.dram.alloc(64'(1 << log_n) * `OMR_AEV_BYTES, 4096);
    fw.mem.fill(base, (1 << log_n) * `OMR_AEV_BYTES, 8'h00);
    fw.wr(`OMR_RB_CQ | 24'(R_EQ_BASE_LO), base[31:0]);
    fw.wr(`OMR_RB_CQ | 24'(R_EQ_BASE_HI), 32'(base[47:32]));
    fw.wr(`OMR_RB_CQ | 24'(R_EQ_PI), 0);
    fw.wr(`OMR_RB_CQ | 24'(R_EQ_CI), 0);
    fw.wr(`OMR_RB_CQ | 24'(R_EQ_CFG), 32'(log_n & 5'h1F) | (32'(vec & 3'h7) << 8) | (32'h1 << 16));
  endtask
endclass
