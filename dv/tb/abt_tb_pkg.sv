// Aberlour-TLB top-level testbench package
`include "abt_defs.vh"

package abt_tb_pkg;
  import "DPI-C" function void abt_tb_exit(input int code);
  import "DPI-C" function int abt_tb_error_count();
  import "DPI-C" function int unsigned abt_hdr_value(input string name, input int core, output int found);

  `include "abt_tb_types.svh"
  `include "abt_mem_image.svh"
  `include "abt_ptgen.svh"
  `include "abt_xlate.svh"
  `include "abt_model.svh"
  `include "abt_reg_model.svh"
  `include "abt_agents.svh"
  `include "abt_remote.svh"
  `include "abt_env.svh"
  `include "abt_os.svh"
  `include "abt_tests_review.svh"
  `include "abt_tests_cov.svh"
  `include "abt_tests_mutants.svh"
  `include "abt_tests_tags.svh"
  `include "abt_tests_window.svh"
  `include "abt_tests_gaps.svh"
  `include "abt_tests_start.svh"
  `include "abt_tests_probe.svh"
  `include "abt_tests.svh"
endpackage
