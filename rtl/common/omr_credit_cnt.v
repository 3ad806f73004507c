// omr_credit_cnt: credit counter.
// Function: avail holds the available credit, INIT after reset. take removes take_amt and give
//   returns give_amt; both may happen in the same cycle. Taking more than avail, or giving back
//   more than was taken (avail above INIT), is a caller error caught by the bound checker.
// Latency: avail is a register; a take or give in cycle t shows in avail in cycle t+1. A caller
//   that decides to take on avail must count its own takes of the current cycle.
// Handshakes: none (take and give are single-cycle strobes with their amounts).
// Reset: rst loads INIT.
module omr_credit_cnt #(
    parameter WIDTH = 8,
    parameter INIT  = 16
) (
    input  wire             clk,       // clock
    input  wire             rst,       // synchronous reset, active high
    input  wire             take,      // remove take_amt credits
    input  wire [WIDTH-1:0] take_amt,  // credits removed, at most avail
    input  wire             give,      // return give_amt credits
    input  wire [WIDTH-1:0] give_amt,  // credits returned
    output wire [WIDTH-1:0] avail      // credits available (registered)
);

  generate
    if (WIDTH < 1 || WIDTH > 32) begin : g_bad_width
      $error("omr_credit_cnt: WIDTH must be 1 to 32");
    end
    if (INIT < 0 || (INIT >> WIDTH) != 0) begin : g_bad_init
      $error("omr_credit_cnt: INIT must fit in WIDTH bits");
    end
  endgenerate

  reg  [WIDTH-1:0] avail_reg;
  reg  [WIDTH-1:0] avail_next;

  wire [WIDTH-1:0] take_eff;
  wire [WIDTH-1:0] give_eff;

  assign take_eff = take ? take_amt : {WIDTH{1'b0}};
  assign give_eff = give ? give_amt : {WIDTH{1'b0}};

  // One add and one subtract: well inside a cycle for counter widths of up to 32 bits.
  always @* begin
    avail_next = avail_reg - take_eff + give_eff;
  end

  always @(posedge clk) begin
    if (rst) begin
      avail_reg <= INIT[WIDTH-1:0];
    end else begin
      avail_reg <= avail_next;
    end
  end

  assign avail = avail_reg;

endmodule
