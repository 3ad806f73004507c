// omr_skid_buf: two-entry skid buffer for a valid/ready channel.
// Function: breaks every combinational path of a channel: s_ready, m_valid and m_data all come
//   from flops. The main register drives m_; the skid register takes the beat that arrives in
//   the cycle m_ stalls, since s_ready could only fall one cycle later.
// Latency: one cycle from s_ to m_. Full throughput: one beat per cycle in steady state.
// Handshakes: s_valid/s_ready in, m_valid/m_ready out, both with the channel rules (valid held
//   with stable data until ready).
// Reset: rst empties both entries; the data registers are not reset.
module omr_skid_buf #(
    parameter WIDTH = 32
) (
    input  wire             clk,      // clock
    input  wire             rst,      // synchronous reset, active high
    // input channel
    input  wire             s_valid,  // beat offered
    output wire             s_ready,  // skid entry free (registered)
    input  wire [WIDTH-1:0] s_data,   // beat data
    // output channel
    output wire             m_valid,  // main entry valid (registered)
    input  wire             m_ready,  // main entry taken
    output wire [WIDTH-1:0] m_data    // main entry data (registered)
);

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("omr_skid_buf: WIDTH must be at least 1");
    end
  endgenerate

  reg              main_valid_reg;
  reg              main_valid_next;
  reg              skid_valid_reg;
  reg              skid_valid_next;
  reg  [WIDTH-1:0] main_data_reg;
  reg  [WIDTH-1:0] skid_data_reg;

  wire             s_fire;
  wire             main_load;

  // s_ready is the complement of the skid entry, so a beat is never taken while both entries
  // are full, and a beat taken while the main entry stalls always finds the skid entry free.
  assign s_fire    = s_valid && !skid_valid_reg;
  assign main_load = !main_valid_reg || m_ready;

  always @* begin
    main_valid_next = main_valid_reg;
    if (main_load) begin
      main_valid_next = skid_valid_reg || s_fire;
    end
  end

  always @* begin
    skid_valid_next = skid_valid_reg;
    if (main_load) begin
      skid_valid_next = 1'b0;
    end else if (s_fire) begin
      skid_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      main_valid_reg <= main_valid_next;
      skid_valid_reg <= skid_valid_next;
    end
  end

  always @(posedge clk) begin
    if (main_load && skid_valid_reg) begin
      main_data_reg <= skid_data_reg;
    end else if (main_load && s_fire) begin
      main_data_reg <= s_data;
    end
  end

  always @(posedge clk) begin
    if (!main_load && s_fire) begin
      skid_data_reg <= s_data;
    end
  end

  assign s_ready = !skid_valid_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

endmodule
