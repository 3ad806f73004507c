// omr_async_fifo: Gray-pointer asynchronous frame FIFO between wr_clk and rd_clk.
// Function: DEPTH entries written on wr_clk, read on rd_clk: data in an omr_ram_2clk (macros
//   with OMR_ASAP7 above its flop threshold), {abort, last} in flops.
//   COMMIT = 1: store and forward; the read side sees a frame once its last beat is written
//   (a Gray frame count crosses); the writer obeys s_ready; a frame holds at most DEPTH beats.
//   COMMIT = 0: streaming; beats cross as written (the Gray write pointer crosses); the writer
//   has no ready. A frame that finds no room pulses wr_overflow, ends with an abort beat
//   (m_last = m_abort = 1; one entry is kept for it) and has the rest of its beats dropped.
// Reset: either side may be reset while the other runs. A four-phase flush handshake (req from
//   the write side; rreq, ack from the read side) clears both pointers while the other side
//   ignores them. A read side inside a frame ends it with an abort beat. WR_RST_FRAMING = 1:
//   the writer is reset with the write side, so wr_rst clears the writer's framing. 0: the
//   writer runs through every reset; the framing is kept and the rest of an open frame is
//   dropped; only both resets high together for more than JOINT_FULL write cycles (power-up)
//   clear it.
// Latency: about STAGES+2 cycles of rd_clk from the write (of the last beat, COMMIT = 1) to
//   m_valid. Handshakes: s_ and m_ are valid/ready channels; m_valid, m_last, m_abort and
//   s_ready are registers, m_data the RAM's read port. m_data is undefined with m_abort = 1.
module omr_async_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 16,
    parameter COMMIT = 1,
    parameter STAGES = 2,
    parameter WR_RST_FRAMING = 0
) (
    // write side, wr_clk domain
    input  wire             wr_clk,       // write clock
    input  wire             wr_rst,       // write-side synchronous reset, active high
    input  wire             s_valid,      // beat offered
    output wire             s_ready,      // COMMIT = 1: beat taken; COMMIT = 0: room, advisory
    input  wire [WIDTH-1:0] s_data,       // beat data
    input  wire             s_last,       // last beat of a frame
    output wire             wr_overflow,  // pulse: beats of a frame were dropped
    // read side, rd_clk domain
    input  wire             rd_clk,       // read clock
    input  wire             rd_rst,       // read-side synchronous reset, active high
    output wire             m_valid,      // beat valid
    input  wire             m_ready,      // beat taken
    output wire [WIDTH-1:0] m_data,       // beat data
    output wire             m_last,       // last beat of a frame
    output wire             m_abort       // frame aborted (with m_last)
);

  localparam AW = $clog2(DEPTH);
  localparam PW = AW + 1;
  // COMMIT = 0: abort beats owed to overflowed frames while no entry is free. At the maximum,
  // further overflowed frames share the last owed abort beat (wr_overflow still pulses).
  localparam PEND_W = 16;
  localparam [PEND_W-1:0] PEND_MAX = {PEND_W{1'b1}};
  // WR_RST_FRAMING = 0: a joint reset seen by the write side for more than JOINT_FULL cycles is
  // a full reset (power-up); a shorter overlap keeps the writer's framing.
  localparam JOINT_FULL = 16;

  // Write-side states.
  localparam [2:0] W_WAIT0 = 3'd0;  // after reset: wait for ack low before requesting
  localparam [2:0] W_REQ = 3'd1;  // req high, wait for ack high, then clear pointers
  localparam [2:0] W_REL = 3'd2;  // pointers cleared, req still high for one cycle
  localparam [2:0] W_WAITLOW = 3'd3;  // req low, running, wait for ack low
  localparam [2:0] W_RUN = 3'd4;  // running

  // Read-side states.
  localparam [2:0] R_REQ = 3'd0;  // after reset: rreq high, wait for req high
  localparam [2:0] R_TERM = 3'd1;  // flush requested: drain the output, end an open frame
  localparam [2:0] R_CLR = 3'd2;  // pointers cleared, ack rises next
  localparam [2:0] R_ACK = 3'd3;  // ack high, wait for req low
  localparam [2:0] R_RUN = 3'd4;  // running

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("omr_async_fifo: WIDTH must be at least 1");
    end
    if (DEPTH < 4 || (1 << AW) != DEPTH) begin : g_bad_depth
      $error("omr_async_fifo: DEPTH must be a power of two, at least 4");
    end
    if (COMMIT != 0 && COMMIT != 1) begin : g_bad_commit
      $error("omr_async_fifo: COMMIT must be 0 or 1");
    end
    if (STAGES < 2) begin : g_bad_stages
      $error("omr_async_fifo: STAGES must be at least 2");
    end
    if (WR_RST_FRAMING != 0 && WR_RST_FRAMING != 1) begin : g_bad_framing
      $error("omr_async_fifo: WR_RST_FRAMING must be 0 or 1");
    end
  endgenerate

  // Storage: written on wr_clk, read on rd_clk. An entry is read only after the Gray value
  // that publishes it has crossed, at least STAGES rd_clk cycles after it was written, and it
  // is written again only after the read pointer that frees it has crossed back. The data
  // sits in a two-clock RAM whose registered read port is the output data register; the
  // {abort, last} flags stay in flops, read as the entry is loaded, for the frame count.
  reg  [       1:0] flag_reg        [0:DEPTH-1];

  // ---------------------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------------------
  reg  [       2:0] w_state_reg;
  reg  [       2:0] w_state_next;
  reg               w_req_reg;
  reg               w_live_reg;
  reg  [    PW-1:0] wr_bin_reg;
  reg  [    PW-1:0] wr_bin_next;
  reg  [    PW-1:0] wr_gray_reg;
  reg  [    PW-1:0] wfrm_bin_reg;
  reg  [    PW-1:0] wfrm_bin_next;
  reg  [    PW-1:0] wfrm_gray_reg;
  reg  [    PW-1:0] rd_sync_bin_reg;
  reg               w_open_reg;
  reg               w_open_next;
  reg               w_in_frame_reg;
  reg               w_in_frame_next;
  reg  [PEND_W-1:0] w_pend_reg;
  reg  [PEND_W-1:0] w_pend_next;
  reg               w_ready_reg;
  reg               w_ready_next;
  reg               w_ovf_reg;
  reg               w_ovf_next;
  reg               w_write_data;
  reg               w_abort_new;
  reg               w_write_abort;
  reg               w_clear;

  wire              ack_w_sync;
  wire              rreq_w_sync;
  wire              rrst_w_sync;
  wire [    PW-1:0] rd_gray_w_sync;
  wire              w_normal;
  wire              w_beat;
  wire              w_write;
  wire              w_discard;
  wire              w_discard_next;
  wire              w_joint_rst;
  wire              w_full_rst;
  wire              w_flush_start;
  wire              w_room1;
  wire              w_room2;
  wire [    PW-1:0] w_count;
  wire [    PW-1:0] w_count_next;
  wire [    PW-1:0] rd_sync_bin;

  assign w_normal      = (w_state_reg == W_RUN) || (w_state_reg == W_WAITLOW);
  // A transfer at the s_ channel: COMMIT = 1 needs s_ready; COMMIT = 0 takes every valid beat.
  // It counts in reset too: s_ready may be high in the first cycle of wr_rst.
  assign w_beat        = s_valid && ((COMMIT == 0) || w_ready_reg);
  // Entries in use as seen from the write side: never below the true count.
  assign w_count       = wr_bin_reg - rd_sync_bin_reg;
  assign w_room1       = (w_count != DEPTH[PW-1:0]);
  assign w_room2       = (w_count < DEPTH[PW-1:0] - 1'b1);
  // Inside a frame whose beats are not written: the rest of it is dropped up to its last beat.
  assign w_discard     = w_open_reg && !w_in_frame_reg;
  // Both resets at once: the write side sees the read side's reset while its own is high.
  assign w_joint_rst   = wr_rst && rrst_w_sync;
  // The last running cycle before a flush requested by the read side.
  assign w_flush_start = (w_state_reg == W_RUN) && rreq_w_sync && !wr_rst;
  // Gray to binary: bit k is the XOR of Gray bits k and above.
  genvar gk;
  generate
    for (gk = 0; gk < PW; gk = gk + 1) begin : g_gray2bin
      assign rd_sync_bin[gk] = ^rd_gray_w_sync[PW-1:gk];
    end
  endgenerate

  // Write-side state machine.
  always @* begin
    w_state_next = w_state_reg;
    w_clear      = 1'b0;
    case (w_state_reg)
      W_WAIT0: begin
        if (!ack_w_sync) begin
          w_state_next = W_REQ;
        end
      end
      W_REQ: begin
        // ack high: the read side has cleared its pointers and ignores ours.
        if (ack_w_sync) begin
          w_state_next = W_REL;
          w_clear      = 1'b1;
        end
      end
      W_REL: begin
        // One cycle between the pointer clear and the fall of req, so that the read side
        // samples cleared pointers no later than it samples req low.
        w_state_next = W_WAITLOW;
      end
      W_WAITLOW: begin
        if (!ack_w_sync) begin
          w_state_next = W_RUN;
        end
      end
      default: begin
        if (rreq_w_sync) begin
          w_state_next = W_REQ;
        end
      end
    endcase
  end

  // Joint-reset history: one bit per write cycle, the newest in bit 0. Not reset: it fills
  // with ones whatever it held at power-up, so a power-up reset of that length always counts.
  reg [JOINT_FULL-1:0] w_joint_hist_reg;

  always @(posedge wr_clk) begin
    w_joint_hist_reg <= {w_joint_hist_reg[JOINT_FULL-2:0], w_joint_rst};
  end

  // A full reset: a joint reset held in this cycle and the JOINT_FULL cycles before it.
  assign w_full_rst = w_joint_rst && (&w_joint_hist_reg);

  // The writer's framing: inside a frame after a beat without s_last. WR_RST_FRAMING = 1: the
  // writer is reset with the write side and starts a new frame after wr_rst, so wr_rst clears
  // it. 0: it is held through every reset of either side or both, so that the rest of the
  // frame the writer was inside, which it may go on with after the reset, is dropped and never
  // written as a frame. Only a full reset (a joint reset past JOINT_FULL cycles: power-up, when
  // the writer is reset too) clears it, which also defines it after power-up.
  always @* begin
    w_open_next = w_open_reg;
    if (w_full_rst || ((WR_RST_FRAMING != 0) && wr_rst)) begin
      w_open_next = 1'b0;
    end else if (w_beat) begin
      w_open_next = !s_last;
    end
  end

  // Write datapath decisions for the beat of this cycle. Nothing is written during wr_rst.
  always @* begin
    w_write_data    = 1'b0;
    w_abort_new     = 1'b0;
    w_in_frame_next = w_in_frame_reg;
    w_ovf_next      = 1'b0;
    if (w_beat && !wr_rst) begin
      if (w_discard) begin
        // Rest of a frame cut by an overflow or a flush, or open at a reset of the write side.
      end else if (!w_normal) begin
        // Flush in progress (w_in_frame is clear): a frame's first beat has no place, and the
        // frame is dropped. Its abort beat is owed and written after the flush. COMMIT = 1
        // never gets here (s_ready low).
        w_ovf_next  = 1'b1;
        w_abort_new = 1'b1;
      end else if (COMMIT != 0) begin
        w_write_data    = 1'b1;
        w_in_frame_next = !s_last;
      end else if ((w_in_frame_reg || (w_pend_reg == {PEND_W{1'b0}})) &&
                   (s_last ? w_room1 : w_room2)) begin
        // A non-last beat leaves the entry kept for an abort beat; a last beat may take it. A
        // frame starts only after every owed abort beat, so that frames stay in order.
        w_write_data    = 1'b1;
        w_in_frame_next = !s_last;
      end else begin
        // No room, or abort beats are owed: the frame ends with an abort beat, the rest of it
        // is dropped. Inside a frame an entry is always free, so its abort beat is written now.
        w_ovf_next      = 1'b1;
        w_abort_new     = 1'b1;
        w_in_frame_next = 1'b0;
      end
    end
    // A flush requested by the read side while a frame is written: drop the rest of it. With
    // COMMIT = 0 its abort beat is owed and written after the flush.
    if (w_flush_start && w_in_frame_next) begin
      w_in_frame_next = 1'b0;
      w_ovf_next      = (COMMIT == 0);
      w_abort_new     = (COMMIT == 0);
    end
  end

  // Abort beats (COMMIT = 0): one is written in a cycle that writes no data beat while one is
  // owed (from earlier cycles or this one) and an entry is free. None is written while the
  // pointers are frozen by a flush, nor in the cycle a flush starts (the flush would discard
  // it): owed abort beats outlast a flush, and only wr_rst clears them.
  always @* begin
    w_write_abort = (w_abort_new || (w_pend_reg != {PEND_W{1'b0}})) && !w_write_data &&
        w_room1 && w_normal && !w_flush_start && !wr_rst;
  end

  always @* begin
    w_pend_next = w_pend_reg;
    if (w_abort_new && !w_write_abort) begin
      if (w_pend_reg != PEND_MAX) begin
        w_pend_next = w_pend_reg + 1'b1;
      end
    end else if (!w_abort_new && w_write_abort) begin
      w_pend_next = w_pend_reg - 1'b1;
    end
  end

  assign w_write = w_write_data || w_write_abort;

  always @* begin
    wr_bin_next   = wr_bin_reg;
    wfrm_bin_next = wfrm_bin_reg;
    if (w_clear) begin
      wr_bin_next   = {PW{1'b0}};
      wfrm_bin_next = {PW{1'b0}};
    end else if (w_write) begin
      wr_bin_next = wr_bin_reg + 1'b1;
      if (s_last || w_write_abort) begin
        wfrm_bin_next = wfrm_bin_reg + 1'b1;
      end
    end
  end

  // COMMIT = 1: ready when running with room for one more beat, or while dropping a frame.
  // COMMIT = 0: a non-last beat would be written.
  assign w_count_next   = wr_bin_next - rd_sync_bin;
  assign w_discard_next = w_open_next && !w_in_frame_next;
  always @* begin
    w_ready_next = w_discard_next ||
        (((w_state_next == W_RUN) || (w_state_next == W_WAITLOW)) &&
         ((COMMIT != 0) ? (w_count_next != DEPTH[PW-1:0]) :
                          ((w_count_next < DEPTH[PW-1:0] - 1'b1) &&
                           (w_pend_next == {PEND_W{1'b0}}))));
  end

  always @(posedge wr_clk) begin
    if (wr_rst) begin
      w_state_reg    <= W_WAIT0;
      w_req_reg      <= 1'b0;
      w_live_reg     <= 1'b0;
      w_in_frame_reg <= 1'b0;
      w_pend_reg     <= {PEND_W{1'b0}};
      w_ready_reg    <= 1'b0;
      w_ovf_reg      <= 1'b0;
    end else begin
      w_state_reg <= w_state_next;
      w_req_reg <= (w_state_next == W_REQ) || (w_state_next == W_REL);
      // live: the pointers were cleared in the current handshake and are in use. It rises
      // one cycle before req falls, so the read side never sees req low with a stale live.
      w_live_reg     <= (w_state_next == W_REL) || (w_state_next == W_WAITLOW) ||
          (w_state_next == W_RUN);
      w_in_frame_reg <= w_in_frame_next;
      w_pend_reg <= w_pend_next;
      w_ready_reg <= w_ready_next;
      w_ovf_reg <= w_ovf_next;
    end
  end

  // The writer's framing is not reset by wr_rst with WR_RST_FRAMING = 0 (see w_open_next): a
  // full reset defines it.
  always @(posedge wr_clk) begin
    w_open_reg <= w_open_next;
  end

  // Pointers are not reset by wr_rst: they are frozen while a flush is pending and cleared
  // by the handshake, so the read side never sees them jump while it uses them.
  // While wr_rst is high they hold (the enable is !wr_rst) and no entry is written.
  always @(posedge wr_clk) begin
    if (!wr_rst) begin
      wr_bin_reg    <= wr_bin_next;
      wr_gray_reg   <= wr_bin_next ^ (wr_bin_next >> 1);
      wfrm_bin_reg  <= wfrm_bin_next;
      wfrm_gray_reg <= wfrm_bin_next ^ (wfrm_bin_next >> 1);
    end
  end

  always @(posedge wr_clk) begin
    rd_sync_bin_reg <= rd_sync_bin;
  end

  always @(posedge wr_clk) begin
    if (w_write) begin
      flag_reg[wr_bin_reg[AW-1:0]] <= {w_write_abort, s_last || w_write_abort};
    end
  end

  assign s_ready     = w_ready_reg;
  assign wr_overflow = w_ovf_reg;

  // ---------------------------------------------------------------------------------------
  // Crossings: every signal is a flop output in its source domain and passes through omr_sync.
  // ---------------------------------------------------------------------------------------
  wire          req_r_sync;
  wire          live_r_sync;
  wire [PW-1:0] pub_r_sync;
  wire [PW-1:0] pub_gray;
  reg           r_rreq_reg;
  reg           r_ack_reg;
  reg           r_rst_reg;
  reg  [PW-1:0] rd_gray_reg;

  // COMMIT = 1 publishes the frame count (one step per committed frame, at most one per
  // cycle); COMMIT = 0 publishes the write pointer.
  assign pub_gray = (COMMIT != 0) ? wfrm_gray_reg : wr_gray_reg;

  omr_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync_req (
      .clk(rd_clk),
      .rst(rd_rst),
      .d  (w_req_reg),
      .q  (req_r_sync)
  );

  omr_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync_live (
      .clk(rd_clk),
      .rst(rd_rst),
      .d  (w_live_reg),
      .q  (live_r_sync)
  );

  omr_sync #(
      .WIDTH (PW),
      .STAGES(STAGES)
  ) u_sync_pub (
      .clk(rd_clk),
      .rst(rd_rst),
      .d  (pub_gray),
      .q  (pub_r_sync)
  );

  // ack resets to 1 on the write side: after wr_rst the write side waits until it has seen
  // the real ack low, so a stale ack from an earlier handshake is never taken as an answer.
  omr_sync #(
      .WIDTH  (1),
      .STAGES (STAGES),
      .RST_VAL(1'b1)
  ) u_sync_ack (
      .clk(wr_clk),
      .rst(wr_rst),
      .d  (r_ack_reg),
      .q  (ack_w_sync)
  );

  omr_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync_rreq (
      .clk(wr_clk),
      .rst(wr_rst),
      .d  (r_rreq_reg),
      .q  (rreq_w_sync)
  );

  // Not reset by wr_rst: the write side must see rd_rst while its own reset is high. Its
  // output depends only on r_rst_reg after STAGES cycles of wr_clk.
  omr_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync_rrst (
      .clk(wr_clk),
      .rst(1'b0),
      .d  (r_rst_reg),
      .q  (rrst_w_sync)
  );

  omr_sync #(
      .WIDTH (PW),
      .STAGES(STAGES)
  ) u_sync_rd (
      .clk(wr_clk),
      .rst(wr_rst),
      .d  (rd_gray_reg),
      .q  (rd_gray_w_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------------------
  reg  [      2:0] r_state_reg;
  reg  [      2:0] r_state_next;
  reg  [   PW-1:0] rd_bin_reg;
  reg  [   PW-1:0] rd_bin_next;
  reg  [   PW-1:0] rfrm_bin_reg;
  reg  [   PW-1:0] rfrm_bin_next;
  reg  [   PW-1:0] rfrm_gray_reg;
  reg              out_valid_reg;
  reg              out_valid_next;
  reg              out_last_reg;
  reg              out_abort_reg;
  reg              r_in_frame_reg;
  reg              r_in_frame_next;
  reg              r_clear;
  reg              r_load;
  reg              r_load_term;

  wire             out_fire;
  wire             out_free;
  wire             r_avail;
  wire [      1:0] r_flags;
  wire [WIDTH-1:0] out_data;

  assign out_fire = out_valid_reg && m_ready;
  assign out_free = !out_valid_reg || m_ready;
  assign r_avail  = (COMMIT != 0) ? (pub_r_sync != rfrm_gray_reg) : (pub_r_sync != rd_gray_reg);
  assign r_flags  = flag_reg[rd_bin_reg[AW-1:0]];

  // Open frame at the m_ interface after this cycle's transfer.
  always @* begin
    r_in_frame_next = r_in_frame_reg;
    if (out_fire) begin
      r_in_frame_next = !out_last_reg;
    end
  end

  // Read-side state machine and output loading.
  always @* begin
    r_state_next = r_state_reg;
    r_clear      = 1'b0;
    r_load       = 1'b0;
    r_load_term  = 1'b0;
    case (r_state_reg)
      R_REQ: begin
        if (req_r_sync) begin
          r_state_next = R_CLR;
          r_clear      = 1'b1;
        end
      end
      R_TERM: begin
        // The beat held in the output register still leaves; an open frame then gets an
        // abort beat in the next cycle, so the frame has no gap.
        if (out_free) begin
          if (r_in_frame_next) begin
            r_load_term = 1'b1;
          end else begin
            r_state_next = R_CLR;
            r_clear      = 1'b1;
          end
        end
      end
      R_CLR: begin
        r_state_next = R_ACK;
      end
      R_ACK: begin
        // req low with live: the write side cleared its pointers in this handshake. req low
        // without live: the write side was reset before it cleared; start over.
        if (!req_r_sync) begin
          r_state_next = live_r_sync ? R_RUN : R_REQ;
        end
      end
      default: begin
        // A flush request is handled as in R_TERM from its first cycle, so that a beat
        // leaving now is followed by the abort beat without a gap.
        if (req_r_sync) begin
          r_state_next = R_TERM;
          if (out_free) begin
            if (r_in_frame_next) begin
              r_load_term = 1'b1;
            end else begin
              r_state_next = R_CLR;
              r_clear      = 1'b1;
            end
          end
        end else if (r_avail && out_free) begin
          r_load = 1'b1;
        end
      end
    endcase
  end

  always @* begin
    out_valid_next = out_valid_reg;
    if (r_load || r_load_term) begin
      out_valid_next = 1'b1;
    end else if (out_fire) begin
      out_valid_next = 1'b0;
    end
  end

  always @* begin
    rd_bin_next   = rd_bin_reg;
    rfrm_bin_next = rfrm_bin_reg;
    if (r_clear) begin
      rd_bin_next   = {PW{1'b0}};
      rfrm_bin_next = {PW{1'b0}};
    end else if (r_load) begin
      rd_bin_next = rd_bin_reg + 1'b1;
      if (r_flags[0]) begin
        rfrm_bin_next = rfrm_bin_reg + 1'b1;
      end
    end
  end

  always @(posedge rd_clk) begin
    if (rd_rst) begin
      r_state_reg    <= R_REQ;
      r_rreq_reg     <= 1'b1;
      r_ack_reg      <= 1'b0;
      out_valid_reg  <= 1'b0;
      r_in_frame_reg <= 1'b0;
    end else begin
      r_state_reg    <= r_state_next;
      // rreq falls once req is seen, before ack rises, so the write side never sees a stale
      // rreq after it has seen ack.
      r_rreq_reg     <= (r_state_next == R_REQ) && !req_r_sync;
      r_ack_reg      <= (r_state_next == R_ACK);
      out_valid_reg  <= out_valid_next;
      r_in_frame_reg <= r_in_frame_next;
    end
  end

  // rd_rst as a flop output, for the write side's joint-reset detection.
  always @(posedge rd_clk) begin
    r_rst_reg <= rd_rst;
  end

  // Pointers are not reset by rd_rst, and hold while it is high: see the write side.
  always @(posedge rd_clk) begin
    if (!rd_rst) begin
      rd_bin_reg    <= rd_bin_next;
      rd_gray_reg   <= rd_bin_next ^ (rd_bin_next >> 1);
      rfrm_bin_reg  <= rfrm_bin_next;
      rfrm_gray_reg <= rfrm_bin_next ^ (rfrm_bin_next >> 1);
    end
  end

  // Data storage. An abort beat writes s_data as it is; m_data is undefined on it. The read
  // port loads with the flags below (r_load) and holds until the next load, so it is the
  // output data register.
  omr_ram_2clk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_data (
      .wr_clk (wr_clk),
      .wr_en  (w_write),
      .wr_addr(wr_bin_reg[AW-1:0]),
      .wr_data(s_data),
      .rd_clk (rd_clk),
      .rd_en  (r_load),
      .rd_addr(rd_bin_reg[AW-1:0]),
      .rd_data(out_data)
  );

  always @(posedge rd_clk) begin
    if (r_load) begin
      out_last_reg  <= r_flags[0];
      out_abort_reg <= r_flags[1];
    end else if (r_load_term) begin
      out_last_reg  <= 1'b1;
      out_abort_reg <= 1'b1;
    end
  end

  assign m_valid = out_valid_reg;
  assign m_data  = out_data;
  assign m_last  = out_last_reg;
  assign m_abort = out_abort_reg;

endmodule
