// ============================================================================
// tb_model.sv
// Self-test of the reference model on clean input
// ============================================================================

module tb_model;

  import glj_model_pkg::*;

  localparam real SAMPLE_RATE = 7.68e6;
  localparam real ROLL_OFF = 0.22;
  localparam int PULSE_SPAN = 8;
  localparam real PI = 3.141592653589793;

  // Largest distance of the 16-bit angle and magnitude from the exact ones
  localparam real CORDIC_ANGLE_LIMIT = 0.85;
  localparam real CORDIC_MAGNITUDE_LIMIT = 0.8;

  // ==========================================================================
  // Clean pilot source
  // ==========================================================================

  class pilot_source;
    int unsigned period;
    real chips_i[];
    real chips_q[];
    real amplitude;
    real delay;
    real phase0;
    real freq;
    real code_doppler;
    bit triangle;
    real gain_db;
    int unsigned gain_at[$];
    real gain_value[$];

    function new(int unsigned degree, int unsigned poly_i, int unsigned poly_q, int unsigned seed_i,
                 int unsigned seed_q, int unsigned code_period);
      int unsigned state_i;
      int unsigned state_q;
      int unsigned mask;
      period = code_period;
      chips_i = new[period];
      chips_q = new[period];
      mask = (32'd1 << degree) - 1;
      state_i = seed_i;
      state_q = seed_q;
      for (int unsigned k = 0; k < period; k++) begin
        chips_i[k] = state_i[degree-1] ? -1.0 : 1.0;
        chips_q[k] = state_q[degree-1] ? -1.0 : 1.0;
        state_i = ((state_i << 1) & mask) ^ (state_i[degree-1] ? poly_i : 0);
        state_q = ((state_q << 1) & mask) ^ (state_q[degree-1] ? poly_q : 0);
      end
      amplitude = 4096.0;
      delay = 0.0;
      phase0 = 0.0;
      freq = 0.0;
      code_doppler = 0.0;
      triangle = 0;
      gain_db = 0.0;
    endfunction

    // Raised cosine, roll-off 0.22, t in chips
    static function real pulse(real t);
      real x;
      real sinc;
      x = 2.0 * ROLL_OFF * t;
      if (t == 0.0) return 1.0;
      sinc = $sin(PI * t) / (PI * t);
      if (abs_real(abs_real(x) - 1.0) < 1.0e-9)
        return PI / 4.0 * $sin(PI / (2.0 * ROLL_OFF)) / (PI / (2.0 * ROLL_OFF));
      return sinc * $cos(PI * ROLL_OFF * t) / (1.0 - x * x);
    endfunction

    // True code phase at sample n
    function real code_phase(longint n);
      return real'(n) / 2.0 * (1.0 + code_doppler) - delay;
    endfunction

    function void gain_word(real gain, int unsigned word_index, int unsigned next_index);
      gain_at.push_back(glj_model_agc::apply_index(word_index, next_index));
      gain_value.push_back(gain);
    endfunction

    function void sample (longint n, output int i_out, output int q_out);
      real phi;
      longint base;
      real sum_i;
      real sum_q;
      real weight;
      real rot;
      real out_i;
      real out_q;
      longint k_mod;
      phi   = code_phase(n);
      base  = longint'($floor(phi));
      sum_i = 0.0;
      sum_q = 0.0;
      for (longint k = base - longint'(PULSE_SPAN); k <= base + longint'(PULSE_SPAN); k++) begin
        weight = triangle ? clamp(1.0 - abs_real(phi - real'(k)), 0.0, 1.0) : pulse(phi - real'(k));
        k_mod = k % longint'(period);
        if (k_mod < 0) k_mod += longint'(period);
        sum_i += weight * chips_i[k_mod];
        sum_q += weight * chips_q[k_mod];
      end
      while (gain_at.size() > 0 && gain_at[0] == 32'(n)) begin
        gain_db = gain_value[0] / 64.0;
        void'(gain_at.pop_front());
        void'(gain_value.pop_front());
      end
      rot   = TWO_PI * (freq * real'(n) + phase0);
      out_i = amplitude * $pow(10.0, gain_db / 20.0) * (sum_i * $cos(rot) - sum_q * $sin(rot));
      out_q = amplitude * $pow(10.0, gain_db / 20.0) * (sum_i * $sin(rot) + sum_q * $cos(rot));
      i_out = quantise(out_i);
      q_out = quantise(out_q);
    endfunction

    static function int quantise(real value);
      real r;
      r = $floor(value + 0.5);
      if (r > 32767.0) return 32767;
      if (r < -32768.0) return -32768;
      return int'(r);
    endfunction
  endclass

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned checks;
  int unsigned failures;
  string first_failure;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures == 1) first_failure = what;
      $display("model self-test: %s", what);
    end
  endfunction

  function automatic void write(glj_model m, int unsigned addr, int unsigned data);
    check(m.apb_write(addr, data, 4'hF) == 0, $sformatf("write 0x%03x refused", addr));
  endfunction

  function automatic int unsigned bank_addr(int ch, int unsigned offset);
    return BANK_BASE + BANK_STRIDE * ch + offset;
  endfunction

  // Code registers of a degree-9 m-sequence pair
  function automatic void program_code(glj_model m, int ch, int unsigned period);
    write(m, bank_addr(ch, CH_POLY_I), 32'h011);
    write(m, bank_addr(ch, CH_POLY_Q), 32'h0B1);
    write(m, bank_addr(ch, CH_SEED_I), 32'h001);
    write(m, bank_addr(ch, CH_SEED_Q), 32'h155);
    write(m, bank_addr(ch, CH_CODE), 32'h0000_0809);
    write(m, bank_addr(ch, CH_PERIOD), period);
  endfunction

  function automatic pilot_source new_source(int unsigned period);
    pilot_source src;
    src = new(9, 32'h011, 32'h0B1, 32'h001, 32'h155, period);
    return src;
  endfunction

  function automatic void start(glj_model m, int ch, pilot_source src, int unsigned index,
                                real phase_error, int nco);
    real phi;
    int unsigned chip;
    int unsigned frac;
    phi  = mod_real(src.code_phase(longint'(index)) + phase_error, real'(src.period));
    chip = int'($floor(phi));
    frac = int'($floor((phi - real'(chip)) * PHASE_SCALE + 0.5));
    if (frac == 65536) begin
      frac = 0;
      chip = (chip + 1) % src.period;
    end
    write(m, bank_addr(ch, CH_NCO_FREQ), nco);
    write(m, bank_addr(ch, CH_START_INDEX), index);
    write(m, bank_addr(ch, CH_START_CHIP), chip);
    write(m, bank_addr(ch, CH_START_FRAC), frac);
    write(m, bank_addr(ch, CH_COMMAND), CMD_START_AT);
  endfunction

  function automatic void run(glj_model m, int ch, pilot_source src, int samples);
    int i_value;
    int q_value;
    for (int k = 0; k < samples; k++) begin
      m.tick();
      src.sample(longint'(m.chan[ch].next_index), i_value, q_value);
      m.sample(ch, i_value, q_value);
    end
  endfunction

  function automatic void idle(glj_model m, int clocks);
    repeat (clocks) m.tick();
  endfunction

  function automatic glj_exp_record pop_kind(glj_model m, int ch, rec_kind_e kind);
    glj_exp_record rec;
    while (m.chan[ch].records.size() > 0) begin
      rec = m.chan[ch].records.pop_front();
      if (rec.kind == kind) return rec;
    end
    return null;
  endfunction

  function automatic void show(glj_model m, int ch, pilot_source src);
    seg_trace_t entry;
    glj_exp_record rec;
    foreach (m.chan[ch].trace_log[k]) begin
      entry = m.chan[ch].trace_log[k];
      $display("seg %0d E %f P %f L %f angle %f phase %f D %e rate %e fll %f lock %0d",
               entry.segment, entry.mag_early, entry.mag_prompt, entry.mag_late, entry.angle,
               entry.phase, entry.disc, entry.rate, entry.fll, entry.lock_count);
    end
    foreach (m.chan[ch].records[k]) begin
      rec = m.chan[ch].records[k];
      $display("%s truth phase %f freq %f", rec.describe(), mod_real(
               src.code_phase(longint'(rec.ref_index)), real'(src.period)),
               src.freq * TWO_POW_32 * REC_FREQ_SCALE);
    end
  endfunction

  // ==========================================================================
  // Code generator
  // ==========================================================================

  task automatic test_code();
    glj_model_code code;
    chan_cfg_t cfg;
    int unsigned state;
    int unsigned first;
    int unsigned length;
    int unsigned degrees[3] = '{2, 9, 25};
    int unsigned polys[3] = '{32'h3, 32'h011, 32'h9};
    code = new();
    foreach (degrees[d]) begin
      cfg.degree = degrees[d];
      cfg.poly_i = polys[d];
      cfg.poly_q = polys[d];
      cfg.seed_i = 1;
      cfg.seed_q = 1;
      cfg.period = 32'h01FF_FFFF;
      code.configure(cfg);

      // Jump against stepping
      state = 1;
      for (int unsigned k = 0; k < 3000; k++) begin
        if (k % 97 == 0 || k < 8) begin
          check(code.state_at(1, polys[d], longint'(k)) == state, $sformatf(
                "degree %0d jump to %0d", degrees[d], k));
        end
        state = code.times_x(state, polys[d]);
      end
    end

    // Maximal length of the degree-9 sequence
    cfg.degree = 9;
    cfg.poly_i = 32'h011;
    code.configure(cfg);
    first  = 1;
    state  = code.times_x(first, cfg.poly_i);
    length = 1;
    while (state != first && length < 1000) begin
      state = code.times_x(state, cfg.poly_i);
      length++;
    end
    check(length == 511, $sformatf("degree-9 sequence length %0d", length));

    // Truncated period restarts from the seed
    cfg.period = 5;
    cfg.seed_i = 32'h155;
    cfg.seed_q = 32'h155;
    cfg.poly_q = 32'h011;
    code.configure(cfg);
    code.jump(3);
    code.step();
    code.step();
    check(code.chip == 0 && code.state_i == 32'h155, "truncated period wrap");
    code.jump(7);
    check(code.chip == 2, "jump beyond the period");
  endtask

  // ==========================================================================
  // CORDIC of section 7.1
  // ==========================================================================

  function automatic void check_vector(longint re, longint im, int unsigned magnitude,
                                       int unsigned angle);
    cordic_t result;
    result = cordic_vector(re, im);
    check(result.magnitude == magnitude && result.angle == angle, $sformatf(
          "cordic: (%0d, %0d) gives %0d at %0d, expected %0d at %0d",
          re,
          im,
          result.magnitude,
          result.angle,
          magnitude,
          angle
          ));
  endfunction

  task automatic test_cordic();
    localparam longint UNIT = 2048;
    localparam longint TOP = (64'sd1 <<< 27) - 1;
    localparam longint BOTTOM = -(64'sd1 <<< 27);
    localparam int DRAWS = 20000;
    cordic_t result;
    real exact;
    real error;
    real worst_angle;
    real worst_magnitude;
    longint re;
    longint im;

    // Table and zero sum
    for (int i = 0; i < CORDIC_STEPS; i++) begin
      exact = $floor(16777216.0 * $atan($pow(2.0, -real'(i))) / TWO_PI + 0.5);
      check(real'(CORDIC_ATAN[i]) == exact, $sformatf(
            "cordic: A_%0d is %0d, atan gives %0.0f", i, CORDIC_ATAN[i], exact));
    end
    check_vector(0, 0, 0, CORDIC_ZERO_ANGLE);

    // Axes, diagonal and the half-plane fold
    check_vector(1000 * UNIT, 0, 1000, 0);
    check_vector(0, 1000 * UNIT, 1000, 16384);
    check_vector(-1000 * UNIT, 0, 1000, 32768);
    check_vector(0, -1000 * UNIT, 1000, 49152);
    check_vector(1000 * UNIT, 1000 * UNIT, 1414, 8192);
    check_vector(-1000 * UNIT, -1000 * UNIT, 1414, 40960);

    // Saturation at 65535
    check_vector(TOP, 0, 65535, 0);
    check_vector(BOTTOM, 0, 65535, 32768);
    check_vector(TOP, TOP, 65535, 8192);
    check_vector(65535 * UNIT, 0, 65535, 0);

    // Rounding of the sum to the nearest integer
    check(sum_integer(2.5) == 3 && sum_integer(-2.5) == -2 && sum_integer(-2.6) == -3,
          "cordic: rounding of the sums");

    // Random sums against the exact angle and magnitude
    worst_angle = 0.0;
    worst_magnitude = 0.0;
    for (int k = 0; k < DRAWS; k++) begin
      re = longint'($urandom_range(0, 32'h0FFF_FFFF)) + BOTTOM;
      im = longint'($urandom_range(0, 32'h0FFF_FFFF)) + BOTTOM;
      if (k % 2 == 1) begin
        re = re / 1024;
        im = im / 1024;
      end
      result = cordic_vector(re, im);
      error  = wrap_turn(cordic_turns(result.angle) - $atan2(real'(im), real'(re)) / TWO_PI);
      if (abs_real(error) > worst_angle) worst_angle = abs_real(error);
      exact = $sqrt(real'(re) * real'(re) + real'(im) * real'(im)) / real'(UNIT);
      if (exact < 65535.0) begin
        error = real'(result.magnitude) - exact;
        if (abs_real(error) > worst_magnitude) worst_magnitude = abs_real(error);
      end
    end
    $display("model self-test: cordic worst angle %0.3f LSB, magnitude %0.3f LSB",
             worst_angle * 65536.0, worst_magnitude);
    check(worst_angle * 65536.0 < CORDIC_ANGLE_LIMIT, $sformatf(
          "cordic: angle %0.3f LSB from the exact one", worst_angle * 65536.0));
    check(worst_magnitude < CORDIC_MAGNITUDE_LIMIT, $sformatf(
          "cordic: magnitude %0.3f LSB from the exact one", worst_magnitude));
  endtask

  // ==========================================================================
  // Fixed-point chips of sections 6.1 to 6.3
  // ==========================================================================

  task automatic test_chip();
    glj_model_chip chips;
    chip_value_t value;
    longint cosine;
    longint sine;
    real angle;
    real exact;
    real tie;
    real worst_trig;
    real worst_ramp;
    int unsigned theta;
    longint p;

    // Table entries away from a rounding tie
    tie = 1.0;
    for (int k = 0; k <= 256; k++) begin
      exact = 131072.0 * $sin(PI * real'(k) / 512.0);
      if (abs_real(exact - $floor(exact) - 0.5) < tie) tie = abs_real(exact - $floor(exact) - 0.5);
      if (k < 256) begin
        exact = 8388608.0 * ($sin(PI * real'(k + 1) / 512.0) - $sin(PI * real'(k) / 512.0));
        if (abs_real(exact - $floor(exact) - 0.5) < tie) tie = abs_real(exact - $floor(exact) - 0.5);
      end
    end
    check(tie > 5.0e-4, $sformatf("chip: table entry %e from a tie", tie));

    // Every 20-bit phase against the exact cosine and sine
    worst_trig = 0.0;
    for (int phase = 0; phase < (1 << 20); phase++) begin
      theta = 32'(phase) << 12;
      glj_model_chip::cosine_sine(theta, cosine, sine);
      angle = TWO_PI * real'(theta) / TWO_POW_32;
      exact = abs_real(real'(cosine) - 131072.0 * $cos(angle));
      if (exact > worst_trig) worst_trig = exact;
      exact = abs_real(real'(sine) - 131072.0 * $sin(angle));
      if (exact > worst_trig) worst_trig = exact;
      check(cosine >= -131072 && cosine <= 131072 && sine >= -131072 && sine <= 131072,
            $sformatf("chip: phase %0d gives C %0d, S %0d", phase, cosine, sine));
    end
    check(worst_trig <= 2.0, $sformatf("chip: table %0.3f LSB from the exact values", worst_trig));

    // Quarter and half turns
    value = glj_model_chip::derotate(chip_make(1234, -567), 0);
    check(value.re == 1234 && value.im == -567, "chip: derotation at phase 0");
    value = glj_model_chip::derotate(chip_make(1234, -567), 32'h4000_0000);
    check(value.re == -567 && value.im == -1234, "chip: derotation by a quarter turn");
    value = glj_model_chip::derotate(chip_make(1234, -567), 32'h8000_0000);
    check(value.re == -1234 && value.im == 567, "chip: derotation by a half turn");

    // Constant input at every fraction, a ramp within one LSB
    chips = new();
    for (int n = 0; n < 16; n++) chips.push(-3000, 2500);
    for (int k = 0; k < 256; k++) begin
      p = 2 * (8 * CHIP_TIME_ONE) + longint'(k) * 65536 + 255;
      value = chips.interpolate(p);
      check(value.re == -3000 && value.im == 2500, $sformatf(
            "chip: constant input gives (%0d, %0d) at %0d", value.re, value.im, p));
    end
    chips.restart();
    for (int n = 0; n < 16; n++) chips.push(700 * n - 5000, 5000 - 300 * n);
    worst_ramp = 0.0;
    for (int k = 0; k < 512; k++) begin
      p = 2 * (6 * CHIP_TIME_ONE) + longint'(k) * 65536 + 17;
      value = chips.interpolate(p);
      exact = real'(p) / real'(CHIP_TIME_ONE) / 2.0;
      if (abs_real(real'(value.re) - (700.0 * exact - 5000.0)) > worst_ramp) begin
        worst_ramp = abs_real(real'(value.re) - (700.0 * exact - 5000.0));
      end
      if (abs_real(real'(value.im) - (5000.0 - 300.0 * exact)) > worst_ramp) begin
        worst_ramp = abs_real(real'(value.im) - (5000.0 - 300.0 * exact));
      end
    end
    $display("model self-test: chip table within %0.3f LSB, %e from a tie, ramp within %0.3f LSB",
             worst_trig, tie, worst_ramp);
    check(worst_ramp <= 1.0, $sformatf("chip: ramp %0.3f LSB away", worst_ramp));
  endtask

  // ==========================================================================
  // Early and late balance at zero delay
  // ==========================================================================

  task automatic test_balance();
    glj_model m;
    pilot_source src;
    seg_trace_t entry;
    real worst;
    m = new(32, 1, 0);
    write(m, REG_DLL_KP, 0);
    write(m, REG_DLL_KI, 0);
    program_code(m, 0, 256);
    src = new_source(256);
    src.triangle = 1;
    m.chan[0].trace = 1;
    start(m, 0, src, 1000, 0.0, 0);
    run(m, 0, src, 1000 + 7 * 512);
    check(m.chan[0].trace_log.size() >= 6, "balance: too few segments");
    worst = 0.0;
    for (int j = 1; j < m.chan[0].trace_log.size(); j++) begin
      entry = m.chan[0].trace_log[j];
      if (abs_real(entry.disc) > worst) worst = abs_real(entry.disc);
      check(abs_real(entry.angle) < 1.0e-9, $sformatf(
            "balance: segment %0d angle %f", j, entry.angle));
    end
    $display("model self-test: balance worst |D| %e, prompt %f, early %f", worst,
             m.chan[0].trace_log[1].mag_prompt, m.chan[0].trace_log[1].mag_early);
    check(worst < 1.0e-9, $sformatf("balance: |D| %e at zero delay", worst));
    check(abs_real(m.chan[0].trace_log[1].mag_prompt - 1024.0) < 30.0, $sformatf(
          "balance: prompt magnitude %f", m.chan[0].trace_log[1].mag_prompt));
  endtask

  // ==========================================================================
  // Frequency and code phase
  // ==========================================================================

  // The limits hold for exact angles. The 16-bit angles of the CORDIC add
  // their distance from the exact angle to every phase of the regression.
  task automatic test_frequency(bit exact, bit fll_en, real offset_hz, int nco, real delay_chips,
                                real phase_error, int unsigned period, int unsigned dll_kp,
                                int segments, int skip, real freq_limit, real phase_limit,
                                string label);
    glj_model m;
    pilot_source src;
    glj_exp_record rec;
    real truth;
    real true_phase;
    int records;
    real worst_freq;
    real worst_phase;
    real limit;
    m = new(32, 1, fll_en);
    m.chan[3].exact_angles = exact;
    limit = freq_limit;
    if (!exact) begin
      label = {label, ", CORDIC"};
      limit += CORDIC_ANGLE_LIMIT / 65536.0 * NCO_PER_TURN_PER_SEGMENT * weight_sum(4);
    end
    write(m, REG_INTERVAL_N, 4);
    write(m, REG_LOCK_CFG, 32'h0400_0440);
    write(m, REG_DLL_KP, dll_kp);
    // The limits below were set with this integrator gain
    write(m, REG_DLL_KI, 200);
    program_code(m, 3, period);
    m.chan[3].trace = $test$plusargs("trace");
    src = new_source(period);
    src.freq = offset_hz / SAMPLE_RATE;
    src.delay = delay_chips;
    src.phase0 = 0.3;
    start(m, 3, src, 2000, phase_error, nco);
    run(m, 3, src, 2000 + segments * 512);

    truth = src.freq * TWO_POW_32 * REC_FREQ_SCALE;
    if ($test$plusargs("trace")) show(m, 3, src);
    records = 0;
    worst_freq = 0.0;
    worst_phase = 0.0;
    rec = pop_kind(m, 3, KIND_TRACK);
    while (rec != null) begin
      true_phase = mod_real(src.code_phase(longint'(rec.ref_index)), real'(period));
      if (records >= skip) begin
        if (abs_real(rec.freq - truth) > worst_freq) worst_freq = abs_real(rec.freq - truth);
        if (circular_distance(rec.code_phase, true_phase, real'(period)) > worst_phase) begin
          worst_phase = circular_distance(rec.code_phase, true_phase, real'(period));
        end
      end
      if (m.chan[3].records.size() < 3) begin
        check(rec.code_lock && rec.freq_lock, $sformatf(
              "%s: lock flags of interval %0d", label, rec.interval));
      end
      check(rec.interval == 32'(records), $sformatf("%s: interval %0d", label, rec.interval));
      records++;
      rec = pop_kind(m, 3, KIND_TRACK);
    end
    $display("model self-test: %s: %0d records, worst frequency %f Hz, code phase %e chip", label,
             records, worst_freq / TWO_POW_32 / REC_FREQ_SCALE * SAMPLE_RATE, worst_phase);
    check(records >= skip + 4, $sformatf("%s: %0d track records", label, records));
    check(worst_freq <= limit * REC_FREQ_SCALE, $sformatf(
          "%s: frequency error %f NCO units", label, worst_freq / REC_FREQ_SCALE));
    check(worst_phase <= phase_limit, $sformatf("%s: code phase error %e chip", label, worst_phase
          ));
  endtask

  // ==========================================================================
  // Events
  // ==========================================================================

  task automatic test_events();
    glj_model m;
    pilot_source src;
    glj_exp_record rec;
    m = new(32, 1, 1);
    write(m, REG_INTERVAL_N, 4);
    write(m, REG_LOCK_CFG, 32'h0010_0440);
    program_code(m, 5, 511);
    src = new_source(511);
    start(m, 5, src, 300, 0.0, 0);
    run(m, 5, src, 300 + 12 * 512);
    rec = m.chan[5].records.pop_front();
    check(
        rec.kind == KIND_EVENT && rec.event_code == EV_STARTED && rec.index == 300 && rec.gen == 1,
        "events: started");
    rec = m.chan[5].records.pop_front();
    check(rec.kind == KIND_EVENT && rec.event_code == EV_TRACK && rec.segment == 3, $sformatf(
          "events: track at %s", rec.describe()));
    check(rec.index == 300 + 4 * 512 - 1 + 6 || rec.index == 300 + 4 * 512 - 2 + 6, $sformatf(
          "events: track index %0d", rec.index));
    check(m.apb_write(bank_addr(5, CH_CODE), 32'h809, 4'hF) == 1, "events: write while running");
    check(m.apb_write(bank_addr(5, CH_COMMAND), CMD_START_AT, 4'hF) == 1,
          "events: START_AT while running");
    write(m, bank_addr(5, CH_COMMAND), CMD_STOP);
    m.chan[5].records.delete();
    check((m.apb_read(bank_addr(5, CH_STATUS)).data & 32'hFF) == 32'h20,
          "events: status after stop");

    // Refused start, then a start in the past of nothing
    write(m, bank_addr(5, CH_START_INDEX), 10);
    write(m, bank_addr(5, CH_COMMAND), CMD_START_AT);
    run(m, 5, src, 1);
    rec = m.chan[5].records.pop_front();
    check(rec != null && rec.event_code == EV_START_REFUSED && rec.index == 10 && rec.gen == 3,
          "events: refused start");
    check(m.apb_read(REG_IRQ_RAW).data == 32'h1, "events: refused cause");
    check(m.apb_read(REG_IRQ_STATUS).data == 32'h0, "events: refused cause masked");
    write(m, REG_IRQ_ENABLE, 32'h3);
    check(m.apb_read(REG_IRQ_STATUS).data == 32'h1, "events: refused cause enabled");
    write(m, REG_IRQ_STATUS, 1);
    check(m.apb_read(REG_IRQ_STATUS).data == 32'h0, "events: cause cleared");

    // Loss of the pilot after track
    start(m, 5, src, m.chan[5].next_index + 200, 0.0, 0);
    run(m, 5, src, 200 + 10 * 512);
    src.amplitude = 0.0;
    run(m, 5, src, 20 * 512);
    rec = null;
    while (m.chan[5].records.size() > 0) begin
      rec = m.chan[5].records.pop_front();
      if (rec.kind == KIND_EVENT && rec.event_code == EV_LOCK_LOST) break;
    end
    check(rec != null && rec.event_code == EV_LOCK_LOST && rec.gen == 4, "events: lock lost");
    check(m.chan[5].state == ST_LOST && m.chan[5].gen == 5, "events: lost state");
  endtask

  // ==========================================================================
  // AGC
  // ==========================================================================

  task automatic test_agc();
    glj_model m;
    pilot_source src;
    glj_agc_block block;
    int unsigned seen;
    real level;
    int i_value;
    int q_value;
    real setpoint;
    int step_block;
    int unsigned gap;
    m = new(32, 1, 1);
    src = new_source(511);
    src.amplitude = 300.0;
    setpoint = real'(RST_AGC_SETPOINT);

    // Blocks of 1,024 samples and a proportional gain of one, where the level settles within 1/64 dB
    write(m, REG_AGC_CFG, 32'h0000_000A);
    write(m, REG_AGC_GAINS, 32'h0000_0100);
    write(m, REG_AGC_ENABLE, 32'h0000_0004);
    seen = 0;
    for (int k = 0; k < 60 * 1024; k++) begin
      if (k == 30 * 1024) src.amplitude = src.amplitude * $pow(10.0, 30.0 / 20.0);
      src.sample(longint'(m.chan[2].next_index), i_value, q_value);
      m.sample(2, i_value, q_value);
      while (m.chan[2].agc.blocks.size() > seen) begin
        block = m.chan[2].agc.blocks[seen];
        src.gain_word($floor(block.gain + 0.5), block.apply_index, m.chan[2].next_index);
        seen++;
      end
    end
    // Block holding the level step, and realignment after attack and step blocks
    step_block = 0;
    while (m.chan[2].agc.blocks[step_block].last_index < 30 * 1024) step_block++;
    for (int b = 1; b < m.chan[2].agc.blocks.size(); b++) begin
      block = m.chan[2].agc.blocks[b-1];
      gap   = (block.attack || block.step) ? GAIN_LEAD : 1;
      check(m.chan[2].agc.blocks[b].last_index == block.last_index + gap + 1023, $sformatf(
            "agc: block %0d ends at %0d", b, m.chan[2].agc.blocks[b].last_index));
    end
    for (int b = 0; b < m.chan[2].agc.blocks.size(); b++) begin
      block = m.chan[2].agc.blocks[b];
      level = block.level;
      if ((b >= 15 && b < step_block) || b >= step_block + 22) begin
        check(abs_real(level - setpoint) < 1.0, $sformatf("agc: block %0d level %f", b, level));
      end
    end
    check(m.chan[2].agc.blocks[step_block].attack || m.chan[2].agc.blocks[step_block+1].attack,
          "agc: fast attack after the step");
    $display("model self-test: agc gain %f dB before, %f dB after the step",
             m.chan[2].agc.blocks[step_block-1].gain / 64.0,
             m.chan[2].agc.blocks[m.chan[2].agc.blocks.size()-1].gain / 64.0);

    // Apply rule
    check(glj_model_agc::apply_index(16'd300, 32'h0001_0100) == 32'h0001_012C, "apply: ahead");
    check(glj_model_agc::apply_index(16'd200, 32'h0001_0100) == 32'h0001_0100, "apply: passed");
    check(glj_model_agc::apply_index(16'h0040, 32'h0001_FFC0) == 32'h0002_0040, "apply: wrap");
  endtask

  // ==========================================================================
  // Acquisition
  // ==========================================================================

  // Clean pilot 300.3 chips into the code at the start index, window of 256
  // chips from chip 200, capture three samples later
  task automatic test_acq();
    localparam int CH = 6;
    localparam int unsigned PERIOD = 511;
    localparam int unsigned START = 100;
    localparam int unsigned LATENCY = 3;
    localparam int unsigned OFFSET = 200;
    localparam int unsigned WINDOW = 256;
    glj_model m;
    pilot_source src;
    glj_exp_record rec;
    acq_seen_t seen;
    acq_peak_t list[$];
    string problem;
    real truth;
    real found;
    int unsigned lead;
    m = new(32, 1, 1);
    write(m, REG_INTERVAL_N, 4);
    write(m, REG_LOCK_CFG, 32'h0040_0410);
    src = new_source(PERIOD);
    src.amplitude = 3000.0;
    src.delay = real'(START) / 2.0 - 300.3;
    program_code(m, CH, PERIOD);
    write(m, bank_addr(CH, CH_START_CHIP), OFFSET);
    write(m, bank_addr(CH, CH_ACQ_WINDOW), WINDOW);
    run(m, CH, src, START);
    write(m, bank_addr(CH, CH_COMMAND), CMD_START_ACQ);
    check(m.chan[CH].state == ST_ACQUIRE, "acquisition: not in acquire");
    check(m.chan[CH].set_origin(START) == "", "acquisition: start index");
    run(m, CH, src, CAPTURE_SAMPLES + 20);

    // Search of the capture
    seen.capture_index = START + LATENCY;
    seen.aborted = 0;
    rec = m.acq_record(CH, int'(m.chan[CH].gen), seen, problem);
    check(rec != null && problem == "" && rec.search != null, {"acquisition: no search ", problem});
    if (rec == null || rec.search == null) return;
    list  = rec.search.peaks;
    truth = mod_real(src.code_phase(longint'(START + LATENCY)), real'(PERIOD));
    found = real'(list[0].position) / 4.0;
    $display("model self-test: acquisition peak at %0.2f chip for %0.2f, %0d cells, E0 %0.0f",
             found, truth, rec.search.cells, list[0].energy);
    check(rec.search.detected, "acquisition: not detected");
    check(rec.search.cells == 4 * WINDOW - 2, "acquisition: cells");
    check(rec.half_chip == LATENCY, "acquisition: h0");
    check(circular_distance(found, truth, real'(PERIOD)) <= 0.25, $sformatf(
          "acquisition: peak at %0.2f for %0.2f", found, truth));

    // Handoff into pull-in and track
    seen.detected = 1;
    seen.position[0] = list[0].position;
    m.acq_outcome(CH, seen);
    lead = glj_model_acq::handoff_lead(WINDOW);
    check(m.chan[CH].cfg.start_index == START + LATENCY + lead, "acquisition: handoff index");
    run(m, CH, src, int'(lead) + 12 * 512);
    rec = pop_kind(m, CH, KIND_TRACK);
    check(rec != null, "acquisition: no track record after the handoff");
    if (rec != null) begin
      truth = mod_real(src.code_phase(longint'(rec.ref_index)), real'(PERIOD));
      check(circular_distance(rec.code_phase, truth, real'(PERIOD)) < 0.05, $sformatf(
            "acquisition: tracked phase %0.4f for %0.4f", rec.code_phase, truth));
    end
  endtask

  // Timeout of a capture on the channel's transfer clocks, and S0 and h0
  // of aborted records
  task automatic test_acq_timeout();
    localparam int CH = 3;
    localparam int unsigned PERIOD = 255;
    localparam int unsigned START = 40;
    localparam int unsigned LATENCY = 5;
    localparam int unsigned TIMEOUT = 13;
    glj_model m;
    pilot_source src;
    glj_exp_record rec;
    acq_seen_t seen;
    string problem;
    m = new(32, 1, 1);
    write(m, REG_INTERVAL_N, 4);
    write(m, REG_ACQ_CFG, 2);
    write(m, REG_ACQ_TIMEOUT, TIMEOUT);
    src = new_source(PERIOD);
    src.amplitude = 3000.0;
    program_code(m, CH, PERIOD);
    write(m, bank_addr(CH, CH_ACQ_WINDOW), 4);
    run(m, CH, src, START);
    write(m, bank_addr(CH, CH_COMMAND), CMD_START_ACQ);
    check(m.chan[CH].set_origin(START) == "", "timeout: start index");

    // A sample on every clock is never aborted, whatever the timeout
    run(m, CH, src, CAPTURE_SAMPLES + 20);
    seen.capture_index = START + LATENCY;
    seen.half_chip = LATENCY;
    seen.aborted = 1;
    seen.detected = 0;
    seen.position[0] = 0;
    rec = m.acq_record(CH, int'(m.chan[CH].gen), seen, problem);
    check(rec != null && !rec.acq_aborted && rec.search != null,
          {"timeout: every clock ", problem});
    seen.capture_index = 0;
    seen.half_chip = 0;
    rec = m.acq_record(CH, int'(m.chan[CH].gen), seen, problem);
    check(problem != "", "timeout: aborted before a sample with a sample on every clock");
    m.chan[CH].records.delete();
    seen.aborted = 0;
    m.acq_outcome(CH, seen);

    // Gaps of exactly the timeout, then one clock more after sample 100
    for (int k = 0; k < 100; k++) begin
      run(m, CH, src, 1);
      idle(m, TIMEOUT - 1);
    end
    idle(m, 1);
    run(m, CH, src, CAPTURE_SAMPLES);
    seen.capture_index = m.chan[CH].next_index - CAPTURE_SAMPLES - 100;
    seen.half_chip = (seen.capture_index - START) % (2 * PERIOD);
    seen.aborted = 1;
    rec = m.acq_record(CH, int'(m.chan[CH].gen), seen, problem);
    check(rec != null && problem == "" && rec.acq_aborted && rec.half_chip == seen.half_chip
          && rec.capture_index == seen.capture_index, {"timeout: gap in the capture ", problem});
    m.chan[CH].records.delete();
    m.acq_outcome(CH, seen);

    // Silence from the start of the attempt
    idle(m, TIMEOUT + 2);
    seen.capture_index = 0;
    seen.half_chip = 0;
    rec = m.acq_record(CH, int'(m.chan[CH].gen), seen, problem);
    check(rec != null && problem == "" && rec.acq_aborted && rec.half_chip == 0,
          {"timeout: no sample ", problem});
  endtask

  // One AGC block of a channel at the setpoint level, gain stream held
  function automatic void gain_block(glj_model m, int ch);
    repeat (128) begin
      m.tick();
      m.sample(ch, 4096, 4096);
      m.gain_clock(1'b0);
    end
  endfunction

  function automatic void gain_release(glj_model m);
    repeat (4) begin
      m.tick();
      m.gain_clock(1'b1);
    end
  endfunction

  // Gain words of several channels pending, presented round robin from the
  // last channel presented
  task automatic test_gain_order();
    glj_model m;
    int expected[6] = '{9, 10, 11, 9, 10, 9};
    m = new(32, 1, 1);
    write(m, REG_AGC_CFG, 7);
    write(m, REG_AGC_ENABLE, 32'h0000_0E00);
    gain_block(m, 9);
    gain_block(m, 11);
    gain_block(m, 10);
    gain_release(m);
    gain_block(m, 9);
    gain_block(m, 10);
    gain_block(m, 9);
    gain_release(m);
    check(m.gain_stream.shown.size() == 6, $sformatf(
          "gain order: %0d words", m.gain_stream.shown.size()));
    foreach (m.gain_stream.shown[k]) begin
      if (k < 6) begin
        check(m.gain_stream.shown[k].ch == expected[k], $sformatf(
              "gain order: word %0d from ch %0d", k, m.gain_stream.shown[k].ch));
      end
    end
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  task automatic test_registers();
    glj_model m;
    m = new(32, 0, 0);
    check(m.apb_read(REG_ID).data == ID_VALUE, "registers: ID");
    check(m.apb_read(REG_BUILD).data == 32'h20, "registers: BUILD");
    check(m.apb_read(REG_LOCK_CFG).data == RST_LOCK_CFG, "registers: LOCK_CFG");
    check(m.apb_write(REG_ID, 0, 4'hF) == 1, "registers: write to ID");
    check(m.apb_write(REG_DLL_KP, 5, 4'h3) == 1, "registers: partial write");
    check(m.apb_read(REG_DLL_KP).data == RST_DLL_KP, "registers: partial write had effect");
    check(m.apb_write(32'h00C, 0, 4'hF) == 1, "registers: unmapped");
    check(m.apb_write(bank_addr(0, CH_COMMAND), CMD_STOP, 4'hF) == 1, "registers: STOP in idle");
    check(m.apb_write(bank_addr(0, CH_COMMAND), CMD_START_ACQ, 4'hF) == 1,
          "registers: START_ACQ without acquisition");
    check(m.apb_write(bank_addr(0, CH_COMMAND), CMD_START_AT, 4'hF) == 1,
          "registers: START_AT without configuration");
    check(m.apb_write(bank_addr(0, CH_COMMAND), 3, 4'hF) == 1, "registers: two commands");
    check(m.apb_read(bank_addr(0, CH_CODE)).data == RST_CH_CODE, "registers: CH_CODE reset");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string name;
    if (!$value$plusargs("testname=%s", name)) name = "model";
    checks   = 0;
    failures = 0;
    test_code();
    test_registers();
    test_cordic();
    test_chip();
    test_balance();
    for (int exact = 1; exact >= 0; exact--) begin
      test_frequency(exact == 1, 1, 1500.0, 0, 0.0, 0.0, 256, 256, 60, 6, 4.0, 5.0e-4,
                     "frequency loop");
      test_frequency(exact == 1, 0, -700.0, -400000, 0.0, 0.0, 256, 256, 40, 0, 4.0, 5.0e-4,
                     "open loop");
      test_frequency(exact == 1, 1, 4500.0, 0, 11.0, 0.0, 256, 256, 80, 8, 4.0, 5.0e-4,
                     "integer delay");
      test_frequency(exact == 1, 1, 300.0, 0, 11.37, 0.0, 1023, 256, 40, 2, 40.0, 1.5e-3,
                     "fractional delay");
      test_frequency(exact == 1, 1, 300.0, 0, 11.37, 0.3, 1023, 8192, 200, 40, 60.0, 1.5e-3,
                     "delay pull-in");
    end
    test_events();
    test_agc();
    test_acq();
    test_acq_timeout();
    test_gain_order();
    if (failures == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d of %0d checks, first: %s", name, failures, checks, first_failure);
    $finish;
  end

endmodule
