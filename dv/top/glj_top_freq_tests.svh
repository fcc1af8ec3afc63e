// ============================================================================
// glj_top_freq_tests.svh
// Interval length, finalisation deadline, coherent residual and FLL lock flag
// ============================================================================

class glj_top_freq_tests extends glj_top_load_tests;
  localparam int unsigned SEGMENT_LENGTH = 512;

  // interval_n_live and interval_n_zero
  localparam int LIVE_CHANNEL = 2;
  localparam int LIVE_LATER = 5;
  localparam int LIVE_DEGREE = 7;
  localparam int unsigned LIVE_PERIOD = 127;
  localparam int unsigned LIVE_INTERVAL = 3;
  localparam int unsigned LIVE_NEW_INTERVAL = 5;
  localparam int unsigned LIVE_LOCK_MAX = 3;
  localparam int unsigned LIVE_LOCK_TRACK = 1;
  localparam int unsigned LIVE_PULLIN_LIMIT = 40;
  localparam int unsigned LIVE_START = 100;
  localparam int unsigned LIVE_BEFORE = 5120;
  localparam int unsigned LIVE_AFTER = 6144;
  localparam int unsigned LIVE_RECORDS = 6;
  localparam real LIVE_AMPLITUDE = 2500.0;
  localparam real LIVE_NOISE = 500.0;
  localparam real LIVE_CARRIER_HZ = 300.0;
  localparam longint unsigned LIVE_BUDGET = 20000;

  // fin_burst and fin_burst_lost
  localparam int BURST_DEGREE = 9;
  localparam int unsigned BURST_PERIOD = 511;
  localparam int unsigned BURST_START = 200;
  localparam real BURST_PHASE = 100.25;
  localparam int BURST_CHANNEL = 13;
  localparam int LOST_CHANNEL = 17;
  localparam int unsigned BURST_CLOCKS = 2560;
  localparam int unsigned BURST_FLL_KP = 4096;
  localparam real BURST_CARRIER_HZ = 2000.0;
  localparam real BURST_ECN0_DB = 30.0;
  localparam int unsigned BURST_INTERVAL = 2;
  localparam int unsigned BURST_CHECKED = 3;
  localparam int unsigned LOST_SEGMENT = 6;
  localparam int unsigned PILOT_MARGIN = 12;
  localparam int unsigned SETTLE_CLOCKS = 10000;
  localparam longint unsigned BURST_BUDGET = 400000;

  // rho_precision
  localparam int RHO_CHANNELS = 8;
  localparam int RHO_DEGREE = 10;
  localparam int unsigned RHO_PERIOD = 1023;
  localparam int unsigned RHO_INTERVAL = 4;
  localparam int unsigned RHO_RECORDS = 3;
  localparam int unsigned RHO_LEAD = 400;

  // Pilot and noise per component in LSB, start offset in chips. Most
  // channels sit at a prompt magnitude near 8 with rho of 1 to 2 chips,
  // where the residual is hardest to resolve. Offsets stop at 0.8 chip,
  // because at 0.9 chip the strongest pilot's prompt falls to about 2 and
  // rho passes 3 chips.
  localparam real RHO_AMPLITUDE[RHO_CHANNELS] = '{
      40.0,
      60.0,
      80.0,
      100.0,
      120.0,
      140.0,
      160.0,
      180.0
  };
  localparam real RHO_NOISE[RHO_CHANNELS] = '{4.0, 6.0, 8.0, 10.0, 12.0, 14.0, 16.0, 18.0};
  localparam real RHO_OFFSET[RHO_CHANNELS] = '{0.2, -0.45, 0.6, -0.7, 0.75, -0.75, 0.8, -0.8};

  // Resolution of the coherent residual and of the record field, chips
  localparam real RHO_RESOLUTION = 1.0 / 1024.0;
  localparam real PHASE_FIELD_STEP = 1.0 / 65536.0;

  // freq_lock_exact
  localparam int FLAG_CHANNELS = 8;
  localparam int FLAG_DEGREE = 10;
  localparam int unsigned FLAG_INTERVAL = 150;
  localparam int unsigned FLAG_LOCK_TRACK = 2;
  localparam int unsigned FLAG_RECORDS = 2;
  localparam int unsigned FLAG_LEAD = 400;
  localparam int FLAG_NCO_SPAN = 100000;
  localparam real FLAG_ECN0_DB = 50.0;
  localparam int FLAG_RUNS = 3;
  localparam int unsigned FLAG_THRESHOLD[FLAG_RUNS] = '{1, 2, 64};
  localparam longint unsigned FLAG_BUDGET = 2000000;

  // Pilot offset from CH_NCO_FREQ in NCO units per run. Below a few units
  // the phase moves about one angle step per interval, so F_N lands within
  // about one unit of the offset. At 64 units it follows the offset to
  // about 0.1 unit, on both sides of the edges of F_N at +-63.5.
  localparam real FLAG_OFFSET[FLAG_RUNS][FLAG_CHANNELS] = '{
      '{0.0, 0.3, -0.3, 0.7, -0.7, 1.4, -1.4, 2.6},
      '{0.0, 0.3, -0.3, 0.7, -0.7, 1.4, -1.4, 2.6},
      '{63.2, 63.8, -63.2, -63.8, 63.45, 63.55, -63.45, -63.55}
  };

  function new(glj_top_env test_env);
    super.new(test_env);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Pilot amplitude and RRC-filtered noise deviation, per component in LSB
  function void set_pilot(int ch, glj_channel_config settings, real amplitude, real deviation);
    real ray_power;
    real ecn0;
    ecn0 = (amplitude / deviation) * (amplitude / deviation);
    ray_power = 2.0 * amplitude * amplitude;
    settings.ecn0_db = 10.0 * $log10(ecn0);
    settings.noise_enable = 1;
    settings.level_dbfs = 10.0 * $log10(ray_power * (1.0 + 1.0 / ecn0) / FULL_SCALE_POWER);
    channelizer.configure(ch, settings);
  endfunction

  // START_AT from a code phase, PSLVERR checked against the model
  task start_phase(int ch, int unsigned index, real phase, output glj_apb_req command);
    int unsigned chip;
    int unsigned frac;
    chip = int'($floor(phase));
    frac = int'($floor((phase - real'(chip)) * PHASE_SCALE + 0.5));
    start_fields(ch, index, chip, frac, command);
  endtask

  function bit all_past(bit [MAX_CHANNELS-1:0] channels, int unsigned segments);
    for (int ch = 0; ch < num_channels; ch++) begin
      if (channels[ch] && model.chan[ch].segment < segments) return 0;
    end
    return 1;
  endfunction

  // Until every channel of the set has ended the given number of segments
  task wait_segments(bit [MAX_CHANNELS-1:0] channels, int unsigned segments,
                     longint unsigned budget, string what);
    longint unsigned deadline;
    bit done;
    deadline = env.cycles + budget;
    done = all_past(channels, segments);
    while (!done && env.cycles < deadline) begin
      if (env.sb.errors > 0 && !keep_going) return;
      env.wait_cycles(1);
      done = all_past(channels, segments);
    end
    if (!done) begin
      error($sformatf("%s: %0d segments not reached after %0d clocks", what, segments, budget));
    end
  endtask

  // Until the model's channel is in a state
  task wait_state(int ch, state_e state, longint unsigned budget, string what);
    longint unsigned deadline;
    deadline = env.cycles + budget;
    while (model.chan[ch].state != state && env.cycles < deadline) env.wait_cycles(1);
    if (model.chan[ch].state != state) begin
      error($sformatf("%s: ch %0d in state %0d, expected %0d", what, ch, model.chan[ch].state, state
            ));
    end
  endtask

  // Track records of a run from the log, each with its interval and N
  function void check_track_log(int ch, int unsigned segments, int unsigned count, string what);
    glj_top_record rec;
    int unsigned   seen;
    seen = 0;
    foreach (env.rec_log[ch][k]) begin
      if (kind_of(ch, k) != KIND_TRACK) continue;
      rec = logged(ch, k);
      if (rec.segments != segments || rec.interval != seen) begin
        error($sformatf(
              "%s: ch %0d track record %0d is %s, expected interval %0d with N %0d",
              what,
              ch,
              seen,
              rec.describe(),
              seen,
              segments
              ));
      end
      seen++;
    end
    if (seen < count) begin
      error($sformatf("%s: ch %0d has %0d track records, expected %0d", what, ch, seen, count));
    end
  endfunction

  // ==========================================================================
  // interval_n_live, interval_n_zero
  // ==========================================================================

  // INTERVAL_N written while a channel tracks reaches only later starts. A
  // value of 0 is stored, and a start that meets it is refused.
  task interval_n_live(bit zero);
    int ch;
    int later;
    int unsigned index;
    string what;
    glj_channel_config settings;
    glj_apb_req command;
    ch = LIVE_CHANNEL % num_channels;
    later = LIVE_LATER % num_channels;
    what = zero ? "interval_n_zero" : "interval_n_live";
    setup(LIVE_INTERVAL, LIVE_LOCK_TRACK, LIVE_LOCK_MAX, LIVE_PULLIN_LIMIT);
    settings = directed(ch, LIVE_DEGREE, LIVE_PERIOD, LIVE_CARRIER_HZ);
    set_pilot(ch, settings, LIVE_AMPLITUDE, LIVE_NOISE);
    program_channel(ch);
    settings = directed(later, LIVE_DEGREE, LIVE_PERIOD, -LIVE_CARRIER_HZ);
    set_pilot(later, settings, LIVE_AMPLITUDE, LIVE_NOISE);
    program_channel(later);

    // START_AT at index 100, then one sample of the channel per clock
    start_phase(ch, LIVE_START, channelizer.code_phase(ch, longint'(LIVE_START)), command);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch);
    env.wait_cycles(LIVE_BEFORE);
    if (model.chan[ch].state != ST_TRACK) error($sformatf("%s: ch %0d not in track", what, ch));

    // Written with the third interval under way
    env.write(REG_INTERVAL_N, zero ? 0 : LIVE_NEW_INTERVAL);
    env.wait_cycles(LIVE_AFTER);
    check_state(ch, ST_TRACK, what);

    if (zero) begin
      // Refused on an idle channel, then on the running one after its stop
      start_phase(later, LIVE_START, channelizer.code_phase(later, longint'(LIVE_START)), command);
      if (!command.error) error($sformatf("%s: START_AT with INTERVAL_N 0 accepted", what));
      drain(SETTLE_CLOCKS);
      check_track_log(ch, LIVE_INTERVAL, LIVE_RECORDS, what);
      env.write(bank(ch, CH_COMMAND), CMD_STOP);
      index = env.block_index(ch) + LIVE_START;
      start_phase(ch, index, channelizer.code_phase(ch, longint'(index)), command);
      if (!command.error) error($sformatf("%s: START_AT after the stop accepted", what));
      env.wait_cycles(100);
      env.sb.drained();
    end else begin
      // A start after the write takes the new value
      start_phase(later, LIVE_START, channelizer.code_phase(later, longint'(LIVE_START)), command);
      env.order(ORDER_ROUND_ROBIN, 32'd1 << later);
      wait_records(32'd1 << later, 1, LIVE_BUDGET, what);
      drain(SETTLE_CLOCKS);
      check_track_log(ch, LIVE_INTERVAL, LIVE_RECORDS, what);
      check_track_log(later, LIVE_NEW_INTERVAL, 1, what);
    end
    check_dropped();
  endtask

  // ==========================================================================
  // fin_burst, fin_burst_lost
  // ==========================================================================

  // Every channel started on one index at one code phase, so that their
  // segments end together in round robin
  task burst_start(int unsigned interval_n, int unsigned lock_max, real focus_carrier_hz,
                   int focus);
    glj_channel_config settings;
    glj_apb_req command;
    setup(interval_n, 1, lock_max);
    for (int ch = 0; ch < num_channels; ch++) begin
      if (ch == focus) begin
        settings = directed(ch, BURST_DEGREE, BURST_PERIOD, focus_carrier_hz, BURST_ECN0_DB);
      end else begin
        settings = directed(ch, BURST_DEGREE, BURST_PERIOD, real'($urandom_range(2000)) - 1000.0);
      end
      program_channel(ch);
      place_phase_at(ch, BURST_START, BURST_PHASE);
    end
    for (int ch = 0; ch < num_channels; ch++) start_phase(ch, BURST_START, BURST_PHASE, command);
    env.order(ORDER_ROUND_ROBIN, all_channels_mask());
  endtask

  // Correction step that interval 1 makes, C_3 - C_2 = floor(KP round(F_1) / 2^16).
  // C_1 is zero with the pull-in gains at zero.
  function longint correction_step(glj_top_record interval_one);
    real residual;
    residual = real'(interval_one.freq) / REC_FREQ_SCALE - real'(cfg[interval_one.ch].nco_freq);
    return longint'($floor(real'(BURST_FLL_KP) * $floor(residual + 0.5) / 65536.0));
  endfunction

  // The correction of interval 1 in force from the first chip of interval 3
  task fin_burst();
    int focus;
    bit [MAX_CHANNELS-1:0] everyone;
    glj_top_record rec;
    glj_top_record first;
    real truth;
    real seen;
    longint step;
    int position;
    focus = BURST_CHANNEL % num_channels;
    everyone = all_channels_mask();
    env.write(REG_FLL_KP_PULLIN, 0);
    env.write(REG_FLL_KI_PULLIN, 0);
    env.write(REG_FLL_KP_TRACK, BURST_FLL_KP);
    env.write(REG_FLL_KI_TRACK, 0);
    burst_start(BURST_INTERVAL, 16, BURST_CARRIER_HZ, focus);

    // Round robin to the end of interval 1, then the channel alone
    wait_segments(everyone, 2 + 2 * BURST_INTERVAL, BURST_BUDGET, "fin_burst");
    env.order(ORDER_ROUND_ROBIN, 32'd1 << focus);
    env.wait_cycles(BURST_CLOCKS);
    env.order(ORDER_ROUND_ROBIN, everyone);
    wait_records(32'd1 << focus, BURST_CHECKED + 1, BURST_BUDGET, "fin_burst");
    drain(SETTLE_CLOCKS);
    check_dropped();
    check_track_log(focus, BURST_INTERVAL, BURST_CHECKED + 1, "fin_burst");

    // Interval 3 against the carrier, away from the step by half of it
    position = find_logged(focus, 0, KIND_TRACK);
    if (position < 0 || position + BURST_CHECKED >= env.rec_log[focus].size()) return;
    first = logged(focus, position + 1);
    rec   = logged(focus, position + BURST_CHECKED);
    truth = channelizer.settings(focus).carrier_hz / SAMPLE_RATE_HZ * TWO_POW_32;
    seen  = real'(rec.freq) / REC_FREQ_SCALE;
    step  = correction_step(first);
    $display("fin_burst: ch %0d interval 3 at %0.1f NCO units, carrier %0.1f, step %0d", focus,
             seen, truth, step);
    if (rec.kind != KIND_TRACK || abs_real(seen - truth) > abs_real(real'(step)) / 2.0) begin
      error($sformatf(
            "fin_burst: ch %0d interval 3 frequency %0.1f, carrier %0.1f, correction step %0d",
            focus,
            seen,
            truth,
            step
            ));
    end
  endtask

  // Every interval ending before the losing segment has its record
  task fin_burst_lost();
    int focus;
    int position;
    bit [MAX_CHANNELS-1:0] everyone;
    glj_channel_config settings;
    glj_top_record rec;
    focus = LOST_CHANNEL % num_channels;
    everyone = all_channels_mask();
    burst_start(1, 1, 0.0, -1);

    // Round robin to the end of interval 2, the channel alone, its pilot
    // gone a few samples into segment 6
    wait_segments(everyone, LOST_SEGMENT - 1, BURST_BUDGET, "fin_burst_lost");
    env.order(ORDER_ROUND_ROBIN, 32'd1 << focus);
    wait_segments(32'd1 << focus, LOST_SEGMENT, BURST_BUDGET, "fin_burst_lost");
    env.wait_cycles(PILOT_MARGIN);
    settings = channelizer.settings(focus);
    settings.signal_enable = 0;
    channelizer.configure(focus, settings);
    wait_state(focus, ST_LOST, SEGMENT_LENGTH * 2, "fin_burst_lost");
    drain(SETTLE_CLOCKS);
    check_dropped();
    check_state(focus, ST_LOST, "fin_burst_lost");

    // Started, track, intervals 0 to 3 ending on segments 2 to 5, then the loss
    check_track_log(focus, 1, LOST_SEGMENT - 2, "fin_burst_lost");
    position = find_logged(focus, 0, KIND_EVENT, EV_LOCK_LOST);
    if (position < 0) begin
      error($sformatf("fin_burst_lost: ch %0d has no lock-lost event", focus));
      return;
    end
    if (position != env.rec_log[focus].size() - 1 || position != LOST_SEGMENT) begin
      error($sformatf(
            "fin_burst_lost: ch %0d lock-lost event is record %0d of %0d, expected the last of %0d",
            focus,
            position,
            env.rec_log[focus].size(),
            LOST_SEGMENT + 1
            ));
    end
    rec = logged(focus, position);
    if (rec.segment != LOST_SEGMENT) begin
      error($sformatf(
            "fin_burst_lost: ch %0d %s, expected segment %0d", focus, rec.describe(), LOST_SEGMENT
            ));
    end
  endtask

  // ==========================================================================
  // rho_precision
  // ==========================================================================

  // Code phase within the resolution of rho while the DLL holds the start
  // offset, so that rho carries the whole offset
  task rho_precision();
    bit [MAX_CHANNELS-1:0] mask;
    glj_channel_config settings;
    int ch;
    setup(RHO_INTERVAL, 1);
    env.write(REG_LOCK_THRESHOLD, 1);
    env.write(REG_DLL_KP, 0);
    env.write(REG_DLL_KI, 0);
    env.sb.tight_phase = RHO_RESOLUTION + PHASE_FIELD_STEP;

    mask = '0;
    for (int k = 0; k < RHO_CHANNELS; k++) begin
      ch = (3 + 4 * k) % num_channels;
      settings = directed(ch, RHO_DEGREE, RHO_PERIOD, real'($urandom_range(1000)) - 500.0);
      set_pilot(ch, settings, RHO_AMPLITUDE[k], RHO_NOISE[k]);
      program_channel(ch);
      mask[ch] = 1'b1;
    end
    env.order(ORDER_ROUND_ROBIN, mask);
    env.wait_cycles(200);
    for (int k = 0; k < RHO_CHANNELS; k++) begin
      start((3 + 4 * k) % num_channels, RHO_LEAD, RHO_OFFSET[k]);
    end
    wait_records(mask, RHO_RECORDS, BURST_BUDGET, "rho_precision");
    drain(SETTLE_CLOCKS);
    check_dropped();
    $display("rho_precision: %0d track records, worst code phase %0.6f chip against %0.6f",
             env.sb.track_matched, env.sb.worst_phase, env.sb.tight_phase);
  endtask

  // ==========================================================================
  // freq_lock_exact
  // ==========================================================================

  function int flag_channel(int k);
    return (1 + 4 * k) % num_channels;
  endfunction

  // F_N and flag of the track records in the log from position from on
  function void show_flags(int ch, int from, real offset);
    glj_top_record rec;
    longint error_nco;
    string text;
    text = "";
    foreach (env.rec_log[ch][k]) begin
      if (k < from || kind_of(ch, k) != KIND_TRACK) continue;
      rec = logged(ch, k);
      error_nco = glj_top_scoreboard::nco_error(rec.freq, cfg[ch].nco_freq);
      text = {text, $sformatf(" %0d/%0d", error_nco, rec.freq_lock)};
    end
    $display("freq_lock_exact: ch %0d offset %0.2f, F_N/flag%s", ch, offset, text);
  endfunction

  // Until every channel of the set has written count more track records
  task wait_more_records(bit [MAX_CHANNELS-1:0] channels, int unsigned count,
                         longint unsigned budget, string what);
    int unsigned target[MAX_CHANNELS];
    longint unsigned deadline;
    bit done;
    foreach (target[ch]) target[ch] = env.sb.track_per_ch[ch] + count;
    deadline = env.cycles + budget;
    done = 0;
    while (!done && env.cycles < deadline) begin
      if (env.sb.errors > 0 && !keep_going) return;
      env.wait_cycles(1000);
      done = 1;
      foreach (target[ch]) if (channels[ch] && env.sb.track_per_ch[ch] < target[ch]) done = 0;
    end
    foreach (target[ch]) begin
      if (channels[ch] && env.sb.track_per_ch[ch] < target[ch]) begin
        error($sformatf(
              "%s: ch %0d has %0d of %0d track records after %0d clocks",
              what,
              ch,
              env.sb.track_per_ch[ch],
              target[ch],
              budget
              ));
      end
    end
  endtask

  // Pilots close to a threshold's edge off CH_NCO_FREQ with the correction
  // held at zero, one run per threshold. The scoreboard compares every flag
  // with the record's own F_N and every F_rec with the model's band.
  task freq_lock_exact();
    bit [MAX_CHANNELS-1:0] mask;
    glj_channel_config settings;
    int ch;
    int unsigned compared;
    int unsigned below;
    int unsigned at;
    int from[MAX_CHANNELS];
    setup(FLAG_INTERVAL, FLAG_LOCK_TRACK);
    if (fll_en) begin
      env.write(REG_FLL_KP_PULLIN, 0);
      env.write(REG_FLL_KI_PULLIN, 0);
      env.write(REG_FLL_KP_TRACK, 0);
      env.write(REG_FLL_KI_TRACK, 0);
    end
    env.log_records = 1;

    mask = '0;
    for (int k = 0; k < FLAG_CHANNELS; k++) mask[flag_channel(k)] = 1'b1;

    // Pilots and threshold set with every channel idle
    for (int run = 0; run < FLAG_RUNS; run++) begin
      for (int k = 0; k < FLAG_CHANNELS; k++) begin
        ch = flag_channel(k);
        settings = directed(ch, FLAG_DEGREE, 0, 0.0, FLAG_ECN0_DB);
        cfg[ch].nco_freq = int'($urandom_range(2 * FLAG_NCO_SPAN)) - FLAG_NCO_SPAN;
        settings.carrier_hz =
            (real'(cfg[ch].nco_freq) + FLAG_OFFSET[run][k]) * SAMPLE_RATE_HZ / TWO_POW_32;
        channelizer.configure(ch, settings);
        program_channel(ch);
        from[ch] = env.rec_log[ch].size();
      end
      env.write(REG_FREQ_LOCK_THRESHOLD, FLAG_THRESHOLD[run]);
      env.order(ORDER_ROUND_ROBIN, mask);
      env.wait_cycles(200);
      compared = env.sb.lock_flag_checked;
      below = env.sb.lock_flag_below;
      at = env.sb.lock_flag_at;
      for (int k = 0; k < FLAG_CHANNELS; k++) start(flag_channel(k), FLAG_LEAD);
      wait_more_records(mask, FLAG_RECORDS, FLAG_BUDGET, "freq_lock_exact");
      for (int k = 0; k < FLAG_CHANNELS; k++) begin
        env.write(bank(flag_channel(k), CH_COMMAND), CMD_STOP);
      end
      drain(SETTLE_CLOCKS);
      if (env.sb.lock_flag_checked - compared < FLAG_CHANNELS * FLAG_RECORDS) begin
        error($sformatf(
              "freq_lock_exact: threshold %0d, %0d track records with the flag compared, expected %0d",
              FLAG_THRESHOLD[run],
              env.sb.lock_flag_checked - compared,
              FLAG_CHANNELS * FLAG_RECORDS
              ));
      end

      // Both sides of the flag's edge
      if (env.sb.lock_flag_below == below || env.sb.lock_flag_at == at) begin
        error($sformatf(
              "freq_lock_exact: threshold %0d, %0d records with |F_N| one below it and %0d at it, both needed",
              FLAG_THRESHOLD[run],
              env.sb.lock_flag_below - below,
              env.sb.lock_flag_at - at
              ));
      end
      for (int k = 0; k < FLAG_CHANNELS; k++) begin
        show_flags(flag_channel(k), from[flag_channel(k)], FLAG_OFFSET[run][k]);
      end
    end
    check_dropped();

    if (env.sb.lock_flag_set == 0 || env.sb.lock_flag_set == env.sb.lock_flag_checked) begin
      error($sformatf(
            "freq_lock_exact: %0d of %0d compared records with the flag set, both values needed",
            env.sb.lock_flag_set,
            env.sb.lock_flag_checked
            ));
    end
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  virtual task run(string name);
    case (name)
      "interval_n_live", "interval_n_zero", "fin_burst", "fin_burst_lost", "rho_precision",
          "freq_lock_exact": begin
        if (!polys.load(POLY_FILE)) begin
          error($sformatf("cannot read %s", POLY_FILE));
          return;
        end
      end
      default: begin
        super.run(name);
        return;
      end
    endcase
    case (name)
      "interval_n_live": interval_n_live(0);
      "interval_n_zero": interval_n_live(1);
      "fin_burst": fin_burst();
      "fin_burst_lost": fin_burst_lost();
      "freq_lock_exact": freq_lock_exact();
      default: rho_precision();
    endcase
  endtask
endclass
