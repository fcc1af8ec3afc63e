// ============================================================================
// glj_model_chip.svh
// Fixed-point chip values, NCO table and derotation
// ============================================================================

// ============================================================================
// Constants
// ============================================================================

// Chip time and interpolation position in 2^-24 sample
localparam int CHIP_TIME_BITS = 24;
localparam longint CHIP_TIME_ONE = 64'sd1 <<< CHIP_TIME_BITS;
localparam int CHIP_MU_DROP = 8;
localparam int CHIP_MID_DROP = 8;
localparam int SPACING_SHIFT = 20;
localparam int START_FRAC_BITS = 16;

// Half-band and cubic
localparam longint HALF_BAND_INT[4] = '{39739, -8869, 2222, -324};
localparam int HALF_BAND_SHIFT = 14;
localparam int HORNER_SHIFT = 16;
localparam longint SIXTH = 174763;
localparam int SIXTH_SHIFT = 16;
localparam int VALUE_SHIFT = 18;
localparam int OUT_SHIFT = 4;
localparam longint CHIP_MIN = -(64'sd1 <<< 17);
localparam longint CHIP_MAX = (64'sd1 <<< 17) - 1;

// NCO phase and quarter-wave table
localparam int NCO_DROP = 12;
localparam int NCO_PHASE_BITS = 20;
localparam int QUADRANT_BITS = 18;
localparam int TABLE_FRAC_BITS = 10;
localparam int TABLE_STEPS = 256;
localparam int TABLE_SLOPE_SHIFT = 16;
localparam int TRIG_BITS = 17;

typedef struct {
  longint re;
  longint im;
} chip_value_t;

function automatic chip_value_t chip_make(longint re, longint im);
  chip_value_t value;
  value.re = re;
  value.im = im;
  return value;
endfunction

function automatic cplx_t chip_cplx(chip_value_t value);
  return c_make(real'(value.re), real'(value.im));
endfunction

function automatic longint chip_saturate(longint value);
  if (value < CHIP_MIN) return CHIP_MIN;
  if (value > CHIP_MAX) return CHIP_MAX;
  return value;
endfunction

// ============================================================================
// Chip path of one channel
// ============================================================================

class glj_model_chip;
  // Chips in double precision without the rounding, for the self-test of the
  // loops on clean input
  bit exact;

  int sample_i[HISTORY];
  int sample_q[HISTORY];
  longint count;

  static longint table_base[TABLE_STEPS + 1];
  static longint table_slope[TABLE_STEPS + 1];
  static bit table_ready = 0;

  function new();
    exact = 0;
    build_table();
    restart();
  endfunction

  function void restart();
    foreach (sample_i[k]) begin
      sample_i[k] = 0;
      sample_q[k] = 0;
    end
    count = 0;
  endfunction

  function void push(int i, int q);
    sample_i[count[HISTORY_BITS-1:0]] = i;
    sample_q[count[HISTORY_BITS-1:0]] = q;
    count++;
  endfunction

  // Samples before the start and not yet taken are zero
  function longint input_at(longint k, bit quadrature);
    if (k < 0 || k >= count) return 0;
    return quadrature ? longint'(sample_q[k[HISTORY_BITS-1:0]]) :
        longint'(sample_i[k[HISTORY_BITS-1:0]]);
  endfunction

  // ==========================================================================
  // Upsampling and interpolation
  // ==========================================================================

  // U[m] in units of 2^-2
  function longint upsampled(longint m, bit quadrature);
    longint n;
    longint sum;
    if (m % 2 == 0) return 4 * input_at(m / 2, quadrature);
    n   = (m - 1) / 2;
    sum = 0;
    for (int k = 0; k < 4; k++) begin
      sum += HALF_BAND_INT[k] * (input_at(n - longint'(k), quadrature) +
                                 input_at(n + 1 + longint'(k), quadrature));
    end
    return cordic_floor(sum + cordic_pow2(HALF_BAND_SHIFT - 1), HALF_BAND_SHIFT);
  endfunction

  // V at position p on the upsampled sequence, p in 2^-24
  function longint interpolate_part(longint p, bit quadrature);
    longint m0;
    longint mu;
    longint y_m1;
    longint y_0;
    longint y_1;
    longint y_2;
    longint w3;
    longint w2;
    longint w1;
    longint h2;
    longint h1;
    longint g;
    longint t;
    m0 = cordic_floor(p, CHIP_TIME_BITS);
    mu = cordic_floor(p - m0 * CHIP_TIME_ONE, CHIP_MU_DROP);
    y_m1 = upsampled(m0 - 1, quadrature);
    y_0 = upsampled(m0, quadrature);
    y_1 = upsampled(m0 + 1, quadrature);
    y_2 = upsampled(m0 + 2, quadrature);

    w3 = y_2 - y_m1 + 3 * (y_0 - y_1);
    w2 = 3 * (y_m1 + y_1) - 6 * y_0;
    w1 = 6 * y_1 - y_2 - 3 * y_0 - 2 * y_m1;
    h2 = cordic_floor(w3 * mu, HORNER_SHIFT) + w2;
    h1 = cordic_floor(h2 * mu, HORNER_SHIFT) + w1;
    g = cordic_floor(SIXTH * mu + cordic_pow2(SIXTH_SHIFT - 1), SIXTH_SHIFT);
    t = cordic_floor(h1 * g, VALUE_SHIFT) + 4 * y_0;
    return chip_saturate(cordic_floor(t + cordic_pow2(OUT_SHIFT - 1), OUT_SHIFT));
  endfunction

  function chip_value_t interpolate(longint p);
    return chip_make(interpolate_part(p, 0), interpolate_part(p, 1));
  endfunction

  function real exact_part(longint p, bit quadrature);
    longint m0;
    real mu;
    real y[4];
    real c1;
    real c2;
    real c3;
    m0 = cordic_floor(p, CHIP_TIME_BITS);
    mu = real'(p - m0 * CHIP_TIME_ONE) / real'(CHIP_TIME_ONE);
    for (int j = 0; j < 4; j++) y[j] = real'(upsampled_exact(m0 - 1 + longint'(j), quadrature));
    c3 = (y[3] - y[0]) / 6.0 + (y[1] - y[2]) / 2.0;
    c2 = (y[0] + y[2]) / 2.0 - y[1];
    c1 = y[2] - y[3] / 6.0 - y[1] / 2.0 - y[0] / 3.0;
    return ((c3 * mu + c2) * mu + c1) * mu + y[1];
  endfunction

  function real upsampled_exact(longint m, bit quadrature);
    longint n;
    real sum;
    if (m % 2 == 0) return real'(input_at(m / 2, quadrature));
    n   = (m - 1) / 2;
    sum = 0.0;
    for (int k = 0; k < 4; k++) begin
      sum += real'(HALF_BAND_INT[k]) / 65536.0 * real'(input_at(n - longint'(k), quadrature) +
                                                       input_at(n + 1 + longint'(k), quadrature));
    end
    return sum;
  endfunction

  // Derotated chip at position p for NCO phase theta
  function cplx_t value_at(longint p, int unsigned theta);
    real angle;
    if (exact) begin
      angle = TWO_PI * real'(theta) / TWO_POW_32;
      return c_mul(c_make(exact_part(p, 0), exact_part(p, 1)), c_make($cos(angle), -$sin(angle)));
    end
    return chip_cplx(derotate(interpolate(p), theta));
  endfunction

  // ==========================================================================
  // NCO table and derotation
  // ==========================================================================

  static function void build_table();
    real step;
    if (table_ready) return;
    step = TWO_PI / 1024.0;
    for (int k = 0; k <= TABLE_STEPS; k++) begin
      table_base[k] = longint'($floor(131072.0 * $sin(step * real'(k)) + 0.5));
      table_slope[k] = (k == TABLE_STEPS) ? 0 :
          longint'($floor(8388608.0 * ($sin(step * real'(k + 1)) - $sin(step * real'(k))) + 0.5));
    end
    table_ready = 1;
  endfunction

  static function longint quarter_wave(longint quadrant, longint offset);
    longint a;
    int k;
    longint value;
    a = (quadrant % 2 == 0) ? offset : cordic_pow2(QUADRANT_BITS) - offset;
    k = int'(a >>> TABLE_FRAC_BITS);
    value = table_base[k] + cordic_floor(
        table_slope[k] * (a % cordic_pow2(TABLE_FRAC_BITS)) + cordic_pow2(TABLE_SLOPE_SHIFT - 1),
        TABLE_SLOPE_SHIFT);
    return (quadrant < 2) ? value : -value;
  endfunction

  // C and S in 2^-17 for a 32-bit phase
  static function void cosine_sine(int unsigned theta, output longint cosine, output longint sine);
    longint phase;
    longint quadrant;
    longint offset;
    build_table();
    phase = cordic_mod(cordic_floor(longint'(theta) + cordic_pow2(NCO_DROP - 1), NCO_DROP),
                       NCO_PHASE_BITS);
    quadrant = phase >>> QUADRANT_BITS;
    offset = cordic_mod(phase, QUADRANT_BITS);
    sine = quarter_wave(quadrant, offset);
    cosine = quarter_wave((quadrant + 1) % 4, offset);
  endfunction

  // value e^{-j 2 pi theta 2^-32}, rounded half up to the input LSB
  static function chip_value_t derotate(chip_value_t value, int unsigned theta);
    longint cosine;
    longint sine;
    cosine_sine(theta, cosine, sine);
    return chip_make(
        chip_saturate(cordic_floor(value.re * cosine + value.im * sine + cordic_pow2(TRIG_BITS - 1),
                                   TRIG_BITS)),
        chip_saturate(cordic_floor(value.im * cosine - value.re * sine + cordic_pow2(TRIG_BITS - 1),
                                   TRIG_BITS)));
  endfunction
endclass
