// ============================================================================
// glj_acquisition_trials.svh
// Blind acquisition trials of use case 3
// ============================================================================

localparam int RECORD_PEAKS = 4;

// Fields of an acquisition record
typedef struct {
  bit detected;
  bit aborted;
  bit gain_change;
  int unsigned attempt;
  longint unsigned noise_sum;
  int unsigned s0;
  int unsigned h0;
  longint unsigned energy[RECORD_PEAKS];
  int unsigned cells;
  int unsigned position[RECORD_PEAKS];
} glj_acq_record_t;

class glj_acq_trials extends glj_top_tests;

  // Trial conditions
  localparam int unsigned WINDOW_CHIPS = 1024;
  localparam real ECN0_DB = -20.0;
  localparam real LEVEL_DBFS = -15.0;
  localparam int DEGREE_LOW = 12;
  localparam int DEGREE_HIGH = 18;
  localparam real HIT_CHIPS = 0.5;
  localparam real QUARTERS_PER_CHIP = 4.0;

  // Feeding and budgets
  localparam int unsigned CAPTURE_LENGTH = glj_pkg::ACQ_CAPTURE_SAMPLES;
  localparam int unsigned FEED_MARGIN = 1024;
  localparam int unsigned SPREAD_CLOCKS = 4096;
  localparam int unsigned SEARCH_BUDGET = 400_000;
  localparam int unsigned POLL_CLOCKS = 64;
  localparam int unsigned SETTLE_CLOCKS = 64;
  localparam int unsigned COMMAND_SETTLE_CLOCKS = 4096;
  localparam int unsigned QUEUE_SLACK_CLOCKS = 4;
  localparam longint unsigned NOISE_STREAM = 64'd7_777_777;

  // Record layout
  localparam int RECORD_WIDTH = glj_pkg::REC_W;
  localparam int REC_TYPE_MSB = 127;
  localparam int REC_TYPE_LSB = 124;
  localparam int EVENT_MSB = 111;
  localparam int EVENT_LSB = 108;
  localparam int EVENT_INDEX_MSB = 95;
  localparam int EVENT_INDEX_LSB = 64;
  localparam int ACQ_DETECTED = 114;
  localparam int ACQ_ABORTED = 113;
  localparam int ACQ_GAIN_CHANGE = 112;
  localparam int ACQ_ATTEMPT_MSB = 111;
  localparam int ACQ_ATTEMPT_LSB = 108;
  localparam int ACQ_NOISE_MSB = 107;
  localparam int ACQ_NOISE_LSB = 64;
  localparam int ACQ_S0_MSB = 63;
  localparam int ACQ_S0_LSB = 32;
  localparam int ACQ_H0_MSB = 25;
  localparam int ACQ_ENERGY_W = 32;
  localparam int ACQ_CELLS_MSB = 127;
  localparam int ACQ_CELLS_LSB = 112;
  localparam int ACQ_POSITION_W = 27;
  localparam int ACQ_RECORD_WORDS = 3;
  localparam int RECORD_ACQ = 3;

  int log_file;
  bit trace;
  int unsigned run_seed;
  string kind;
  bit signal_on;
  real carrier_max_hz;
  int unsigned first_trial;
  int unsigned trial_count;
  int unsigned command_settle;

  // Per channel of the batch
  int trial_of[MAX_CHANNELS];
  glj_channel_config trial_settings[MAX_CHANNELS];
  int unsigned window_offset[MAX_CHANNELS];
  int unsigned start_index[MAX_CHANNELS];
  real start_phase[MAX_CHANNELS];
  int log_position[MAX_CHANNELS];
  int unsigned started_index[MAX_CHANNELS];
  bit started_seen[MAX_CHANNELS];

  // Counts
  int unsigned trials_done;
  int unsigned acquired;
  int unsigned detections;
  int unsigned record_errors;

  function new(glj_top_env test_env, int unsigned seed);
    super.new(test_env);
    run_seed = seed;
    log_file = 0;
    trace = $test$plusargs("trace");
    trials_done = 0;
    acquired = 0;
    detections = 0;
    record_errors = 0;
  endfunction

  // ==========================================================================
  // Draw and setup
  // ==========================================================================

  function longint unsigned trial_seed(int trial);
    longint unsigned stream;
    stream = signal_on ? 64'd0 : NOISE_STREAM;
    return glj_counter_random::mix(64'(run_seed) * 64'd1_000_003 + stream + 64'(trial));
  endfunction

  // Code, carrier and noise of a trial, the code phase drawn later
  function glj_channel_config draw_trial(int trial);
    glj_channel_draw   draw;
    glj_channel_config settings;
    draw = new();
    draw.degree_low = DEGREE_LOW;
    draw.degree_high = DEGREE_HIGH;
    draw.truncated_probability = 0.0;
    draw.doppler_max_ppm = 0.0;
    draw.carrier_max_hz = carrier_max_hz;
    draw.ecn0_low_db = ECN0_DB;
    draw.ecn0_high_db = ECN0_DB;
    draw.two_ray_probability = 0.0;
    draw.level_low_dbfs = LEVEL_DBFS;
    draw.level_high_dbfs = LEVEL_DBFS;
    draw.srandom(32'(trial_seed(trial)));
    if (draw.randomize() == 0) $fatal(1, "trial %0d: channel draw failed", trial);
    settings = draw.make_config(polys);
    settings.signal_enable = signal_on;
    return settings;
  endfunction

  // Registers and channelizer of one trial, input paused
  task prepare(int ch, int trial);
    glj_channel_config settings;
    glj_random_stream  stream;
    settings = draw_trial(trial);
    stream = new(trial_seed(trial) + 1);
    trial_of[ch] = trial;
    follow(ch, settings);
    cfg[ch].nco_freq = 0;
    program_channel(ch);

    // Window anywhere on the code, true phase at the first sample inside it
    window_offset[ch] = 32'(stream.range(0, int'(settings.period) - 1));
    start_phase[ch] = real'(window_offset[ch]) +
        stream.uniform() * (real'(WINDOW_CHIPS) - HIT_CHIPS);
    start_phase[ch] = mod_real(start_phase[ch], real'(settings.period));
    place_phase(ch, 0, start_phase[ch]);
    trial_settings[ch] = channelizer.settings(ch);
    env.write(bank(ch, CH_START_CHIP), window_offset[ch], 4'hF, 0);
    env.write(bank(ch, int'(glj_reg_pkg::REG_CH_ACQ_WINDOW)), WINDOW_CHIPS, 4'hF, 0);
  endtask

  // ==========================================================================
  // Records
  // ==========================================================================

  function glj_acq_record_t decode(logic [RECORD_WIDTH-1:0] words[$]);
    glj_acq_record_t result;
    logic [RECORD_WIDTH-1:0] w0;
    logic [RECORD_WIDTH-1:0] w1;
    logic [RECORD_WIDTH-1:0] w2;
    w0 = words[0];
    w1 = words[1];
    w2 = words[2];
    result.detected = w0[ACQ_DETECTED];
    result.aborted = w0[ACQ_ABORTED];
    result.gain_change = w0[ACQ_GAIN_CHANGE];
    result.attempt = 32'(w0[ACQ_ATTEMPT_MSB:ACQ_ATTEMPT_LSB]);
    result.noise_sum = 64'(w0[ACQ_NOISE_MSB:ACQ_NOISE_LSB]);
    result.s0 = w0[ACQ_S0_MSB:ACQ_S0_LSB];
    result.h0 = 32'(w0[ACQ_H0_MSB:0]);
    result.cells = 32'(w2[ACQ_CELLS_MSB:ACQ_CELLS_LSB]);
    for (int k = 0; k < RECORD_PEAKS; k++) begin
      result.energy[k]   = 64'(w1[(RECORD_PEAKS-k)*ACQ_ENERGY_W-1-:ACQ_ENERGY_W]);
      result.position[k] = 32'(w2[(RECORD_PEAKS-k)*ACQ_POSITION_W-1-:ACQ_POSITION_W]);
    end
    return result;
  endfunction

  // Newest records of a channel: the started event and the acquisition record
  function bit take_records(int ch, output glj_acq_record_t result);
    logic [RECORD_WIDTH-1:0] words[$];
    int type_code;
    bit found;
    found = 0;
    while (log_position[ch] < env.rec_log[ch].size() && !found) begin
      words = env.rec_log[ch][log_position[ch]].words;
      if (trace) begin
        $display("acq trace %0d: ch %0d record at clock %0d, index %0d, first word %032x",
                 env.cycles, ch, env.rec_log[ch][log_position[ch]].cycle, env.block_index(ch),
                 words[0]);
      end
      log_position[ch]++;
      type_code = int'(words[0][REC_TYPE_MSB:REC_TYPE_LSB]);
      if (type_code == KIND_EVENT && int'(words[0][EVENT_MSB:EVENT_LSB]) == EV_STARTED
          && !started_seen[ch]) begin
        started_seen[ch]  = 1;
        started_index[ch] = words[0][EVENT_INDEX_MSB:EVENT_INDEX_LSB];
      end
      if (type_code == RECORD_ACQ) begin
        if (words.size() != ACQ_RECORD_WORDS) begin
          record_error($sformatf("ch %0d: acquisition record of %0d words", ch, words.size()));
          continue;
        end
        result = decode(words);
        found  = 1;
      end
    end
    return found;
  endfunction

  function void record_error(string text);
    record_errors++;
    error(text);
  endfunction

  // ==========================================================================
  // Judgement
  // ==========================================================================

  function void judge(int ch, glj_acq_record_t result);
    glj_channel_config s;
    real truth;
    real estimate;
    real distance;
    real statistic;
    int unsigned expected_h0;
    string outcome;
    string line;
    s = trial_settings[ch];
    expected_h0 = 32'(64'(result.s0 - start_index[ch]) % (64'd2 * s.period));
    truth = channelizer.code_phase(ch, longint'(result.s0));
    estimate = real'(result.position[0]) / QUARTERS_PER_CHIP;
    distance = circular_distance(estimate, truth, real'(s.period));
    statistic = (result.noise_sum == 0) ? 0.0 :
        real'(result.energy[0]) * real'(result.cells) / real'(result.noise_sum);

    if (signal_on) outcome = (result.detected && distance < HIT_CHIPS) ? "hit" : "miss";
    else outcome = result.detected ? "false_alarm" : "quiet";
    if (result.aborted) outcome = "aborted";
    if (outcome == "hit") acquired++;
    if (result.detected) detections++;
    trials_done++;

    // Record against the specification
    if (result.aborted)
      record_error($sformatf("trial %0d ch %0d: capture aborted", trial_of[ch], ch));
    if (result.attempt != 0)
      record_error($sformatf("trial %0d ch %0d: attempt %0d", trial_of[ch], ch, result.attempt));
    if (!started_seen[ch] || started_index[ch] != start_index[ch]) begin
      record_error($sformatf(
                   "trial %0d ch %0d: started event at %0d (seen %0d), expected %0d",
                   trial_of[ch],
                   ch,
                   started_index[ch],
                   started_seen[ch],
                   start_index[ch]
                   ));
    end
    if (!result.aborted && result.h0 != expected_h0) begin
      record_error(
          $sformatf(
          "trial %0d ch %0d: h0 %0d, expected %0d", trial_of[ch], ch, result.h0, expected_h0));
    end

    line = $sformatf(
        "acq kind=%s seed=%0d trial=%0d ch=%0d outcome=%s degree=%0d period=%0d carrier=%.3f",
        kind,
        run_seed,
        trial_of[ch],
        ch,
        outcome,
        s.degree,
        s.period,
        s.carrier_hz
    );
    line = {
      line,
      $sformatf(
          " offset=%0d start=%0d start_phase=%.4f s0=%0d h0=%0d detected=%0d aborted=%0d gain=%0d",
          window_offset[ch],
          start_index[ch],
          start_phase[ch],
          result.s0,
          result.h0,
          result.detected,
          result.aborted,
          result.gain_change
      )
    };
    line = {
      line,
      $sformatf(
          " cells=%0d noise=%0d e0=%0d e1=%0d e2=%0d e3=%0d p0=%0d p1=%0d p2=%0d p3=%0d",
          result.cells,
          result.noise_sum,
          result.energy[0],
          result.energy[1],
          result.energy[2],
          result.energy[3],
          result.position[0],
          result.position[1],
          result.position[2],
          result.position[3]
      )
    };
    line = {
      line,
      $sformatf(
          " statistic=%.5f truth=%.4f estimate=%.4f distance=%.4f",
          statistic,
          truth,
          estimate,
          distance
      )
    };
    $fdisplay(log_file, "%s", line);
  endfunction

  // ==========================================================================
  // Batches
  // ==========================================================================

  // Searches run one at a time in the order in which the channels take
  // their first sample after START_ACQ, so the first samples go out in
  // channel order. The channel at the head is then fed alone until its
  // capture is surely complete, and the input rests through the search.
  task run_batch(int first, int count);
    bit [MAX_CHANNELS-1:0] channels;
    glj_acq_record_t result;
    int unsigned feed_start;
    longint unsigned deadline;
    bit found;

    env.pause_input(SETTLE_CLOCKS);
    channels = '0;
    for (int ch = 0; ch < count; ch++) begin
      prepare(ch, first + ch);
      channels[ch] = 1'b1;
      log_position[ch] = env.rec_log[ch].size();
      started_seen[ch] = 0;
      started_index[ch] = 0;
    end
    for (int ch = 0; ch < count; ch++) begin
      start_index[ch] = env.block_index(ch);
      env.write(bank(ch, CH_COMMAND), CMD_START_ACQ, 4'hF, 0);
    end
    env.wait_cycles(command_settle);

    // One sample each in queue order, then runs so that S0 and S_A differ
    env.order(ORDER_ROUND_ROBIN, channels, 1.0);
    env.wait_cycles(count + QUEUE_SLACK_CLOCKS);
    env.order(ORDER_RUNS, channels, 1.0, 1, 64);
    env.wait_cycles(SPREAD_CLOCKS);
    env.pause_input(0);

    for (int ch = 0; ch < count; ch++) begin
      feed_start = (ch == 0) ? start_index[0] : env.block_index(ch);
      env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 1.0);
      if (trace) begin
        $display("acq trace %0d: feeding ch %0d from index %0d, feed_start %0d", env.cycles, ch,
                 env.block_index(ch), feed_start);
      end
      found = 0;
      deadline = env.cycles + 64'(SEARCH_BUDGET);
      while (!found && env.cycles < deadline) begin
        if (env.block_index(ch) - feed_start >= CAPTURE_LENGTH + FEED_MARGIN) env.pause_input(0);
        env.wait_cycles(POLL_CLOCKS);
        found = take_records(ch, result);
      end
      env.pause_input(0);
      if (!found) begin
        record_error($sformatf(
                     "trial %0d ch %0d: no acquisition record after %0d clocks",
                     trial_of[ch],
                     ch,
                     SEARCH_BUDGET
                     ));
        env.write(bank(ch, CH_COMMAND), CMD_STOP, 4'hF, 0);
        continue;
      end
      judge(ch, result);

      // A detected channel waits for its handoff, which is not needed here
      if (result.detected) env.write(bank(ch, CH_COMMAND), CMD_STOP, 4'hF, 0);
    end
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run_acquisition(string name, string log_path);
    int unsigned value;
    int batch;
    kind = name;
    signal_on = (name == "signal");
    if (name != "signal" && name != "noise") begin
      error($sformatf("no acquisition run named %s", name));
      return;
    end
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
    if (!$value$plusargs("carrier_hz=%f", carrier_max_hz)) carrier_max_hz = 0.0;
    if (!$value$plusargs("settle=%d", command_settle)) command_settle = COMMAND_SETTLE_CLOCKS;
    env.log_records = 1;

    // One dwell per attempt, threshold left at its reset value
    env.write(int'(glj_reg_pkg::REG_ACQ_CFG), 0, 4'hF, 0);
    env.read(int'(glj_reg_pkg::REG_ACQ_THRESHOLD), value, 0);
    if (value != glj_reg_pkg::ACQ_THRESHOLD_RESET) begin
      error($sformatf("ACQ_THRESHOLD reads 0x%04x", value));
    end

    for (int done = 0; done < int'(trial_count); done += batch) begin
      batch = int'(trial_count) - done;
      if (batch > num_channels) batch = num_channels;
      run_batch(int'(first_trial) + done, batch);
    end
    $fdisplay(
        log_file,
        "run kind=%s seed=%0d first=%0d count=%0d done=%0d acquired=%0d detections=%0d errors=%0d",
        kind, run_seed, first_trial, trial_count, trials_done, acquired, detections, record_errors);
    $fclose(log_file);
  endtask
endclass
