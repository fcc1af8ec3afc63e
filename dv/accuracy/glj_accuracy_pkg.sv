// ============================================================================
// glj_accuracy_pkg.sv
// Classes of the accuracy runs
// ============================================================================

// Several classes share one included file, so the file names cannot match.
/* verilator lint_off DECLFILENAME */
package glj_accuracy_pkg;

  import glj_model_pkg::*;
  import glj_channelizer_base_pkg::*;
  import glj_channelizer_pkg::*;
  import glj_stim_pkg::*;
  import glj_stim_axis_pkg::*;
  import glj_top_tb_pkg::*;

  `include "glj_accuracy_capture.svh"
  `include "glj_accuracy_tests.svh"

endpackage
/* verilator lint_on DECLFILENAME */
