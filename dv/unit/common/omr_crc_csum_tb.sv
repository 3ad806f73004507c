// Unit test of omr_crc32 and omr_csum16 (-DTB_CSUM), DATA_W from -DTB_DATA_W=n, written from
// the Unit interfaces chapter, section Common cells. Frames of random length (1 byte up to
// 1518) and content (random, all zeros, all ones), one beat per cycle or with idle cycles
// inside and between frames, frames back to back (a first beat in the cycle after a last
// beat), junk on the data lanes outside s_keep and on idle cycles, resets between frames and
// inside frames. Expected values come from reference functions written here from the
// definitions, not from the design:
//   - CRC-32: the IEEE 802.3 shift register, bit by bit (polynomial 04C11DB7, register preset
//     to ones, each byte least significant bit first, result complemented and read in
//     transmission order, which is zlib's crc32 value); checked on "123456789" = CBF43926;
//   - checksum: the RFC 1071 sum of 16-bit words, byte 2k of the frame the high byte, an odd
//     last byte padded with zero, carries folded back, not inverted.
// Checked: one result per frame, in order, equal to the reference, at one fixed latency after
// the last beat (for the CRC, the header's OMR_CRC32_LATENCY where it is defined), nothing
// after a reset for a frame the reset cut off.
// With +frames_in=FILE (one frame per line, hex bytes) the frames come from the file and each
// result is written to +results_out=FILE as `<reference> <design>` in hex, for the pytest that
// compares both with Python's zlib.crc32.
`include "omr_defs.vh"
`ifndef TB_DATA_W
`define TB_DATA_W 128
`endif
module omr_crc_csum_tb;
  localparam int DATA_W = `TB_DATA_W;
  localparam int KEEP_W = DATA_W / 8;
`ifdef TB_CSUM
  localparam int RES_W = 16;
  localparam string DUT_NAME = "omr_csum16";
`else
  localparam int RES_W = 32;
  localparam string DUT_NAME = "omr_crc32";
`endif
  localparam int RANDOM_FRAMES = 3000;
  localparam int MAX_CYCLES = 2000000;

  `include "unit/common/omr_unit_tb.svh"

  logic              clk = 1'b0;
  logic              rst;
  logic              s_valid;
  logic [DATA_W-1:0] s_data;
  logic [KEEP_W-1:0] s_keep;
  logic              s_first;
  logic              s_last;
  logic              m_valid;
  logic [ RES_W-1:0] m_res;

`ifdef TB_CSUM
  omr_csum16 #(
      .DATA_W(DATA_W)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_data (s_data),
      .s_keep (s_keep),
      .s_first(s_first),
      .s_last (s_last),
      .m_valid(m_valid),
      .m_sum  (m_res)
  );
