// Unit test of omr_obs_cnt, written from the Observability chapter, section Counters. Random
// events on the 256 event bits (phases of different densities, from none to every bit in every
// cycle), select writes of random counters to random events (as soon as the last one is done),
// snapshots at random times as soon as busy allows (right after a sweep included) and reads of
// snapshot words between them, resets under traffic. The model counts, per counter, the cycles
// in which its selected event bit is high: a select write counts the old bit up to the cycle
// before the write's sel_done and the new bit from that cycle; a snapshot in cycle t takes the
// counts of the cycles before t and restarts from cycle t. Checked: each snapshot word read against
// the model's snapshot (zero before the first snapshot after reset), each select read against
// the model's select, busy low within WORDS + 1 cycles of a snapshot, a select write done
// within WORDS + 1 cycles.
module omr_obs_cnt_tb;
  localparam int NCNT = 64;
  localparam int CNT_W = 48;
  localparam int NEV = 256;
  localparam int BANKS = 2;
  localparam int WORDS = NCNT / BANKS;
  localparam int CYCLES = 60000;
  localparam int MAX_CYCLES = 200000;

  `include "unit/common/omr_unit_tb.svh"

  logic             clk = 1'b0;
  logic             rst;
  logic [  NEV-1:0] ev;
  logic             sel_wr;
  logic [      5:0] sel_idx;
  logic [      7:0] sel_wdata;
  logic             sel_done;
  logic [      5:0] sel_rd_idx;
  logic [      7:0] sel_rdata;
  logic             snapshot;
  logic             busy;
  logic             rd_en;
  logic [      5:0] rd_idx;
  logic [CNT_W-1:0] rd_data;

  omr_obs_cnt #(
      .NCNT (NCNT),
      .CNT_W(CNT_W),
      .NEV  (NEV),
      .BANKS(BANKS)
  ) u_dut (
      .clk       (clk),
      .rst       (rst),
      .ev        (ev),
      .sel_wr    (sel_wr),
      .sel_idx   (sel_idx),
      .sel_wdata (sel_wdata),
      .sel_done  (sel_done),
      .sel_rd_idx(sel_rd_idx),
      .sel_rdata (sel_rdata),
      .snapshot  (snapshot),
      .busy      (busy),
      .rd_en     (rd_en),
      .rd_idx    (rd_idx),
      .rd_data   (rd_data)
  );

  always #5 clk = ~clk;

  int unsigned     cycle = 0;
  longint unsigned model_cnt        [NCNT];
  longint unsigned model_snap       [NCNT];
  int unsigned     model_sel        [NCNT];
  int unsigned     pct_ev = 50;
  int unsigned     pct_snap = 1;
  int unsigned     pct_sel = 5;
  int unsigned     phase_left = 0;
  int unsigned     busy_run = 0;
  int unsigned     snaps = 0;
  int unsigned     reads = 0;
  int unsigned     nonzero = 0;
  int unsigned     resets = 0;
  int unsigned     back_to_back = 0;
  int unsigned     sel_writes = 0;
  int unsigned     sel_wait = 0;
  bit              sel_pend = 1'b0;
  int unsigned     sel_pend_idx;
  int unsigned     sel_pend_val;
  bit              rd_pend = 1'b0;
  int unsigned     rd_pend_idx;
  bit              last_busy = 1'b0;

  // Stimulus between clock edges.
  always @(negedge clk) begin
    if (phase_left == 0) begin
      phase_left = tb_range(50, 3000);
      case (tb_range(
          0, 4
      ))
        0: pct_ev = 0;
        1: pct_ev = 100;
        default: pct_ev = tb_range(1, 99);
      endcase
      pct_snap = tb_range(0, 3);
      pct_sel  = tb_range(0, 20);
    end
    phase_left--;
    rst = (cycle < 3) || (cycle > 100 && tb_chance(1) && tb_range(0, 999) == 0);
    for (int i = 0; i < NEV; i++) ev[i] = tb_chance(pct_ev);
    snapshot   = 1'b0;
    rd_en      = 1'b0;
    rd_idx     = 6'(tb_rand());
    sel_rd_idx = 6'(tb_rand());
    sel_wr     = 1'b0;
    sel_idx    = 6'(tb_rand());
    sel_wdata  = 8'(tb_rand());
    if (!rst && !sel_pend && tb_range(0, 99) < pct_sel) sel_wr = 1'b1;
    if (!rst && !busy) begin
      if (tb_range(0, 99) < pct_snap || (last_busy && tb_chance(10))) begin
        snapshot = 1'b1;
        if (last_busy) back_to_back++;
      end else if (tb_chance(60)) begin
        rd_en = 1'b1;
      end
    end
    #1;
    if (!rst && sel_rdata !== 8'(model_sel[sel_rd_idx])) begin
      tb_fail($sformatf(
              "cycle %0d: select of counter %0d reads %0d, expected %0d",
              cycle,
              sel_rd_idx,
              sel_rdata,
              model_sel[sel_rd_idx]
              ));
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    // The word read in the previous cycle.
    if (rd_pend) begin
      if (rd_data !== CNT_W'(model_snap[rd_pend_idx])) begin
        tb_fail($sformatf(
                "cycle %0d: snapshot of counter %0d reads %0d, expected %0d",
                cycle,
                rd_pend_idx,
                rd_data,
                model_snap[rd_pend_idx]
                ));
      end
      reads++;
      if (model_snap[rd_pend_idx] != 0) nonzero++;
    end
    rd_pend = 1'b0;
    if (rst) begin
      foreach (model_cnt[i]) begin
        model_cnt[i]  = 0;
        model_snap[i] = 0;
        model_sel[i]  = 0;
      end
      resets++;
      busy_run = 0;
      sel_pend = 1'b0;
    end else begin
      if (busy) busy_run++;
      else busy_run = 0;
      if (busy_run > WORDS + 1) tb_fail($sformatf("cycle %0d: busy beyond WORDS + 1", cycle));
      if (rd_en) begin
        rd_pend     = 1'b1;
        rd_pend_idx = int'(rd_idx);
      end
      if (sel_done) begin
        if (!sel_pend) tb_fail($sformatf("cycle %0d: sel_done without a select write", cycle));
        model_sel[sel_pend_idx] = sel_pend_val;
        sel_pend                = 1'b0;
      end else if (sel_pend) begin
        sel_wait++;
        if (sel_wait > WORDS + 1) tb_fail($sformatf("cycle %0d: select write not done", cycle));
      end
      for (int i = 0; i < NCNT; i++) begin
        if (snapshot) begin
          model_snap[i] = model_cnt[i];
          model_cnt[i]  = longint'(ev[model_sel[i]]);
        end else begin
          model_cnt[i] += longint'(ev[model_sel[i]]);
        end
      end
      if (snapshot) snaps++;
      if (sel_wr) begin
        sel_pend     = 1'b1;
        sel_pend_idx = int'(sel_idx);
        sel_pend_val = int'(sel_wdata);
        sel_wait     = 0;
        sel_writes++;
      end
    end
    last_busy = busy;
  end

  initial begin
    tb_init_seed();
    rst       = 1'b1;
    ev        = '0;
    snapshot  = 1'b0;
    rd_en     = 1'b0;
    rd_idx    = '0;
    sel_wr    = 1'b0;
    sel_idx   = '0;
    sel_wdata = '0;
    while (cycle < CYCLES) @(posedge clk);
    if (snaps < 100 || reads < 5000 || nonzero < 1000 || back_to_back < 10 || sel_writes < 300)
    begin
      tb_fail($sformatf(
              "too little checked: %0d snapshots (%0d after a sweep), %0d reads (%0d nonzero), %s",
              snaps,
              back_to_back,
              reads,
              nonzero,
              $sformatf(
                  "%0d selects", sel_writes
              )
              ));
    end
    $display("%0d cycles: %0d snapshots (%0d right after a sweep), %0d reads (%0d nonzero)", cycle,
             snaps, back_to_back, reads, nonzero);
    $display("%0d select writes, %0d resets", sel_writes, resets);
    $display("TEST PASSED");
    $finish;
  end
endmodule
