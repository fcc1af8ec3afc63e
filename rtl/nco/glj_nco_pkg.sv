// ============================================================================
// glj_nco_pkg.sv
// NCO table shape and derotation widths
// ============================================================================

package glj_nco_pkg;

  import glj_pkg::*;

  // ==========================================================================
  // Phase split
  // ==========================================================================

  // Rounded phase: quadrant, table interval, position within the interval
  localparam int QUADRANT_W = 2;
  localparam int SINE_INDEX_W = 8;
  localparam int SINE_FRAC_W = 10;
  localparam int QUARTER_W = SINE_INDEX_W + SINE_FRAC_W;
  localparam int PHASE_ROUND_W = QUADRANT_W + QUARTER_W;
  localparam int PHASE_DROP_W = PHASE_W - PHASE_ROUND_W;

  // Mirrored offset within a quarter, 0 to 2^QUARTER_W inclusive
  localparam int QUARTER_ADDR_W = QUARTER_W + 1;

  // ==========================================================================
  // Quarter-wave table
  // ==========================================================================

  // 257 points, full scale 2^17 at a quarter cycle, chord slopes with
  // SINE_SLOPE_FRAC_W extra fraction bits
  localparam int SINE_ADDR_W = SINE_INDEX_W + 1;
  localparam int SINE_AMPL_FRAC_W = 17;
  localparam int SINE_VALUE_W = SINE_AMPL_FRAC_W + 1;
  localparam int SINE_SLOPE_W = 16;
  localparam int SINE_SLOPE_FRAC_W = 6;
  localparam int SINE_STEP_W = SINE_SLOPE_W + SINE_FRAC_W;
  localparam int SINE_STEP_SHIFT = SINE_FRAC_W + SINE_SLOPE_FRAC_W;

  // Signed cosine and sine, +-2^17
  localparam int SINCOS_W = SINE_VALUE_W + 1;
  localparam int SINCOS_LATENCY = 4;

  // ==========================================================================
  // Derotation
  // ==========================================================================

  localparam int DEROT_PRODUCT_W = IQ_W + SINCOS_W;
  localparam int DEROT_SUM_W = DEROT_PRODUCT_W + 1;
  localparam int DEROT_SHIFT = SINE_AMPL_FRAC_W;
  localparam int DEROT_SCALED_W = DEROT_SUM_W - DEROT_SHIFT;

endpackage
