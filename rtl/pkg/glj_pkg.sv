// ============================================================================
// glj_pkg.sv
// Shared widths, sideband, results and records
// ============================================================================

package glj_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int MAX_CHANNELS = 32;
  localparam int CH_W = 5;
  localparam int SAMPLE_W = 16;
  localparam int INDEX_W = 32;
  localparam int GEN_W = 4;
  localparam int LFSR_W = 25;
  localparam int CHIP_W = 25;
  localparam int MIN_DEGREE = 2;
  localparam int MAX_DEGREE = 25;
  localparam int DEGREE_W = 5;

  localparam int SEG_CHIPS = 256;
  localparam int SEG_CHIP_W = 8;
  localparam int SEG_MID_CHIP = 128;
  localparam int MAX_INTERVAL = 150;
  localparam int INTERVAL_W = 8;
  localparam int UNIT_W = 16;

  // Interpolated and derotated E/P/L values, correlator sums
  localparam int IQ_W = 18;
  localparam int ACC_W = 28;

  // Timing: chip-centre offset in samples, 24 fraction bits
  localparam int TIME_FRAC_W = 24;
  localparam int TIME_INT_W = 4;
  localparam int TIME_W = TIME_INT_W + TIME_FRAC_W;

  // Segment mid-chip time as reported: 32-bit index and 16 fraction bits
  localparam int SEG_TIME_FRAC_W = 16;
  localparam int SEG_TIME_W = INDEX_W + SEG_TIME_FRAC_W;

  // DLL rate in samples per chip, 2^-24 units
  localparam int RATE_W = 24;

  // NCO phase and frequency, 2^-32 cycle and 2^-32 cycle per sample
  localparam int PHASE_W = 32;
  localparam int FREQ_W = 32;

  // Early-late half-spacing d in 1/64 chip
  localparam int SPACING_W = 6;
  localparam int SPACING_MIN = 2;
  localparam int SPACING_MAX = 32;
  localparam int SPACING_DEFAULT = 8;

  // Half-band upsampler, Q16, sum of both halves is exactly 2^16
  localparam int HB_TAPS = 4;
  localparam int HB_COEF_W = 17;
  localparam logic signed [HB_COEF_W-1:0] HB_COEF0 = 17'sd39739;
  localparam logic signed [HB_COEF_W-1:0] HB_COEF1 = -17'sd8869;
  localparam logic signed [HB_COEF_W-1:0] HB_COEF2 = 17'sd2222;
  localparam logic signed [HB_COEF_W-1:0] HB_COEF3 = -17'sd324;

  // Interpolator: a chip is evaluated on sample floor(t_c) + CHIP_EVAL_DELAY,
  // the window is the last HIST_LEN samples before it plus the sample itself
  localparam int CHIP_EVAL_DELAY = 6;
  localparam int HIST_LEN = 11;

  // Code phase: chips with 16 fraction bits
  localparam int PHASE_FRAC_W = 16;
  localparam int CODE_PHASE_W = CHIP_W + PHASE_FRAC_W;

  // CORDIC
  localparam int CORDIC_ITER = 16;
  localparam int ANGLE_W = 16;
  localparam int MAG_W = 16;

  // Unwrapped phase and regression sums
  localparam int UPHASE_W = 32;
  localparam int SUM_W = 48;

  // Discriminators, Q1.15
  localparam int DISC_W = 16;

  // AGC
  localparam int GAIN_W = 16;
  localparam int GAIN_INDEX_W = 16;
  localparam int GAIN_LEAD = 256;
  localparam int POWER_SUM_W = 43;
  localparam int LOG_TABLE_SIZE = 64;
  localparam int BLOCK_LOG2_MIN = 7;
  localparam int BLOCK_LOG2_MAX = 10;
  localparam int COUNT_W = 16;

  // Records
  localparam int REC_W = 128;
  localparam int REC_FREQ_W = 40;

  // ==========================================================================
  // Sample and head sideband
  // ==========================================================================

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } glj_sample_t;

  typedef struct packed {
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } glj_iq_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] q;
    logic signed [ACC_W-1:0] i;
  } glj_acc_t;

  // Channel run mode held at the head
  typedef enum logic [1:0] {
    RUN_OFF = 2'd0,
    RUN_ACQ = 2'd1,
    RUN_TRACK = 2'd2
  } glj_run_e;

  // Loop mode held in glj_interp, switched through the mode table
  typedef enum logic {
    LOOP_PULLIN = 1'b0,
    LOOP_TRACK = 1'b1
  } glj_loop_e;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [INDEX_W-1:0] index;
    logic [GEN_W-1:0] gen;
    logic active;
    logic start;
    logic acq;
    logic agc_en;
  } glj_head_sb_t;

  typedef struct packed {
    logic valid;
    glj_head_sb_t sb;
    glj_sample_t sample;
  } glj_head_t;

  // ==========================================================================
  // Chip stream (glj_interp to glj_nco to glj_track)
  // ==========================================================================

  typedef struct packed {
    logic valid;
    logic seg_first;
    logic seg_mid;
    logic seg_last;
    logic interval_last;
    glj_loop_e loop_mode;
    logic [UNIT_W-1:0] seg_unit;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] seg_in_interval;
    logic [SEG_TIME_W-1:0] seg_time;
    logic sat;
    glj_iq_t early;
    glj_iq_t prompt;
    glj_iq_t late;
  } glj_chip_t;

  typedef struct packed {
    logic valid;
    glj_head_sb_t sb;
    glj_sample_t sample;
    logic signed [FREQ_W-1:0] fll_corr;
    glj_chip_t chip;
  } glj_interp_out_t;

  typedef struct packed {
    logic valid;
    glj_head_sb_t sb;
    glj_iq_t acq_sample;
    glj_chip_t chip;
  } glj_nco_out_t;

  // ==========================================================================
  // Segment result (glj_track to glj_freq)
  // ==========================================================================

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
    glj_acc_t early;
    glj_acc_t prompt;
    glj_acc_t late;
  } glj_seg_result_t;

  localparam int SEG_RESULT_W = $bits(glj_seg_result_t);

  // ==========================================================================
  // Loop tables (written by one unit each, read by glj_interp)
  // ==========================================================================

  typedef enum logic {
    UNIT_SEGMENT = 1'b0,
    UNIT_INTERVAL = 1'b1
  } glj_unit_kind_e;

  localparam int TABLE_VALUE_W = 32;

  typedef struct packed {
    logic [GEN_W-1:0] gen;
    glj_unit_kind_e kind;
    logic [UNIT_W-1:0] unit;
    // A loop term of this update was clamped (interface section 10)
    logic sat;
    logic [TABLE_VALUE_W-1:0] value;
  } glj_table_entry_t;

  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    glj_table_entry_t entry;
  } glj_table_wr_t;

  // An applied loop update that clamped a loop term (glj_interp to glj_ctrl,
  // interface section 10)
  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
  } glj_loop_clamp_t;

  // DLL discriminator from glj_freq to the DLL filter
  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [UNIT_W-1:0] seg_unit;
    logic signed [DISC_W-1:0] disc;
  } glj_disc_t;

  // Per-segment lock report from glj_freq to glj_ctrl
  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    glj_loop_e loop_mode;
    logic [UNIT_W-1:0] seg_unit;
    logic [INDEX_W-1:0] last_index;
    logic code_lock;
    logic freq_lock;
    logic [7:0] lock_count;
  } glj_lock_t;

  // Track decision from glj_ctrl to glj_freq: no FLL update from seg_unit + 1
  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [UNIT_W-1:0] seg_unit;
  } glj_track_note_t;

  // ==========================================================================
  // Pipeline copy of the configuration (glj_ctrl to the units)
  // ==========================================================================

  typedef enum logic [3:0] {
    CFG_POLY_I = 4'd0,
    CFG_POLY_Q = 4'd1,
    CFG_SEED_I = 4'd2,
    CFG_SEED_Q = 4'd3,
    CFG_DEGREE = 4'd4,
    CFG_PERIOD = 4'd5,
    CFG_NCO_FREQ = 4'd6,
    CFG_SPACING = 4'd7,
    CFG_START_LFSR_I = 4'd8,
    CFG_START_LFSR_Q = 4'd9,
    CFG_START_CHIP = 4'd10,
    CFG_START_OFFSET = 4'd11,
    CFG_INTERVAL_N = 4'd12
  } glj_cfg_field_e;

  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    glj_cfg_field_e field;
    logic [31:0] data;
  } glj_cfg_wr_t;

  // Global loop parameters. The units count segments with the run's own
  // INTERVAL_N from CFG_INTERVAL_N, not with interval_n here.
  typedef struct packed {
    logic [INTERVAL_W-1:0] interval_n;
    logic [15:0] dll_kp;
    logic [15:0] dll_ki;
    logic [15:0] fll_kp_pullin;
    logic [15:0] fll_ki_pullin;
    logic [15:0] fll_kp_track;
    logic [15:0] fll_ki_track;
    logic [15:0] disc_gain;
    logic [MAG_W-1:0] lock_threshold;
    logic [7:0] lock_max;
    logic [FREQ_W-1:0] freq_lock_threshold;
  } glj_loop_cfg_t;

  typedef struct packed {
    logic signed [GAIN_W-1:0] setpoint;
    logic [3:0] block_log2;
    logic [15:0] kp;
    logic [15:0] ki;
    logic [15:0] sat_limit;
    logic signed [GAIN_W-1:0] attack_step;
    logic signed [GAIN_W-1:0] gain_min;
    logic signed [GAIN_W-1:0] gain_max;
  } glj_agc_cfg_t;

  // ==========================================================================
  // Starts and stops (glj_ctrl to the head)
  // ==========================================================================

  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    glj_run_e run;
    logic next_sample;
    logic [INDEX_W-1:0] index;
  } glj_arm_t;

  // Row of the head's arm table
  typedef struct packed {
    logic [GEN_W-1:0] gen;
    glj_run_e run;
    logic next_sample;
    logic [INDEX_W-1:0] index;
  } glj_arm_row_t;

  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
  } glj_stop_t;

  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic refused;
    logic [INDEX_W-1:0] index;
  } glj_start_event_t;

  // ==========================================================================
  // Jump engine
  // ==========================================================================

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [DEGREE_W-1:0] degree;
    logic [LFSR_W-1:0] poly_i;
    logic [LFSR_W-1:0] poly_q;
    logic [LFSR_W-1:0] seed_i;
    logic [LFSR_W-1:0] seed_q;
    logic [CHIP_W-1:0] chip;
  } glj_jump_req_t;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [LFSR_W-1:0] state_i;
    logic [LFSR_W-1:0] state_q;
  } glj_jump_rsp_t;

  // ==========================================================================
  // Interval result (glj_freq to glj_ctrl)
  // ==========================================================================

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] segments;
    logic [INDEX_W-1:0] ref_index;
    logic signed [REC_FREQ_W-1:0] freq;
    logic [CODE_PHASE_W-1:0] code_phase;
    logic [MAG_W-1:0] prompt_mag;
    logic sat;
    logic code_lock;
    logic freq_lock;
  } glj_interval_result_t;

  // ==========================================================================
  // Records (m_axis_rec, 128-bit words, TLAST on the last word)
  // ==========================================================================

  typedef enum logic [3:0] {
    REC_TRACK = 4'd1,
    REC_EVENT = 4'd2,
    REC_ACQ = 4'd3
  } glj_rec_type_e;

  typedef enum logic [3:0] {
    EVT_STARTED = 4'd1,
    EVT_START_REFUSED = 4'd2,
    EVT_TRACK = 4'd3,
    EVT_LOCK_LOST = 4'd4,
    EVT_STOPPED = 4'd5
  } glj_event_e;

  // Track record, word 0
  typedef struct packed {
    glj_rec_type_e rec_type;
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [2:0] reserved0;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] segments;
    logic [4:0] reserved1;
    logic sat;
    logic code_lock;
    logic freq_lock;
    logic [MAG_W-1:0] prompt_mag;
    logic [INDEX_W-1:0] ref_index;
    logic [31:0] reserved2;
  } glj_rec_track0_t;

  // Track record, word 1
  typedef struct packed {
    logic signed [REC_FREQ_W-1:0] freq;
    logic [CODE_PHASE_W-1:0] code_phase;
    logic [REC_W-REC_FREQ_W-CODE_PHASE_W-1:0] reserved;
  } glj_rec_track1_t;

  // Event record, one word
  typedef struct packed {
    glj_rec_type_e rec_type;
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [2:0] reserved0;
    glj_event_e event_code;
    logic [10:0] reserved1;
    logic run_clamp;
    logic [INDEX_W-1:0] index;
    logic [UNIT_W-1:0] seg_unit;
    logic [47:0] reserved2;
  } glj_rec_event_t;

  // ==========================================================================
  // Acquisition (glj_ctrl to glj_acq and back)
  // ==========================================================================

  localparam int ACQ_CAPTURE_SAMPLES = 8192;
  localparam int ACQ_CELLS = 256;
  localparam int ACQ_DWELL_SAMPLES = 512;
  localparam int ACQ_DWELLS = 16;
  localparam int ACQ_WINDOW_W = 13;
  localparam int ACQ_MAX_WINDOW = 4096;
  localparam int ACQ_PEAKS = 4;
  localparam int ACQ_ENERGY_W = 32;
  localparam int ACQ_NOISE_W = 44;
  localparam int ACQ_POS_W = CHIP_W + 2;
  localparam int ACQ_SHIFT_W = 4;
  localparam int ACQ_THRESHOLD_W = 16;
  localparam int ACQ_TIMEOUT_W = 16;

  // Worst-case clocks of one 256-hypothesis batch, including its replica
  // jump; the handoff distance L_H(W) is built from it
  localparam int ACQ_BATCH_CLOCKS = 8704;
  localparam int ACQ_HANDOFF_MARGIN = 512;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [INDEX_W-1:0] start_index;
    logic [ACQ_WINDOW_W-1:0] window;
    logic [CHIP_W-1:0] offset;
    logic [CHIP_W-1:0] period;
    logic [DEGREE_W-1:0] degree;
    logic [LFSR_W-1:0] poly_i;
    logic [LFSR_W-1:0] poly_q;
    logic [LFSR_W-1:0] seed_i;
    logic [LFSR_W-1:0] seed_q;
    logic [ACQ_SHIFT_W-1:0] shift;
    logic [ACQ_THRESHOLD_W-1:0] threshold;
    logic [ACQ_TIMEOUT_W-1:0] timeout;
  } glj_acq_cmd_t;

  typedef struct packed {
    logic [ACQ_POS_W-1:0] position;
    logic [ACQ_ENERGY_W-1:0] energy;
  } glj_acq_peak_t;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic aborted;
    logic detected;
    logic gain_change;
    logic [INDEX_W-1:0] s0;
    logic [CHIP_W:0] h0;
    logic [ACQ_NOISE_W-1:0] noise_sum;
    logic [15:0] cells;
    glj_acq_peak_t [ACQ_PEAKS-1:0] peaks;
  } glj_acq_result_t;

  // Gain word taken by the channelizer, for the capture's gain-change flag
  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    logic [GAIN_INDEX_W-1:0] index;
  } glj_gain_taken_t;

  // Loop gain written at a block end, copied by glj_ctrl for APB reads
  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    logic signed [GAIN_W-1:0] gain;
    // J clamped in a loop block since the AGC was enabled (interface 8.1)
    logic integrator_sat;
  } glj_gain_wr_t;

endpackage
