// ============================================================================
// glj_accuracy_tests.svh
// Use-case and corner runs of the accuracy campaign
// ============================================================================

class glj_acc_tests extends glj_top_tests;

  // Loop setup of every run. Trials take the track decision on segment 31
  // whatever the noise, so the design and the model never part on a prompt
  // magnitude that sits at the lock threshold.
  localparam int unsigned START_LEAD = 1000;
  localparam int unsigned TRIAL_LOCK_THRESHOLD = 1;
  localparam int unsigned RUN_LOCK_MAX = 64;
  localparam int unsigned RUN_LOCK_TRACK = 32;
  localparam int unsigned RUN_PULLIN_LIMIT = 256;
  localparam int unsigned SEGMENT_SAMPLES = 512;
  localparam int unsigned POLL_CLOCKS = 2000;
  localparam int unsigned BUDGET_SEGMENTS = 16;

  // Use-case conditions
  localparam real UC_ECN0_DB = -17.0;
  localparam real UC_LEVEL_DBFS = -15.0;
  localparam real UC_CARRIER_HZ = 2000.0;
  localparam int UC_DEGREE_LOW = 10;
  localparam int UC_DEGREE_HIGH = 18;
  localparam int FRACTION_STEPS = 64;
  localparam real RAY_DELAY_CHIPS = 0.75;

  // Corners
  localparam real SEGMENT_RATE_HZ = 15000.0;
  localparam real UNWRAP_LOW_TURNS = 0.30;
  localparam real UNWRAP_HIGH_TURNS = 0.36;
  localparam real CORNER_ECN0_DB = 0.0;
  localparam real DOPPLER_ECN0_DB = -3.0;
  localparam real DOPPLER_MAX = 10.0e-6;
  localparam int DOPPLER_DEGREE = 15;
  localparam real WRAP_LAST_CHIP = 0.3;
  localparam int unsigned WRAP_PERIODS[16] = '{
      3,
      5,
      7,
      31,
      63,
      127,
      128,
      255,
      256,
      257,
      300,
      511,
      1000,
      1021,
      1023,
      2047
  };

  // Level steps
  localparam int unsigned AGC_SETTLE_SAMPLES = 60000;
  localparam int unsigned AGC_HOLD_SAMPLES = 40000;
  localparam real AGC_STEP_DB = 30.0;
  localparam real AGC_LEVEL_SPREAD_DB = 5.0;
  localparam int unsigned AGC_INTERVAL_N = 32;

  // Segments logged because one LSB of their early or late magnitude moves D by over 1/32
  localparam real SMALL_MAGNITUDE_SUM = 64.0;

  // Recommended AGC_KP for block lengths 2^7 to 2^10, AGC_KI zero
  localparam int unsigned AGC_KP_BY_BLOCK[4] = '{64, 96, 192, 256};

  glj_acc_capture capture;
  int log_file;
  int unsigned run_seed;
  string kind;
  int unsigned first_trial;
  int unsigned trial_count;
  int unsigned interval_n;
  int unsigned intervals;
  bit ecn0_override;
  real ecn0_db;
  bit delay_step_override;
  real delay_step;

  // Per channel of the run
  int trial_of[MAX_CHANNELS];
  int run_gen[MAX_CHANNELS];
  int unsigned started_at[MAX_CHANNELS];
  glj_channel_config trial_settings[MAX_CHANNELS];
  string outcome[MAX_CHANNELS];

  int unsigned completed;
  int unsigned lost_trials;
  int unsigned timeouts;

  function new(glj_top_env test_env, glj_acc_capture records, int unsigned seed);
    super.new(test_env);
    capture = records;
    run_seed = seed;
    log_file = 0;
    intervals = 0;
    completed = 0;
    lost_trials = 0;
    timeouts = 0;
    foreach (trial_of[ch]) begin
      trial_of[ch] = -1;
      outcome[ch]  = "";
    end
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================

  function longint unsigned trial_seed(int trial);
    return glj_counter_random::mix(64'(run_seed) * 64'd1_000_003 + 64'(trial));
  endfunction

  task loop_setup(int unsigned segments, int unsigned lock_threshold);
    int unsigned gain;
    env.write(REG_INTERVAL_N, segments);
    env.write(REG_LOCK_THRESHOLD, lock_threshold);
    env.write(REG_LOCK_CFG, (RUN_PULLIN_LIMIT << 16) | (RUN_LOCK_TRACK << 8) | RUN_LOCK_MAX);
    interval_n = segments;

    // DLL gains for loop studies
    if ($value$plusargs("dll_kp=%d", gain)) env.write(REG_DLL_KP, gain);
    if ($value$plusargs("dll_ki=%d", gain)) env.write(REG_DLL_KI, gain);
  endtask

  // Draw of one trial, the same for a trial number and seed in any run
  function glj_channel_config draw_trial(int trial);
    glj_channel_draw   draw;
    glj_channel_config settings;
    real               turns;
    int                position;

    draw = new();
    draw.degree_low = UC_DEGREE_LOW;
    draw.degree_high = UC_DEGREE_HIGH;
    draw.truncated_probability = 0.0;
    draw.doppler_max_ppm = 0.0;
    draw.carrier_max_hz = UC_CARRIER_HZ;
    draw.ecn0_low_db = UC_ECN0_DB;
    draw.ecn0_high_db = UC_ECN0_DB;
    draw.two_ray_probability = 0.0;
    draw.level_low_dbfs = UC_LEVEL_DBFS;
    draw.level_high_dbfs = UC_LEVEL_DBFS;
    if (kind == "tworay") begin
      draw.two_ray_probability  = 1.0;
      draw.ray_delay_low_chips  = RAY_DELAY_CHIPS;
      draw.ray_delay_high_chips = RAY_DELAY_CHIPS;
    end
    if (kind == "uc4") begin
      draw.level_low_dbfs  = UC_LEVEL_DBFS - AGC_LEVEL_SPREAD_DB;
      draw.level_high_dbfs = UC_LEVEL_DBFS + AGC_LEVEL_SPREAD_DB;
    end
    if (kind == "unwrap" || kind == "wrap") begin
      draw.ecn0_low_db  = CORNER_ECN0_DB;
      draw.ecn0_high_db = CORNER_ECN0_DB;
    end
    if (kind == "doppler") begin
      draw.degree_low   = DOPPLER_DEGREE;
      draw.degree_high  = DOPPLER_DEGREE;
      draw.ecn0_low_db  = DOPPLER_ECN0_DB;
      draw.ecn0_high_db = DOPPLER_ECN0_DB;
    end
    if (ecn0_override) begin
      draw.ecn0_low_db  = ecn0_db;
      draw.ecn0_high_db = ecn0_db;
    end
    draw.srandom(32'(trial_seed(trial)));
    if (draw.randomize() == 0) $fatal(1, "trial %0d: channel draw failed", trial);

    // Truncated short codes take the smallest degree that holds the period
    if (kind == "wrap") begin
      draw.degree = MIN_DEGREE;
      while (((64'd1 << draw.degree) - 1) < 64'(WRAP_PERIODS[trial%16])) draw.degree++;
      draw.seed_i = 1 + draw.seed_i % ((64'd1 << draw.degree) - 1);
      draw.seed_q = 1 + draw.seed_q % ((64'd1 << draw.degree) - 1);
    end
    settings = draw.make_config(polys);

    // Fractional delays on a grid, rotations near the tracker's limit, drift
    position = trial % 32;
    case (kind)
      "uc2": begin
        settings.delay_chips = $floor(settings.delay_chips) +
            real'(trial % FRACTION_STEPS) / real'(FRACTION_STEPS);
        if (delay_step_override)
          settings.delay_chips = $floor(settings.delay_chips) + real'(trial) * delay_step;
      end
      "unwrap": begin
        turns = UNWRAP_LOW_TURNS + (UNWRAP_HIGH_TURNS - UNWRAP_LOW_TURNS) * real'(position / 2) / 15.0;
        settings.carrier_hz = ((position % 2 == 0) ? turns : -turns) * SEGMENT_RATE_HZ;
      end
      "wrap": begin
        settings.period = 64'(WRAP_PERIODS[trial%16]);
        settings.code_doppler = ((position / 16) == 0) ? DOPPLER_MAX : -DOPPLER_MAX;
      end
      "doppler": begin
        settings.code_doppler = (position % 2 == 0) ? DOPPLER_MAX : -DOPPLER_MAX;
      end
      default: ;
    endcase
    return settings;
  endfunction

  // Registers and channelizer of one trial, NCO at the nominal carrier
  task prepare(int ch, int trial);
    glj_channel_config settings;
    settings = draw_trial(trial);
    trial_of[ch] = trial;
    trial_settings[ch] = settings;
    outcome[ch] = "running";
    follow(ch, settings);
    cfg[ch].nco_freq = 0;
    program_channel(ch);
    if (kind == "wrap" && ch % 2 == 0) begin
      place_phase(ch, START_LEAD, real'(settings.period) - WRAP_LAST_CHIP);
      trial_settings[ch] = channelizer.settings(ch);
    end
    if (kind == "unwrap" || kind == "uc4") begin
      model.chan[ch].trace = 1;
      model.chan[ch].trace_log.delete();
    end
  endtask

  task start_trial(int ch);
    start(ch, START_LEAD);
    run_gen[ch] = int'(model.chan[ch].gen);
    started_at[ch] = model.chan[ch].cfg.start_index;
  endtask

  // ==========================================================================
  // Trial runs
  // ==========================================================================

  function bit [MAX_CHANNELS-1:0] run_mask(int unsigned count);
    bit [MAX_CHANNELS-1:0] mask;
    mask = '0;
    for (int ch = 0; ch < int'(count); ch++) mask[ch] = 1'b1;
    return mask;
  endfunction

  function int unsigned budget_samples();
    return (RUN_PULLIN_LIMIT + BUDGET_SEGMENTS + intervals * interval_n) * SEGMENT_SAMPLES;
  endfunction

  // Decides whether a channel's trial is over, and how it ended
  function bit trial_over(int ch);
    int unsigned age;
    if (capture.design_count(
            ch, run_gen[ch]
        ) >= int'(intervals) && capture.model_count(
            ch, run_gen[ch]
        ) >= int'(intervals)) begin
      outcome[ch] = "done";
      completed++;
      return 1;
    end
    if (model.chan[ch].state == ST_LOST || model.chan[ch].state == ST_IDLE) begin
      outcome[ch] = (model.chan[ch].state == ST_LOST) ? "lost" : "refused";
      lost_trials++;
      return 1;
    end
    age = model.chan[ch].next_index - started_at[ch];
    if (age < 32'h8000_0000 && age > budget_samples()) begin
      outcome[ch] = "timeout";
      timeouts++;
      error($sformatf(
            "trial %0d ch %0d: %0d of %0d track records after %0d samples (model %0d), index %0d",
            trial_of[ch],
            ch,
            capture.design_count(
                ch, run_gen[ch]
            ),
            intervals,
            age,
            capture.model_count(
                ch, run_gen[ch]
            ),
            model.chan[ch].next_index
            ));
      return 1;
    end
    return 0;
  endfunction

  task run_trials();
    bit [MAX_CHANNELS-1:0] active;
    bit changed;

    loop_setup(RST_INTERVAL_N, TRIAL_LOCK_THRESHOLD);
    active = run_mask(trial_count);
    for (int ch = 0; ch < int'(trial_count); ch++) prepare(ch, int'(first_trial) + ch);
    env.order(ORDER_RUNS, active, 1.0, 1, 64);
    env.wait_cycles(200);
    for (int ch = 0; ch < int'(trial_count); ch++) start_trial(ch);

    // Stopped channels leave the stream so the others run faster
    while (active != '0) begin
      env.wait_cycles(POLL_CLOCKS);
      changed = 0;
      for (int ch = 0; ch < int'(trial_count); ch++) begin
        if (!active[ch] || !trial_over(ch)) continue;
        active[ch] = 1'b0;
        changed = 1;
        if (model.chan[ch].state != ST_IDLE && model.chan[ch].state != ST_LOST) begin
          env.write(bank(ch, CH_COMMAND), CMD_STOP);
        end
        log_trial(ch);
      end
      if (changed) env.order(ORDER_RUNS, active, 1.0, 1, 64);
    end
    drain();
    check_dropped();
  endtask

  // ==========================================================================
  // Trial log
  // ==========================================================================

  // True code phase as the record defines it: the mean over the interval,
  // referred to S_ref with half a chip per sample
  function real true_phase(int ch, int unsigned ref_index, real mean_offset);
    real phase;
    phase = channelizer.code_phase(ch, longint'(ref_index));
    phase += mean_offset * trial_settings[ch].code_doppler / 2.0;
    return mod_real(phase, real'(trial_settings[ch].period));
  endfunction

  // Largest unwrap residual after the first segment, from the model's trace
  function real unwrap_peak(int ch);
    real a;
    real w;
    real pred;
    real residual;
    real peak;
    a = 0.0;
    w = 0.0;
    peak = 0.0;
    foreach (model.chan[ch].trace_log[k]) begin
      pred = a + w;
      residual = wrap_turn(model.chan[ch].trace_log[k].angle - pred);
      if (k > 0 && abs_real(residual) > peak) peak = abs_real(residual);
      a = pred + residual / 2.0;
      w = w + residual / 8.0;
    end
    return peak;
  endfunction

  function void log_trial(int ch);
    glj_channel_config s;
    glj_top_record got;
    glj_exp_record exp;
    real fll;
    string line;
    s = trial_settings[ch];
    for (int k = 0; k < int'(intervals); k++) begin
      got = capture.design_track(ch, run_gen[ch], k);
      exp = capture.model_track(ch, run_gen[ch], k, fll);
      line = $sformatf(
          "trial kind=%s seed=%0d trial=%0d ch=%0d gen=%0d interval=%0d outcome=%s n=%0d",
          kind,
          run_seed,
          trial_of[ch],
          ch,
          run_gen[ch],
          k,
          outcome[ch],
          interval_n
      );
      line = {
        line,
        $sformatf(
            " ecn0=%.3f level=%.3f carrier=%.9f delay=%.9f doppler=%.4g period=%0d nco=%0d ray=%0d",
            s.ecn0_db,
            s.level_dbfs,
            s.carrier_hz,
            s.delay_chips,
            s.code_doppler,
            s.period,
            cfg[ch].nco_freq,
            s.second_ray
        )
      };
      if (s.second_ray) begin
        line = {
          line,
          $sformatf(
              " ray_delay=%.4f ray_re=%.5f ray_im=%.5f",
              s.ray_delay_chips,
              s.ray_gain_re,
              s.ray_gain_im
          )
        };
      end
      if (got != null) begin
        line = {
          line,
          $sformatf(
              " d_freq=%0d d_phase=%0d d_sref=%0d d_mag=%0d d_code_lock=%0d d_freq_lock=%0d d_true=%.9f",
              got.freq,
              got.code_phase,
              got.ref_index,
              got.prompt_mag,
              got.code_lock,
              got.freq_lock,
              true_phase(
                  ch, got.ref_index, (exp != null) ? exp.mean_offset : 0.0
              )
          )
        };
      end
      if (exp != null) begin
        line = {
          line,
          $sformatf(
              " m_freq=%.6f m_phase=%.9f m_sref=%0d m_offset=%.6f m_rho=%.9f m_mag=%.4f m_fll=%.4f m_true=%.9f",
              exp.freq,
              exp.code_phase,
              exp.ref_index,
              exp.mean_offset,
              exp.rho,
              exp.prompt_mag,
              fll,
              true_phase(
                  ch, exp.ref_index, exp.mean_offset
              )
          )
        };
      end
      if (kind == "unwrap") line = {line, $sformatf(" unwrap_peak=%.6f", unwrap_peak(ch))};
      $fdisplay(log_file, "%s", line);
    end
  endfunction

  // ==========================================================================
  // Level steps
  // ==========================================================================

  task level_steps(int unsigned block_log2);
    bit [MAX_CHANNELS-1:0] channels;
    glj_level_step_t step;
    longint first_index[MAX_CHANNELS];
    longint end_index[MAX_CHANNELS];
    bit running;

    intervals = 0;
    loop_setup(AGC_INTERVAL_N, RST_LOCK_THRESHOLD);
    env.write(REG_AGC_CFG, block_log2);
    if (block_log2 >= 7 && block_log2 <= 10)
      env.write(REG_AGC_GAINS, AGC_KP_BY_BLOCK[block_log2-7]);
    channels = run_mask(trial_count);
    for (int ch = 0; ch < int'(trial_count); ch++) begin
      prepare(ch, int'(first_trial) + ch);

      // Up by the step, back down after the hold
      first_index[ch] = channelizer.channels[ch].next_model_index;
      step.index = first_index[ch] + longint'(START_LEAD) + longint'(AGC_SETTLE_SAMPLES);
      step.level_dbfs = trial_settings[ch].level_dbfs + AGC_STEP_DB;
      trial_settings[ch].level_steps.push_back(step);
      step.index += longint'(AGC_HOLD_SAMPLES);
      step.level_dbfs = trial_settings[ch].level_dbfs;
      trial_settings[ch].level_steps.push_back(step);
      end_index[ch] = step.index + longint'(AGC_HOLD_SAMPLES);
      channelizer.configure(ch, trial_settings[ch]);
    end

    // Enable with no sample in flight, so blocks start on a known sample
    env.write(REG_AGC_ENABLE, channels);
    env.order(ORDER_RUNS, channels, 1.0, 1, 64);
    env.wait_cycles(200);
    for (int ch = 0; ch < int'(trial_count); ch++) start_trial(ch);

    running = 1;
    while (running) begin
      env.wait_cycles(POLL_CLOCKS);
      running = 0;
      for (int ch = 0; ch < int'(trial_count); ch++) begin
        if (channelizer.channels[ch].next_model_index < end_index[ch]) running = 1;
      end
    end
    env.pause_input(20000);

    for (int ch = 0; ch < int'(trial_count); ch++) begin
      outcome[ch] = (model.chan[ch].state == ST_TRACK) ? "done" : "lost";
      if (outcome[ch] == "done") completed++;
      else lost_trials++;
      log_agc(ch, block_log2, first_index[ch], end_index[ch]);
    end
    for (int ch = 0; ch < int'(trial_count); ch++) begin
      if (model.chan[ch].state == ST_TRACK) env.write(bank(ch, CH_COMMAND), CMD_STOP);
    end
    drain();
    check_dropped();
  endtask

  function void log_agc(int ch, int unsigned block_log2, longint first_index, longint end_index);
    glj_channel_config s;
    s = trial_settings[ch];
    $fdisplay(
        log_file,
        "agc seed=%0d trial=%0d ch=%0d gen=%0d outcome=%s block=%0d level=%.6f step_up=%0d step_down=%0d first=%0d end=%0d setpoint=%0d records=%0d lost=%0d code_unlocked=%0d freq_unlocked=%0d clipped=%0d",
        run_seed, trial_of[ch], ch, run_gen[ch], outcome[ch], 32'd1 << block_log2, s.level_dbfs,
        s.level_steps[0].index, s.level_steps[1].index, first_index, end_index, sign_extend16(
        model.globals[REG_AGC_SETPOINT]), capture.design_count(ch, run_gen[ch]),
        capture.lost_events[ch], capture.unlocked(ch, run_gen[ch], 0), capture.unlocked(
        ch, run_gen[ch], 1), channelizer.clipped_count(ch));
    foreach (capture.seen[ch][k]) begin
      if (capture.seen[ch][k].kind != KIND_TRACK || capture.seen[ch][k].gen != run_gen[ch]) begin
        continue;
      end
      $fdisplay(log_file, "rec ch=%0d interval=%0d sref=%0d code_lock=%0d freq_lock=%0d mag=%0d",
                ch, capture.seen[ch][k].interval, capture.seen[ch][k].ref_index,
                capture.seen[ch][k].code_lock, capture.seen[ch][k].freq_lock,
                capture.seen[ch][k].prompt_mag);
    end
    foreach (model.chan[ch].trace_log[k]) begin
      if (model.chan[ch].trace_log[k].mag_early + model.chan[ch].trace_log[k].mag_late >=
          SMALL_MAGNITUDE_SUM)
        continue;
      $fdisplay(log_file, "seg ch=%0d segment=%0d last=%0d early=%.3f prompt=%.3f late=%.3f", ch,
                model.chan[ch].trace_log[k].segment, model.chan[ch].trace_log[k].last_index,
                model.chan[ch].trace_log[k].mag_early, model.chan[ch].trace_log[k].mag_prompt,
                model.chan[ch].trace_log[k].mag_late);
    end
    foreach (channelizer.channels[ch].applied_gains[k]) begin
      $fdisplay(log_file, "gain ch=%0d index=%0d db=%.6f", ch,
                channelizer.channels[ch].applied_gains[k].index,
                channelizer.channels[ch].applied_gains[k].gain_db);
    end
  endfunction

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run_accuracy(string name, string log_path);
    int unsigned value;
    kind = name;
    if (!polys.load(POLY_FILE)) begin
      error($sformatf("cannot read %s", POLY_FILE));
      return;
    end
    log_file = $fopen(log_path, "w");
    if (log_file == 0) begin
      error($sformatf("cannot write %s", log_path));
      return;
    end
    if (!$value$plusargs("first=%d", first_trial)) first_trial = 0;
    if (!$value$plusargs("count=%d", trial_count)) trial_count = 32;
    if (trial_count > 32'(num_channels)) trial_count = 32'(num_channels);
    ecn0_override = $value$plusargs("ecn0=%f", ecn0_db);
    delay_step_override = $value$plusargs("delay_step=%f", delay_step);

    case (name)
      "uc1", "uc2": intervals = 1;
      "tworay", "unwrap", "wrap": intervals = 2;
      "doppler": intervals = 6;
      default: ;
    endcase

    // A longer look at one kind of trial
    void'($value$plusargs("intervals=%d", intervals));

    case (name)
      "uc1", "uc2", "tworay", "unwrap", "wrap", "doppler": run_trials();
      "uc4": begin
        if (!$value$plusargs("block_log2=%d", value)) value = RST_AGC_CFG;
        level_steps(value);
      end
      default: error($sformatf("no accuracy run named %s", name));
    endcase
    $fdisplay(log_file,
              "run kind=%s seed=%0d first=%0d count=%0d completed=%0d lost=%0d timeouts=%0d", kind,
              run_seed, first_trial, trial_count, completed, lost_trials, timeouts);
    $fclose(log_file);
  endtask
endclass
