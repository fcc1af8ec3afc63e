// ============================================================================
// glj_top_pullin_tests.svh
// Top-level tests of the pull-in limit against the model
// ============================================================================

class glj_top_pullin_tests extends glj_top_acq_tests;
  localparam int unsigned LIMIT_INTERVAL = 4;
  localparam int unsigned LIMIT_LOCK_TRACK = 4;
  localparam int unsigned LIMIT_LOCK_MAX = 16;
  localparam int unsigned MID_LIMIT = 9;
  localparam int unsigned REACQUIRE_LIMIT = 2;
  localparam int unsigned REACQUIRE_PERIOD = 255;
  localparam int unsigned REACQUIRE_WINDOW = 255;

  // Prompt magnitudes near 1,000 (strong) and 60 (weak) against the reset
  // LOCK_THRESHOLD of 100
  localparam real STRONG_DBFS = -15.0;
  localparam real WEAK_DBFS = -40.0;
  localparam real NOISE_DBFS = -21.0;
  localparam real MISALIGNED_DBFS = -21.0;
  localparam real MISALIGNED_CHIPS = 37.3;

  // About 1.03 turns per segment, so the prompt sum nearly cancels and the
  // pull-in FLL sees an alias of -500 Hz that moves it towards 15 kHz
  localparam real ALIAS_CARRIER_HZ = 15500.0;

  localparam int unsigned SEGMENT_SAMPLES = 512;
  localparam int unsigned STEP_MARGIN = 12;
  localparam int unsigned START_LEAD = 300;
  localparam int unsigned START_SPREAD = 230;
  localparam int unsigned LOSS_BUDGET = 200000;
  localparam int unsigned REACQUIRE_BUDGET = 400000;
  localparam int unsigned STATUS_SETTLE = STATUS_WINDOW + 200;

  typedef enum int {
    PILOT_STRONG,
    PILOT_WEAK,
    NOISE_ONLY,
    ALIAS_CARRIER,
    MISALIGNED,
    TOGGLE,
    LATE_ONE,
    LATE_TWO,
    SEARCH_PILOT
  } pilot_e;

  // Log position and generation of each channel at its start
  int log_from[MAX_CHANNELS];
  int run_gen [MAX_CHANNELS];

  function new(glj_top_env test_env);
    super.new(test_env);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  static function string pilot_name(pilot_e kind);
    case (kind)
      PILOT_STRONG: return "strong pilot";
      PILOT_WEAK: return "weak pilot";
      NOISE_ONLY: return "noise only";
      ALIAS_CARRIER: return "carrier one turn per segment";
      MISALIGNED: return "start 37 chips off";
      TOGGLE: return "level toggled every two segments";
      LATE_ONE: return "pilot from segment 1";
      LATE_TWO: return "pilot from segment 2";
      default: return "pilot at the acquisition level";
    endcase
  endfunction

  // Level of a segment of the run, counted from the start
  static function real segment_level(pilot_e kind, int segment);
    case (kind)
      TOGGLE: return ((segment / 2) % 2 == 0) ? STRONG_DBFS : WEAK_DBFS;
      LATE_ONE: return (segment < 1) ? WEAK_DBFS : STRONG_DBFS;
      LATE_TWO: return (segment < 2) ? WEAK_DBFS : STRONG_DBFS;
      PILOT_WEAK: return WEAK_DBFS;
      default: return STRONG_DBFS;
    endcase
  endfunction

  task prepare(int ch, pilot_e kind);
    glj_channel_config settings;
    settings = directed(ch, 9, 0, (kind == ALIAS_CARRIER) ? ALIAS_CARRIER_HZ : 0.0, 50.0);
    settings.level_dbfs = segment_level(kind, 0);

    // The NCO stays at zero in the build without the FLL as well
    if (kind == ALIAS_CARRIER) cfg[ch].nco_freq = 0;
    if (kind == NOISE_ONLY) begin
      settings.signal_enable = 0;
      settings.noise_enable = 1;
      settings.ecn0_db = 0.0;
      settings.level_dbfs = NOISE_DBFS;
    end
    if (kind == MISALIGNED) settings.level_dbfs = MISALIGNED_DBFS;
    channelizer.configure(ch, settings);
    program_channel(ch);
  endtask

  // START_AT a lead ahead, then the level steps at the segment starts
  task launch(int ch, pilot_e kind, int unsigned lead, int segments);
    glj_channel_config settings;
    glj_level_step_t step;
    longint base;
    int unsigned first;
    log_from[ch] = env.rec_log[ch].size();
    run_gen[ch] = int'((model.chan[ch].gen + 1) % 16);
    model.chan[ch].trace = 1;
    model.chan[ch].trace_log.delete();
    start(ch, lead, (kind == MISALIGNED) ? MISALIGNED_CHIPS : 0.0);
    if (model.chan[ch].state != ST_STARTING) begin
      error($sformatf("pullin: ch %0d START_AT not accepted by the model", ch));
      return;
    end
    if (!(kind == TOGGLE || kind == LATE_ONE || kind == LATE_TWO)) return;

    // Steps a few chips into each segment. The first chip lies within two
    // samples of the start index.
    first = model.chan[ch].cfg.start_index;
    base = channelizer.channels[ch].next_model_index - longint'(env.block_index(ch));
    settings = channelizer.settings(ch);
    for (int segment = 1; segment <= segments + 2; segment++) begin
      if (segment_level(kind, segment) == segment_level(kind, segment - 1)) continue;
      step.index = base + longint'(first) + longint'(segment) * SEGMENT_SAMPLES
          + longint'(STEP_MARGIN);
      step.level_dbfs = segment_level(kind, segment);
      settings.level_steps.push_back(step);
    end
    channelizer.configure(ch, settings);
  endtask

  // Lock count of the model's report of a segment in the current run
  function int model_count(int ch, int unsigned segment);
    foreach (model.chan[ch].trace_log[k]) begin
      if (model.chan[ch].trace_log[k].segment == segment) begin
        return int'(model.chan[ch].trace_log[k].lock_count);
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Decision of a channel's run: the first track or lock-lost event after its start
  task wait_decision(int ch, int unsigned budget, output int position);
    longint unsigned deadline;
    glj_top_record   rec;
    deadline = env.cycles + longint'(budget);
    position = -1;
    while (position < 0 && env.cycles < deadline) begin
      env.wait_cycles(50);
      for (int k = log_from[ch]; k < env.rec_log[ch].size(); k++) begin
        if (kind_of(ch, k) != KIND_EVENT) continue;
        rec = logged(ch, k);
        if (rec.event_code == EV_TRACK || rec.event_code == EV_LOCK_LOST) begin
          position = k;
          break;
        end
      end
      if (env.sb.errors > 0 && !keep_going) return;
    end
  endtask

  // Started event, then the decision on the report of segment PULLIN_LIMIT
  task check_decision(int ch, pilot_e kind, int unsigned limit, event_e expected, string what,
                      output int position);
    glj_top_record rec;
    wait_decision(ch, LOSS_BUDGET, position);
    if (position < 0) begin
      error($sformatf("%s: ch %0d (%s) made no track or lock-lost event", what, ch, pilot_name(kind)
            ));
      return;
    end
    if (position != log_from[ch] + 1) begin
      error($sformatf(
            "%s: ch %0d decision is record %0d of the run, expected 1",
            what,
            ch,
            position - log_from[ch]
            ));
    end
    rec = logged(ch, log_from[ch]);
    if (rec.kind != KIND_EVENT || rec.event_code != EV_STARTED || rec.gen != run_gen[ch]
        || rec.index != model.chan[ch].start_index) begin
      error($sformatf(
            "%s: ch %0d run opens with %s, expected started gen %0d at %0d",
            what,
            ch,
            rec.describe(),
            run_gen[ch],
            model.chan[ch].start_index
            ));
    end
    rec = logged(ch, position);
    if (rec.event_code != int'(expected) || rec.segment != limit || rec.gen != run_gen[ch]) begin
      error($sformatf(
            "%s: ch %0d (%s) %s, expected event %0d at segment %0d gen %0d",
            what,
            ch,
            pilot_name(
                kind
            ),
            rec.describe(),
            expected,
            limit,
            run_gen[ch]
            ));
    end
    $display("%s: ch %0d (%s) %s, model lock count %0d", what, ch, pilot_name(kind),
             rec.describe(), model_count(ch, rec.segment));
  endtask

  // Lost, nothing after the lock-lost event, CH_STATUS with the last report's
  // lock count and the new generation
  task check_lost(int ch, int position, string what);
    int unsigned   value;
    int unsigned   expected;
    glj_top_record rec;
    if (position < 0) return;
    if (env.rec_log[ch].size() != position + 1) begin
      rec = logged(ch, position + 1);
      error($sformatf("%s: ch %0d %s after the lock-lost event", what, ch, rec.describe()));
    end
    if (env.sb.track_per_ch[ch] != 0) begin
      error($sformatf("%s: ch %0d %0d track records", what, ch, env.sb.track_per_ch[ch]));
    end
    if (model.chan[ch].state != ST_LOST) begin
      error(
          $sformatf(
          "%s: ch %0d model in state %0d after the lock-lost event", what, ch, model.chan[ch].state
          ));
    end
    expected = 32'(ST_LOST) | (((run_gen[ch] + 1) % 16) << STATUS_GEN_SHIFT) |
        (model.chan[ch].lock_count << 8);
    env.read(bank(ch, CH_STATUS), value);
    if (value != expected) begin
      error($sformatf("%s: ch %0d CH_STATUS 0x%08x, expected 0x%08x", what, ch, value, expected));
    end
  endtask

  task check_lock_irq(bit expected, string what);
    int unsigned value;
    env.read(REG_IRQ_RAW, value);
    if (value[IRQ_LOCK_LOST] != expected) begin
      error($sformatf("%s: IRQ_RAW 0x%02x, lock-lost cause expected %0b", what, value, expected));
    end
    env.read(REG_IRQ_STATUS, value);
    check_irq_line(expected, what);
  endtask

  // Keeps the channels fed until their status has settled
  task settle(bit [MAX_CHANNELS-1:0] channels, int unsigned samples);
    int unsigned mark[MAX_CHANNELS];
    bit done;
    foreach (mark[ch]) mark[ch] = env.block_index(ch);
    done = 0;
    while (!done) begin
      env.wait_cycles(100);
      done = 1;
      for (int ch = 0; ch < num_channels; ch++) begin
        if (channels[ch] && env.block_index(ch) - mark[ch] < samples) done = 0;
      end
    end
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  // Every channel of the phase started at once, each lost on the report of
  // segment PULLIN_LIMIT
  task loss_phase(int unsigned limit, int channels[$], pilot_e kinds[$], string what);
    bit [MAX_CHANNELS-1:0] mask;
    int position[$];
    int found;
    mask = '0;
    foreach (channels[k]) mask[channels[k]] = 1'b1;
    setup(LIMIT_INTERVAL, LIMIT_LOCK_TRACK, LIMIT_LOCK_MAX, limit);
    env.write(REG_IRQ_STATUS, cause(IRQ_LOCK_LOST));
    foreach (channels[k]) prepare(channels[k], kinds[k]);
    env.order(ORDER_ROUND_ROBIN, mask, 1.0);
    env.wait_cycles(200);
    foreach (channels[k]) begin
      launch(channels[k], kinds[k], START_LEAD + START_SPREAD * k, int'(limit));
    end
    check_lock_irq(0, {what, ", before any loss"});

    foreach (channels[k]) begin
      check_decision(channels[k], kinds[k], limit, EV_LOCK_LOST, what, found);
      position.push_back(found);
    end
    settle(mask, STATUS_SETTLE);
    foreach (channels[k]) check_lost(channels[k], position[k], what);
    check_lock_irq(1, {what, ", after the losses"});
    env.write(REG_IRQ_STATUS, cause(IRQ_LOCK_LOST));
    check_lock_irq(0, {what, ", after the clear"});
    env.order(ORDER_ROUND_ROBIN, '0);
  endtask

  // PULLIN_LIMIT equal to LOCK_TRACK. A pilot from segment 1 reaches
  // LOCK_TRACK on the report of segment PULLIN_LIMIT and tracks, one from
  // segment 2 is a segment short and is lost. A pilot from segment 0 tracks
  // a segment before the limit.
  task boundary_phase(int on_time, int too_late, int early);
    bit [MAX_CHANNELS-1:0] mask;
    int unsigned limit;
    int position;
    int lost_at;
    int count_before;
    int count_at;
    int short_count;
    limit = LIMIT_LOCK_TRACK;
    mask  = (32'd1 << on_time) | (32'd1 << too_late) | (32'd1 << early);
    setup(LIMIT_INTERVAL, LIMIT_LOCK_TRACK, LIMIT_LOCK_MAX, limit);
    env.write(REG_IRQ_STATUS, cause(IRQ_LOCK_LOST));
    prepare(on_time, LATE_ONE);
    prepare(too_late, LATE_TWO);
    prepare(early, PILOT_STRONG);
    env.order(ORDER_ROUND_ROBIN, mask, 1.0);
    env.wait_cycles(200);
    launch(on_time, LATE_ONE, START_LEAD, int'(limit));
    launch(too_late, LATE_TWO, START_LEAD + START_SPREAD, int'(limit));
    launch(early, PILOT_STRONG, START_LEAD + 2 * START_SPREAD, int'(limit));

    check_decision(on_time, LATE_ONE, limit, EV_TRACK, "pullin boundary", position);
    if (position < 0) return;
    check_decision(too_late, LATE_TWO, limit, EV_LOCK_LOST, "pullin boundary", lost_at);
    check_decision(early, PILOT_STRONG, limit - 1, EV_TRACK, "pullin boundary", position);
    if (position < 0) return;

    // The stimulus must have built the two cases
    count_before = model_count(on_time, limit - 1);
    count_at = model_count(on_time, limit);
    short_count = model_count(too_late, limit);
    if (count_before != int'(LIMIT_LOCK_TRACK) - 1 || count_at != int'(LIMIT_LOCK_TRACK)) begin
      error($sformatf(
            "pullin boundary: ch %0d model lock counts %0d and %0d at segments %0d and %0d",
            on_time,
            count_before,
            count_at,
            limit - 1,
            limit
            ));
    end
    if (short_count != int'(LIMIT_LOCK_TRACK) - 1) begin
      error($sformatf(
            "pullin boundary: ch %0d model lock count %0d at segment %0d",
            too_late,
            short_count,
            limit
            ));
    end

    wait_records((32'd1 << on_time) | (32'd1 << early), 2, 300000, "pullin boundary");
    settle(32'd1 << too_late, STATUS_SETTLE);
    check_lost(too_late, lost_at, "pullin boundary");
    check_state(on_time, ST_TRACK, "pullin boundary");
    check_state(early, ST_TRACK, "pullin boundary");
    check_lock_irq(1, "pullin boundary");
    env.write(REG_IRQ_STATUS, cause(IRQ_LOCK_LOST));
    env.write(bank(on_time, CH_COMMAND), CMD_STOP);
    env.write(bank(early, CH_COMMAND), CMD_STOP);
    env.wait_cycles(100);
    check_lock_irq(0, "pullin boundary, after the stops");
    env.order(ORDER_ROUND_ROBIN, '0);
  endtask

  // AUTO_REACQUIRE set. A channel with a valid window is acquired again after
  // each loss, and the run that the handoff starts is held to the same limit.
  // A channel without a valid window stays lost.
  task reacquire_phase(int searched, int plain);
    bit [MAX_CHANNELS-1:0] mask;
    glj_channel_config settings;
    glj_top_record rec;
    int position;
    int lost_at;
    int again;
    int unsigned handoff;
    int unsigned value;
    int unsigned loss_gen;
    mask = (32'd1 << searched) | (32'd1 << plain);
    setup(LIMIT_INTERVAL, LIMIT_LOCK_TRACK, LIMIT_LOCK_MAX, REACQUIRE_LIMIT);
    env.write(REG_IRQ_ENABLE, cause(IRQ_START_REFUSED) | cause(IRQ_LOCK_LOST) | ACQ_IRQ_MASK);
    env.write(REG_IRQ_STATUS, '1);
    env.write(REG_ACQ_CFG, (32'd1 << ACQ_AUTO_BIT) | ACQ_RETRIES);
    settings = directed(searched, 8, REACQUIRE_PERIOD, SEARCH_CARRIER_HZ, SEARCH_ECN0_DB);
    settings.level_dbfs = SEARCH_LEVEL_DBFS;
    channelizer.configure(searched, settings);
    program_channel(searched);
    env.write(bank(searched, CH_ACQ_WINDOW), REACQUIRE_WINDOW);
    prepare(plain, PILOT_STRONG);
    env.write(bank(plain, CH_ACQ_WINDOW), 0);
    env.order(ORDER_ROUND_ROBIN, mask, 1.0);
    env.wait_cycles(200);
    launch(searched, SEARCH_PILOT, START_LEAD, int'(REACQUIRE_LIMIT));
    launch(plain, PILOT_STRONG, START_LEAD + START_SPREAD, int'(REACQUIRE_LIMIT));

    // First loss of each
    check_decision(searched, SEARCH_PILOT, REACQUIRE_LIMIT, EV_LOCK_LOST, "pullin reacquire",
                   lost_at);
    check_decision(plain, PILOT_STRONG, REACQUIRE_LIMIT, EV_LOCK_LOST, "pullin reacquire",
                   position);
    settle(mask, STATUS_SETTLE);
    check_lost(plain, position, "pullin reacquire, window 0");
    if (lost_at < 0) return;

    // The loss and the new acquisition each count a generation, and the
    // acquisition opens with a started event and a lock count of zero
    loss_gen = 32'((run_gen[searched] + 2) % 16);
    if (env.rec_log[searched].size() <= lost_at + 1) begin
      error("pullin reacquire: no started event after the loss");
      return;
    end
    rec = logged(searched, lost_at + 1);
    if (rec.kind != KIND_EVENT || rec.event_code != EV_STARTED || rec.gen != int'(loss_gen)) begin
      error(
          $sformatf(
          "pullin reacquire: %s after the loss, expected started gen %0d", rec.describe(), loss_gen
          ));
    end
    env.read(bank(searched, CH_STATUS), value);
    if (value[2:0] != 3'(ST_ACQUIRE) || 32'(value[7:4]) != loss_gen || value[15:8] != 0) begin
      error($sformatf(
            "pullin reacquire: CH_STATUS 0x%08x after the loss, expected acquire gen %0d",
            value,
            loss_gen
            ));
    end
    check_lock_irq(1, "pullin reacquire");

    // Acquisition, handoff and the second loss at the same segment
    wait_logged(searched, lost_at + 2, KIND_EVENT, EV_STARTED, REACQUIRE_BUDGET, position);
    if (position < 0) begin
      error("pullin reacquire: no handoff after the loss");
      return;
    end
    check_acq_run(searched, lost_at + 1, REACQUIRE_WINDOW, "pullin reacquire", handoff);
    log_from[searched] = find_logged(searched, lost_at + 2, KIND_EVENT, EV_STARTED);
    run_gen[searched]  = int'(loss_gen);
    if (log_from[searched] < 0) return;
    check_acq_irq(cause(IRQ_ACQ_DONE), "pullin reacquire");
    wait_decision(searched, REACQUIRE_BUDGET, again);
    if (again < 0) begin
      error("pullin reacquire: no decision in the run after the handoff");
      return;
    end
    rec = logged(searched, again);
    if (rec.event_code != EV_LOCK_LOST || rec.segment != REACQUIRE_LIMIT
        || rec.gen != int'(loss_gen)) begin
      error($sformatf(
            "pullin reacquire: %s after the handoff, expected lock lost at segment %0d",
            rec.describe(),
            REACQUIRE_LIMIT
            ));
    end
    $display("pullin reacquire: ch %0d handoff at %0d, %s", searched, handoff, rec.describe());

    // Acquired once more, then stopped
    wait_logged(searched, again + 1, KIND_EVENT, EV_STARTED, 20000, position);
    if (position < 0) begin
      error("pullin reacquire: no second re-acquisition");
    end else begin
      rec = logged(searched, position);
      if (rec.gen != int'((loss_gen + 2) % 16)) begin
        error($sformatf("pullin reacquire: second re-acquisition %s", rec.describe()));
      end
      check_state(searched, ST_ACQUIRE, "pullin reacquire");
    end
    env.write(bank(searched, CH_COMMAND), CMD_STOP);
    env.wait_cycles(2000);
    if (env.rec_log[plain].size() != log_from[plain] + 2) begin
      error($sformatf(
            "pullin reacquire: ch %0d with window 0 has %0d records after its start",
            plain,
            env.rec_log[plain].size() - log_from[plain]
            ));
    end
    check_state(plain, ST_LOST, "pullin reacquire, window 0");
    check_generations(searched, "pullin reacquire");
    env.write(REG_ACQ_CFG, ACQ_RETRIES);
    env.order(ORDER_ROUND_ROBIN, '0);
  endtask

  // ==========================================================================
  // pullin_limit
  // ==========================================================================

  task pullin_limit();
    int channels[$];
    pilot_e kinds[$];
    env.write(REG_ACQ_CFG, ACQ_RETRIES);

    // Limit 1: every case that cannot lock, a strong pilot two reports in
    channels = '{0, 1, 2, 3};
    kinds = '{PILOT_STRONG, PILOT_WEAK, NOISE_ONLY, ALIAS_CARRIER};
    loss_phase(1, channels, kinds, "pullin limit 1");

    // Limit 2, one report short of LOCK_TRACK with a strong pilot
    channels = '{4, 5, 6, 7, 8};
    kinds = '{PILOT_STRONG, PILOT_WEAK, NOISE_ONLY, ALIAS_CARRIER, MISALIGNED};
    loss_phase(2, channels, kinds, "pullin limit 2");

    // Mid limit, with a lock count that rises and falls
    channels = '{9, 10, 11, 12, 13};
    kinds = '{TOGGLE, PILOT_WEAK, NOISE_ONLY, ALIAS_CARRIER, MISALIGNED};
    loss_phase(MID_LIMIT, channels, kinds, "pullin limit mid");

    // Restart from lost under a new limit
    channels = '{0, 4, 9};
    kinds = '{PILOT_WEAK, MISALIGNED, NOISE_ONLY};
    loss_phase(3, channels, kinds, "pullin limit 3 from lost");

    boundary_phase(14, 15, 16);
    if (model.acq_en) reacquire_phase(17, 18);

    drain();
    check_dropped();
    for (int ch = 0; ch <= 18; ch++) check_generations(ch, "pullin_limit");
  endtask

  // ==========================================================================
  // pullin_limit_zero
  // ==========================================================================

  // PULLIN_LIMIT = 0 ends pull-in on the report of segment 0, unless that
  // report already reaches LOCK_TRACK = 1
  task pullin_limit_zero();
    int channels[$];
    pilot_e kinds[$];
    int tracked;
    int lost;
    int position;
    int lost_at;
    env.write(REG_ACQ_CFG, ACQ_RETRIES);
    channels = '{0, 1, 2, 3};
    kinds = '{PILOT_STRONG, PILOT_WEAK, NOISE_ONLY, MISALIGNED};
    loss_phase(0, channels, kinds, "pullin limit 0");

    tracked = 4;
    lost = 5;
    setup(LIMIT_INTERVAL, 1, LIMIT_LOCK_MAX, 0);
    env.write(REG_IRQ_STATUS, cause(IRQ_LOCK_LOST));
    prepare(tracked, PILOT_STRONG);
    prepare(lost, PILOT_WEAK);
    env.order(ORDER_ROUND_ROBIN, (32'd1 << tracked) | (32'd1 << lost), 1.0);
    env.wait_cycles(200);
    launch(tracked, PILOT_STRONG, START_LEAD, 0);
    launch(lost, PILOT_WEAK, START_LEAD + START_SPREAD, 0);
    check_decision(tracked, PILOT_STRONG, 0, EV_TRACK, "pullin limit 0, LOCK_TRACK 1", position);
    check_decision(lost, PILOT_WEAK, 0, EV_LOCK_LOST, "pullin limit 0, LOCK_TRACK 1", lost_at);
    if (position >= 0) wait_records(32'd1 << tracked, 2, 300000, "pullin limit 0, LOCK_TRACK 1");
    settle(32'd1 << lost, STATUS_SETTLE);
    check_lost(lost, lost_at, "pullin limit 0, LOCK_TRACK 1");
    check_state(tracked, ST_TRACK, "pullin limit 0, LOCK_TRACK 1");
    env.write(bank(tracked, CH_COMMAND), CMD_STOP);
    env.order(ORDER_ROUND_ROBIN, '0);

    drain();
    check_dropped();
    for (int ch = 0; ch <= lost; ch++) check_generations(ch, "pullin_limit_zero");
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  virtual task run(string name);
    if (name != "pullin_limit" && name != "pullin_limit_zero") begin
      super.run(name);
      return;
    end
    if (!polys.load(POLY_FILE)) begin
      error($sformatf("cannot read %s", POLY_FILE));
      return;
    end
    if (name == "pullin_limit") pullin_limit();
    else pullin_limit_zero();
  endtask
endclass
