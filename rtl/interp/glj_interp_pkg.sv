// ============================================================================
// glj_interp_pkg.sv
// Interpolator widths, context and table types
// ============================================================================

package glj_interp_pkg;

  import glj_pkg::*;

  // ==========================================================================
  // Window and upsampled grid
  // ==========================================================================

  // The window is x[n-11..n]. Odd grid samples u[2j+1] are formed for window
  // positions j = 3..7, giving the grid u[7..15] that holds every Farrow window.
  localparam int WINDOW_LEN = HIST_LEN + 1;
  localparam int HB_OUTPUTS = 5;
  localparam int HB_FIRST_CENTRE = 3;
  localparam int GRID_LEN = 2 * HB_OUTPUTS - 1;
  localparam int GRID_FIRST = 2 * HB_FIRST_CENTRE + 1;

  localparam int HB_COEF_FRAC_W = 16;
  localparam int HB_PAIR_W = SAMPLE_W + 1;
  localparam int HB_PROD_W = HB_PAIR_W + HB_COEF_W;
  localparam int HB_SUM_W = HB_PROD_W + 2;

  // Grid samples keep two fraction bits, |u| < 51154 needs 17 integer bits
  localparam int U_FRAC_W = 2;
  localparam int U_W = SAMPLE_W + 1 + U_FRAC_W;

  // ==========================================================================
  // Evaluation points
  // ==========================================================================

  // Grid index of the prompt window start m0 for a chip with floor(t_c) = n-6,
  // counted from u[2(n-11)]. The early window may start up to two grid steps
  // earlier because 2d is at most one input sample.
  localparam int PROMPT_GRID = 2 * (HIST_LEN - CHIP_EVAL_DELAY);
  localparam int EARLY_GRID = PROMPT_GRID - 2;

  // Position on the grid: two integer bits above the window start, 24 fraction bits
  localparam int POS_INT_W = 2;
  localparam int POS_W = POS_INT_W + TIME_FRAC_W;
  localparam int MU_W = 16;

  // Spacing is 1/64 chip, so 2d in grid steps is spacing / 16
  localparam int SPACING_GRID_SHIFT = TIME_FRAC_W - 4;

  // ==========================================================================
  // Timing limits
  // ==========================================================================

  // The chip offset stays in [-6, 2) samples, the rate within +-2^-3 sample per chip
  localparam int DELTA_MAX_SAMPLES = 2;
  localparam int RATE_LIMIT_LOG2 = TIME_FRAC_W - 3;

  // ==========================================================================
  // Farrow arithmetic
  // ==========================================================================

  // Coefficients are kept as 6 c3, 6 c2 and 6 c1, and the last Horner step
  // multiplies by mu/6 instead of dividing.
  localparam int COEF_W = U_W + 4;
  localparam int HORNER_W = COEF_W + 1;
  // mu/6 is below 1/4, so its two top fraction bits are always zero
  localparam int MU6_FRAC_W = 20;
  localparam int MU6_W = MU6_FRAC_W - 2;
  localparam int MU6_SCALE_W = MU6_W;
  localparam logic [MU6_SCALE_W-1:0] MU6_SCALE = MU6_SCALE_W'(((1 << MU6_FRAC_W) + 3) / 6);
  localparam int FINAL_GUARD_W = 2;

  // Select, coefficients, three multiply-add steps, rounding and clamp
  localparam int FARROW_LATENCY = 12;

  // Pair sums, shift-add products and the rounding sum take one clock each
  localparam int HB_LATENCY = 3;

  typedef struct packed {
    logic signed [U_W-1:0] q;
    logic signed [U_W-1:0] i;
  } glj_interp_u_t;

  // ==========================================================================
  // Channel context
  // ==========================================================================

  typedef struct packed {
    glj_sample_t [HIST_LEN-1:0] hist;
    logic signed [TIME_W-1:0] delta;
    logic signed [RATE_W-1:0] rate;
    logic signed [FREQ_W-1:0] fll_corr;
    glj_loop_e loop_mode;
    logic [SEG_CHIP_W-1:0] chip_count;
    logic [UNIT_W-1:0] seg_unit;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] seg_in_interval;
    logic [SEG_TIME_W-1:0] seg_time;
    logic seg_seen;
    logic interval_seen;
    logic loop_sat;
  } glj_interp_ctx_t;

  localparam int CTX_W = $bits(glj_interp_ctx_t);

  // ==========================================================================
  // Loop tables
  // ==========================================================================

  typedef struct packed {
    logic valid;
    logic [GEN_W-1:0] gen;
    glj_unit_kind_e kind;
    logic [UNIT_W-1:0] unit;
    logic sat;
    logic [TABLE_VALUE_W-1:0] value;
  } glj_interp_entry_t;

  // Table entry as seen by the update stage: tag checked, unit advanced by one
  typedef struct packed {
    logic segment_ok;
    logic interval_ok;
    logic [UNIT_W-1:0] unit_next;
    logic sat;
    logic [TABLE_VALUE_W-1:0] value;
  } glj_interp_lookup_t;

  // ==========================================================================
  // Chip position and bookkeeping
  // ==========================================================================

  typedef struct packed {
    logic [POS_INT_W-1:0] select;
    logic [MU_W-1:0] mu;
  } glj_interp_point_t;

  typedef struct packed {
    glj_head_sb_t sb;
    glj_sample_t sample;
    logic signed [FREQ_W-1:0] fll_corr;
    logic table_error;
    logic chip;
    logic seg_first;
    logic seg_mid;
    logic seg_last;
    logic interval_last;
    glj_loop_e loop_mode;
    logic [UNIT_W-1:0] seg_unit;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] seg_in_interval;
    logic [SEG_TIME_W-1:0] seg_time;
    logic loop_sat;
  } glj_interp_meta_t;

endpackage
