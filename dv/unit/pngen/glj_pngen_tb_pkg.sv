// ============================================================================
// glj_pngen_tb_pkg.sv
// Bit-serial code models for the code bank tests
// ============================================================================

package glj_pngen_tb_pkg;

  localparam int MAX_DEGREE = 25;
  localparam int CHIP_BITS = 25;

  typedef logic [MAX_DEGREE-1:0] poly_t;

  // ==========================================================================
  // GF(2) polynomial arithmetic modulo g
  // ==========================================================================

  // One Galois step, which is also a multiply by x modulo g
  function automatic poly_t lfsr_step(poly_t state, poly_t poly, int degree);
    poly_t mask;
    logic  top;
    mask = poly_t'((64'(1) << degree) - 1);
    top  = state[degree-1];
    return ((state << 1) & mask) ^ (top ? poly : '0);
  endfunction

  // a * b modulo g, Horner over the bits of b
  function automatic poly_t mul_mod(poly_t a, poly_t b, poly_t poly, int degree);
    poly_t product;
    product = '0;
    for (int bit_pos = degree - 1; bit_pos >= 0; bit_pos--) begin
      product = lfsr_step(product, poly, degree);
      if (b[bit_pos]) begin
        product ^= a;
      end
    end
    return product;
  endfunction

  // x^k modulo g by square and multiply
  function automatic poly_t x_power(longint unsigned k, poly_t poly, int degree);
    poly_t power;
    power = poly_t'(1);
    for (int bit_pos = CHIP_BITS - 1; bit_pos >= 0; bit_pos--) begin
      power = mul_mod(power, power, poly, degree);
      if (k[bit_pos]) begin
        power = lfsr_step(power, poly, degree);
      end
    end
    return power;
  endfunction

  // LFSR state of chip k, seed * x^k modulo g
  function automatic poly_t chip_state(poly_t seed, longint unsigned k, poly_t poly, int degree);
    return mul_mod(seed, x_power(k, poly, degree), poly, degree);
  endfunction

  // Same by stepping, for short distances
  function automatic poly_t chip_state_stepped(poly_t seed, int unsigned k, poly_t poly,
                                               int degree);
    poly_t state;
    state = seed;
    repeat (k) state = lfsr_step(state, poly, degree);
    return state;
  endfunction

  // ==========================================================================
  // Random code configuration
  // ==========================================================================

  typedef enum int {
    PERIOD_TWO,
    PERIOD_THREE,
    PERIOD_127,
    PERIOD_SHORT,
    PERIOD_LONG,
    PERIOD_REPEAT
  } period_kind_e;

  localparam int NUM_PERIOD_KINDS = 6;
  localparam int NEAR_END_CHIPS = 300;
  localparam int MAX_PERIOD = (1 << CHIP_BITS) - 1;

  // Drawn with $urandom because a solver call per start is too slow here
  class CodeConfig;
    period_kind_e kind;
    int unsigned  degree;
    poly_t        poly_i;
    poly_t        poly_q;
    poly_t        seed_i;
    poly_t        seed_q;
    int unsigned  period;
    int unsigned  start_chip;

    static function poly_t field(int unsigned degree, bit nonzero);
      poly_t value;
      do begin
        value = poly_t'($urandom() & ((32'd1 << degree) - 1));
      end while (nonzero && (value == '0));
      return value;
    endfunction

    function void pick();
      int unsigned draw;
      draw = $urandom_range(19);
      if (draw < 2) begin
        kind = PERIOD_TWO;
      end else if (draw < 4) begin
        kind = PERIOD_THREE;
      end else if (draw < 6) begin
        kind = PERIOD_127;
      end else if (draw < 8) begin
        kind = PERIOD_REPEAT;
      end else if (draw < 14) begin
        kind = PERIOD_SHORT;
      end else begin
        kind = PERIOD_LONG;
      end

      case (kind)
        PERIOD_127:    degree = 7;
        PERIOD_REPEAT: degree = $urandom_range(5, 2);
        default: begin
          draw = $urandom_range(4);
          degree = (draw == 0) ? 2 : ((draw == 1) ? MAX_DEGREE : $urandom_range(MAX_DEGREE - 1, 3));
        end
      endcase

      poly_i = field(degree, 1'b0);
      poly_q = field(degree, 1'b0);
      seed_i = field(degree, 1'b1);
      seed_q = field(degree, 1'b1);

      case (kind)
        PERIOD_TWO:    period = 2;
        PERIOD_THREE:  period = 3;
        PERIOD_127:    period = 127;
        PERIOD_SHORT:  period = $urandom_range(600, 4);
        PERIOD_LONG:   period = $urandom_range(MAX_PERIOD, 601);
        PERIOD_REPEAT: period = $urandom_range(200, 40);
        default:       period = 2;
      endcase

      if ($urandom_range(1) == 0) begin
        start_chip = period - 1 -
            $urandom_range((period > NEAR_END_CHIPS) ? NEAR_END_CHIPS : period - 1);
      end else begin
        start_chip = $urandom_range(period - 1);
      end
    endfunction
  endclass

  // ==========================================================================
  // One channel's code, chip by chip
  // ==========================================================================

  class CodeModel;
    int unsigned degree;
    poly_t       poly_i;
    poly_t       poly_q;
    poly_t       seed_i;
    poly_t       seed_q;
    int unsigned period;
    int unsigned start_chip;
    poly_t       state_i;
    poly_t       state_q;
    int unsigned index;

    function void configure(CodeConfig config_item);
      degree = config_item.degree;
      poly_i = config_item.poly_i;
      poly_q = config_item.poly_q;
      seed_i = config_item.seed_i;
      seed_q = config_item.seed_q;
      period = config_item.period;
      start_chip = config_item.start_chip;
    endfunction

    function void start(int unsigned chip);
      index   = chip;
      state_i = chip_state(seed_i, chip, poly_i, degree);
      state_q = chip_state(seed_q, chip, poly_q, degree);
    endfunction

    // Bits and index of the current chip, then one step
    function void next_chip(output logic code_i, output logic code_q, output int unsigned chip);
      code_i = state_i[degree-1];
      code_q = state_q[degree-1];
      chip   = index;
      if (index == period - 1) begin
        index   = 0;
        state_i = seed_i;
        state_q = seed_q;
      end else begin
        index   = index + 1;
        state_i = lfsr_step(state_i, poly_i, degree);
        state_q = lfsr_step(state_q, poly_q, degree);
      end
    endfunction
  endclass

endpackage
