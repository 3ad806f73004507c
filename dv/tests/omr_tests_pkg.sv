// omr_tests_pkg: the top-level tests, one class per file, and the registry that maps +test=NAME
// to a test object. A new test: its .svh here and one case in create_test().
`include "omr_defs.vh"

package omr_tests_pkg;
  import omr_base_pkg::*;
  import omr_dv_pkg::*;

  `include "tests/omr_test_base.svh"
  `include "tests/omr_test_write.svh"
  `include "tests/omr_test_rx_malformed.svh"

  // The test named by +test=NAME; null for an unknown name.
  function automatic omr_test_base create_test(string name, omr_env env);
    omr_test_write        t_write;
    omr_test_rx_malformed t_rx_malformed;
    case (name)
      "write": begin
        t_write = new(name, env);
        return t_write;
      end
      "rx_malformed": begin
        t_rx_malformed = new(name, env);
        return t_rx_malformed;
      end
      default: return null;
    endcase
  endfunction
endpackage
