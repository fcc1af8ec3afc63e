// ============================================================================
// glj_top_cmd_pkg.sv
// Command timing tests of the top-level testbench
// ============================================================================

package glj_top_cmd_pkg;

  import glj_model_pkg::*;
  import glj_channelizer_base_pkg::*;
  import glj_channelizer_pkg::*;
  import glj_stim_pkg::*;
  import glj_stim_axis_pkg::*;
  import glj_top_tb_pkg::*;

  `include "glj_top_cmd_tests.svh"

endpackage
