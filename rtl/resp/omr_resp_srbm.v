// omr_resp_srbm: selective-repeat bitmap advance of the responder's classify stage (C1).
// Function: the SR bitmap holds bit i set when EPSN + 1 + i was received out of order. A packet
//   taken in order at EPSN that consumes 1 + pre PSNs (pre = 0, or a Read's PSN count minus
//   one, clamped to 128 by the caller) moves EPSN to EPSN + 1 + pre, then over the run of
//   marked PSNs that follows: src = bitmap >> pre (bit 0 is the PSN after the packet's last),
//   run = the trailing ones of src (its lowest zero isolated, then encoded; all ones gives 128)
//   and runm their mask (src and not src + 1, before the encoder, for the caller's count of
//   what the run passes). The new bitmap is src >> (run + 1); gap flags marks left beyond the
//   new EPSN (a new gap).
// Latency: combinational (the caller's C1 stage); a shifter by pre, a 128-bit increment, the
//   7-bit encoder and a second shifter in series.
// Handshakes: none.
module omr_resp_srbm (
    input  wire [127:0] bm,    // SR bitmap (bit i: EPSN + 1 + i received)
    input  wire [  7:0] pre,   // PSNs the packet consumes beyond its first, at most 128
    output wire [  7:0] run,   // marked PSNs passed after the packet's last PSN
    output wire [127:0] runm,  // mask of the run's bits in src
    output wire [127:0] adv,   // bitmap relative to the new EPSN
    output wire         gap    // marks remain after the advance
);

  wire    [127:0] src = bm >> pre;
  wire    [127:0] inc = src + 128'd1;
  wire    [127:0] zero = ~src & inc;
  reg     [  7:0] run_full;
  integer         rb;
  integer         rk;

  always @* begin
    run_full = {src == {128{1'b1}}, 7'd0};
    for (rb = 0; rb < 7; rb = rb + 1) begin
      for (rk = 0; rk < 128; rk = rk + 1) begin
        if (rk[rb] && zero[rk]) begin
          run_full[rb] = 1'b1;
        end
      end
    end
  end

  assign run  = run_full;
  assign runm = src & ~inc;
  // Shift by run + 1: the one is a fixed shift, so no add sits before the shifter.
  assign adv  = {1'b0, src[127:1]} >> run;
  assign gap  = (adv != 128'd0);

endmodule
