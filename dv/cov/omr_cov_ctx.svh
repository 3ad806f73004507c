// omr_cov_ctx: context cache coverage from the context cache's event pulses (Unit interfaces,
// Context cache, Configuration and status: ev_pulse bits in the listed order, hit 0, miss 1,
// merge 2, evict 3, write-back 4, set-conflict wait 5), one sample per pulse of each instance.
class omr_cov_ctx;
  int unsigned ev;

  covergroup cg_ctx;
    cp_ev: coverpoint ev {
      bins hit = {0};
      bins miss = {1};
      bins merge = {2};
      bins evict = {3};
      bins write_back = {4};
      bins set_conflict_wait = {5};
    }
  endgroup

  function new();
    cg_ctx = new();
  endfunction

  function void sample_ev(int unsigned ev);
    this.ev = ev;
    cg_ctx.sample();
  endfunction
endclass
