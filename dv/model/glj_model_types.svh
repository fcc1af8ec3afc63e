// ============================================================================
// glj_model_types.svh
// Register map, configuration and expected records
// ============================================================================

// ============================================================================
// Register map
// ============================================================================

localparam int unsigned REG_ID = 32'h000;
localparam int unsigned REG_VERSION = 32'h004;
localparam int unsigned REG_BUILD = 32'h008;
localparam int unsigned REG_IRQ_STATUS = 32'h010;
localparam int unsigned REG_IRQ_ENABLE = 32'h014;
localparam int unsigned REG_IRQ_RAW = 32'h018;
localparam int unsigned REG_REC_DROPPED = 32'h01C;
localparam int unsigned REG_INTERVAL_N = 32'h020;
localparam int unsigned REG_DLL_KP = 32'h024;
localparam int unsigned REG_DLL_KI = 32'h028;
localparam int unsigned REG_FLL_KP_PULLIN = 32'h02C;
localparam int unsigned REG_FLL_KI_PULLIN = 32'h030;
localparam int unsigned REG_FLL_KP_TRACK = 32'h034;
localparam int unsigned REG_FLL_KI_TRACK = 32'h038;
localparam int unsigned REG_DISC_GAIN = 32'h03C;
localparam int unsigned REG_LOCK_THRESHOLD = 32'h040;
localparam int unsigned REG_LOCK_CFG = 32'h044;
localparam int unsigned REG_FREQ_LOCK_THRESHOLD = 32'h048;
localparam int unsigned REG_AGC_ENABLE = 32'h050;
localparam int unsigned REG_AGC_SETPOINT = 32'h054;
localparam int unsigned REG_AGC_CFG = 32'h058;
localparam int unsigned REG_AGC_GAINS = 32'h05C;
localparam int unsigned REG_AGC_SAT = 32'h060;
localparam int unsigned REG_AGC_LIMITS = 32'h064;
localparam int unsigned REG_ACQ_CFG = 32'h070;
localparam int unsigned REG_ACQ_THRESHOLD = 32'h074;
localparam int unsigned REG_ACQ_TIMEOUT = 32'h078;
localparam int unsigned GLOBAL_LAST = 32'h0FC;

localparam int unsigned BANK_BASE = 32'h800;
localparam int unsigned BANK_STRIDE = 32'h040;
localparam int unsigned CH_COMMAND = 32'h00;
localparam int unsigned CH_STATUS = 32'h04;
localparam int unsigned CH_POLY_I = 32'h08;
localparam int unsigned CH_POLY_Q = 32'h0C;
localparam int unsigned CH_SEED_I = 32'h10;
localparam int unsigned CH_SEED_Q = 32'h14;
localparam int unsigned CH_CODE = 32'h18;
localparam int unsigned CH_PERIOD = 32'h1C;
localparam int unsigned CH_NCO_FREQ = 32'h20;
localparam int unsigned CH_START_INDEX = 32'h24;
localparam int unsigned CH_START_CHIP = 32'h28;
localparam int unsigned CH_START_FRAC = 32'h2C;
localparam int unsigned CH_SAMPLE_INDEX = 32'h30;
localparam int unsigned CH_AGC_GAIN = 32'h34;
localparam int unsigned CH_AGC_COUNTS = 32'h38;
localparam int unsigned CH_ACQ_WINDOW = 32'h3C;
localparam int unsigned BANK_WORDS = 16;

localparam int unsigned ID_VALUE = 32'h474C_4A50;
localparam int unsigned VERSION_VALUE = 32'h0001_0000;

localparam int unsigned CMD_START_AT = 32'h1;
localparam int unsigned CMD_START_ACQ = 32'h2;
localparam int unsigned CMD_STOP = 32'h4;

