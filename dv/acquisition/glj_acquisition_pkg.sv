// ============================================================================
// glj_acquisition_pkg.sv
// Classes of the acquisition trials
// ============================================================================

// The record type and the trial class share one included file.
/* verilator lint_off DECLFILENAME */
package glj_acquisition_pkg;

  import glj_model_pkg::*;
  import glj_channelizer_base_pkg::*;
  import glj_channelizer_pkg::*;
  import glj_stim_pkg::*;
  import glj_stim_axis_pkg::*;
  import glj_top_tb_pkg::*;

  `include "glj_acquisition_trials.svh"

endpackage
/* verilator lint_on DECLFILENAME */
