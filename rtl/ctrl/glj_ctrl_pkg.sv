// ============================================================================
// glj_ctrl_pkg.sv
// Control copy, register selects and record helpers
// ============================================================================

package glj_ctrl_pkg;

  import glj_pkg::*;
  import glj_reg_pkg::*;

  // The helpers below take whole structs and read a few fields, and each
  // constant is used by only some of the ctrl modules.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Control copy of one channel bank
  // ==========================================================================

  typedef struct packed {
    logic [LFSR_W-1:0]       poly_i;
    logic [LFSR_W-1:0]       poly_q;
    logic [LFSR_W-1:0]       seed_i;
    logic [LFSR_W-1:0]       seed_q;
    logic [DEGREE_W-1:0]     degree;
    logic [SPACING_W-1:0]    spacing;
    logic [CHIP_W-1:0]       period;
    logic [FREQ_W-1:0]       nco_freq;
    logic [INDEX_W-1:0]      start_index;
    logic [CHIP_W-1:0]       start_chip;
    logic [PHASE_FRAC_W-1:0] start_frac;
    logic [ACQ_WINDOW_W-1:0] acq_window;
  } glj_ctrl_ch_cfg_t;

  localparam glj_ctrl_ch_cfg_t CH_CFG_RESET = '{
      poly_i: '0,
      poly_q: '0,
      seed_i: '0,
      seed_q: '0,
      degree: '0,
      spacing: SPACING_W'(SPACING_DEFAULT),
      period: '0,
      nco_freq: '0,
      start_index: '0,
      start_chip: '0,
      start_frac: '0,
      acq_window: '0
  };

  // Write of the control copy, driven by APB to every copy on one clock
  typedef struct packed {
    logic             valid;
    logic [CH_W-1:0]  ch;
    glj_ctrl_ch_cfg_t data;
    glj_ctrl_ch_cfg_t mask;
  } glj_ctrl_cfg_wr_t;

  // Row of the loader's table: the control copy and the INTERVAL_N of the
  // channel's run, taken when the start is accepted or decided
  typedef struct packed {
    glj_ctrl_ch_cfg_t              cfg;
    logic [INTERVAL_N_VALUE_W-1:0] interval_n;
  } glj_ctrl_load_row_t;

  // Row of the AGC gain copy behind CH_AGC_GAIN
  typedef struct packed {
    logic                    j_sat;
    logic [GAIN_VALUE_W-1:0] gain;
  } glj_ctrl_gain_row_t;

  // Fields of the acquisition command and of the re-acquisition check
  typedef struct packed {
    logic [LFSR_W-1:0]       poly_i;
    logic [LFSR_W-1:0]       poly_q;
    logic [LFSR_W-1:0]       seed_i;
    logic [LFSR_W-1:0]       seed_q;
    logic [DEGREE_W-1:0]     degree;
    logic [SPACING_W-1:0]    spacing;
    logic [CHIP_W-1:0]       period;
    logic [CHIP_W-1:0]       start_chip;
    logic [ACQ_WINDOW_W-1:0] acq_window;
  } glj_ctrl_acq_cfg_t;

  function automatic glj_ctrl_acq_cfg_t acq_cfg_pack(glj_ctrl_ch_cfg_t cfg);
    glj_ctrl_acq_cfg_t packed_cfg;
    packed_cfg.poly_i     = cfg.poly_i;
    packed_cfg.poly_q     = cfg.poly_q;
    packed_cfg.seed_i     = cfg.seed_i;
    packed_cfg.seed_q     = cfg.seed_q;
    packed_cfg.degree     = cfg.degree;
    packed_cfg.spacing    = cfg.spacing;
    packed_cfg.period     = cfg.period;
    packed_cfg.start_chip = cfg.start_chip;
    packed_cfg.acq_window = cfg.acq_window;
    return packed_cfg;
  endfunction

  function automatic glj_ctrl_ch_cfg_t acq_cfg_unpack(glj_ctrl_acq_cfg_t packed_cfg);
    glj_ctrl_ch_cfg_t cfg;
    cfg            = '0;
    cfg.poly_i     = packed_cfg.poly_i;
    cfg.poly_q     = packed_cfg.poly_q;
    cfg.seed_i     = packed_cfg.seed_i;
    cfg.seed_q     = packed_cfg.seed_q;
    cfg.degree     = packed_cfg.degree;
    cfg.spacing    = packed_cfg.spacing;
    cfg.period     = packed_cfg.period;
    cfg.start_chip = packed_cfg.start_chip;
    cfg.acq_window = packed_cfg.acq_window;
    return cfg;
  endfunction

  // Start index of the acquisition and attempt number, one row per channel
  typedef struct packed {
    logic [INDEX_W-1:0]           start_index;
    logic [ACQ_CFG_RETRIES_W-1:0] attempt;
  } glj_ctrl_acq_state_t;

  // ==========================================================================
  // Register selects
  // ==========================================================================

  typedef enum logic [5:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_BUILD,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_IRQ_RAW,
    SEL_REC_DROPPED,
    SEL_INTERVAL_N,
    SEL_DLL_KP,
    SEL_DLL_KI,
    SEL_FLL_KP_PULLIN,
    SEL_FLL_KI_PULLIN,
    SEL_FLL_KP_TRACK,
    SEL_FLL_KI_TRACK,
    SEL_DISC_GAIN,
    SEL_LOCK_THRESHOLD,
    SEL_LOCK_CFG,
    SEL_FREQ_LOCK_THRESHOLD,
    SEL_AGC_ENABLE,
    SEL_AGC_SETPOINT,
    SEL_AGC_CFG,
    SEL_AGC_GAINS,
    SEL_AGC_SAT,
    SEL_AGC_LIMITS,
    SEL_ACQ_CFG,
    SEL_ACQ_THRESHOLD,
    SEL_ACQ_TIMEOUT,
    SEL_CH_COMMAND,
    SEL_CH_STATUS,
    SEL_CH_POLY_I,
    SEL_CH_POLY_Q,
    SEL_CH_SEED_I,
    SEL_CH_SEED_Q,
    SEL_CH_CODE,
    SEL_CH_PERIOD,
    SEL_CH_NCO_FREQ,
    SEL_CH_START_INDEX,
    SEL_CH_START_CHIP,
    SEL_CH_START_FRAC,
    SEL_CH_ACQ_WINDOW,
    SEL_CH_SAMPLE_INDEX,
    SEL_CH_AGC_GAIN,
    SEL_CH_AGC_COUNTS
  } glj_ctrl_sel_e;

  function automatic glj_ctrl_sel_e decode_global(logic [APB_ADDR_W-1:0] addr);
    case (addr)
      REG_ID:                  return SEL_ID;
      REG_VERSION:             return SEL_VERSION;
      REG_BUILD:               return SEL_BUILD;
      REG_IRQ_STATUS:          return SEL_IRQ_STATUS;
      REG_IRQ_ENABLE:          return SEL_IRQ_ENABLE;
      REG_IRQ_RAW:             return SEL_IRQ_RAW;
      REG_REC_DROPPED:         return SEL_REC_DROPPED;
      REG_INTERVAL_N:          return SEL_INTERVAL_N;
      REG_DLL_KP:              return SEL_DLL_KP;
      REG_DLL_KI:              return SEL_DLL_KI;
      REG_FLL_KP_PULLIN:       return SEL_FLL_KP_PULLIN;
      REG_FLL_KI_PULLIN:       return SEL_FLL_KI_PULLIN;
      REG_FLL_KP_TRACK:        return SEL_FLL_KP_TRACK;
      REG_FLL_KI_TRACK:        return SEL_FLL_KI_TRACK;
      REG_DISC_GAIN:           return SEL_DISC_GAIN;
      REG_LOCK_THRESHOLD:      return SEL_LOCK_THRESHOLD;
      REG_LOCK_CFG:            return SEL_LOCK_CFG;
      REG_FREQ_LOCK_THRESHOLD: return SEL_FREQ_LOCK_THRESHOLD;
      REG_AGC_ENABLE:          return SEL_AGC_ENABLE;
      REG_AGC_SETPOINT:        return SEL_AGC_SETPOINT;
      REG_AGC_CFG:             return SEL_AGC_CFG;
      REG_AGC_GAINS:           return SEL_AGC_GAINS;
      REG_AGC_SAT:             return SEL_AGC_SAT;
      REG_AGC_LIMITS:          return SEL_AGC_LIMITS;
      REG_ACQ_CFG:             return SEL_ACQ_CFG;
      REG_ACQ_THRESHOLD:       return SEL_ACQ_THRESHOLD;
      REG_ACQ_TIMEOUT:         return SEL_ACQ_TIMEOUT;
      default:                 return SEL_NONE;
    endcase
  endfunction

  function automatic glj_ctrl_sel_e decode_channel(logic [CH_BANK_OFFSET_W-1:0] offset);
    case (offset)
      REG_CH_COMMAND:      return SEL_CH_COMMAND;
      REG_CH_STATUS:       return SEL_CH_STATUS;
      REG_CH_POLY_I:       return SEL_CH_POLY_I;
      REG_CH_POLY_Q:       return SEL_CH_POLY_Q;
      REG_CH_SEED_I:       return SEL_CH_SEED_I;
      REG_CH_SEED_Q:       return SEL_CH_SEED_Q;
      REG_CH_CODE:         return SEL_CH_CODE;
      REG_CH_PERIOD:       return SEL_CH_PERIOD;
      REG_CH_NCO_FREQ:     return SEL_CH_NCO_FREQ;
      REG_CH_START_INDEX:  return SEL_CH_START_INDEX;
      REG_CH_START_CHIP:   return SEL_CH_START_CHIP;
      REG_CH_START_FRAC:   return SEL_CH_START_FRAC;
      REG_CH_ACQ_WINDOW:   return SEL_CH_ACQ_WINDOW;
      REG_CH_SAMPLE_INDEX: return SEL_CH_SAMPLE_INDEX;
      REG_CH_AGC_GAIN:     return SEL_CH_AGC_GAIN;
      REG_CH_AGC_COUNTS:   return SEL_CH_AGC_COUNTS;
      default:             return SEL_NONE;
    endcase
  endfunction

  function automatic logic sel_read_only(glj_ctrl_sel_e sel);
    return sel inside {SEL_ID, SEL_VERSION, SEL_BUILD, SEL_IRQ_RAW, SEL_REC_DROPPED,
                       SEL_CH_STATUS, SEL_CH_SAMPLE_INDEX, SEL_CH_AGC_GAIN, SEL_CH_AGC_COUNTS};
  endfunction

  function automatic logic sel_channel_cfg(glj_ctrl_sel_e sel);
    return sel inside {[SEL_CH_POLY_I : SEL_CH_ACQ_WINDOW]};
  endfunction

  // Reads that go through a RAM table and take one wait state
  // ==========================================================================
  // Start checks and first chip
  // ==========================================================================

  // 2 (c_1' - phi_S) samples at TIME_FRAC_W fraction bits from the 16-bit
  // start fraction
  localparam int START_OFFSET_SHIFT = TIME_FRAC_W + 1 - PHASE_FRAC_W;
  localparam logic [PHASE_FRAC_W:0] PHASE_ONE = 1 << PHASE_FRAC_W;

  function automatic logic cfg_valid(glj_ctrl_ch_cfg_t cfg,
                                     logic [INTERVAL_N_VALUE_W-1:0] interval_n);
    logic [LFSR_W-1:0] high_bits;
    high_bits = ~((LFSR_W'(1) << cfg.degree) - 1'b1);
    return (cfg.degree >= DEGREE_W'(MIN_DEGREE)) && (cfg.degree <= DEGREE_W'(MAX_DEGREE)) &&
        (cfg.period >= CHIP_W'(CH_PERIOD_MIN)) &&
        (cfg.spacing >= SPACING_W'(SPACING_MIN)) && (cfg.spacing <= SPACING_W'(SPACING_MAX)) &&
        (cfg.seed_i != '0) && (cfg.seed_q != '0) &&
        ((cfg.seed_i & high_bits) == '0) && ((cfg.seed_q & high_bits) == '0) &&
        ((cfg.poly_i & high_bits) == '0) && ((cfg.poly_q & high_bits) == '0) &&
        (cfg.start_chip < cfg.period) &&
        (interval_n >= INTERVAL_N_VALUE_W'(INTERVAL_N_MIN)) &&
        (interval_n <= INTERVAL_N_VALUE_W'(INTERVAL_N_MAX));
  endfunction

  // c_1 = ceil(phi_S) mod P, with the start chip already below P
  function automatic logic [CHIP_W-1:0] first_chip(glj_ctrl_ch_cfg_t cfg);
    logic [CHIP_W-1:0] chip;
    chip = cfg.start_chip + CHIP_W'(cfg.start_frac != '0);
    return (chip == cfg.period) ? '0 : chip;
  endfunction

  function automatic logic [31:0] start_offset(logic [PHASE_FRAC_W-1:0] frac);
    logic [PHASE_FRAC_W:0] rest;
    rest = PHASE_ONE - {1'b0, frac};
    return (frac == '0) ? '0 : 32'(rest) << START_OFFSET_SHIFT;
  endfunction

  // ==========================================================================
  // Acquisition
  // ==========================================================================

  localparam int ACQ_ATTEMPT_W = ACQ_CFG_RETRIES_W;
  localparam int ACQ_BATCH_HALF_CHIPS = 256;
  localparam int ACQ_MAX_BATCHES = 2 * ACQ_MAX_WINDOW / ACQ_BATCH_HALF_CHIPS;
  localparam int ACQ_BATCH_COUNT_W = $clog2(ACQ_MAX_BATCHES + 1);
  localparam int ACQ_HANDOFF_MAX = ACQ_CAPTURE_SAMPLES + ACQ_MAX_BATCHES * ACQ_BATCH_CLOCKS +
      ACQ_HANDOFF_MARGIN;
  localparam int ACQ_HANDOFF_W = $clog2(ACQ_HANDOFF_MAX + 1);
  localparam int ACQ_QUARTER_W = ACQ_POS_W + 1;
  localparam int ACQ_SHIFT_MAX = (1 << ACQ_SHIFT_W) - 1;

  // 1 <= W <= min(4096, P)
  function automatic logic acq_window_valid(glj_ctrl_ch_cfg_t cfg);
    return (cfg.acq_window >= ACQ_WINDOW_W'(CH_ACQ_WINDOW_MIN)) &&
        (cfg.acq_window <= ACQ_WINDOW_W'(CH_ACQ_WINDOW_MAX)) &&
        (CHIP_W'(cfg.acq_window) <= cfg.period);
  endfunction

  function automatic logic acq_cfg_valid(glj_ctrl_ch_cfg_t cfg,
                                         logic [INTERVAL_N_VALUE_W-1:0] interval_n);
    return cfg_valid(cfg, interval_n) && acq_window_valid(cfg);
  endfunction

  // Batches of 256 half-chip hypotheses for W chips, ceil(2W / 256)
  function automatic logic [ACQ_BATCH_COUNT_W-1:0] acq_batches(logic [ACQ_WINDOW_W-1:0] window);
    logic [ACQ_WINDOW_W:0] half_chips;
    half_chips = {window, 1'b0} + (ACQ_WINDOW_W + 1)'(ACQ_BATCH_HALF_CHIPS - 1);
    return ACQ_BATCH_COUNT_W'(half_chips >> $clog2(ACQ_BATCH_HALF_CHIPS));
  endfunction

  // Handoff distance L_H in samples for a number of batches, evaluated on
  // constants only
  function automatic logic [ACQ_HANDOFF_W-1:0] acq_handoff_distance(int batches);
    return ACQ_HANDOFF_W'(ACQ_CAPTURE_SAMPLES + batches * ACQ_BATCH_CLOCKS + ACQ_HANDOFF_MARGIN);
  endfunction

  // Smallest AGC setpoint for each capture shift k: the setpoint implies a
  // noise deviation sigma per component with log2(sigma) = setpoint / 385.318
  // - 1/2, and the shift floor(log2(sigma)) - 1 puts the step in
  // [sigma/4, sigma/2]. The limit is ceil(385.318 (k + 1.5)).
  localparam longint SETPOINT_PER_OCTAVE_E4 = 3853183;

  function automatic int acq_shift_limit(int shift);
    return int'(((2 * longint'(shift) + 3) * SETPOINT_PER_OCTAVE_E4 + 19999) / 20000);
  endfunction

  function automatic logic [ACQ_SHIFT_W-1:0] acq_shift(logic signed [GAIN_W-1:0] setpoint);
    logic [ACQ_SHIFT_W-1:0] shift;
    shift = '0;
    for (int k = 1; k <= ACQ_SHIFT_MAX; k++) begin
      if (int'(setpoint) >= acq_shift_limit(k)) begin
        shift = ACQ_SHIFT_W'(k);
      end
    end
    return shift;
  endfunction

  // ==========================================================================
  // Channel queues
  // ==========================================================================

  // Marks of the start and acquisition queues, one bit per channel: queued
  // while the channel has an entry, pending while that entry is still
  // wanted. A stop clears pending through the active mask, and a new
  // request of the channel reuses its void entry.
  typedef struct packed {
    logic [MAX_CHANNELS-1:0] queued;
    logic [MAX_CHANNELS-1:0] pending;
  } glj_ctrl_queue_marks_t;

  function automatic logic queue_head_void(glj_ctrl_queue_marks_t marks,
                                           logic [MAX_CHANNELS-1:0] active, logic [CH_W-1:0] head);
    return !(marks.pending[head] && active[head]);
  endfunction

  function automatic logic queue_takes(glj_ctrl_queue_marks_t marks, logic [CH_W-1:0] request_ch,
                                       logic pop, logic [CH_W-1:0] head);
    return !marks.queued[request_ch] || (pop && (head == request_ch));
  endfunction

  function automatic glj_ctrl_queue_marks_t queue_marks_next(
      glj_ctrl_queue_marks_t marks, logic [MAX_CHANNELS-1:0] active, logic [CH_W-1:0] head,
      logic pop, logic issue, logic request, logic [CH_W-1:0] request_ch, logic push);
    glj_ctrl_queue_marks_t next;
    next.queued  = marks.queued;
    next.pending = marks.pending & active;
    if (pop) begin
      next.queued[head] = 1'b0;
    end
    if (issue) begin
      next.pending[head] = 1'b0;
    end
    if (push) begin
      next.queued[request_ch] = 1'b1;
    end
    if (request) begin
      next.pending[request_ch] = 1'b1;
    end
    return next;
  endfunction

  // Handoff start handed to the loader: index S, chip and fraction of phi_S
  typedef struct packed {
    logic [CH_W-1:0]         ch;
    logic [GEN_W-1:0]        gen;
    logic [INDEX_W-1:0]      index;
    logic [CHIP_W-1:0]       chip;
    logic [PHASE_FRAC_W-1:0] frac;
  } glj_ctrl_handoff_t;

  typedef enum logic [1:0] {
    ACQ_OUT_DETECTED,
    ACQ_OUT_RETRY,
    ACQ_OUT_FAILED
  } glj_ctrl_acq_outcome_e;

  typedef enum logic [2:0] {
    HANDOFF_IDLE,
    HANDOFF_REMAINDER,
    HANDOFF_SUM,
    HANDOFF_OFFER
  } glj_ctrl_handoff_e;

  // ==========================================================================
  // Start sequence
  // ==========================================================================

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_CONFIG,
    LOAD_WAIT,
    LOAD_LFSR_I,
    LOAD_LFSR_Q,
    LOAD_ARM
  } glj_ctrl_load_e;

  localparam int LOAD_STEPS = 10;
  localparam int LOAD_STEP_W = $clog2(LOAD_STEPS);

  // ==========================================================================
  // Records
  // ==========================================================================

  typedef struct packed {
    logic [CH_W-1:0]    ch;
    logic [GEN_W-1:0]   gen;
    glj_event_e         code;
    logic [INDEX_W-1:0] index;
    logic [UNIT_W-1:0]  seg_unit;
    logic               run_clamp;
  } glj_ctrl_event_t;

  localparam int EVENT_SOURCES = 3;
  localparam int SOURCE_START = 0;
  localparam int SOURCE_LOCK = 1;
  localparam int SOURCE_COMMAND = 2;
  localparam int SOURCE_TRACK = 3;
  localparam int SOURCE_ACQ = 4;
  localparam int RECORD_SOURCES = 5;
  localparam int MAX_RECORD_WORDS = 3;
  localparam int RECORD_WORDS_W = 2;

  // Acquisition result as recorded, with the attempt number. The record of a
  // final failed attempt ends the run.
  typedef struct packed {
    glj_acq_result_t          result;
    logic [ACQ_ATTEMPT_W-1:0] attempt;
    logic                     ends_run;
  } glj_ctrl_acq_rec_t;

  // Acquisition record words, to move into glj_pkg with the other layouts
  typedef struct packed {
    glj_rec_type_e            rec_type;
    logic [CH_W-1:0]          ch;
    logic [GEN_W-1:0]         gen;
    logic                     detected;
    logic                     aborted;
    logic                     gain_change;
    logic [ACQ_ATTEMPT_W-1:0] attempt;
    logic [ACQ_NOISE_W-1:0]   noise_sum;
    logic [INDEX_W-1:0]       s0;
    logic [5:0]               reserved0;
    logic [CHIP_W:0]          h0;
  } glj_ctrl_rec_acq0_t;

  typedef struct packed {
    logic [ACQ_ENERGY_W-1:0] energy0;
    logic [ACQ_ENERGY_W-1:0] energy1;
    logic [ACQ_ENERGY_W-1:0] energy2;
    logic [ACQ_ENERGY_W-1:0] energy3;
  } glj_ctrl_rec_acq1_t;

  typedef struct packed {
    logic [15:0]          cells;
    logic [3:0]           reserved0;
    logic [ACQ_POS_W-1:0] position0;
    logic [ACQ_POS_W-1:0] position1;
    logic [ACQ_POS_W-1:0] position2;
    logic [ACQ_POS_W-1:0] position3;
  } glj_ctrl_rec_acq2_t;

  // Events that end a run pass the generation check on the way out, because
  // they carry the generation of the run they ended.
  function automatic logic event_ends_run(glj_event_e code);
    return code inside {EVT_START_REFUSED, EVT_LOCK_LOST, EVT_STOPPED};
  endfunction

  function automatic logic [REC_W-1:0] event_word(glj_ctrl_event_t event_in);
    glj_rec_event_t word;
    word            = '0;
    word.rec_type   = REC_EVENT;
    word.ch         = event_in.ch;
    word.gen        = event_in.gen;
    word.event_code = event_in.code;
    word.index      = event_in.index;
    word.seg_unit   = event_in.seg_unit;
    word.run_clamp  = event_in.run_clamp;
    return word;
  endfunction

  function automatic logic [REC_W-1:0] track_word0(glj_interval_result_t result);
    glj_rec_track0_t word;
    word               = '0;
    word.rec_type      = REC_TRACK;
    word.ch            = result.ch;
    word.gen           = result.gen;
    word.interval_unit = result.interval_unit;
    word.segments      = result.segments;
    word.sat           = result.sat;
    word.code_lock     = result.code_lock;
    word.freq_lock     = result.freq_lock;
    word.prompt_mag    = result.prompt_mag;
    word.ref_index     = result.ref_index;
    return word;
  endfunction

  function automatic logic [REC_W-1:0] acq_word0(glj_ctrl_acq_rec_t record);
    glj_ctrl_rec_acq0_t word;
    word             = '0;
    word.rec_type    = REC_ACQ;
    word.ch          = record.result.ch;
    word.gen         = record.result.gen;
    word.detected    = record.result.detected;
    word.aborted     = record.result.aborted;
    word.gain_change = record.result.gain_change;
    word.attempt     = record.attempt;
    word.noise_sum   = record.result.noise_sum;
    word.s0          = record.result.s0;
    word.h0          = record.result.h0;
    return word;
  endfunction

  function automatic logic [REC_W-1:0] acq_word1(glj_ctrl_acq_rec_t record);
    glj_ctrl_rec_acq1_t word;
    word.energy0 = record.result.peaks[0].energy;
    word.energy1 = record.result.peaks[1].energy;
    word.energy2 = record.result.peaks[2].energy;
    word.energy3 = record.result.peaks[3].energy;
    return word;
  endfunction

  function automatic logic [REC_W-1:0] acq_word2(glj_ctrl_acq_rec_t record);
    glj_ctrl_rec_acq2_t word;
    word           = '0;
    word.cells     = record.result.cells;
    word.position0 = record.result.peaks[0].position;
    word.position1 = record.result.peaks[1].position;
    word.position2 = record.result.peaks[2].position;
    word.position3 = record.result.peaks[3].position;
    return word;
  endfunction

  function automatic logic [REC_W-1:0] track_word1(glj_interval_result_t result);
    glj_rec_track1_t word;
    word            = '0;
    word.freq       = result.freq;
    word.code_phase = result.code_phase;
    return word;
  endfunction

  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
