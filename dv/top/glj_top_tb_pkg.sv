// ============================================================================
// glj_top_tb_pkg.sv
// Classes of the top-level testbench
// ============================================================================

// Several classes share one included file, so the file names cannot match.
/* verilator lint_off DECLFILENAME */
package glj_top_tb_pkg;

  import glj_model_pkg::*;
  import glj_channelizer_base_pkg::*;
  import glj_channelizer_pkg::*;
  import glj_stim_pkg::*;
  import glj_stim_axis_pkg::*;

  `include "glj_top_scoreboard.svh"
  `include "glj_top_env.svh"
  `include "glj_top_tests.svh"
  `include "glj_top_ctrl_tests.svh"
  `include "glj_top_acq_tests.svh"
  `include "glj_top_pullin_tests.svh"
  `include "glj_top_cmd_tests.svh"
  `include "glj_top_load_tests.svh"
  `include "glj_top_freq_tests.svh"
  `include "glj_top_bus_tests.svh"
  `include "glj_top_sat_tests.svh"
  `include "glj_top_clamp_tests.svh"

endpackage
/* verilator lint_on DECLFILENAME */
