// omr_ref_selftest_pkg: the reference model's directed self-test (omr_ref_selftest).
`include "omr_defs.vh"

package omr_ref_selftest_pkg;
  import omr_base_pkg::*;
  import omr_dv_pkg::*;
  import omr_ref_pkg::*;

  `include "ref/omr_ref_selftest.svh"
endpackage