// Reset values
localparam int unsigned RST_INTERVAL_N = 150;
localparam int unsigned RST_DLL_KP = 2048;
localparam int unsigned RST_DLL_KI = 32768;
localparam int unsigned RST_FLL_KP_PULLIN = 4096;
localparam int unsigned RST_FLL_KI_PULLIN = 4096;
localparam int unsigned RST_FLL_KP_TRACK = 32768;
localparam int unsigned RST_FLL_KI_TRACK = 4096;
localparam int unsigned RST_DISC_GAIN = 4386;
localparam int unsigned RST_LOCK_THRESHOLD = 100;
localparam int unsigned RST_LOCK_CFG = 32'h0400_2040;
localparam int unsigned RST_FREQ_LOCK_THRESHOLD = 32'h0001_0000;
localparam int unsigned RST_AGC_SETPOINT = 4818;
localparam int unsigned RST_AGC_CFG = 32'h0000_0008;
localparam int unsigned RST_AGC_GAINS = 32'h0000_0060;
localparam int unsigned RST_AGC_SAT = 32'h00C0_0010;
localparam int unsigned RST_AGC_LIMITS = 32'h7FFF_8000;
localparam int unsigned RST_ACQ_CFG = 32'h0000_0002;
localparam int unsigned RST_ACQ_THRESHOLD = 32'h0000_2940;
localparam int unsigned RST_ACQ_TIMEOUT = 32'h0000_FFFF;
localparam int unsigned RST_CH_CODE = 32'h0000_0800;
localparam int unsigned RST_SPACING = 8;

// Field masks
localparam int unsigned MASK_LFSR = 32'h01FF_FFFF;
localparam int unsigned MASK_CODE = 32'h0000_3F1F;
localparam int unsigned MASK_FRAC = 32'h0000_FFFF;
localparam int unsigned MASK_HALF = 32'h0000_FFFF;
localparam int unsigned MASK_BYTE = 32'h0000_00FF;
localparam int unsigned MASK_NIBBLE = 32'h0000_000F;
localparam int unsigned MASK_IRQ = 32'h0000_00FF;
localparam int unsigned MASK_ACQ_CFG = 32'h0000_010F;
localparam int unsigned MASK_WINDOW = 32'h0000_1FFF;
localparam int unsigned MASK_RETRIES = 32'h0000_000F;
localparam int ACQ_AUTO_BIT = 8;

// ============================================================================
// Specification constants
// ============================================================================

localparam int MAX_CHANNELS = 32;
localparam int SEGMENT_CHIPS = 256;
localparam int MIDDLE_CHIP = 128;
localparam int EVAL_DELAY = 6;
localparam int HISTORY_BITS = 4;
localparam int HISTORY = 1 << HISTORY_BITS;
localparam int GAIN_LEAD = 256;
localparam int INDEX_FIELD = 65536;
localparam real TWO_PI = 6.283185307179586;
localparam real TWO_POW_32 = 4294967296.0;
localparam real NCO_PER_TURN_PER_SEGMENT = 8388608.0;
localparam real MAG_UNIT = 2048.0;
localparam real MAG_MAX = 65535.0;
localparam real RATE_LIMIT = 0.125;
localparam longint FLL_MIN = -64'sd2147483648;
localparam longint FLL_MAX = 64'sd2147483647;
localparam real FLL_TRACK_ERROR_LIMIT = 8388607.0;
localparam real QUOTIENT_LIMIT = 4.0 - 1.0 / 4194304.0;
localparam real REC_FREQ_WRAP = 1099511627776.0;
localparam real REC_FREQ_SCALE = 256.0;
localparam real PHASE_SCALE = 65536.0;
localparam real QUIET_LEVEL = 16384.0;
localparam int FULL_SCALE_POS = 32767;
localparam int FULL_SCALE_NEG = -32768;

// Acquisition
localparam int CAPTURE_SAMPLES = 8192;
localparam int COHERENT_SAMPLES = 512;
localparam int NONCOHERENT_BLOCKS = 16;
localparam int BATCH_HYPOTHESES = 256;
localparam int HANDOFF_BATCH_SAMPLES = 8704;
localparam int HANDOFF_TAIL_SAMPLES = 512;
localparam int WINDOW_MAX = 4096;
localparam int ACQ_PEAKS = 4;
localparam int QUANT_MIN = -8;
localparam int QUANT_MAX = 7;
localparam int SHIFT_MAX = 15;
localparam real SHIFT_STEP = 385.318;
localparam real SHIFT_BIAS = 1.5;
localparam longint STRADDLE_WEIGHT = 19;
localparam int STRADDLE_SHIFT = 6;
localparam int THRESHOLD_SHIFT = 12;
localparam longint unsigned NOISE_SUM_MAX = 64'h0000_0FFF_FFFF_FFFF;
localparam longint NEAR_QUARTERS = 4;
localparam int unsigned FRAC_UNIT = 16384;

