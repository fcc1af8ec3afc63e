// ============================================================================
// glj_channelizer_base_pkg.sv
// Constants, random numbers, codes and pulse of the channelizer
// ============================================================================

// Classes take the names of what they model, not of the file
// verilator lint_off DECLFILENAME
package glj_channelizer_base_pkg;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int NUM_CHANNELS = glj_pkg::MAX_CHANNELS;
  localparam int CHANNEL_WIDTH = glj_pkg::CH_W;
  localparam int SAMPLE_WIDTH = glj_pkg::SAMPLE_W;
  localparam int GAIN_WIDTH = glj_pkg::GAIN_W;
  localparam int GAIN_INDEX_WIDTH = glj_pkg::GAIN_INDEX_W;
  localparam int MIN_DEGREE = glj_pkg::MIN_DEGREE;
  localparam int MAX_DEGREE = glj_pkg::MAX_DEGREE;

  localparam int FULL_SCALE = 2 ** (SAMPLE_WIDTH - 1) - 1;
  localparam real FULL_SCALE_POWER = 32767.0 * 32767.0;
  localparam longint GAIN_INDEX_MASK = (64'd1 << GAIN_INDEX_WIDTH) - 1;
  localparam int GAIN_WINDOW = 256;
  localparam real GAIN_UNITS_PER_DB = 64.0;

  localparam real CHIP_RATE_HZ = 3.84e6;
  localparam int SAMPLES_PER_CHIP = 2;
  localparam real SAMPLE_RATE_HZ = CHIP_RATE_HZ * SAMPLES_PER_CHIP;
  localparam real RRC_ROLLOFF = 0.22;

  localparam int PULSE_SPAN_CHIPS = 8;
  localparam int PULSE_TABLE_STEPS = 1024;
  localparam int PULSE_TABLE_SIZE = 2 * PULSE_SPAN_CHIPS * PULSE_TABLE_STEPS + 1;
  localparam int NOISE_HALF_TAPS = SAMPLES_PER_CHIP * PULSE_SPAN_CHIPS;
  localparam int NOISE_TAPS = 2 * NOISE_HALF_TAPS + 1;
  localparam int NOISE_CACHE_BITS = 6;
  localparam int NOISE_CACHE_SIZE = 1 << NOISE_CACHE_BITS;
  localparam longint CODE_JUMP_CHIPS = 4096;
  localparam longint SPAN = longint'(PULSE_SPAN_CHIPS);

  localparam real PI = 3.14159265358979323846;
  localparam real SQRT2 = 1.41421356237309504880;
  localparam longint unsigned GOLDEN_GAMMA = 64'h9E37_79B9_7F4A_7C15;
  localparam longint NO_TAG = 64'sh8000_0000_0000_0000;

  // ==========================================================================
  // Counter-based random numbers
  // ==========================================================================

  // Draw k of a stream is a pure function of (key, k), so a channel's noise
  // never depends on the order in which channels or samples are generated.
  class glj_counter_random;

    static function longint unsigned mix(longint unsigned value);
      longint unsigned z;
      z = value;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    static function longint unsigned draw(longint unsigned key, longint unsigned counter);
      return mix(key + (counter + 1) * GOLDEN_GAMMA);
    endfunction

    // Uniform on (0, 1]
    static function real uniform(longint unsigned key, longint unsigned counter);
      return (real'(draw(key, counter) >> 11) + 1.0) / 9007199254740992.0;
    endfunction

    // Complex normal with unit variance, E|z|^2 = 1
    static function void complex_normal(longint unsigned key, longint unsigned counter,
                                        output real re, output real im);
      real radius;
      real angle;
      radius = $sqrt(-$ln(uniform(key, 2 * counter)));
      angle = 2.0 * PI * uniform(key, 2 * counter + 1);
      re = radius * $cos(angle);
      im = radius * $sin(angle);
    endfunction

  endclass

  // Sequential stream for interleavers and ready patterns
  class glj_random_stream;

    longint unsigned key;
    longint unsigned counter;

    function new(longint unsigned seed);
      key = glj_counter_random::mix(seed);
      counter = 0;
    endfunction

    function longint unsigned next();
      counter++;
      return glj_counter_random::draw(key, counter);
    endfunction

    // Uniform integer in [low, high]
    function int range(int low, int high);
      longint unsigned span;
      if (high <= low) return low;
      span = longint'(high) - longint'(low) + 1;
      return int'(longint'(low) + longint'(next() % span));
    endfunction

    function real uniform();
      return (real'(next() >> 11) + 1.0) / 9007199254740992.0;
    endfunction

    function bit chance(real probability);
      return uniform() <= probability;
    endfunction

  endclass

  // ==========================================================================
  // LFSR code
  // ==========================================================================

  class glj_lfsr;

    int              degree;
    longint unsigned poly;
    longint unsigned seed;
    longint unsigned mask;
    longint unsigned state;

    function new(int code_degree, longint unsigned code_poly, longint unsigned code_seed);
      degree = code_degree;
      mask   = (64'd1 << degree) - 1;
      poly   = code_poly & mask;
      seed   = code_seed & mask;
      state  = seed;
    endfunction

    function bit chip_bit();
      return state[degree-1];
    endfunction

    function void step();
      bit feedback;
      feedback = state[degree-1];
      state = ((state << 1) & mask) ^ (feedback ? poly : 64'd0);
    endfunction

    function void restart();
      state = seed;
    endfunction

    // Product of two residues modulo g
    function longint unsigned multiply(longint unsigned a, longint unsigned b);
      longint unsigned product;
      longint unsigned term;
      product = 0;
      term = a;
      for (int bit_index = 0; bit_index < degree; bit_index++) begin
        if (b[bit_index]) product ^= term;
        term = (term[degree-1] ? ((term << 1) & mask) ^ poly : (term << 1) & mask);
      end
      return product;
    endfunction

    // state = seed * x^phase mod g
    function void jump(longint unsigned phase);
      longint unsigned result;
      longint unsigned power;
      result = 1;
      power  = 2;
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        if (phase[bit_index]) result = multiply(result, power);
        power = multiply(power, power);
      end
      state = multiply(seed, result);
    endfunction

  endclass

  // I and Q codes with their period and a window of chips by absolute index.
  // Absolute chip k carries code chip k mod P, so negative and unwrapped code
  // phases need no special case.
  class glj_code;

    glj_lfsr               lfsr_i;
    glj_lfsr               lfsr_q;
    longint unsigned       period;
    longint                head_chip;
    longint unsigned       head_phase;
    longint                window_start;
    bit              [1:0] window       [$];

    function new(int degree, longint unsigned poly_i, longint unsigned seed_i,
                 longint unsigned poly_q, longint unsigned seed_q, longint unsigned code_period);
      lfsr_i = new(degree, poly_i, seed_i);
      lfsr_q = new(degree, poly_q, seed_q);
      period = code_period;
      seek(0);
    endfunction

    static function longint unsigned wrap(longint chip, longint unsigned modulus);
      longint remainder;
      remainder = chip % longint'(modulus);
      if (remainder < 0) remainder += longint'(modulus);
      return longint'(remainder);
    endfunction

    function void seek(longint chip);
      head_phase = wrap(chip, period);
      lfsr_i.jump(head_phase);
      lfsr_q.jump(head_phase);
      head_chip = chip;
      window_start = chip;
      window.delete();
    endfunction

    function void advance();
      window.push_back({lfsr_q.chip_bit(), lfsr_i.chip_bit()});
      lfsr_i.step();
      lfsr_q.step();
      head_phase++;
      if (head_phase == period) begin
        head_phase = 0;
        lfsr_i.restart();
        lfsr_q.restart();
      end
      head_chip++;
    endfunction

    // Keep exactly chips first..last in the window
    function void span(longint first, longint last);
      if (first < window_start || first > head_chip + CODE_JUMP_CHIPS) seek(first);
      while (head_chip <= last) advance();
      while (window_start < first) begin
        void'(window.pop_front());
        window_start++;
      end
    endfunction

    function void chip(longint k, output real re, output real im);
      bit [1:0] bits;
      int       offset;
      offset = int'(k - window_start);
      bits = window[offset];
      re = bits[0] ? -1.0 : 1.0;
      im = bits[1] ? -1.0 : 1.0;
    endfunction

    // Chip bits {b_Q, b_I} of absolute chip k, by jump, for checks
    function bit [1:0] chip_bits(longint k);
      glj_lfsr probe_i;
      glj_lfsr probe_q;
      longint unsigned phase;
      phase   = wrap(k, period);
      probe_i = new(lfsr_i.degree, lfsr_i.poly, lfsr_i.seed);
      probe_q = new(lfsr_q.degree, lfsr_q.poly, lfsr_q.seed);
      probe_i.jump(phase);
      probe_q.jump(phase);
      return {probe_q.chip_bit(), probe_i.chip_bit()};
    endfunction

  endclass

  // ==========================================================================
  // Pulse
  // ==========================================================================

  class glj_rrc_pulse;

    static real pulse_table[PULSE_TABLE_SIZE];
    static real noise_taps[NOISE_TAPS];
    static bit built = 1'b0;

    static function real magnitude(real value);
      return (value < 0.0) ? -value : value;
    endfunction

    // Unit-energy root-raised cosine, time in chips
    static function real exact(real t);
      real beta;
      real quarter;
      real sine;
      real cosine;
      beta = RRC_ROLLOFF;
      if (magnitude(t) < 1.0e-12) return 1.0 - beta + 4.0 * beta / PI;

      // Limit at the zero of the denominator, t = 1/(4 beta)
      if (magnitude(magnitude(4.0 * beta * t) - 1.0) < 1.0e-9) begin
        quarter = PI / (4.0 * beta);
        sine = $sin(quarter);
        cosine = $cos(quarter);
        return beta / SQRT2 * ((1.0 + 2.0 / PI) * sine + (1.0 - 2.0 / PI) * cosine);
      end

      sine   = $sin(PI * t * (1.0 - beta));
      cosine = $cos(PI * t * (1.0 + beta));
      return (sine + 4.0 * beta * t * cosine) /
          (PI * t * (1.0 - (4.0 * beta * t) * (4.0 * beta * t)));
    endfunction

    // Raised cosine with unit peak, the autocorrelation of the pulse
    static function real raised_cosine(real t);
      real beta;
      real sinc;
      beta = RRC_ROLLOFF;
      if (magnitude(magnitude(2.0 * beta * t) - 1.0) < 1.0e-9) begin
        return PI / 4.0 * $sin(PI / (2.0 * beta)) / (PI / (2.0 * beta));
      end
      sinc = (magnitude(t) < 1.0e-12) ? 1.0 : $sin(PI * t) / (PI * t);
      return sinc * $cos(PI * beta * t) / (1.0 - (2.0 * beta * t) * (2.0 * beta * t));
    endfunction

    // Tabulate the pulse truncated to the span, rescaled to unit energy, and
    // the noise filter at two samples per chip, rescaled to unit power gain
    static function void build();
      real energy;
      real tap_energy;
      if (built) return;
      energy = 0.0;
      for (int index = 0; index < PULSE_TABLE_SIZE; index++) begin
        pulse_table[index] = exact(real'(index) / PULSE_TABLE_STEPS - PULSE_SPAN_CHIPS);
        energy += pulse_table[index] * pulse_table[index] / PULSE_TABLE_STEPS;
      end
      for (int index = 0; index < PULSE_TABLE_SIZE; index++) begin
        pulse_table[index] = pulse_table[index] / $sqrt(energy);
      end

      tap_energy = 0.0;
      for (int tap = 0; tap < NOISE_TAPS; tap++) begin
        noise_taps[tap] = exact(real'(tap - NOISE_HALF_TAPS) / SAMPLES_PER_CHIP);
        tap_energy += noise_taps[tap] * noise_taps[tap];
      end
      for (int tap = 0; tap < NOISE_TAPS; tap++) begin
        noise_taps[tap] = noise_taps[tap] / $sqrt(tap_energy);
      end
      built = 1'b1;
    endfunction

    // Linear interpolation in the table, within 1e-6 of the exact pulse
    static function real value(real t);
      real position;
      real fraction;
      int  index;
      if (t <= -PULSE_SPAN_CHIPS || t >= PULSE_SPAN_CHIPS) return 0.0;
      position = (t + PULSE_SPAN_CHIPS) * PULSE_TABLE_STEPS;
      index = int'($floor(position));
      if (index >= PULSE_TABLE_SIZE - 1) index = PULSE_TABLE_SIZE - 2;
      fraction = position - index;
      return pulse_table[index] * (1.0 - fraction) + pulse_table[index+1] * fraction;
    endfunction

  endclass

endpackage
