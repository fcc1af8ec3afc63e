// ============================================================================
// glj_freq_model_pkg.sv
// Double-precision segment and interval model
// ============================================================================

package glj_freq_model_pkg;

  import glj_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real MAG_UNIT = 2048.0;
  localparam real MAG_LIMIT = 65535.0;
  localparam real ANGLE_SCALE = 65536.0;
  localparam real NCO_PER_TURN = 8388608.0;  // 2^32 / 512
  localparam real FINE_PER_NCO = 256.0;
  localparam real CORRECTION_LIMIT = 2147483647.0;
  localparam int FLL_ERR_LIMIT = 8388607;
  localparam real RATIO_LIMIT = 4.0;
  localparam real RATIO_STEP = 1.0 / 4194304.0;
  // Quotients this close to the limit may or may not be limited
  localparam real RATIO_MARGIN = 1.0 / 2097152.0;

  // Angle error allowed for the block, in 16-bit turn LSB
  localparam real ANGLE_TOL_LSB = 2.0;

  function automatic real wrap_half(real value);
    return value - $floor(value + 0.5);
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real floor_div(real value, real divisor);
    return $floor(value / divisor);
  endfunction

  function automatic real saturate_correction(real value);
    if (value > CORRECTION_LIMIT) begin
      return CORRECTION_LIMIT;
    end else if (value < -CORRECTION_LIMIT - 1.0) begin
      return -CORRECTION_LIMIT - 1.0;
    end
    return value;
  endfunction

  function automatic real magnitude(logic signed [ACC_W-1:0] re, logic signed [ACC_W-1:0] im);
    real x;
    real y;
    x = real'(re);
    y = real'(im);
    return $sqrt(x * x + y * y);
  endfunction

  // Magnitude in 2^11 units, rounded and saturated to 16 bits
  function automatic real mag_units(logic signed [ACC_W-1:0] re, logic signed [ACC_W-1:0] im);
    real value;
    value = $floor(magnitude(re, im) / MAG_UNIT + 0.5);
    return (value > MAG_LIMIT) ? MAG_LIMIT : value;
  endfunction

  function automatic real angle_turns(logic signed [ACC_W-1:0] re, logic signed [ACC_W-1:0] im);
    return $atan2(real'(im), real'(re)) / TWO_PI;
  endfunction

  // ==========================================================================
  // CORDIC recurrence of section 7.1
  // ==========================================================================

  localparam int CORDIC_STEPS = 16;
  localparam int CORDIC_PRESHIFT = 6;
  localparam int CORDIC_GAIN_SHIFT = 5;
  localparam int CORDIC_ROUND_SHIFT = 18;
  localparam int CORDIC_TURN_BITS = 24;
  localparam int CORDIC_ANGLE_DROP = 8;
  localparam longint CORDIC_GAIN = 159188;
  localparam longint CORDIC_TURN = 64'sd16777216;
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

  typedef struct {
    real magnitude;
    real angle;
  } cordic_t;

  function automatic longint power_of_two(int exponent);
    return 64'sd1 <<< exponent;
  endfunction

  // floor(value / 2^exponent)
  function automatic longint floor_shift(longint value, int exponent);
    longint divisor;
    longint quotient;
    divisor  = power_of_two(exponent);
    quotient = value / divisor;
    if (quotient * divisor > value) quotient = quotient - 1;
    return quotient;
  endfunction

  // Magnitude in 2^11 units and angle in 2^-16 turn of an integer sum
  function automatic cordic_t cordic_spec(logic signed [ACC_W-1:0] re, logic signed [ACC_W-1:0] im);
    cordic_t result;
    longint x;
    longint y;
    longint z;
    longint bound;
    longint x_next;
    longint product;
    longint rounded;
    int shift;

    // Right half-plane
    x = longint'(re);
    y = longint'(im);
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = CORDIC_TURN / 2;
    end

    // Normalisation
    bound = (y >= 0) ? y : -y - 1;
    if (x > bound) bound = x;
    shift = ACC_W - 1;
    while (bound > 1) begin
      bound = bound / 2;
      shift--;
    end
    if (shift >= CORDIC_PRESHIFT) begin
      x = x * power_of_two(shift - CORDIC_PRESHIFT);
      y = y * power_of_two(shift - CORDIC_PRESHIFT);
    end else begin
      x = floor_shift(x, CORDIC_PRESHIFT - shift);
      y = floor_shift(y, CORDIC_PRESHIFT - shift);
    end

    // Iterations
    for (int i = 0; i < CORDIC_STEPS; i++) begin
      if (y >= 0) begin
        x_next = x + floor_shift(y, i);
        y = y - floor_shift(x, i);
        z = z + CORDIC_ATAN[i];
      end else begin
        x_next = x - floor_shift(y, i);
        y = y + floor_shift(x, i);
        z = z - CORDIC_ATAN[i];
      end
      x = x_next;
      z = z - CORDIC_TURN * floor_shift(z, CORDIC_TURN_BITS);
    end

    // Gain correction and rounding
    product = floor_shift(x, CORDIC_GAIN_SHIFT) * CORDIC_GAIN;
    rounded = floor_shift(product + power_of_two(CORDIC_ROUND_SHIFT - 1 + shift),
                          CORDIC_ROUND_SHIFT + shift);
    result.magnitude = (real'(rounded) > MAG_LIMIT) ? MAG_LIMIT : real'(rounded);
    rounded = floor_shift(z + power_of_two(CORDIC_ANGLE_DROP - 1), CORDIC_ANGLE_DROP);
    result.angle = real'(rounded % longint'(ANGLE_SCALE));
    return result;
  endfunction

  function automatic real disc_value(real late, real early);
    if (late + early <= 0.0) begin
      return 0.0;
    end
    return (late - early) / (late + early);
  endfunction

  // ==========================================================================
  // Loop configuration as the model sees it
  // ==========================================================================

  class LoopConfig;
    int  interval_n;
    real kp_pullin;
    real ki_pullin;
    real kp_track;
    real ki_track;
    real disc_gain;
    real lock_threshold;
    int  lock_max;
    real freq_lock_threshold;
    bit  fll_en;
    // Stimulus with exact 16-bit angles, so no angle tolerance applies
    bit  exact_angles;

    function new();
      interval_n = 150;
      kp_pullin = 4096.0;
      ki_pullin = 4096.0;
      kp_track = 32768.0;
      ki_track = 4096.0;
      disc_gain = 4386.0;
      lock_threshold = 100.0;
      lock_max = 64;
      freq_lock_threshold = 65536.0;
      fll_en = 1'b1;
      exact_angles = 1'b0;
    endfunction

    function glj_loop_cfg_t to_port();
      glj_loop_cfg_t cfg;
      cfg = '0;
      cfg.interval_n = INTERVAL_W'(interval_n);
      cfg.dll_kp = 16'd256;
      cfg.dll_ki = 16'd200;
      cfg.fll_kp_pullin = 16'(int'(kp_pullin));
      cfg.fll_ki_pullin = 16'(int'(ki_pullin));
      cfg.fll_kp_track = 16'(int'(kp_track));
      cfg.fll_ki_track = 16'(int'(ki_track));
      cfg.disc_gain = 16'(int'(disc_gain));
      cfg.lock_threshold = MAG_W'(int'(lock_threshold));
      cfg.lock_max = 8'(lock_max);
      cfg.freq_lock_threshold = FREQ_W'(longint'(freq_lock_threshold));
      return cfg;
    endfunction

    function real angle_tol();
      return exact_angles ? 0.0 : ANGLE_TOL_LSB;
    endfunction
  endclass

  // ==========================================================================
  // Expected results
  // ==========================================================================

  class SegmentExpect;
    int ch;
    int gen;
    int seg_unit;
    glj_loop_e loop_mode;
    // Discriminator bounds in Q1.15 from the magnitude tolerance
    int disc_low;
    int disc_high;
    int lock_count;
    bit freq_lock;
    bit freq_lock_known;
    bit fll_valid;
    real fll_value;
    real fll_tol;
    bit fll_sat;
    bit fll_sat_known;
    real phi;
    real phi_tol;
  endclass

  class IntervalExpect;
    int ch;
    int gen;
    int interval_unit;
    int segments;
    longint ref_index;
    real freq;
    real freq_tol;
    real code_phase;
    real period;
    real prompt_mag;
    bit sat;
    bit code_lock;
    bit freq_lock;
    bit freq_lock_known;
    bit fll_valid;
    real fll_value;
    real fll_tol;
    bit fll_sat;
    bit fll_sat_known;
    bit sat_known;
    // Interval's own limits, 7.4 and 7.5
    bit err_limited;
    bit ratio_limited;
    // Regression residual alone, NCO units
    real residual;
    real residual_tol;
  endclass

  // ==========================================================================
  // One channel
  // ==========================================================================

  class ChannelModel;
    LoopConfig cfg;
    int ch;
    real period;
    real nco_freq;

    // Unwrap tracker
    real track_a;
    real track_w;

    // Lock and FLL state, with the spread the angle tolerance allows
    int lock_count;
    bit freq_lock;
    bit freq_lock_known;
    real theta_prev16;
    real correction;
    real correction_tol;
    real drift;
    real drift_tol;
    real correction_prev;
    real correction_prev_tol;
    bit hold;
    // Saturation of the last filter step, and whether the tolerances decide it
    bit fll_sat;
    bit fll_sat_known;

    // Unit 0 starts a run unless unit 65535 came before it
    bit unit_wraps;
    int last_gen;
    int intervals_in_run;

    // Interval sums
    real phis[$];
    // Segment times from the interval's first, unwrapped across the index
    real times[$];
    logic [SEG_TIME_W-1:0] time_first;
    real cross_sum;
    real power_sum;
    real mag_sum;
    bit sat_any;
    real t_mid;
    real c_mid;

    function new(LoopConfig cfg, int ch);
      this.cfg = cfg;
      this.ch = ch;
      period = 2.0;
      nco_freq = 0.0;
      unit_wraps = 1'b0;
      last_gen = -1;
      restart();
    endfunction

    function void restart();
      track_a = 0.0;
      track_w = 0.0;
      lock_count = 0;
      freq_lock = 1'b0;
      freq_lock_known = 1'b1;
      theta_prev16 = 0.0;
      correction = 0.0;
      correction_tol = 0.0;
      drift = 0.0;
      drift_tol = 0.0;
      correction_prev = 0.0;
      correction_prev_tol = 0.0;
      hold = 1'b0;
      intervals_in_run = 0;
      phis.delete();
      times.delete();
    endfunction

    function void track_note();
      hold = 1'b1;
    endfunction

    function bit beyond_limit(real value, real tol);
      return (value + tol > CORRECTION_LIMIT) || (value - tol < -CORRECTION_LIMIT - 1.0);
    endfunction

    function bit near_limit(real value, real tol);
      return beyond_limit(value, tol) && !beyond_limit(value, -tol);
    endfunction

    // Second-order filter step of 7.4. The tolerances grow with the error bound.
    function void fll_update(real err, real err_tol, real kp, real ki);
      real drift_sum;
      real correction_sum;
      correction_prev = correction;
      correction_prev_tol = correction_tol;
      drift_sum = drift + floor_div(ki * err, 16777216.0);
      drift_tol = drift_tol + ki * err_tol / 16777216.0 + ((err_tol > 0.0) ? 1.0 : 0.0);
      drift = saturate_correction(drift_sum);
      correction_sum = correction + floor_div(kp * err, 65536.0) + drift;
      correction_tol = correction_tol + kp * err_tol / 65536.0 + ((err_tol > 0.0) ? 1.0 : 0.0) + drift_tol;
      correction = saturate_correction(correction_sum);
      fll_sat = beyond_limit(drift_sum, 0.0) || beyond_limit(correction_sum, 0.0);
      fll_sat_known = !near_limit(drift_sum, drift_tol) && !near_limit(correction_sum, correction_tol);
    endfunction

    function SegmentExpect segment(glj_seg_result_t seg, output IntervalExpect interval);
      SegmentExpect expect_seg;
      cordic_t prompt;
      real theta;
      real theta16;
      real pred;
      real error;
      real phi;
      real mag_p;
      real mag_e;
      real mag_l;
      real angle_tol;
      real err;
      real err_tol;
      real lo;
      real hi;
      bit first;
      bit track;

      expect_seg = new();
      interval = null;
      angle_tol = cfg.angle_tol();
      first = (seg.seg_unit == 0) && !(unit_wraps && last_gen == int'(seg.gen));
      unit_wraps = (seg.seg_unit == 16'hFFFF);
      last_gen = int'(seg.gen);
      track = (seg.loop_mode == LOOP_TRACK);
      if (first) begin
        restart();
      end

      prompt = cordic_spec(seg.prompt.i, seg.prompt.q);
      theta16 = prompt.angle;
      theta = theta16 / ANGLE_SCALE;
      mag_p = prompt.magnitude;
      mag_e = cordic_spec(seg.early.i, seg.early.q).magnitude;
      mag_l = cordic_spec(seg.late.i, seg.late.q).magnitude;

      expect_seg.ch = seg.ch;
      expect_seg.gen = seg.gen;
      expect_seg.seg_unit = seg.seg_unit;
      expect_seg.loop_mode = seg.loop_mode;

      // Unwrap, 7.2
      pred = track_a + track_w;
      phi = pred + wrap_half(theta - pred);
      error = phi - pred;
      track_a = pred + error / 2.0;
      track_w = track_w + error / 8.0;
      expect_seg.phi = phi;
      expect_seg.phi_tol = (angle_tol + 0.5) / ANGLE_SCALE;

      // Discriminator, 7.3, over the magnitude tolerance
      lo = 1.0;
      hi = -1.0;
      for (int de = -1; de <= 1; de += 2) begin
        for (int dl = -1; dl <= 1; dl += 2) begin
          real value;
          value = disc_value((mag_l + dl < 0.0) ? 0.0 : mag_l + dl,
                             (mag_e + de < 0.0) ? 0.0 : mag_e + de);
          lo = (value < lo) ? value : lo;
          hi = (value > hi) ? value : hi;
        end
      end
      expect_seg.disc_low  = int'($floor(lo * 32768.0)) - 1;
      expect_seg.disc_high = int'($ceil(hi * 32768.0)) + 1;

      // Lock count, 7.6
      if (mag_p >= cfg.lock_threshold) begin
        lock_count = (lock_count >= cfg.lock_max) ? cfg.lock_max : lock_count + 1;
      end else begin
        lock_count = (lock_count == 0) ? 0 : lock_count - 1;
      end
      expect_seg.lock_count = lock_count;

      // Pull-in FLL, 7.4
      err = first ? 0.0 : wrap_half((theta16 - theta_prev16) / ANGLE_SCALE) * NCO_PER_TURN;
      err_tol = first ? 0.0 : 2.0 * angle_tol * NCO_PER_TURN / ANGLE_SCALE;
      theta_prev16 = theta16;
      if (!track) begin
        freq_lock = (abs_real(err) < cfg.freq_lock_threshold);
        freq_lock_known = (abs_real(abs_real(err) - cfg.freq_lock_threshold) > err_tol);
      end
      // In track the flag follows the interval results, which land at a time
      // the specification leaves open, so only the records are checked
      expect_seg.freq_lock = freq_lock;
      expect_seg.freq_lock_known = freq_lock_known && !track;
      expect_seg.fll_valid = 1'b0;
      if (cfg.fll_en && !track && (first || !hold)) begin
        fll_update(err, err_tol, cfg.kp_pullin, cfg.ki_pullin);
        expect_seg.fll_valid = 1'b1;
        expect_seg.fll_value = correction;
        expect_seg.fll_tol   = correction_tol;
        expect_seg.fll_sat   = fll_sat;
        expect_seg.fll_sat_known = fll_sat_known;
      end

      // Interval sums
      if (track) begin
        if (seg.seg_in_interval == 0) begin
          phis.delete();
          times.delete();
          cross_sum = 0.0;
          power_sum = 0.0;
          mag_sum   = 0.0;
          sat_any   = 1'b0;
        end
        phis.push_back(phi);
        if (seg.seg_in_interval == 0) begin
          time_first = seg.mid_time;
        end
        times.push_back(real'(SEG_TIME_W'(seg.mid_time - time_first)) / 65536.0);
        cross_sum += (real'(seg.late.i) - real'(seg.early.i)) * real'(seg.prompt.i) +
            (real'(seg.late.q) - real'(seg.early.q)) * real'(seg.prompt.q);
        power_sum += real'(seg.prompt.i) * real'(seg.prompt.i) +
            real'(seg.prompt.q) * real'(seg.prompt.q);
        mag_sum += mag_p;
        sat_any |= seg.sat;
        if (seg.seg_in_interval == cfg.interval_n / 2) begin
          t_mid = times[times.size()-1];
          c_mid = real'(seg.mid_chip);
        end
        if (seg.interval_last) begin
          interval = finish_interval(seg);
        end
      end
      return expect_seg;
    endfunction

    // Interval measurement, 7.5
    function IntervalExpect finish_interval(glj_seg_result_t seg);
      IntervalExpect result;
      int n;
      int m;
      real sum_phi;
      real sum_jphi;
      real slope;
      real residual;
      real residual_tol;
      real weight_sum;
      real rho;
      real t_bar;
      real s_ref;
      real t_bar_ref;
      longint ref_index;
      real phase;
      real correction_force;
      real correction_force_tol;
      real err;
      real err_tol;
      real ratio;

      result = new();
      n = phis.size();
      m = n / 2;
      sum_phi = 0.0;
      sum_jphi = 0.0;
      t_bar = 0.0;
      weight_sum = 0.0;
      for (int j = 0; j < n; j++) begin
        sum_phi += phis[j];
        sum_jphi += real'(j) * phis[j];
        t_bar += times[j];
        weight_sum += abs_real(real'(j) - real'(n - 1) / 2.0);
      end
      t_bar = t_bar / real'(n);
      if (n > 1) begin
        slope = 12.0 * (sum_jphi - real'(n - 1) / 2.0 * sum_phi) /
            (real'(n) * (real'(n) * real'(n) - 1.0));
        weight_sum = 12.0 * weight_sum / (real'(n) * (real'(n) * real'(n) - 1.0));
      end else begin
        slope = 0.0;
        weight_sum = 0.0;
      end
      residual = slope * NCO_PER_TURN;
      residual_tol = weight_sum * (cfg.angle_tol() + 0.5) / ANGLE_SCALE * NCO_PER_TURN;
      if (cfg.exact_angles) begin
        residual_tol = weight_sum * 0.001 / ANGLE_SCALE * NCO_PER_TURN;
      end

      // Correction in force, from the last pull-in update for intervals 0
      // and 1 and from interval k - 2 after that
      if (intervals_in_run == 0) begin
        correction_force = correction;
        correction_force_tol = correction_tol;
      end else begin
        correction_force = correction_prev;
        correction_force_tol = correction_prev_tol;
      end
      if (!cfg.fll_en) begin
        correction_force = 0.0;
        correction_force_tol = 0.0;
      end

      ratio = (power_sum > 0.0) ? cross_sum / power_sum : 0.0;
      result.ratio_limited = (abs_real(ratio) >= RATIO_LIMIT);
      if (result.ratio_limited) begin
        ratio = (ratio < 0.0) ? -RATIO_LIMIT + RATIO_STEP : RATIO_LIMIT - RATIO_STEP;
      end
      rho = cfg.disc_gain / 4096.0 * ratio;
      // Times relative to the first segment plus its own fraction
      begin
        real first_fraction;
        first_fraction = real'(time_first[SEG_TIME_FRAC_W-1:0]) / 65536.0;
        s_ref = $floor(t_mid + first_fraction) - first_fraction;
        t_bar_ref = t_bar - s_ref;
        ref_index = (longint'(time_first[SEG_TIME_W-1:SEG_TIME_FRAC_W]) +
                     longint'($floor(t_mid + first_fraction))) & 64'hFFFF_FFFF;
      end
      phase = c_mid + 256.0 * (real'(n - 1) / 2.0 - real'(m)) - t_bar_ref / 2.0 - rho;
      phase = phase - period * $floor(phase / period);

      result.ch = seg.ch;
      result.gen = seg.gen;
      result.interval_unit = seg.interval_unit;
      result.segments = n;
      result.ref_index = ref_index;
      result.freq = (nco_freq + correction_force) * FINE_PER_NCO + residual * FINE_PER_NCO;
      result.freq_tol = (correction_force_tol + residual_tol) * FINE_PER_NCO + 2.0;
      result.code_phase = phase;
      result.period = period;
      result.prompt_mag = mag_sum / real'(n);
      result.code_lock = (lock_count > 0);
      result.residual = residual;
      result.residual_tol = residual_tol;
      intervals_in_run++;

      // Track FLL on the rounded residual. The lock flag takes it whole and
      // the filter limited to the error operand.
      err = $floor(residual + 0.5);
      err_tol = $ceil(residual_tol) + 1.0;
      result.freq_lock = (abs_real(err) < cfg.freq_lock_threshold);
      result.freq_lock_known = (abs_real(abs_real(err) - cfg.freq_lock_threshold) > err_tol);
      result.err_limited = (abs_real(err) > FLL_ERR_LIMIT);
      err = (err > FLL_ERR_LIMIT) ? FLL_ERR_LIMIT : err;
      err = (err < -FLL_ERR_LIMIT) ? -FLL_ERR_LIMIT : err;

      // Saturation bit, decided unless a limit lies within the tolerance
      result.sat = sat_any || result.err_limited || result.ratio_limited;
      begin
        bit err_known;
        bit ratio_known;
        err_known = (abs_real(abs_real($floor(residual + 0.5)) - FLL_ERR_LIMIT - 0.5) > err_tol);
        ratio_known = (power_sum == 0.0) ||
            (abs_real(abs_real(cross_sum / power_sum) - RATIO_LIMIT) > RATIO_MARGIN);
        result.sat_known = sat_any || (err_known && ratio_known) ||
            (err_known && result.err_limited) || (ratio_known && result.ratio_limited);
      end
      freq_lock = result.freq_lock;
      freq_lock_known = result.freq_lock_known;
      result.fll_valid = 1'b0;
      if (cfg.fll_en) begin
        fll_update(err, err_tol, cfg.kp_track, cfg.ki_track);
        result.fll_valid = 1'b1;
        result.fll_value = correction;
        result.fll_tol   = correction_tol;
        result.fll_sat   = fll_sat;
        result.fll_sat_known = fll_sat_known;
      end
      return result;
    endfunction
  endclass

endpackage
