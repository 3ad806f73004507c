// omr_obs_cnt: the observability unit's 64 event counters of 48 bits, their selects and their
//   snapshots, with the counts and the snapshots in RAM.
// Function: counter i counts the cycles in which ev[sel[i]] is high. Every event bit has a
//   free-running EVC_W-bit event count (flops). A sweep visits one word of each of the BANKS
//   count RAMs per cycle (bank b, word w holds counter BANKS * w + b: its 48-bit count and the
//   event count it saw at its last visit), so each counter is visited once every WORDS cycles
//   and adds the events of its selected bit since its last visit: the event count now minus
//   the one it saw, modulo 2**EVC_W, which is above WORDS. A snapshot (one cycle) copies every
//   event count; the next WORDS visits write each counter's total at the snapshot to its
//   snapshot RAM word and restart its count from the events since the snapshot. The first
//   sweep after reset writes zero snapshots and the counts since reset. A select write waits
//   for its counter's visit: the old event is counted up to the visit, the new one from it.
// Latency: an event in ev's cycle t is in every snapshot taken after t and not in the one
//   taken in t (it counts after that snapshot's clear). A snapshot word read (rd_en) is on
//   rd_data in the next cycle. A select write is done (sel_done, within WORDS cycles) in the
//   cycle from which the new event bit is counted; the old one is counted up to the cycle
//   before.
// Handshakes: busy is high from reset or a snapshot until the last snapshot word of its sweep
//   is written (WORDS + 1 cycles); the caller issues a snapshot or a read only while busy is
//   low, and a select write only while none is waiting (omr_obs_cnt_chk asserts both).
// Hazards: a count word is read once every WORDS cycles and written the cycle after its read,
//   so a read never meets its own pending write; the snapshot RAMs are written only by the
//   sweep and read only while it is idle, so one port per bank serves both.
module omr_obs_cnt #(
    parameter integer NCNT  = 64,
    parameter integer CNT_W = 48,
    parameter integer NEV   = 256,
    parameter integer BANKS = 2
) (
    input  wire                    clk,         // clock
    input  wire                    rst,         // synchronous reset, active high
    input  wire [         NEV-1:0] ev,          // event bits of this cycle (registered bus)
    // select registers
    input  wire                    sel_wr,      // write counter sel_idx's select (pulse)
    input  wire [$clog2(NCNT)-1:0] sel_idx,     // that counter
    input  wire [ $clog2(NEV)-1:0] sel_wdata,   // the event bit it counts from its visit on
    output wire                    sel_done,    // the select write took effect (pulse)
    input  wire [$clog2(NCNT)-1:0] sel_rd_idx,  // counter whose select is read
    output wire [ $clog2(NEV)-1:0] sel_rdata,   // its select, in the same cycle
    // snapshot
    input  wire                    snapshot,    // copy all counters and clear them (while !busy)
    output wire                    busy,        // a sweep that writes snapshots is running
    input  wire                    rd_en,       // read a snapshot word (while !busy)
    input  wire [$clog2(NCNT)-1:0] rd_idx,      // counter whose snapshot is read
    output wire [       CNT_W-1:0] rd_data      // snapshot, the cycle after rd_en
);

  localparam integer WORDS = NCNT / BANKS;
  localparam integer PTR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam integer IDX_W = $clog2(NCNT);
  localparam integer SEL_W = $clog2(NEV);
  localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  // An event count changes at most once per cycle; a counter reads it at most WORDS cycles
  // apart, and a snapshot's copy at most WORDS cycles from the visits around it.
  localparam integer EVC_W = $clog2(WORDS) + 1;
  localparam integer WORD_W = EVC_W + CNT_W;

  generate
    if (BANKS < 1 || WORDS * BANKS != NCNT || WORDS < 4 || (1 << PTR_W) != WORDS || (1 << $clog2(
            BANKS
        )) != BANKS) begin : g_bad
      $error("omr_obs_cnt: BANKS and NCNT / BANKS must be powers of two, NCNT / BANKS >= 4");
    end
    if (CNT_W < EVC_W || CNT_W > 64 || NEV < 2 || (1 << SEL_W) != NEV) begin : g_bad_w
      $error("omr_obs_cnt: CNT_W must be EVC_W to 64 bits and NEV a power of two");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Event counts and their snapshot copy
  // ------------------------------------------------------------------------------------------
  reg [EVC_W-1:0] evc_reg[0:NEV-1];
  reg [EVC_W-1:0] sev_reg[0:NEV-1];

  genvar e;
  generate
    for (e = 0; e < NEV; e = e + 1) begin : g_ev
      always @(posedge clk) begin
        if (rst) evc_reg[e] <= {EVC_W{1'b0}};
        else evc_reg[e] <= evc_reg[e] + {{(EVC_W - 1) {1'b0}}, ev[e]};
      end
      // The copy holds the events of the cycles before the snapshot.
      always @(posedge clk) begin
        if (snapshot) sev_reg[e] <= evc_reg[e];
      end
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Sweep pointer and mode
  // ------------------------------------------------------------------------------------------
  reg [PTR_W-1:0] ptr_reg;
  reg             mode_reg;  // this cycle's visit writes a snapshot (or the reset values)
  reg             init_reg;  // the sweep after reset
  reg [PTR_W-1:0] left_reg;  // visits of the sweep after this one
  reg             mode_next;
  reg             init_next;
  reg [PTR_W-1:0] left_next;

  always @* begin
    mode_next = mode_reg;
    init_next = init_reg;
    left_next = left_reg;
    if (snapshot) begin
      mode_next = 1'b1;
      left_next = WORDS[PTR_W-1:0] - 1'b1;
    end else if (mode_reg) begin
      if (left_reg == {PTR_W{1'b0}}) begin
        mode_next = 1'b0;
        init_next = 1'b0;
      end else begin
        left_next = left_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ptr_reg  <= {PTR_W{1'b0}};
      mode_reg <= 1'b1;
      init_reg <= 1'b1;
      left_reg <= WORDS[PTR_W-1:0] - 1'b1;
    end else begin
      ptr_reg  <= ptr_reg + 1'b1;
      mode_reg <= mode_next;
      init_reg <= init_next;
      left_reg <= left_next;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Selects and the waiting select write
  // ------------------------------------------------------------------------------------------
  reg  [SEL_W-1:0] sel_reg                                                           [0:NCNT-1];
  reg              pend_reg;
  reg  [IDX_W-1:0] pend_idx_reg;
  reg  [SEL_W-1:0] pend_val_reg;
  reg  [EVC_W-1:0] pend_evc_reg;
  // The waiting write's counter is visited in this cycle: the old event is counted up to the
  // cycle before, the new one from this cycle on.
  wire             pend_take = pend_reg && (pend_idx_reg[IDX_W-1-:PTR_W] == ptr_reg);

  always @(posedge clk) begin
    if (rst) begin
      pend_reg <= 1'b0;
    end else begin
      if (sel_wr) pend_reg <= 1'b1;
      else if (pend_take) pend_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sel_wr) begin
      pend_idx_reg <= sel_idx;
      pend_val_reg <= sel_wdata;
    end
  end

  // The new event's count at the visit, from a register that holds while the write waits.
  always @(posedge clk) begin
    pend_evc_reg <= evc_reg[pend_val_reg];
  end

  genvar i;
  generate
    for (i = 0; i < NCNT; i = i + 1) begin : g_sel
      localparam integer IDX = i;
      always @(posedge clk) begin
        if (rst) begin
          sel_reg[i] <= {SEL_W{1'b0}};
        end else if (pend_take && pend_idx_reg == IDX[IDX_W-1:0]) begin
          sel_reg[i] <= pend_val_reg;
        end
      end
    end
  endgenerate

  assign sel_done  = pend_take;
  assign sel_rdata = sel_reg[sel_rd_idx];

  // ------------------------------------------------------------------------------------------
  // Visit: select and read in the pointer's cycle, add and write in the next
  // ------------------------------------------------------------------------------------------
  reg             s1_valid_reg;
  reg             s1_mode_reg;
  reg             s1_init_reg;
  reg [PTR_W-1:0] s1_ptr_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s1_mode_reg  <= 1'b0;
      s1_init_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= 1'b1;
      s1_mode_reg  <= mode_reg;
      s1_init_reg  <= init_reg;
    end
  end

  always @(posedge clk) begin
    s1_ptr_reg <= ptr_reg;
  end

  wire [BANKS*CNT_W-1:0] snap_rdata;
  wire [      BANKS-1:0] rd_bank;
  reg  [      BANKS-1:0] rd_bank_reg;
  wire [      PTR_W-1:0] rd_word = rd_idx[IDX_W-1-:PTR_W];

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam integer BANK = b;
      wire [ IDX_W-1:0] cnt_idx;
      wire [ SEL_W-1:0] cur_sel;
      wire              apply;
      reg  [ EVC_W-1:0] s1_evc_reg;
      reg  [ EVC_W-1:0] s1_sev_reg;
      reg               s1_apply_b_reg;
      wire [WORD_W-1:0] word_rdata;
      wire [ EVC_W-1:0] seen;
      wire [ CNT_W-1:0] cnt;
      wire [ EVC_W-1:0] d_new;
      wire [ EVC_W-1:0] d_old;
      wire [ EVC_W-1:0] seen_next;
      wire [ CNT_W-1:0] cnt_next;
      wire [ CNT_W-1:0] snap_wdata;
      wire              rd_here;

      if (BANKS > 1) begin : g_idx
        assign cnt_idx = {ptr_reg, BANK[BANK_W-1:0]};
        assign rd_here = rd_en && (rd_idx[BANK_W-1:0] == BANK[BANK_W-1:0]);
        assign apply   = pend_take && (pend_idx_reg[BANK_W-1:0] == BANK[BANK_W-1:0]);
      end else begin : g_idx1
        assign cnt_idx = ptr_reg;
        assign rd_here = rd_en;
        assign apply   = pend_take;
      end
      assign cur_sel = sel_reg[cnt_idx];

      always @(posedge clk) begin
        s1_evc_reg     <= evc_reg[cur_sel];
        s1_sev_reg     <= sev_reg[cur_sel];
        s1_apply_b_reg <= apply;
      end

      // A normal visit adds the events since the last one; a snapshot visit writes the total
      // at the snapshot and restarts from the events since; a select write's visit then sees
      // the new event's count.
      assign seen = word_rdata[CNT_W+:EVC_W];
      assign cnt = word_rdata[CNT_W-1:0];
      assign d_new = s1_init_reg ? s1_evc_reg : s1_evc_reg - s1_sev_reg;
      assign d_old = (s1_mode_reg ? s1_sev_reg : s1_evc_reg) - seen;
      assign seen_next = s1_apply_b_reg ? pend_evc_reg : s1_evc_reg;
      assign cnt_next   = s1_mode_reg ? {{(CNT_W - EVC_W) {1'b0}}, d_new} :
          cnt + {{(CNT_W - EVC_W) {1'b0}}, d_old};
      assign snap_wdata = s1_init_reg ? {CNT_W{1'b0}} : cnt + {{(CNT_W - EVC_W) {1'b0}}, d_old};

      omr_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(WORDS),
          .LANES(1),
          .HOLD (0)
      ) u_cnt_ram (
          .clk    (clk),
          .wr_en  (s1_valid_reg),
          .wr_mask(1'b1),
          .wr_addr(s1_ptr_reg),
          .wr_data({seen_next, cnt_next}),
          .rd_en  (1'b1),
          .rd_addr(ptr_reg),
          .rd_data(word_rdata)
      );

      omr_ram_1rw #(
          .WIDTH(CNT_W),
          .DEPTH(WORDS),
          .LANES(1),
          .HOLD (0)
      ) u_snap_ram (
          .clk  (clk),
          .en   (s1_mode_reg || rd_here),
          .we   (s1_mode_reg),
          .wmask(1'b1),
          .addr (s1_mode_reg ? s1_ptr_reg : rd_word),
          .wdata(snap_wdata),
          .rdata(snap_rdata[b*CNT_W+:CNT_W])
      );

      assign rd_bank[b] = rd_here;
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) rd_bank_reg <= rd_bank;
  end

  reg     [CNT_W-1:0] rd_mux;
  integer             k;
  always @* begin
    rd_mux = {CNT_W{1'b0}};
    for (k = 0; k < BANKS; k = k + 1) begin
      if (rd_bank_reg[k]) rd_mux = snap_rdata[k*CNT_W+:CNT_W];
    end
  end

  assign busy    = mode_reg || s1_mode_reg;
  assign rd_data = rd_mux;

endmodule