`else
  omr_crc32 #(
      .DATA_W(DATA_W)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_data (s_data),
      .s_keep (s_keep),
      .s_first(s_first),
      .s_last (s_last),
      .m_valid(m_valid),
      .m_crc  (m_res)
  );
`endif

  always #5 clk = ~clk;

  typedef byte unsigned bytes_t[$];

  function automatic logic [31:0] ref_crc32(bytes_t frame);
    logic [31:0] r = 32'hFFFF_FFFF;
    logic [31:0] fcs;
    foreach (frame[i]) begin
      for (int b = 0; b < 8; b++) begin
        logic fb = r[31] ^ frame[i][b];
        r = {r[30:0], 1'b0};
        if (fb) r ^= 32'h04C1_1DB7;
      end
    end
    r = ~r;
    // r[31] is sent first; zlib's value holds the first bit sent in bit 0.
    for (int k = 0; k < 32; k++) fcs[k] = r[31-k];
    return fcs;
  endfunction

  function automatic logic [15:0] ref_csum16(bytes_t frame);
    longint unsigned s = 0;
    foreach (frame[i]) s += (i % 2 == 0) ? 64'(frame[i]) << 8 : 64'(frame[i]);
    while (s >> 16 != 0) s = (s & 64'hFFFF) + (s >> 16);
    return 16'(s);
  endfunction

  function automatic logic [RES_W-1:0] reference(bytes_t frame);
`ifdef TB_CSUM
    return ref_csum16(frame);
`else
    return ref_crc32(frame);
`endif
  endfunction

  // Frames to send; expected results with the cycle of their last beat.
  bytes_t                  frames            [$];
  logic        [RES_W-1:0] exp_res           [$];
  int unsigned             exp_t             [$];
  int                      lat = -1;
  int unsigned             cycle = 0;
  int unsigned             results = 0;
  int unsigned             resets = 0;
  int unsigned             cut = 0;
  int unsigned             back_to_back = 0;
  int unsigned             pct_gap = 0;
  int unsigned             phase_left = 0;
  bit                      file_mode = 0;
  int                      fd_out = 0;

  // Source state.
  bytes_t                  cur;
  bit                      in_frame = 0;
  int unsigned             pos = 0;
  bit                      last_was_last = 0;
  bit                      rst_now = 0;

  function automatic bytes_t random_frame();
    bytes_t      f;
    int unsigned len;
    int unsigned kind = tb_range(0, 9);
    len = tb_chance(80) ? tb_range(1, 6 * KEEP_W) : tb_range(1, 1518);
    for (int unsigned i = 0; i < len; i++) begin
      // Kinds: all zeros, all ones, ones with a few random bytes (sums near a carry), random.
      case (kind)
        0: f.push_back(8'h00);
        1: f.push_back(8'hFF);
        2: f.push_back(tb_chance(10) ? 8'(tb_rand()) : 8'hFF);
        default: f.push_back(8'(tb_rand()));
      endcase
    end
    return f;
  endfunction

  always @(negedge clk) begin
    if (phase_left == 0) begin
      phase_left = tb_range(50, 500);
      pct_gap    = tb_chance(40) ? 0 : tb_range(5, 60);
    end
    phase_left--;
    rst     = (cycle < 3) || rst_now;
    rst_now = 0;
    s_valid = 1'b0;
    s_data  = {(DATA_W / 32) {tb_rand()}};
    s_keep  = KEEP_W'(tb_rand());
    s_first = tb_chance(50);
    s_last  = tb_chance(50);
    if (!rst && !tb_chance(pct_gap)) begin
      if (!in_frame && frames.size() != 0) begin
        cur      = frames.pop_front();
        in_frame = 1;
        pos      = 0;
        if (last_was_last) back_to_back++;
      end
      if (in_frame) begin
        int unsigned n;
        n = cur.size() - pos;
        if (n > KEEP_W) n = KEEP_W;
        s_valid = 1'b1;
        s_first = (pos == 0);
        s_last  = (pos + n == cur.size());
        s_keep  = '0;
        for (int unsigned i = 0; i < n; i++) begin
          s_data[8*i+:8] = cur[pos+i];
          s_keep[i]      = 1'b1;
        end
        pos += n;
        if (s_last) begin
          exp_res.push_back(reference(cur));
          in_frame = 0;
        end
      end
    end
    last_was_last = s_valid && s_last;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (rst) begin
      if (exp_t.size() != 0 || exp_res.size() != 0) tb_fail("test error: reset with a result due");
    end else begin
      if (s_valid && s_last) exp_t.push_back(cycle);
      if (m_valid) begin
        int unsigned             t;
        logic        [RES_W-1:0] e;
        if (exp_t.size() == 0) tb_fail("m_valid with no frame ended");
        t = exp_t.pop_front();
        e = exp_res.pop_front();
        if (lat < 0) begin
          lat = cycle - t;
          $display("latency %0d cycles after the last beat", lat);
`ifndef TB_CSUM
`ifdef OMR_CRC32_LATENCY
          if (lat != `OMR_CRC32_LATENCY) begin
            tb_fail($sformatf("latency %0d, OMR_CRC32_LATENCY is %0d", lat, `OMR_CRC32_LATENCY));
          end
`endif
`endif
        end
        if (cycle - t != lat) begin
          tb_fail($sformatf(
                  "result %0d after %0d cycles, the first after %0d", results, cycle - t, lat));
        end
        if (file_mode) $fdisplay(fd_out, "%h %h", e, m_res);
        else if (m_res !== e) begin
          tb_fail($sformatf("frame %0d: result %h, expected %h", results, m_res, e));
        end
        results++;
      end
    end
  end

  task automatic read_frames(string path);
    int    fd = $fopen(path, "r");
    string line;
    if (fd == 0) tb_fail($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    ) != 0) begin
      bytes_t f;
      int     n = line.len();
      while (n > 0 && (line[n-1] == 8'h0A || line[n-1] == 8'h0D || line[n-1] == 8'h20)) n--;
      for (int i = 0; i + 1 < n; i += 2) f.push_back(8'(line.substr(i, i + 1).atohex()));
      if (f.size() != 0) frames.push_back(f);
    end
    $fclose(fd);
  endtask

  initial begin
    string       path_in;
    string       path_out;
    bytes_t      check;
    string       check_str;
    int unsigned n_frames;
    tb_init_seed();
    rst     = 1'b1;
    s_valid = 1'b0;
    $display("%s DATA_W %0d", DUT_NAME, DATA_W);
    // The reference against the published check value of CRC-32.
    check_str = "123456789";
    for (int i = 0; i < check_str.len(); i++) check.push_back(check_str[i]);
    if (ref_crc32(check) != 32'hCBF4_3926) tb_fail("reference CRC-32 is wrong on 123456789");
    if ($value$plusargs("frames_in=%s", path_in)) begin
      file_mode = 1;
      if (!$value$plusargs("results_out=%s", path_out)) tb_fail("+results_out=FILE missing");
      fd_out = $fopen(path_out, "w");
      if (fd_out == 0) tb_fail($sformatf("cannot open %s", path_out));
      read_frames(path_in);
    end else begin
      for (int i = 0; i < RANDOM_FRAMES; i++) frames.push_back(random_frame());
    end
    n_frames = frames.size();
    // Resets: between frames (nothing due) and inside frames (the frame is abandoned).
    while (frames.size() != 0 || in_frame || exp_t.size() != 0) begin
      @(posedge clk);
      if (!file_mode && cycle > 100 && exp_t.size() == 0 && exp_res.size() == 0 && tb_chance(
              1
          ) && tb_chance(
              20
          )) begin
        rst_now = 1;
        resets++;
        if (in_frame) begin
          in_frame = 0;
          cut++;
          n_frames--;
        end
      end
    end
    repeat (40) @(posedge clk);
    if (results != n_frames || results == 0) begin
      tb_fail($sformatf("%0d results for %0d frames", results, n_frames));
    end
    if (file_mode) $fclose(fd_out);
    $display("%0d frames checked, %0d back to back, %0d resets (%0d inside a frame)", results,
             back_to_back, resets, cut);
    $display("TEST PASSED");
    $finish;
  end
endmodule
