// ============================================================================
// tb_channelizer.sv
// Calibration of the channelizer model and its stream driver
// ============================================================================

module tb_channelizer;

  import glj_tb_pkg::*;
  import glj_channelizer_base_pkg::*;
  import glj_channelizer_pkg::*;
  import glj_stim_pkg::*;
  import glj_stim_axis_pkg::*;
  import tb_channelizer_pkg::*;

  localparam realtime HALF_PERIOD = 1.302ns;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int MIN_CHECKS = 100;

  localparam longint CALIBRATION_SAMPLES = 200_000;
  localparam longint PROMPT_SAMPLES = 100_000;
  localparam longint COMPOSITE_SAMPLES = 100_000;
  localparam longint POWER_SAMPLES = 80_000;
  localparam longint CLIP_SAMPLES = 20_000;
  localparam longint RULE_SAMPLES = 65_600;
  localparam longint BUS_SAMPLES = 1_500;
  localparam int RESET_LENGTH = 4;
  localparam longint SPAN_CHIPS = longint'(REFERENCE_SPAN);
  localparam int CODE_CHECKS = 300;

  localparam real SNR_TOLERANCE_DB = 0.2;
  localparam real POWER_TOLERANCE_DB = 0.25;
  localparam real CORRELATION_TOLERANCE = 0.01;
  localparam real SIR_TOLERANCE_DB = 1.0;
  localparam real MF_SIR_MIN_DB = 25.0;
  localparam real CARRIER_PHASE_TOLERANCE = 0.01;
  localparam int ALTERED_CHANNEL = 7;

  logic   clk;
  logic   rst_n;
  longint cycles;

  glj_axis_if #(
      .DATA_WIDTH(STREAM_DATA_WIDTH),
      .USER_WIDTH(CHANNEL_WIDTH)
  ) sample_if (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  glj_axis_if #(
      .DATA_WIDTH(STREAM_DATA_WIDTH),
      .USER_WIDTH(CHANNEL_WIDTH),
      .TB_SOURCE (1'b0)
  ) gain_if (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  // The stand-in's own gain port, gated by reset as the block's is
  glj_axis_if #(
      .DATA_WIDTH(STREAM_DATA_WIDTH),
      .USER_WIDTH(CHANNEL_WIDTH)
  ) stub_gain_if (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  glj_axis_if #(
      .DATA_WIDTH(RECORD_DATA_WIDTH),
      .USER_WIDTH(RECORD_USER_WIDTH),
      .TB_SOURCE (1'b0)
  ) record_if (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  glj_axis_if #(
      .DATA_WIDTH(RECORD_DATA_WIDTH),
      .USER_WIDTH(RECORD_USER_WIDTH)
  ) stub_record_if (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  // The block takes a sample on every clock out of reset
  assign sample_if.tready = rst_n;

  assign gain_if.tvalid = rst_n && stub_gain_if.tvalid;
  assign gain_if.tdata = stub_gain_if.tdata;
  assign gain_if.tuser = stub_gain_if.tuser;
  assign gain_if.tlast = stub_gain_if.tlast;
  assign stub_gain_if.tready = rst_n && gain_if.tready;

  assign record_if.tvalid = rst_n && stub_record_if.tvalid;
  assign record_if.tdata = stub_record_if.tdata;
  assign record_if.tuser = stub_record_if.tuser;
  assign record_if.tlast = stub_record_if.tlast;
  assign stub_record_if.tready = rst_n && record_if.tready;

  TestResult                result;
  glj_theory                theory;
  glj_poly_table            polys;
  glj_channel_config        bus_settings[NUM_CHANNELS];
  logic              [31:0] baseline    [NUM_CHANNELS] [$];

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      result.fail($sformatf("watchdog after %0d cycles", cycles));
      result.finish(MIN_CHECKS);
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real db(real ratio);
    return 10.0 * $log10(ratio);
  endfunction

  function automatic real figure(string name);
    real value;
    if (!theory.lookup(name, value))
      result.fail($sformatf("%s missing from %s", name, theory.path));
    return value;
  endfunction

  function automatic void check_near(string what, real measured, real expected, real tolerance);
    $display("  %-44s %10.4f  expected %10.4f  (+-%.3f)", what, measured, expected, tolerance);
    result.check(measured >= expected - tolerance && measured <= expected + tolerance, $sformatf(
                 "%s: %.4f against %.4f", what, measured, expected));
  endfunction

  function automatic void check_none(string name, string what, int count);
    result.check(count == 0, $sformatf("%s: %0d %s", name, count, what));
  endfunction

  function automatic glj_channel_config calibration_settings(real ecn0_db, real delay_chips,
                                                             longint unsigned noise_seed);
    glj_channel_config settings;
    settings = new();
    settings.degree = 11;
    settings.poly_i = polys.pick(11, 0);
    settings.poly_q = polys.pick(11, 5);
    settings.seed_i = 64'h3a5;
    settings.seed_q = 64'h15b;
    settings.period = 1500;
    settings.delay_chips = delay_chips;
    settings.ecn0_db = ecn0_db;
    settings.level_dbfs = -15.0;
    settings.noise_seed = noise_seed;
    return settings;
  endfunction

  // z = y conj(c) / 2, which is the chip amplitude for c = +-1 +-j
  function automatic void despread(real value_re, real value_im, real chip_re, real chip_im,
                                   output real result_re, output real result_im);
    result_re = (value_re * chip_re + value_im * chip_im) / 2.0;
    result_im = (value_im * chip_re - value_re * chip_im) / 2.0;
  endfunction

  // True code phase and carrier angle of the first ray, from the interface
  // definition
  function automatic real true_phase(glj_channel_config settings, longint index);
    return settings.code_phase_chips + real'(index) / 2.0 * (1.0 + settings.code_doppler) -
        settings.delay_chips;
  endfunction

  function automatic real carrier_angle(glj_channel_config settings, longint index);
    real cycles_done;
    cycles_done = settings.carrier_hz * real'(index) / SAMPLE_RATE_HZ;
    cycles_done -= $floor(cycles_done);
    return 2.0 * PI * cycles_done + settings.carrier_phase_rad;
  endfunction

  // ==========================================================================
  // Codes
  // ==========================================================================

  task automatic check_codes();
    glj_lfsr                 lfsr;
    longint unsigned         poly;
    string                   message;
    glj_code                 code;
    reference_code           reference;
    glj_channel_config       settings;
    longint                  length;
    longint                  ones;
    longint                  first_return;
    longint                  k;
    real                     expected_re;
    real                     expected_im;
    bit                [1:0] bits;

    $display("Codes");

    // Every listed polynomial up to degree 12 gives a balanced m-sequence
    for (int degree = MIN_DEGREE; degree <= 12; degree++) begin
      for (int pick = 0; pick < polys.count(degree); pick++) begin
        poly = polys.pick(degree, pick);
        lfsr = new(degree, poly, 1);
        length = (64'd1 << degree) - 1;
        ones = 0;
        first_return = 0;
        for (longint step = 1; step <= length; step++) begin
          ones += lfsr.chip_bit();
          lfsr.step();
          if (lfsr.state == 1 && first_return == 0) first_return = step;
        end
        message =
            $sformatf("degree %0d poly %h: period %0d ones %0d", degree, poly, first_return, ones);
        result.check(first_return == length && ones == (64'd1 << (degree - 1)), message);
      end
    end

    // Window, jumps and the truncated wrap against the stepped definition
    settings = calibration_settings(0.0, 0.0, 1);
    settings.period = 777;
    code = settings.make_code();
    reference = new(settings);
    k = -3000;
    for (int check = 0; check < CODE_CHECKS; check++) begin
      k += (check % 7 == 0) ? 5000 : ((check % 11 == 0) ? -20 : 3);
      code.span(k - 8, k + 8);
      for (longint offset = -8; offset <= 8; offset++) begin
        real chip_re;
        real chip_im;
        code.chip(k + offset, chip_re, chip_im);
        reference.chip(k + offset, expected_re, expected_im);
        result.check(chip_re == expected_re && chip_im == expected_im, $sformatf(
                     "chip %0d of period 777 differs", k + offset));
      end
    end

    // Jumps to the first and last phase
    bits = code.chip_bits(0);
    reference.chip(0, expected_re, expected_im);
    result.check(bits == {expected_im < 0.0, expected_re < 0.0}, "jump to phase 0");
    bits = code.chip_bits(776);
    reference.chip(776, expected_re, expected_im);
    result.check(bits == {expected_im < 0.0, expected_re < 0.0}, "jump to phase P-1");
    bits = code.chip_bits(-1);
    result.check(bits == {expected_im < 0.0, expected_re < 0.0}, "chip -1 is chip P-1");
  endtask

  // ==========================================================================
  // Calibration
  // ==========================================================================

  // Matched filter at the true code phase: each chip's output is the sum of
  // the samples weighted by the RRC at their exact offset from the chip, so
  // no interpolation is involved
  task automatic check_matched_filter();
    glj_channelizer    model;
    glj_channel_config settings;
    reference_code     code;
    glj_chan_sample_t  sample;
    longint            first_chip;
    longint            last_chip;
    real               signal_re      [];
    real               signal_im      [];
    real               noise_re       [];
    real               noise_im       [];
    real               signal_power;
    real               noise_power;
    real               output_power;
    real               lag_one;
    real               lag_two;
    real               chip_re;
    real               chip_im;
    real               mean_re;
    real               mean_im;
    real               spread;
    real               noise_variance;
    real               angle;
    real               phase;
    real               weight;
    real               rotated_re;
    real               rotated_im;
    real               expected_power;
    real               value_re;
    real               value_im;
    real               peak_power;
    real               snr_db;
    real               expected_db;
    real               residual_db;
    longint            nearest;

    $display("Calibration, Ec/N0 -17 dB, delay 0.3 chip, 10 ppm, 1234.5 Hz");
    model = new();
    settings = calibration_settings(-17.0, 0.3, 11);
    settings.code_doppler = 10.0e-6;
    settings.carrier_hz = 1234.5;
    settings.carrier_phase_rad = 0.7;
    model.configure(0, settings);
    code = new(settings);

    signal_re = new[int'(CALIBRATION_SAMPLES)];
    signal_im = new[int'(CALIBRATION_SAMPLES)];
    noise_re = new[int'(CALIBRATION_SAMPLES)];
    noise_im = new[int'(CALIBRATION_SAMPLES)];
    signal_power = 0.0;
    noise_power = 0.0;
    output_power = 0.0;
    for (int index = 0; index < int'(CALIBRATION_SAMPLES); index++) begin
      sample = model.next_sample(0);
      signal_re[index] = sample.signal_re;
      signal_im[index] = sample.signal_im;
      noise_re[index] = sample.noise_re;
      noise_im[index] = sample.noise_im;
      signal_power += sample.signal_re ** 2 + sample.signal_im ** 2;
      noise_power += sample.noise_re ** 2 + sample.noise_im ** 2;
      output_power += real'(sample.i) ** 2 + real'(sample.q) ** 2;
    end

    // Per-sample power and SNR
    expected_power = db(FULL_SCALE_POWER) + settings.level_dbfs;
    snr_db = db(signal_power / noise_power);
    check_near("output power, dB", db(output_power / CALIBRATION_SAMPLES), expected_power,
               SNR_TOLERANCE_DB);
    check_near("per-sample SNR, dB", snr_db, settings.ecn0_db, SNR_TOLERANCE_DB);

    // Noise correlation at half a chip and one chip
    lag_one = 0.0;
    lag_two = 0.0;
    for (int index = 0; index + 2 < int'(CALIBRATION_SAMPLES); index++) begin
      lag_one += noise_re[index] * noise_re[index+1] + noise_im[index] * noise_im[index+1];
      lag_two += noise_re[index] * noise_re[index+2] + noise_im[index] * noise_im[index+2];
    end
    check_near("noise correlation at 1/2 chip", lag_one / noise_power, figure("noise_corr_lag1"),
               CORRELATION_TOLERANCE);
    check_near("noise correlation at 1 chip", lag_two / noise_power, figure("noise_corr_lag2"),
               CORRELATION_TOLERANCE);

    // Matched filter over the chips fully covered by samples
    first_chip = longint'($ceil(true_phase(settings, 0))) + SPAN_CHIPS;
    last_chip  = longint'($floor(true_phase(settings, CALIBRATION_SAMPLES - 1))) - SPAN_CHIPS;
    begin
      real    filtered_signal_re[];
      real    filtered_signal_im[];
      real    filtered_noise_re [];
      real    filtered_noise_im [];
      longint chips;
      chips = last_chip - first_chip + 1;
      filtered_signal_re = new[int'(chips)];
      filtered_signal_im = new[int'(chips)];
      filtered_noise_re = new[int'(chips)];
      filtered_noise_im = new[int'(chips)];
      foreach (filtered_signal_re[chip]) begin
        filtered_signal_re[chip] = 0.0;
        filtered_signal_im[chip] = 0.0;
        filtered_noise_re[chip]  = 0.0;
        filtered_noise_im[chip]  = 0.0;
      end

      for (longint index = 0; index < CALIBRATION_SAMPLES; index++) begin
        phase   = true_phase(settings, index);
        angle   = carrier_angle(settings, index);
        nearest = longint'($floor(phase));
        for (longint k = nearest - SPAN_CHIPS + 1; k <= nearest + SPAN_CHIPS; k++) begin
          if (k < first_chip || k > last_chip) continue;
          weight = reference_pulse::value(phase - real'(k));
          rotated_re = signal_re[index] * $cos(angle) + signal_im[index] * $sin(angle);
          rotated_im = signal_im[index] * $cos(angle) - signal_re[index] * $sin(angle);
          filtered_signal_re[k-first_chip] += weight * rotated_re;
          filtered_signal_im[k-first_chip] += weight * rotated_im;
          rotated_re = noise_re[index] * $cos(angle) + noise_im[index] * $sin(angle);
          rotated_im = noise_im[index] * $cos(angle) - noise_re[index] * $sin(angle);
          filtered_noise_re[k-first_chip] += weight * rotated_re;
          filtered_noise_im[k-first_chip] += weight * rotated_im;
        end
      end

      // Despread
      mean_re = 0.0;
      mean_im = 0.0;
      noise_variance = 0.0;
      for (longint chip = 0; chip < chips; chip++) begin
        code.chip(chip + first_chip, chip_re, chip_im);
        despread(filtered_signal_re[chip], filtered_signal_im[chip], chip_re, chip_im, value_re,
                 value_im);
        filtered_signal_re[chip] = value_re;
        filtered_signal_im[chip] = value_im;
        mean_re += value_re;
        mean_im += value_im;
        despread(filtered_noise_re[chip], filtered_noise_im[chip], chip_re, chip_im, value_re,
                 value_im);
        noise_variance += value_re ** 2 + value_im ** 2;
      end
      mean_re /= chips;
      mean_im /= chips;
      noise_variance /= chips;
      spread = 0.0;
      for (longint chip = 0; chip < chips; chip++) begin
        spread += (filtered_signal_re[chip] - mean_re) ** 2 +
            (filtered_signal_im[chip] - mean_im) ** 2;
      end
      spread /= chips;

      peak_power = mean_re ** 2 + mean_im ** 2;
      snr_db = db(peak_power / noise_variance);
      expected_db = settings.ecn0_db + figure("mf_gain_db");
      residual_db = db(peak_power / spread);
      check_near("matched-filter SNR per chip, dB", snr_db, expected_db, SNR_TOLERANCE_DB);
      $display("  %-44s %10.4f", "  against the stated Ec/N0, dB", snr_db - settings.ecn0_db);
      check_near("matched-filter carrier phase, rad", $atan2(mean_im, mean_re), 0.0,
                 CARRIER_PHASE_TOLERANCE);
      $display("  %-44s %10.4f", "matched-filter signal to residual, dB", residual_db);
      result.check(residual_db > MF_SIR_MIN_DB,
                   "matched-filter residual too large, code phase or Doppler off");
    end
  endtask

  // Samples that fall on chip centres, as a prompt correlator takes them
  task automatic check_prompt();
    glj_channelizer    model;
    glj_channel_config settings;
    reference_code     code;
    glj_chan_sample_t  sample;
    real               chip_re;
    real               chip_im;
    real               value_re;
    real               value_im;
    real               mean_re;
    real               mean_im;
    real               interference;
    real               noise_variance;
    real               signal_re      [$];
    real               peak_power;
    real               expected_db;
    real               signal_im      [$];
    int                chips;

    $display("Prompt samples, Ec/N0 -17 dB, on the chip grid");
    model = new();
    settings = calibration_settings(-17.0, 0.0, 12);
    model.configure(1, settings);
    code = new(settings);
    mean_re = 0.0;
    mean_im = 0.0;
    noise_variance = 0.0;
    chips = 0;
    for (int index = 0; index < int'(PROMPT_SAMPLES); index++) begin
      sample = model.next_sample(1);
      if (index % 2 != 0 || index < 2 * REFERENCE_SPAN) continue;
      code.chip(longint'(index) / 2, chip_re, chip_im);
      despread(sample.signal_re, sample.signal_im, chip_re, chip_im, value_re, value_im);
      signal_re.push_back(value_re);
      signal_im.push_back(value_im);
      mean_re += value_re;
      mean_im += value_im;
      despread(sample.noise_re, sample.noise_im, chip_re, chip_im, value_re, value_im);
      noise_variance += value_re ** 2 + value_im ** 2;
      chips++;
    end
    mean_re /= chips;
    mean_im /= chips;
    noise_variance /= chips;
    interference = 0.0;
    foreach (signal_re[chip]) begin
      interference += (signal_re[chip] - mean_re) ** 2 + (signal_im[chip] - mean_im) ** 2;
    end
    interference /= chips;
    peak_power  = mean_re ** 2 + mean_im ** 2;
    expected_db = settings.ecn0_db + figure("prompt_gain_db");
    check_near("prompt SNR per chip, dB", db(peak_power / noise_variance), expected_db,
               SNR_TOLERANCE_DB);
    expected_db = figure("prompt_sir_db");
    check_near("prompt signal to ISI, dB", db(peak_power / interference), expected_db,
               SIR_TOLERANCE_DB);
  endtask

  // Matched filter on the quantised output at a high SNR, signal and noise
  // together as a receiver sees them
  task automatic check_composite();
    glj_channelizer    model;
    glj_channel_config settings;
    reference_code     code;
    glj_chan_sample_t  sample;
    real               output_re   [];
    real               output_im   [];
    real               chip_re;
    real               chip_im;
    real               phase;
    real               weight;
    real               value_re;
    real               value_im;
    real               sum_re;
    real               sum_im;
    real               sum_power;
    real               peak_power;
    real               expected_db;
    longint            first_chip;
    longint            last_chip;
    longint            chips;

    $display("Quantised output, Ec/N0 0 dB, delay 0.3 chip");
    model = new();
    settings = calibration_settings(0.0, 0.3, 13);
    model.configure(2, settings);
    code = new(settings);
    output_re = new[int'(COMPOSITE_SAMPLES)];
    output_im = new[int'(COMPOSITE_SAMPLES)];
    foreach (output_re[index]) begin
      sample = model.next_sample(2);
      output_re[index] = real'(sample.i);
      output_im[index] = real'(sample.q);
    end

    first_chip = longint'($ceil(true_phase(settings, 0))) + SPAN_CHIPS;
    last_chip = longint'($floor(true_phase(settings, COMPOSITE_SAMPLES - 1))) - SPAN_CHIPS;
    chips = last_chip - first_chip + 1;
    sum_re = 0.0;
    sum_im = 0.0;
    sum_power = 0.0;
    for (longint k = first_chip; k <= last_chip; k++) begin
      value_re = 0.0;
      value_im = 0.0;
      for (longint index = 2 * (k - SPAN_CHIPS); index <= 2 * (k + SPAN_CHIPS); index++) begin
        phase  = true_phase(settings, index);
        weight = reference_pulse::value(phase - real'(k));
        value_re += weight * output_re[index];
        value_im += weight * output_im[index];
      end
      code.chip(k, chip_re, chip_im);
      despread(value_re, value_im, chip_re, chip_im, value_re, value_im);
      sum_re += value_re;
      sum_im += value_im;
      sum_power += value_re ** 2 + value_im ** 2;
    end
    sum_re /= chips;
    sum_im /= chips;
    sum_power /= chips;
    peak_power  = sum_re ** 2 + sum_im ** 2;
    expected_db = settings.ecn0_db + figure("mf_gain_db");
    check_near("matched-filter SNR of the output, dB", db(peak_power / (sum_power - peak_power)),
               expected_db, SNR_TOLERANCE_DB);
  endtask

  // Total power with a second ray, and a 10 dB power step
  task automatic check_power();
    glj_channelizer    model;
    glj_channel_config settings;
    glj_level_step_t   step;
    glj_chan_sample_t  sample;
    real               power_low;
    real               power_high;
    longint            step_index;

    $display("Power with a second ray and a level step");
    model = new();
    settings = calibration_settings(10.0, 0.0, 14);
    settings.second_ray = 1'b1;
    settings.ray_delay_chips = 0.75;
    settings.ray_gain_re = 0.5 * $cos(0.3);
    settings.ray_gain_im = 0.5 * $sin(0.3);
    step_index = POWER_SAMPLES / 2;
    step.index = step_index;
    step.level_dbfs = settings.level_dbfs + 10.0;
    settings.level_steps.push_back(step);
    model.configure(3, settings);
    power_low  = 0.0;
    power_high = 0.0;
    for (longint index = 0; index < POWER_SAMPLES; index++) begin
      sample = model.next_sample(3);
      if (index < step_index) power_low += real'(sample.i) ** 2 + real'(sample.q) ** 2;
      else power_high += real'(sample.i) ** 2 + real'(sample.q) ** 2;
    end
    check_near("two-ray power, dBFS", db(power_low / step_index / FULL_SCALE_POWER),
               settings.level_dbfs, POWER_TOLERANCE_DB);
    power_high = db(power_high / (POWER_SAMPLES - step_index) / FULL_SCALE_POWER);
    check_near("two-ray power after the step, dBFS", power_high, step.level_dbfs,
               POWER_TOLERANCE_DB);
  endtask

  // Rounding and saturation at +2 dBFS
  task automatic check_clipping();
    glj_channelizer    model;
    glj_channel_config settings;
    glj_chan_sample_t  sample;
    int unsigned       clipped;
    int unsigned       full_scale;
    int unsigned       mismatches;
    int                expected_i;
    int                expected_q;

    $display("Quantisation at +2 dBFS");
    model = new();
    settings = calibration_settings(-17.0, 0.0, 15);
    settings.level_dbfs = 2.0;
    model.configure(4, settings);
    clipped = 0;
    full_scale = 0;
    mismatches = 0;
    for (int index = 0; index < int'(CLIP_SAMPLES); index++) begin
      sample = model.next_sample(4);
      expected_i = reference_quantise(sample.signal_re + sample.noise_re);
      expected_q = reference_quantise(sample.signal_im + sample.noise_im);
      if (expected_i != sample.i || expected_q != sample.q) mismatches++;
      clipped += int'(magnitude(sample.signal_re + sample.noise_re) >= FULL_SCALE + 0.5);
      clipped += int'(magnitude(sample.signal_im + sample.noise_im) >= FULL_SCALE + 0.5);
      full_scale += int'(expected_i == FULL_SCALE || expected_i == -FULL_SCALE);
      full_scale += int'(expected_q == FULL_SCALE || expected_q == -FULL_SCALE);
    end
    $display("  %0d of %0d components clipped", clipped, 2 * CLIP_SAMPLES);
    result.check(mismatches == 0, $sformatf("%0d samples rounded differently", mismatches));
    result.check(clipped > 0 && model.clipped_count(4) == clipped, $sformatf(
                 "clipped count %0d, expected %0d", model.clipped_count(4), clipped));
    result.check(model.full_scale_count(4) == full_scale, $sformatf(
                 "full-scale count %0d, expected %0d", model.full_scale_count(4), full_scale));
  endtask

  // ==========================================================================
  // Gain words, by the rule alone
  // ==========================================================================

  task automatic check_gain_rule();
    glj_channelizer           model;
    glj_channel_config        settings;
    glj_chan_sample_t         samples    [ $];
    glj_gain_event_q          events;
    expected_word_t           words      [ $];
    expected_word_t           word;
    real                      gain_db    [];
    longint                   at         [ $];
    logic              [15:0] fields     [ $];
    logic              [15:0] gains      [ $];
    longint                   effects    [ $];
    int                       mismatches;
    real                      scale;
    int                       expected_i;
    int                       expected_q;

    $display("Gain word rule");
    // Next index, A, gain and the index the rule gives
    at = '{100, 200, 500, 800, 1000, 1000, 1300, 1300, 65530};
    fields = '{16'd100, 16'd456, 16'd757, 16'd790, 16'd1200, 16'd1100, 16'd1300, 16'd1300, 16'd10};
    gains = '{16'd128, -16'sd192, 16'd64, 16'd0, 16'd384, -16'sd384, 16'd192, 16'd256, 16'd96};
    effects = '{100, 456, 500, 800, 1200, 1100, 1300, 1300, 65546};

    model = new();
    settings = calibration_settings(0.0, 0.0, 16);
    model.configure(5, settings);
    for (int word_number = 0; word_number < at.size(); word_number++) begin
      while (model.next_index(5) < at[word_number]) samples.push_back(model.next_sample(5));
      void'(model.accept_gain(5, fields[word_number], gains[word_number]));
      word.channel = 5;
      word.next_index = at[word_number];
      word.apply_field = fields[word_number];
      word.gain = gains[word_number];
      word.effect_index = effects[word_number];
      words.push_back(word);
    end
    while (longint'(samples.size()) < RULE_SAMPLES) samples.push_back(model.next_sample(5));

    events = model.gain_events(5);
    result.check(events.size() == at.size(), "gain event count");
    foreach (events[number]) begin
      result.check(events[number].effect_index == effects[number], $sformatf(
                   "word %0d applied at %0d, expected %0d",
                   number,
                   events[number].effect_index,
                   effects[number]
                   ));
    end

    expected_gains(words, 5, RULE_SAMPLES, gain_db);
    mismatches = 0;
    foreach (samples[index]) begin
      scale = 10.0 ** (gain_db[index] / 20.0);
      expected_i = reference_quantise((samples[index].signal_re + samples[index].noise_re) * scale);
      expected_q = reference_quantise((samples[index].signal_im + samples[index].noise_im) * scale);
      if (samples[index].gain_db != gain_db[index] || samples[index].i != expected_i ||
          samples[index].q != expected_q) begin
        if (mismatches == 0) $display("  first mismatch at index %0d", index);
        mismatches++;
      end
    end
    result.check(mismatches == 0, $sformatf("%0d samples with the wrong gain", mismatches));

    // Past samples drawn again carry the gain they were sent with
    mismatches = 0;
    foreach (effects[number]) begin
      for (longint index = effects[number] - 2; index <= effects[number] + 2; index++) begin
        if (model.sample_at(5, index).gain_db != gain_db[index]) mismatches++;
      end
    end
    result.check(mismatches == 0, $sformatf("%0d past samples with the wrong gain", mismatches));
    result.check(model.gain_db(5) == gain_db[RULE_SAMPLES-1], "gain in force at the end");
    $display("  %0d words, %0d samples checked", events.size(), samples.size());
  endtask

  // ==========================================================================
  // Stream phases
  // ==========================================================================

  glj_record sent_records[$];
  bit        record_stop;

  // Records of one to three random words with random gaps, kept once their
  // last word is accepted
  task automatic run_record_source();
    glj_record        record;
    glj_record_word_t word;
    int               remaining;
    bit               presenting;
    sent_records.delete();
    record = null;
    presenting = 1'b0;
    remaining = 0;
    while (!record_stop) begin
      @(stub_record_if.monitor_cb);
      if (!stub_record_if.monitor_cb.i_rst_n) begin
        record = null;
        presenting = 1'b0;
      end else if (presenting && stub_record_if.monitor_cb.tready) begin
        record.words.push_back(word);
        remaining--;
        presenting = 1'b0;
        if (remaining == 0) begin
          sent_records.push_back(record);
          record = null;
        end
      end

      if (!presenting && record == null && $urandom_range(3) == 0) begin
        record = new();
        remaining = $urandom_range(3, 1);
      end
      if (!presenting && record != null) begin
        word = {$urandom(), $urandom(), $urandom(), $urandom()};
        presenting = 1'b1;
      end
      stub_record_if.source_cb.tvalid <= presenting;
      stub_record_if.source_cb.tdata  <= word;
      stub_record_if.source_cb.tuser  <= '0;
      stub_record_if.source_cb.tlast  <= remaining == 1;
    end
  endtask

  typedef enum int {
    PLAN_NONE,
    PLAN_RULE,
    PLAN_FIXED
  } plan_e;

  task automatic draw_bus_settings();
    glj_channel_draw draw;
    draw = new();
    draw.degree_low = 5;
    draw.degree_high = 12;
    draw.period_low = 64;
    draw.ecn0_low_db = -20.0;
    draw.ecn0_high_db = 0.0;
    draw.level_low_dbfs = -25.0;
    draw.level_high_dbfs = -12.0;
    draw.two_ray_probability = 0.3;
    draw.steps_max = 1;
    draw.step_index_high = BUS_SAMPLES;
    draw.step_max_db = 10.0;
    draw.delay_high_chips = 64.0;
    foreach (bus_settings[channel]) begin
      if (draw.randomize() == 0) result.fail("channel draw failed");
      bus_settings[channel] = draw.make_config(polys);
    end
  endtask

  function automatic void make_plan(block_stub stub, plan_e plan);
    planned_word_t word;
    int            offsets[5];
    offsets = '{0, 256, 257, -10, 100};
    foreach (bus_settings[channel]) begin
      word.channel = channel;
      word.from_trigger = plan == PLAN_FIXED;
      if (plan == PLAN_RULE) begin
        for (int number = 0; number < 5; number++) begin
          word.trigger = 100 + 250 * number;
          word.offset = offsets[number];
          word.gain = 16'(64 * (channel % 9 - 4) + 32 * number);
          stub.plan.push_back(word);
        end
      end else if (plan == PLAN_FIXED) begin
        for (int number = 0; number < 2; number++) begin
          word.trigger = 300 + 600 * number;
          word.offset = 100;
          word.gain = 16'(96 * (channel % 5) - 192 * number);
          stub.plan.push_back(word);
        end
      end
    end
  endfunction

  // One run of the streams with fresh models, until every channel has its
  // samples, then a check of every sample against the reference
  task automatic run_phase(string name, glj_order_e order, real rate, glj_ready_e ready_mode,
                           plan_e plan, bit mid_reset, bit altered, bit compare_baseline,
                           bit keep_baseline);
    glj_channelizer           model;
    glj_channelizer           reference;
    glj_channel_config        settings            [NUM_CHANNELS];
    glj_interleaver           interleaver;
    glj_ready_pattern         gain_ready;
    glj_ready_pattern         record_ready;
    int                       record_mismatches;
    glj_stream_env            env;
    block_stub                stub;
    glj_chan_sample_t         sample;
    real                      gain_db             [          ];
    longint                   fewest;
    int                       mismatches;
    int                       word_mismatches;
    int                       baseline_mismatches;
    int                       index_mismatches;
    longint                   compared;
    int                       at_index;
    logic              [15:0] expected_i;
    logic              [15:0] expected_q;
    real                      scale;
    bit                       reset_done;

    foreach (settings[channel]) settings[channel] = bus_settings[channel];
    if (altered) begin
      settings[ALTERED_CHANNEL] = bus_settings[ALTERED_CHANNEL].copy();
      settings[ALTERED_CHANNEL].noise_seed ^= 64'h5a5a;
      settings[ALTERED_CHANNEL].seed_i = 1;
      settings[ALTERED_CHANNEL].level_dbfs += 6.0;
    end

    model = new();
    reference = new();
    foreach (settings[channel]) begin
      model.configure(channel, settings[channel]);
      reference.configure(channel, settings[channel]);
    end
    interleaver = new(order, rate, 64'(cycles) + 1);
    interleaver.run_low = 64;
    interleaver.run_high = 512;
    gain_ready = new(ready_mode, 64'(cycles) + 2);
    gain_ready.probability = 0.4;
    gain_ready.stall_high = 50;
    gain_ready.open_high = 10;

    // Start in reset, so the first sample carries index zero
    @(negedge clk);
    rst_n = 1'b0;
    record_ready = new(ready_mode, 64'(cycles) + 3);
    env = new(sample_if, gain_if, record_if, model, interleaver, gain_ready, record_ready);
    stub = new(sample_if, stub_gain_if);
    make_plan(stub, plan);
    record_stop = 1'b0;
    fork
      env.run();
      stub.run();
      run_record_source();
    join_none
    repeat (RESET_LENGTH) @(negedge clk);
    rst_n = 1'b1;

    reset_done = !mid_reset;
    do begin
      @(negedge clk);
      if (!reset_done && stub.total_received() >= NUM_CHANNELS * BUS_SAMPLES / 2) begin
        rst_n = 1'b0;
        repeat (RESET_LENGTH) @(negedge clk);
        rst_n = 1'b1;
        reset_done = 1'b1;
      end
      fewest = longint'(stub.data[0].size());
      foreach (stub.data[channel]) begin
        if (longint'(stub.data[channel].size()) < fewest) begin
          fewest = longint'(stub.data[channel].size());
        end
      end
    end while (fewest < BUS_SAMPLES);

    // Both sides agree on every channel's next index
    index_mismatches = 0;
    foreach (stub.received[channel]) begin
      if (model.next_index(channel) != stub.received[channel]) index_mismatches++;
    end

    env.stop = 1'b1;
    stub.stop = 1'b1;
    record_stop = 1'b1;
    rst_n = 1'b0;
    repeat (RESET_LENGTH) @(negedge clk);

    // Words: the acceptor saw what the block sent, and placed each where the
    // rule says
    word_mismatches = 0;
    if (env.gain_acceptor.words.size() != stub.accepted.size()) word_mismatches++;
    foreach (stub.accepted[word]) begin
      if (word >= env.gain_acceptor.words.size()) break;
      if (env.gain_acceptor.words[word].channel != stub.accepted[word].channel ||
          env.gain_acceptor.words[word].next_index != stub.accepted[word].next_index ||
          env.gain_acceptor.words[word].effect_index != stub.accepted[word].effect_index) begin
        word_mismatches++;
      end
    end

    // Records: whole and in order, a record cut by the final reset in neither
    record_mismatches = 0;
    if (env.record_acceptor.records.size() != sent_records.size()) record_mismatches++;
    foreach (sent_records[record]) begin
      if (record >= env.record_acceptor.records.size()) break;
      if (env.record_acceptor.records[record].words != sent_records[record].words) begin
        record_mismatches++;
      end
    end

    // Samples: the reference channel with the gains the rule puts in force
    mismatches = 0;
    baseline_mismatches = 0;
    compared = 0;
    foreach (stub.data[channel]) begin
      expected_gains(stub.accepted, channel, longint'(stub.data[channel].size()), gain_db);
      foreach (stub.data[channel][index]) begin
        sample = reference.sample_at(channel, longint'(index));
        scale = 10.0 ** (gain_db[index] / 20.0);
        expected_i = 16'(reference_quantise((sample.signal_re + sample.noise_re) * scale));
        expected_q = 16'(reference_quantise((sample.signal_im + sample.noise_im) * scale));
        if (stub.data[channel][index] != {expected_q, expected_i}) mismatches++;
        compared++;
      end
      if (compare_baseline && !(altered && channel == ALTERED_CHANNEL)) begin
        for (int index = 0; index < int'(BUS_SAMPLES); index++) begin
          if (stub.data[channel][index] != baseline[channel][index]) baseline_mismatches++;
        end
      end
      if (keep_baseline) baseline[channel] = stub.data[channel];
    end

    at_index = 0;
    foreach (stub.accepted[word]) begin
      if (stub.accepted[word].effect_index != stub.accepted[word].next_index) at_index++;
    end
    $display("  %s: %0d samples, %0d words (%0d later, %0d at once), %0d records, %0d clocks",
             name, compared, stub.accepted.size(), at_index, stub.accepted.size() - at_index,
             sent_records.size(), env.cycle);
    if (plan == PLAN_RULE) begin
      result.check(at_index > 0 && at_index < stub.accepted.size(), {
                   name, ": only one branch of the rule was taken"});
    end
    result.check(compared >= NUM_CHANNELS * BUS_SAMPLES, {name, ": too few samples"});
    result.check(!mid_reset || env.reset_cycles > longint'(RESET_LENGTH), {name, ": no reset"});
    check_none(name, "channels disagree on the index", index_mismatches);
    check_none(name, "gain words differ", word_mismatches);
    check_none(name, "samples differ from the reference", mismatches);
    check_none(name, "samples depend on the channel order", baseline_mismatches);
    check_none(name, "records differ", record_mismatches);
  endtask

  task automatic check_streams();
    $display("Streams");
    draw_bus_settings();
    run_phase("gain rule, random order", ORDER_RANDOM, 0.64, READY_RANDOM, PLAN_RULE, 0, 0, 0, 0);
    run_phase("round robin", ORDER_ROUND_ROBIN, 0.64, READY_RANDOM, PLAN_FIXED, 0, 0, 0, 1);
    run_phase("random, every clock", ORDER_RANDOM, 1.0, READY_STALLS, PLAN_FIXED, 0, 0, 1, 0);
    run_phase("long runs", ORDER_RUNS, 0.64, READY_RANDOM, PLAN_FIXED, 0, 0, 1, 0);
    run_phase("bursts", ORDER_BURSTS, 0.5, READY_STALLS, PLAN_FIXED, 0, 0, 1, 0);
    run_phase("one channel reprogrammed", ORDER_RANDOM, 0.64, READY_RANDOM, PLAN_FIXED, 0, 1, 1, 0);
    run_phase("reset in mid-traffic", ORDER_ROUND_ROBIN, 0.64, READY_ALWAYS, PLAN_NONE, 1, 0, 0, 0);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string theory_path;
    string poly_path;

    result = new(test_name("channelizer"));
    void'(seed_random());
    rst_n = 1'b0;
    if (!$value$plusargs("theory=%s", theory_path)) theory_path = "dv/tests/cases/theory.txt";
    if (!$value$plusargs("polys=%s", poly_path)) poly_path = "dv/tests/cases/primitive_polys.txt";
    theory = new();
    polys  = new();
    if (!theory.load(theory_path)) begin
      result.fail($sformatf("cannot read %s", theory_path));
      result.finish(MIN_CHECKS);
    end
    if (!polys.load(poly_path)) begin
      result.fail($sformatf("cannot read %s", poly_path));
      result.finish(MIN_CHECKS);
    end
    reference_pulse::build();

    check_codes();
    check_matched_filter();
    check_prompt();
    check_composite();
    check_power();
    check_clipping();
    check_gain_rule();
    check_streams();
    result.finish(MIN_CHECKS);
  end

endmodule
