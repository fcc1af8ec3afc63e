// ============================================================================
// glj_freq_pkg.sv
// Local widths and records of the frequency unit
// ============================================================================

package glj_freq_pkg;

  import glj_pkg::*;

  // ==========================================================================
  // Segment path
  // ==========================================================================

  // CORDIC vectors of one segment, issued in this order
  typedef enum logic [1:0] {
    VEC_PROMPT = 2'd0,
    VEC_EARLY  = 2'd1,
    VEC_LATE   = 2'd2
  } glj_freq_vec_e;

  // Unwrap tracker a and w, 16 integer and 32 fraction bits of a turn
  localparam int TRACK_FRAC_W = 32;
  localparam int TRACK_W = TRACK_FRAC_W + UPHASE_W - ANGLE_W;

  // Unwrapped phase, 16 integer and 16 fraction bits of a turn
  localparam int UPHASE_FRAC_W = ANGLE_W;

  // Pull-in error in NCO units is the 16-bit phase step times 2^7
  localparam int PULLIN_ERR_SHIFT = PHASE_W - 9 - ANGLE_W;

  // Timing residual operands, the exact prompt sum and L - E, and their
  // sums over an interval
  localparam int RHO_OP_W = ACC_W + 1;
  localparam int RHO_PROD_W = 2 * RHO_OP_W;
  localparam int RHO_SUM_W = RHO_PROD_W + 1 + INTERVAL_W;

  localparam int MAG_SUM_W = MAG_W + INTERVAL_W;

  // Prompt magnitude and derotated sums carried past the CORDIC
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    glj_loop_e loop_mode;
    logic [UNIT_W-1:0] seg_unit;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] seg_in_interval;
    logic interval_last;
    logic [INDEX_W-1:0] last_index;
    logic [SEG_TIME_W-1:0] mid_time;
    logic [CHIP_W-1:0] mid_chip;
    logic sat;
    logic signed [RHO_OP_W-1:0] prompt_i;
    logic signed [RHO_OP_W-1:0] prompt_q;
    logic signed [RHO_OP_W-1:0] diff_i;
    logic signed [RHO_OP_W-1:0] diff_q;
  } glj_freq_meta_t;

  // Segment after the CORDIC
  typedef struct packed {
    glj_freq_meta_t meta;
    logic [ANGLE_W-1:0] angle;
    logic [MAG_W-1:0] mag_prompt;
    logic [MAG_W-1:0] mag_early;
    logic [MAG_W-1:0] mag_late;
  } glj_freq_measured_t;

  // Per-channel context row, read and written once per segment
  typedef struct packed {
    logic [TRACK_W-1:0] track_a;
    logic [TRACK_W-1:0] track_w;
    logic [ANGLE_W-1:0] angle_prev;
    logic [UPHASE_W-1:0] phi_first;
    logic [SUM_W-1:0] sum_phi;
    logic [SUM_W-1:0] sum_jphi;
    logic [RHO_SUM_W-1:0] sum_cross;
    logic [RHO_SUM_W-1:0] sum_power;
    logic [SUM_W-1:0] sum_dt;
    logic [SEG_TIME_W-1:0] t_first;
    logic [SEG_TIME_W-1:0] t_mid;
    logic [CHIP_W-1:0] c_mid;
    logic [MAG_SUM_W-1:0] sum_mag;
    logic sat;
  } glj_freq_context_t;

  // Segment identity carried down the context pipeline
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    glj_loop_e loop_mode;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] seg_in_interval;
    logic interval_last;
    logic sums_first;
    logic code_lock;
    logic first_interval;
  } glj_freq_seg_tag_t;

  // ==========================================================================
  // Interval finalisation
  // ==========================================================================

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] segments;
    logic [SUM_W-1:0] sum_phi;
    logic [SUM_W-1:0] sum_jphi;
    logic [RHO_SUM_W-1:0] sum_cross;
    logic [RHO_SUM_W-1:0] sum_power;
    logic [SUM_W-1:0] sum_dt;
    logic [SEG_TIME_W-1:0] t_first;
    logic [SEG_TIME_W-1:0] t_mid;
    logic [CHIP_W-1:0] c_mid;
    logic [MAG_SUM_W-1:0] sum_mag;
    logic sat;
    logic code_lock;
    logic first_interval;
  } glj_freq_snapshot_t;

  // Reciprocal table, 12 / (N (N^2 - 1)) = mantissa * 2^-exponent
  localparam int RECIP_MANT_W = 32;
  localparam int RECIP_EXP_W = 6;

  // Slope to frequency with phi in 2^-16 turn, a doubled numerator, 2^23
  // NCO units per turn per segment and 8 more bits for the record
  localparam int FREQ_FINE_SHIFT = 14;
  localparam int REC_EXTRA_W = REC_FREQ_W - FREQ_W;

  // FLL error operand, a turn per segment either way
  localparam int FLL_ERR_W = 24;
  localparam int FLL_GAIN_W = 16;
  localparam int FLL_KI_SHIFT = 24;
  localparam int FLL_KP_SHIFT = 16;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    glj_unit_kind_e kind;
    logic [UNIT_W-1:0] unit;
    logic signed [FLL_ERR_W-1:0] err;
    logic clear;
  } glj_freq_fll_request_t;

  // Record lane beat in clocks
  localparam int FIN_BEAT = 8;
  localparam int FIN_BEAT_W = $clog2(FIN_BEAT);

  // Interval identity carried down the slope lane
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] segments;
    logic first_interval;
  } glj_fin_tag_t;

  // Snapshot fields queued for the record lane
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] segments;
    logic [RHO_SUM_W-1:0] sum_cross;
    logic [RHO_SUM_W-1:0] sum_power;
    logic [SUM_W-1:0] sum_dt;
    logic [SEG_TIME_W-1:0] t_first;
    logic [SEG_TIME_W-1:0] t_mid;
    logic [CHIP_W-1:0] c_mid;
    logic [MAG_SUM_W-1:0] sum_mag;
    logic sat;
    logic code_lock;
  } glj_fin_entry_t;

  // Interval identity carried down the record lane
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] segments;
    logic [INDEX_W-1:0] ref_index;
    logic sat;
    logic code_lock;
  } glj_fin_id_t;

  // Slope lane result, one row per channel
  typedef struct packed {
    logic [REC_FREQ_W-1:0] freq;
    logic freq_lock;
    logic err_limited;
    logic [CHIP_W-1:0] period;
  } glj_fin_slope_t;

  // Record lane contents ahead of the code phase and behind it
  typedef struct packed {
    glj_fin_id_t id;
    logic [CHIP_W-1:0] c_mid;
    logic [SUM_W-1:0] base;
    logic ratio_zero;
    logic ratio_saturates;
    logic cross_negative;
  } glj_fin_front_t;

  typedef struct packed {
    glj_fin_id_t id;
    logic [MAG_W-1:0] mean_mag;
    glj_fin_slope_t slope;
    logic value_negative;
  } glj_fin_back_t;

  // ==========================================================================
  // Channel tables
  // ==========================================================================

  // Segment state, read before stage 1 and written from stage 2
  localparam int LOCK_COUNT_W = 8;

  typedef struct packed {
    logic [GEN_W-1:0] last_gen;
    logic unit_wraps;
    logic interval_seen;
    logic [LOCK_COUNT_W-1:0] lock_count;
    logic freq_lock;
    logic fll_hold;
  } glj_freq_seg_state_t;

  // FLL filter state, read by the filter pipeline
  typedef struct packed {
    logic [FREQ_W-1:0] correction;
    logic [FREQ_W-1:0] drift;
  } glj_freq_fll_state_t;

  // Correction and previous correction, read by the finaliser
  typedef struct packed {
    logic [FREQ_W-1:0] correction;
    logic [FREQ_W-1:0] correction_prev;
  } glj_freq_fll_force_t;

  // Finaliser copy of the channel configuration
  typedef struct packed {
    logic [CHIP_W-1:0] period;
    logic [FREQ_W-1:0] nco_freq;
  } glj_freq_fin_cfg_t;

endpackage
