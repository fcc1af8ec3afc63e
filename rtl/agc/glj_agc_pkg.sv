// ============================================================================
// glj_agc_pkg.sv
// AGC context, level and loop widths
// ============================================================================

package glj_agc_pkg;

  import glj_pkg::*;

  // ==========================================================================
  // Sample context
  // ==========================================================================

  localparam int SQUARE_W = 2 * SAMPLE_W;
  localparam int POWER_W = SQUARE_W;
  localparam int BLOCK_LOG2_W = 4;
  localparam int BLOCK_COUNT_W = BLOCK_LOG2_MAX;
  localparam int SAT_PER_SAMPLE_W = 2;
  localparam int SAT_COUNT_W = BLOCK_LOG2_MAX + SAT_PER_SAMPLE_W;

  typedef struct packed {
    logic [POWER_SUM_W-1:0]   sum;
    logic [BLOCK_COUNT_W-1:0] count;
    logic [SAT_COUNT_W-1:0]   sat;
  } glj_agc_context_t;

  // ==========================================================================
  // Level
  // ==========================================================================

  // Leading-one position, table index and interpolation fraction
  localparam int LEAD_W = $clog2(POWER_SUM_W);
  localparam int LOG_INDEX_W = $clog2(LOG_TABLE_SIZE);
  localparam int LOG_INTERP_W = 10;
  localparam int LOG_FRAC_W = 16;
  localparam int LOG_BASE_W = LOG_FRAC_W;
  localparam int LOG_DELTA_W = 11;
  localparam int LOG_STEP_W = LOG_DELTA_W + LOG_INTERP_W;

  // Signed log2 of P_B with LOG_FRAC_W fraction bits
  localparam int LOG_INT_W = 7;
  localparam int LOG_W = LOG_INT_W + LOG_FRAC_W + 1;

  // 640 log10(2) = 192.659..., scale from log2 to 1/64 dB
  localparam int LEVEL_SCALE_FRAC_W = 10;
  localparam int LEVEL_SCALE_W = 19;
  localparam logic signed [LEVEL_SCALE_W-1:0] LEVEL_SCALE = 19'sd197283;
  localparam int LEVEL_PRODUCT_W = LOG_W + LEVEL_SCALE_W;
  localparam int LEVEL_SHIFT = LOG_FRAC_W + LEVEL_SCALE_FRAC_W;

  localparam int LEVEL_LATENCY = 6;

  // ==========================================================================
  // Loop
  // ==========================================================================

  localparam int ERROR_W = GAIN_W + 1;
  localparam int COEF_W = 17;
  localparam int LOOP_PRODUCT_W = ERROR_W + COEF_W;
  localparam int KP_SHIFT = 8;
  localparam int KI_SHIFT = 16;
  localparam int INTEGRATOR_W = GAIN_W + 2;
  localparam int INTEGRATOR_FULL_W = INTEGRATOR_W + KI_SHIFT;
  localparam int GAIN_SUM_W = LOOP_PRODUCT_W - KP_SHIFT + 2;

  typedef struct packed {
    logic                                integrator_sat;
    logic signed [INTEGRATOR_FULL_W-1:0] integrator;
    logic signed [GAIN_W-1:0]            gain;
  } glj_agc_loop_state_t;

  // Errors above 2 dB take a full correction and realign the blocks
  localparam int STEP_LIMIT = 128;

  // Attack margin of 192 S / L, up to 6 dB on a wholly clipped block
  localparam int CLIP_SHIFT_HIGH = 7;
  localparam int CLIP_SHIFT_LOW = 6;
  localparam int CLIP_PRODUCT_W = SAT_COUNT_W + CLIP_SHIFT_HIGH + 1;
  localparam int CLIP_W = CLIP_PRODUCT_W - BLOCK_LOG2_MIN;
  localparam int ATTACK_W = ERROR_W + 1;

endpackage
