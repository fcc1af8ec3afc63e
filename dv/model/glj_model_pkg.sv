// ============================================================================
// glj_model_pkg.sv
// Reference model classes of the receiver
// ============================================================================

// Several classes share one included file, so the file names cannot match.
/* verilator lint_off DECLFILENAME */
package glj_model_pkg;

  `include "glj_model_types.svh"
  `include "glj_model_cordic.svh"
  `include "glj_model_chip.svh"
  `include "glj_model_code.svh"
  `include "glj_model_acq.svh"
  `include "glj_model_agc.svh"
  `include "glj_model_gain.svh"
  `include "glj_model_channel.svh"
  `include "glj_model.svh"

endpackage
/* verilator lint_on DECLFILENAME */
