// ============================================================================
// glj_model_code.svh
// Galois LFSR code pair with truncated period
// ============================================================================

class glj_model_code;
  int unsigned degree;
  int unsigned poly_i;
  int unsigned poly_q;
  int unsigned seed_i;
  int unsigned seed_q;
  int unsigned period;

  int unsigned state_i;
  int unsigned state_q;
  int unsigned chip;

  function void configure(chan_cfg_t cfg);
    degree = cfg.degree;
    poly_i = cfg.poly_i;
    poly_q = cfg.poly_q;
    seed_i = cfg.seed_i;
    seed_q = cfg.seed_q;
    period = cfg.period;
  endfunction

  // ==========================================================================
  // GF(2) arithmetic modulo g(x)
  // ==========================================================================

  function int unsigned times_x(int unsigned s, int unsigned poly);
    int unsigned mask;
    int unsigned top;
    mask = (degree >= 32) ? '1 : ((32'd1 << degree) - 1);
    top  = (s >> (degree - 1)) & 1;
    return ((s << 1) & mask) ^ (top != 0 ? poly : 0);
  endfunction

  function int unsigned mul_mod(int unsigned a, int unsigned b, int unsigned poly);
    int unsigned result;
    result = 0;
    for (int bit_pos = int'(degree) - 1; bit_pos >= 0; bit_pos--) begin
      result = times_x(result, poly);
      if (((b >> bit_pos) & 1) != 0) result ^= a;
    end
    return result;
  endfunction

  // seed * x^k mod g
  function int unsigned state_at(int unsigned seed, int unsigned poly, longint unsigned k);
    int unsigned power;
    power = (degree > 1) ? 32'd1 : 32'd0;
    for (int bit_pos = 63; bit_pos >= 0; bit_pos--) begin
      power = mul_mod(power, power, poly);
      if (((k >> bit_pos) & 1) != 0) power = times_x(power, poly);
    end
    return mul_mod(seed, power, poly);
  endfunction

  // ==========================================================================
  // Sequential use
  // ==========================================================================

  function void jump(int unsigned k);
    chip = k % period;
    state_i = state_at(seed_i, poly_i, longint'(chip));
    state_q = state_at(seed_q, poly_q, longint'(chip));
  endfunction

  function cplx_t value();
    real a_i;
    real a_q;
    a_i = (((state_i >> (degree - 1)) & 1) != 0) ? -1.0 : 1.0;
    a_q = (((state_q >> (degree - 1)) & 1) != 0) ? -1.0 : 1.0;
    return c_make(a_i, a_q);
  endfunction

  function void step();
    if (chip + 1 >= period) begin
      chip = 0;
      state_i = seed_i;
      state_q = seed_q;
    end else begin
      chip++;
      state_i = times_x(state_i, poly_i);
      state_q = times_x(state_q, poly_q);
    end
  endfunction
endclass
