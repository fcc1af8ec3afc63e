// ============================================================================
// glj_model_cordic.svh
// Integer vectoring CORDIC of the segment sums
// ============================================================================

// ============================================================================
// Constants
// ============================================================================

localparam int CORDIC_STEPS = 16;
localparam int CORDIC_SUM_BITS = 28;
localparam int CORDIC_ANGLE_BITS = 24;
localparam int CORDIC_OUT_BITS = 16;
localparam int CORDIC_ANGLE_DROP = CORDIC_ANGLE_BITS - CORDIC_OUT_BITS;
localparam int CORDIC_PRESHIFT = 6;
localparam int CORDIC_GAIN_SHIFT = 5;
localparam int CORDIC_ROUND_SHIFT = 18;
localparam longint CORDIC_GAIN = 159188;
localparam longint CORDIC_MAG_MAX = 65535;
localparam longint CORDIC_SUM_MIN = -(64'sd1 <<< (CORDIC_SUM_BITS - 1));
localparam longint CORDIC_SUM_MAX = (64'sd1 <<< (CORDIC_SUM_BITS - 1)) - 1;

// Arctangents in 2^-24 turn, as tabulated in the specification
localparam longint CORDIC_ATAN[CORDIC_STEPS] = '{
    2097152,
    1238021,
    654136,
    332050,
    166669,
    83416,
    41718,
    20860,
    10430,
    5215,
    2608,
    1304,
    652,
    326,
    163,
    81
};

// Zero sum, every direction +1
localparam int unsigned CORDIC_ZERO_ANGLE = 18183;

typedef struct {
  int unsigned magnitude;
  int unsigned angle;
} cordic_t;

// ============================================================================
// Integer helpers
// ============================================================================

function automatic longint cordic_pow2(int exponent);
  return 64'sd1 <<< exponent;
endfunction

// floor(value / 2^shift), by division rounded towards minus infinity
function automatic longint cordic_floor(longint value, int shift);
  longint divisor;
  longint quotient;
  divisor  = cordic_pow2(shift);
  quotient = value / divisor;
  if (quotient * divisor > value) quotient = quotient - 1;
  return quotient;
endfunction

function automatic longint cordic_mod(longint value, int bits);
  return value - cordic_floor(value, bits) * cordic_pow2(bits);
endfunction

function automatic int cordic_log2(longint value);
  int result;
  longint rest;
  result = -1;
  rest   = value;
  while (rest > 0) begin
    result++;
    rest = rest / 2;
  end
  return result;
endfunction

// ============================================================================
// Recurrence of section 7.1
// ============================================================================

function automatic cordic_t cordic_vector(longint re, longint im);
  cordic_t result;
  longint x;
  longint y;
  longint z;
  longint largest;
  longint x_next;
  longint y_next;
  longint product;
  longint rounded;
  longint angle;
  int shift;

  // Right half-plane
  if (re < 0) begin
    x = -re;
    y = -im;
    z = cordic_pow2(CORDIC_ANGLE_BITS - 1);
  end else begin
    x = re;
    y = im;
    z = 0;
  end

  // Normalisation
  largest = (y >= 0) ? ((x > y) ? x : y) : ((x > -y - 1) ? x : -y - 1);
  shift   = (largest == 0) ? CORDIC_SUM_BITS - 1 : CORDIC_SUM_BITS - 1 - cordic_log2(largest);
  if (shift >= CORDIC_PRESHIFT) begin
    x = x * cordic_pow2(shift - CORDIC_PRESHIFT);
    y = y * cordic_pow2(shift - CORDIC_PRESHIFT);
  end else begin
    x = cordic_floor(x, CORDIC_PRESHIFT - shift);
    y = cordic_floor(y, CORDIC_PRESHIFT - shift);
  end

  // Iterations
  for (int i = 0; i < CORDIC_STEPS; i++) begin
    if (y >= 0) begin
      x_next = x + cordic_floor(y, i);
      y_next = y - cordic_floor(x, i);
      z = z + CORDIC_ATAN[i];
    end else begin
      x_next = x - cordic_floor(y, i);
      y_next = y + cordic_floor(x, i);
      z = z - CORDIC_ATAN[i];
    end
    x = x_next;
    y = y_next;
    z = cordic_mod(z, CORDIC_ANGLE_BITS);
  end

  // Gain correction and rounding
  product = cordic_floor(x, CORDIC_GAIN_SHIFT) * CORDIC_GAIN;
  rounded = cordic_floor(product + cordic_pow2(CORDIC_ROUND_SHIFT - 1 + shift),
                         CORDIC_ROUND_SHIFT + shift);
  result.magnitude = 32'((rounded > CORDIC_MAG_MAX) ? CORDIC_MAG_MAX : rounded);
  angle = cordic_floor(z + cordic_pow2(CORDIC_ANGLE_DROP - 1), CORDIC_ANGLE_DROP);
  result.angle = 32'(cordic_mod(angle, CORDIC_OUT_BITS));
  return result;
endfunction

// The model's sums are sums of integer chips held exactly in doubles, so the
// rounding only matters for sums formed elsewhere, such as the self-test.
function automatic longint sum_integer(real value);
  longint rounded;
  rounded = longint'($floor(value + 0.5));
  if (rounded < CORDIC_SUM_MIN || rounded > CORDIC_SUM_MAX) begin
    $error("model: correlation sum %f outside %0d bits", value, CORDIC_SUM_BITS);
  end
  return rounded;
endfunction

function automatic cordic_t c_cordic(cplx_t a);
  return cordic_vector(sum_integer(a.re), sum_integer(a.im));
endfunction

// Angle of 16 bits in turns, [-1/2, 1/2)
function automatic real cordic_turns(int unsigned angle);
  real turns;
  turns = real'(angle) / real'(cordic_pow2(CORDIC_OUT_BITS));
  if (turns >= 0.5) turns -= 1.0;
  return turns;
endfunction