// ============================================================================
// Comparison tolerances
// ============================================================================

// Segment phase. The sums of the design differ by up to 1e-5 turn, which
// moves the 16-bit CORDIC angle by at most 2 LSB (3.05e-5 turn).
localparam real ANGLE_TOLERANCE = 4.0e-5;
localparam real MAG_FLOOR = 2.0;
localparam real MAG_RELATIVE = 1.0 / 1024.0;
localparam real PHASE_TOLERANCE = 1.0 / 512.0;
localparam real FREQ_FLOOR = 2.0;
localparam real TIME_MARGIN = 1.0e-3;

// Residual quotient near its limit, where the design's sums may fall on the
// other side of it
localparam real QUOTIENT_MARGIN = 1.0 / 64.0;

// Samples of its channel after which a status change must show in CH_STATUS
localparam int unsigned STATUS_WINDOW = 1024;
localparam int STATUS_ALTERNATIVES = 4;

// CH_STATUS fields compared by state
localparam int unsigned STATUS_MASK_STATE_GEN = 32'h0000_00F7;
localparam int unsigned STATUS_MASK_LOCK = 32'h0000_FF00;
localparam int unsigned STATUS_MASK_GEN = 32'h0000_00F0;

// Channel states as in CH_STATUS
typedef enum int {
  ST_IDLE = 0,
  ST_STARTING = 1,
  ST_ACQUIRE = 2,
  ST_PULLIN = 3,
  ST_TRACK = 4,
  ST_LOST = 5
} state_e;

typedef enum int {
  KIND_TRACK = 1,
  KIND_EVENT = 2,
  KIND_ACQ   = 3
} rec_kind_e;

typedef enum int {
  EV_STARTED = 1,
  EV_START_REFUSED = 2,
  EV_TRACK = 3,
  EV_LOCK_LOST = 4,
  EV_STOPPED = 5
} event_e;

// IRQ causes
localparam int IRQ_START_REFUSED = 0;
localparam int IRQ_LOCK_LOST = 1;
localparam int IRQ_REC_DROPPED = 2;
localparam int IRQ_GAIN_LATE = 3;
localparam int IRQ_SATURATION = 4;
localparam int IRQ_ACQ_DONE = 5;
localparam int IRQ_ACQ_FAILED = 6;
localparam int IRQ_CAPTURE_ABORTED = 7;
localparam int unsigned IRQ_PREDICTED = (32'd1 << IRQ_START_REFUSED) | (32'd1 << IRQ_LOCK_LOST);

// Earlier CH_STATUS value that a read may still return
typedef struct {
  int unsigned index;
  int unsigned word;
  int unsigned mask;
} status_step_t;

// ============================================================================
// Complex arithmetic
// ============================================================================

typedef struct {
  real re;
  real im;
} cplx_t;

function automatic cplx_t c_make(real re, real im);
  cplx_t result;
  result.re = re;
  result.im = im;
  return result;
endfunction

function automatic cplx_t c_add(cplx_t a, cplx_t b);
  return c_make(a.re + b.re, a.im + b.im);
endfunction

function automatic cplx_t c_sub(cplx_t a, cplx_t b);
  return c_make(a.re - b.re, a.im - b.im);
endfunction

function automatic cplx_t c_scale(cplx_t a, real k);
  return c_make(a.re * k, a.im * k);
endfunction

