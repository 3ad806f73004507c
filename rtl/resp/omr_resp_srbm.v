// omr_resp_srbm: selective-repeat bitmap advance of the responder's classify stage (C1).
// Function: the SR bitmap holds bit i set when EPSN + 1 + i was received out of order. A packet
//   taken in order at EPSN that consumes 1 + pre PSNs (pre = 0, or a Read's PSN count minus
//   one, clamped to 128 by the caller) moves EPSN to EPSN + 1 + pre, then over the run of
//   marked PSNs that follows: src = bitmap >> pre (bit 0 is the PSN after the packet's last),
//   run = the trailing ones of src (its lowest zero isolated, then encoded; all ones gives 128).
//   A deferred-completion record at bit lim of src (lim_en) is passed when lim < run; with cut
//   set (the packet cannot complete the record) the run stops in front of the record, so its
//   PSN becomes the new EPSN. The new bitmap is src >> (run + 1); gap flags marks left beyond
//   the new EPSN (a new gap).
// Latency: combinational (the caller's C1 stage); a shifter by pre, a 128-bit increment, the
//   7-bit encoder, a compare and a second shifter in series (not run through synthesis).
// Handshakes: none.
module omr_resp_srbm (
    input  wire [127:0] bm,      // SR bitmap (bit i: EPSN + 1 + i received)
    input  wire [  7:0] pre,     // PSNs the packet consumes beyond its first, at most 128
    input  wire         lim_en,  // a deferred-completion record lies ahead
    input  wire [  6:0] lim,     // its bit in src
    input  wire         cut,     // the packet cannot complete it: stop in front of it
    output wire [  7:0] run,     // marked PSNs passed after the packet's last PSN
    output wire         pass,    // the run reaches the record
    output wire [127:0] adv,     // bitmap relative to the new EPSN
    output wire         gap      // marks remain after the advance
);

  wire    [127:0] src = bm >> pre;
  wire    [127:0] zero = ~src & (src + 128'd1);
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

  assign pass = lim_en && ({1'b0, lim} < run_full);
  assign run  = (pass && cut) ? {1'b0, lim} : run_full;
  // Shift by run + 1: the one is a fixed shift, so no add sits before the shifter.
  assign adv  = {1'b0, src[127:1]} >> run;
  assign gap  = (adv != 128'd0);

endmodule
