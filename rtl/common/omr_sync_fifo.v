// omr_sync_fifo: flop-based synchronous FIFO, first-word fall-through.
// Function: DEPTH entries of WIDTH bits. The head entry sits in the output register (m_data);
//   the other DEPTH-1 entries sit in a flop ring buffer behind it.
// Latency: a word written in cycle t is on m_data in cycle t+1 at the earliest (no zero-cycle
//   pass-through). count is the number of entries held, registered.
// Handshakes: s_valid/s_ready in, m_valid/m_ready out. s_ready, m_valid, m_data and count are
//   registers, so no combinational path crosses the FIFO. One push and one pop per cycle with
//   DEPTH >= 2; with DEPTH = 1 it alternates (s_ready is low while the entry is held).
// Reset: rst empties the FIFO; the data registers are not reset.
module omr_sync_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input  wire                       clk,      // clock
    input  wire                       rst,      // synchronous reset, active high
    // write side
    input  wire                       s_valid,  // write request
    output wire                       s_ready,  // space available (registered)
    input  wire [          WIDTH-1:0] s_data,   // write data
    // read side
    output wire                       m_valid,  // head entry valid (registered)
    input  wire                       m_ready,  // head entry taken
    output wire [          WIDTH-1:0] m_data,   // head entry (registered)
    // status
    output wire [$clog2(DEPTH+1)-1:0] count     // entries held
);

  localparam CNT_W = $clog2(DEPTH + 1);
  localparam RING_D = DEPTH - 1;
  localparam RP_W = (RING_D > 1) ? $clog2(RING_D) : 1;

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("omr_sync_fifo: WIDTH must be at least 1");
    end
    if (DEPTH < 1) begin : g_bad_depth
      $error("omr_sync_fifo: DEPTH must be at least 1");
    end
  endgenerate

  reg  [CNT_W-1:0] count_reg;
  reg  [CNT_W-1:0] count_next;
  reg              ready_reg;
  reg              ready_next;
  reg              out_valid_reg;
  reg  [WIDTH-1:0] out_data_reg;

  wire             push;
  wire             pop;
  wire             ring_empty;
  wire             load_from_input;
  wire             load_from_ring;
  wire [WIDTH-1:0] ring_head;

  assign push            = s_valid && ready_reg;
  assign pop             = out_valid_reg && m_ready;
  assign load_from_input = push && (!out_valid_reg || (pop && ring_empty));
  assign load_from_ring  = pop && !ring_empty;

  always @* begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @* begin
    ready_next = (count_next != DEPTH[CNT_W-1:0]);
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg     <= {CNT_W{1'b0}};
      ready_reg     <= 1'b1;
      out_valid_reg <= 1'b0;
    end else begin
      count_reg     <= count_next;
      ready_reg     <= ready_next;
      out_valid_reg <= (count_next != {CNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (load_from_input) begin
      out_data_reg <= s_data;
    end else if (load_from_ring) begin
      out_data_reg <= ring_head;
    end
  end

  generate
    if (RING_D > 0) begin : g_ring
      wire             ring_push;
      reg  [WIDTH-1:0] ring_reg    [0:RING_D-1];
      reg  [ RP_W-1:0] wr_ptr_reg;
      reg  [ RP_W-1:0] rd_ptr_reg;
      reg  [ RP_W-1:0] wr_ptr_next;
      reg  [ RP_W-1:0] rd_ptr_next;

      // The output register holds an entry whenever count is non-zero, so the ring holds
      // count - 1 entries and is empty when count is below 2.
      assign ring_empty = (count_reg[CNT_W-1:1] == {(CNT_W - 1) {1'b0}});
      assign ring_push  = push && !load_from_input;

      // Pointers wrap at RING_D, which need not be a power of two.
      always @* begin
        wr_ptr_next = wr_ptr_reg;
        if (ring_push) begin
          wr_ptr_next = (wr_ptr_reg == RING_D[RP_W-1:0] - 1'b1) ? {RP_W{1'b0}} : wr_ptr_reg + 1'b1;
        end
      end

      always @* begin
        rd_ptr_next = rd_ptr_reg;
        if (load_from_ring) begin
          rd_ptr_next = (rd_ptr_reg == RING_D[RP_W-1:0] - 1'b1) ? {RP_W{1'b0}} : rd_ptr_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          wr_ptr_reg <= {RP_W{1'b0}};
          rd_ptr_reg <= {RP_W{1'b0}};
        end else begin
          wr_ptr_reg <= wr_ptr_next;
          rd_ptr_reg <= rd_ptr_next;
        end
      end

      always @(posedge clk) begin
        if (ring_push) begin
          ring_reg[wr_ptr_reg] <= s_data;
        end
      end

      assign ring_head = ring_reg[rd_ptr_reg];
    end else begin : g_no_ring
      assign ring_empty = 1'b1;
      assign ring_head  = {WIDTH{1'b0}};
    end
  endgenerate

  assign s_ready = ready_reg;
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;
  assign count   = count_reg;

endmodule