function automatic cplx_t c_mul(cplx_t a, cplx_t b);
  return c_make(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
endfunction

function automatic cplx_t c_mul_conj(cplx_t a, cplx_t b);
  return c_make(a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im);
endfunction

function automatic real c_abs(cplx_t a);
  return $hypot(a.re, a.im);
endfunction

function automatic real c_norm(cplx_t a);
  return a.re * a.re + a.im * a.im;
endfunction

// Angle in turns, [-1/2, 1/2)
function automatic real c_turns(cplx_t a);
  real turns;
  turns = $atan2(a.im, a.re) / TWO_PI;
  if (turns >= 0.5) turns -= 1.0;
  return turns;
endfunction

// ============================================================================
// Scalar helpers
// ============================================================================

function automatic real abs_real(real x);
  return (x < 0.0) ? -x : x;
endfunction

function automatic real wrap_turn(real x);
  return x - $floor(x + 0.5);
endfunction

function automatic real clamp(real x, real low, real high);
  if (x < low) return low;
  if (x > high) return high;
  return x;
endfunction

function automatic real mod_real(real x, real m);
  real result;
  result = x - m * $floor(x / m);
  if (result >= m) result -= m;
  if (result < 0.0) result = 0.0;
  return result;
endfunction

function automatic longint saturate32(longint value);
  if (value < FLL_MIN) return FLL_MIN;
  if (value > FLL_MAX) return FLL_MAX;
  return value;
endfunction

// Record frequency in 2^-40 cycle per sample: the NCO word in force modulo
// 2^32, plus F, modulo 2^40 as a signed field
function automatic real record_freq(int nco_freq, real correction, real residual);
  real word;
  real freq;
  word = real'(int'(longint'(nco_freq) + longint'(correction)));
  freq = (word + residual) * REC_FREQ_SCALE;
  return freq - REC_FREQ_WRAP * $floor(freq / REC_FREQ_WRAP + 0.5);
endfunction

