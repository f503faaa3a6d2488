// Top-level tests

package kl_test_pkg;
  import kl_ref_pkg::*;
  import kl_tb_pkg::*;

  `include "kl_msg.vh"

  `include "kl_test_base.svh"
  `include "kl_tests_basic.svh"

  // Test selection by name
  function automatic kl_test_base kl_make_test(string name);
    kl_test_base test;
    case (name)
      "smoke": begin
        kl_test_smoke t = new();
        test = t;
      end
      "random": begin
        kl_test_random t = new();
        test = t;
      end
      default: test = null;
    endcase
    if (test != null) test.name = name;
    return test;
  endfunction
endpackage
