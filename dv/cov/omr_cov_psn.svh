// omr_cov_psn: PSN wrap coverage. Per message posted (from the reference model): whether its
// packets cross PSN 2^24 - 1 to 0, end on 2^24 - 1 or start on 0. Per data packet sent (from
// the TX frames): a packet of PSN 0 right after one of PSN 2^24 - 1 on the same QP, on the
// wire.
class omr_cov_psn;
  int unsigned msg_kind;  // 0 no wrap, 1 crosses, 2 ends on 2^24 - 1, 3 starts on 0
  bit wire_wrap;

  covergroup cg_msg;
    cp_wrap: coverpoint msg_kind {
      bins no_wrap = {0}; bins crosses = {1}; bins ends_on_max = {2}; bins starts_on_zero = {3};
    }
  endgroup

  covergroup cg_wire;
    cp_wire_wrap: coverpoint wire_wrap {bins wrapped = {1};}
  endgroup

  function new();
    cg_msg  = new();
    cg_wire = new();
  endfunction

  function void sample_msg(bit [23:0] first, int unsigned npkts);
    bit [23:0] last = 24'(first + 24'(npkts - 1));
    if (npkts > 1 && last < first) msg_kind = 1;
    else if (last == 24'hFF_FFFF) msg_kind = 2;
    else if (first == 24'h00_0000) msg_kind = 3;
    else msg_kind = 0;
    cg_msg.sample();
  endfunction

  function void sample_wire();
    wire_wrap = 1'b1;
    cg_wire.sample();
  endfunction
endclass