function automatic int sign_extend16(int unsigned value);
  return int'(signed'(16'(value)));
endfunction

function automatic real mag_tolerance(real magnitude);
  return MAG_FLOOR + MAG_RELATIVE * magnitude;
endfunction

// Sum of the regression weights' magnitudes, turns per segment per turn
function automatic real weight_sum(int n);
  real sum;
  sum = 0.0;
  if (n < 2) return 0.0;
  for (int j = 0; j < n; j++) begin
    sum += abs_real(12.0 * (real'(j) - real'(n - 1) / 2.0)) /
        (real'(n) * (real'(n) * real'(n) - 1.0));
  end
  return sum;
endfunction

// Frequency tolerance in NCO units for an interval of n segments
function automatic real freq_tolerance(int n);
  return ANGLE_TOLERANCE * weight_sum(n) * NCO_PER_TURN_PER_SEGMENT + FREQ_FLOOR;
endfunction

// Difference of two pull-in errors whose angles each carry the angle tolerance
localparam real PULLIN_ERROR_SPREAD = 2.0 * ANGLE_TOLERANCE * NCO_PER_TURN_PER_SEGMENT;

// Linear bound of a difference, one coefficient per independent source of
// magnitude at most one
class glj_model_spread;
  real coefficients[$];

  function glj_model_spread copy();
    copy = new();
    copy.coefficients = coefficients;
  endfunction

  function void add(glj_model_spread other, real scale);
    foreach (other.coefficients[k]) begin
      while (coefficients.size() <= k) coefficients.push_back(0.0);
      coefficients[k] += scale * other.coefficients[k];
    end
  endfunction

  function void add_term(int unsigned source, real size);
    while (coefficients.size() <= int'(source)) coefficients.push_back(0.0);
    coefficients[source] += size;
  endfunction

  function real bound();
    real sum;
    sum = 0.0;
    foreach (coefficients[k]) sum += abs_real(coefficients[k]);
    return sum;
  endfunction
endclass

// Distance on a circle of the given period
function automatic real circular_distance(real a, real b, real period);
  real d;
  d = mod_real(a - b, period);
  if (d > period / 2.0) d = period - d;
  return d;
endfunction

// ============================================================================
// Configuration
// ============================================================================

typedef struct {
  int unsigned interval_n;
  int unsigned dll_kp;
  int unsigned dll_ki;
  int unsigned fll_kp_pullin;
  int unsigned fll_ki_pullin;
  int unsigned fll_kp_track;
  int unsigned fll_ki_track;
  int unsigned disc_gain;
  int unsigned lock_threshold;
  int unsigned lock_max;
  int unsigned lock_track;
  int unsigned pullin_limit;
  int unsigned freq_lock_threshold;
} loop_cfg_t;

typedef struct {
  int setpoint;
  int unsigned block_log2;
  int unsigned kp;
  int unsigned ki;
  int unsigned sat_limit;
  int attack_step;
  int gain_min;
  int gain_max;
} agc_cfg_t;

typedef struct {
  int unsigned poly_i;
  int unsigned poly_q;
  int unsigned seed_i;
  int unsigned seed_q;
  int unsigned degree;
  int unsigned spacing;
  int unsigned period;
  int nco_freq;
  int unsigned start_index;
  int unsigned start_chip;
  int unsigned start_frac;
} chan_cfg_t;

typedef struct {
  int unsigned retries;
  bit auto_reacquire;
  int unsigned threshold;
  int unsigned setpoint;
  int unsigned timeout;
} acq_cfg_t;

// Acquisition record fields as the design wrote them
typedef struct {
  bit detected;
  bit aborted;
  bit gain_change;
  int unsigned attempt;
  longint unsigned noise_sum;
  int unsigned capture_index;
  int unsigned half_chip;
  longint unsigned energy[ACQ_PEAKS];
  int unsigned position[ACQ_PEAKS];
  int unsigned cells;
} acq_seen_t;

// ============================================================================
// Expected record
// ============================================================================

typedef class glj_model_acq;

class glj_exp_record;
  rec_kind_e kind;
  int ch;
  int gen;

  // Channel index of the sample on which the model produced it
  int unsigned made_at;

  // Event
  event_e event_code;
  int unsigned index;
  bit index_care;
  int unsigned segment;
  bit segment_care;
  real index_time;

  // Run clamp of a lock-lost or stopped event, and the clock it was made on
  bit run_clamp;
  bit run_clamp_care;
  longint unsigned made_clock;

  // Track
  int unsigned interval;
  int unsigned segments;
  bit sat;
  bit sat_care;
  bit code_lock;
  bit freq_lock;
  bit freq_lock_care;
  real prompt_mag;
  int unsigned ref_index;
  real ref_time;
  real freq;
  real code_phase;
  int unsigned period;
  real rho;
  real mean_offset;

  // Acquisition, with the search that the design's capture index selects
  bit acq_detected;
  bit acq_aborted;
  bit gain_change;
  bit gain_change_care;
  int unsigned attempt;
  int unsigned capture_index;
  int unsigned half_chip;
  glj_model_acq search;

  function string describe();
    if (kind == KIND_ACQ) begin
      return $sformatf(
          "acquisition ch %0d gen %0d attempt %0d detected %0d aborted %0d gain change %0d S0 %0d h0 %0d%s",
          ch,
          gen,
          attempt,
          acq_detected,
          acq_aborted,
          gain_change,
          capture_index,
          half_chip,
          (search != null) ? search.describe() : ""
      );
    end
    if (kind == KIND_EVENT) begin
      if (!run_clamp_care) begin
        return $sformatf("event ch %0d gen %0d code %0d index %0d seg %0d clamp %0d (open)", ch,
                         gen, event_code, index, segment, run_clamp);
      end
      return $sformatf("event ch %0d gen %0d code %0d index %0d seg %0d clamp %0d", ch, gen,
                       event_code, index, segment, run_clamp);
    end
    return $sformatf(
        "track ch %0d gen %0d interval %0d N %0d sref %0d freq %0.1f phase %0.5f (rho %0.5f, mean offset %0.4f) mag %0.2f lock %0d%0d sat %0d%0s",
        ch,
        gen,
        interval,
        segments,
        ref_index,
        freq,
        code_phase,
        rho,
        mean_offset,
        prompt_mag,
        code_lock,
        freq_lock,
        sat,
        sat_care ? "" : " (open)"
    );
  endfunction
endclass

// ============================================================================
// Segment trace
// ============================================================================

typedef struct {
  int unsigned segment;
  int unsigned last_index;
  real mag_early;
  real mag_prompt;
  real mag_late;
  real angle;
  real phase;
  real disc;
  real integrator;
  real rate;
  real fll;
  int unsigned lock_count;
} seg_trace_t;

// ============================================================================
// AGC block result
// ============================================================================

class glj_agc_block;
  int ch;
  int unsigned number;
  int unsigned last_index;
  int unsigned apply_index;
  real power;
  real level;
  real error;
  int unsigned full_scale;
  int unsigned length;
  bit attack;
  bit step;
  bit level_care;
  int unsigned kp;
  int unsigned ki;
  int attack_step;
  int gain_min;
  int gain_max;
  real gain;
  real integrator;
  bit integrator_clamped;
endclass
