// ============================================================================
// glj_top_clamp_tests.svh
// Run clamp bit of lock-lost and stopped events
// ============================================================================

class glj_top_clamp_tests extends glj_top_sat_tests;

  // Channel and loop settings
  localparam int CLAMP_CHANNEL = 9;
  localparam int CLAMP_DEGREE = 10;
  localparam int unsigned CLAMP_SPACING = 32;
  localparam int unsigned CLAMP_START = 200;
  localparam real CLAMP_AMPLITUDE = 3000.0;
  localparam real CLAMP_NOISE = 150.0;
  localparam int unsigned CLAMP_KP = 2048;
  localparam int unsigned CLAMP_KI = 65535;
  localparam int unsigned CLAMP_LOCK_MAX = 1;
  localparam int unsigned CLAMP_LOCK_TRACK = 2;
  localparam int unsigned CLAMP_PULLIN_LIMIT = 1960;
  localparam longint unsigned CLAMP_BUDGET = 1600000;

  // Chip period ramp, in samples per chip above two. A step of 2^-14 per
  // segment reaches the clamp only near segment 2,060, after the pull-in
  // limit. 35 x 2^-19 gives I of 0.118 by segment 1,796 and the first rate
  // clamp near segment 1,885.
  localparam int unsigned RAMP_FROM = 16;
  localparam real RAMP_STEP = 35.0 / 524288.0;
  localparam real RATE_BACK = 0.121;

  // loop_clamp_stop
  localparam int unsigned STOP_PULLIN_LIMIT = 4000;
  localparam int unsigned STOP_AFTER = 8;

  // loop_clamp_track
  localparam int unsigned TRACK_LOCK_TRACK = 1;
  localparam real TRACK_HOLD_RATE = 0.122;

  function new(glj_top_env test_env);
    super.new(test_env);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Channel 9 alone, one sample per clock, START_AT at index 200 on the
  // pilot's code phase
  task clamp_start(int ch, int unsigned lock_track, int unsigned pullin_limit);
    glj_channel_config settings;
    glj_apb_req command;
    setup(RST_INTERVAL_N, lock_track, CLAMP_LOCK_MAX, pullin_limit);
    env.write(REG_DLL_KP, CLAMP_KP);
    env.write(REG_DLL_KI, CLAMP_KI);
    settings = directed(ch, CLAMP_DEGREE, 0, 0.0);
    set_pilot(ch, settings, CLAMP_AMPLITUDE, CLAMP_NOISE);
    cfg[ch].spacing = CLAMP_SPACING;
    cfg[ch].nco_freq = 0;
    program_channel(ch);
    model.chan[ch].trace = 1;
    model.chan[ch].trace_log.delete();
    start_phase(ch, CLAMP_START, channelizer.code_phase(ch, longint'(CLAMP_START)), command);
    if (command.error || model.chan[ch].state != ST_STARTING) begin
      error($sformatf("loop clamp: ch %0d START_AT refused", ch));
    end
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch);
  endtask

  // Rate of the ramp from segment 16 on
  static function real ramp_rate(int unsigned segment);
    if (segment < RAMP_FROM) return 0.0;
    return real'(segment - RAMP_FROM + 1) * RAMP_STEP;
  endfunction

  function bit running(int ch);
    return model.chan[ch].state == ST_STARTING || model.chan[ch].state == ST_PULLIN
        || model.chan[ch].state == ST_TRACK;
  endfunction

  function bit rate_clamped(int ch);
    return model.chan[ch].trace_log.size() > 0 && model.chan[ch].trace_log[$].rate >= RATE_LIMIT;
  endfunction

  function bit out_of_time(longint unsigned deadline);
    return env.cycles > deadline || (env.sb.errors > 0 && !keep_going);
  endfunction

  function void show_clamp(int ch, string what);
    seg_trace_t entry;
    $display("%s: ch %0d first clamp applied marks segment %0d on clock %0d, %0d clamps applied, state %0d at segment %0d",
             what, ch, model.chan[ch].run_clamp_first, model.chan[ch].run_clamp_clock,
             model.chan[ch].run_clamps, model.chan[ch].state, model.chan[ch].segment);
    foreach (model.chan[ch].trace_log[k]) begin
      entry = model.chan[ch].trace_log[k];
      if (entry.segment % 100 == 0 || entry.rate >= RATE_LIMIT) begin
        $display("%s: segment %0d I %0.6f r %0.6f D %0.4f P %0.0f lock %0d", what, entry.segment,
                 entry.integrator, entry.rate, entry.disc, entry.mag_prompt, entry.lock_count);
      end
    end
  endfunction

  // Event of the run with bit [96] set by the design and, as a certain
  // prediction, by the model
  function void check_clamp_event(int ch, event_e code, int position, string what);
    glj_top_record rec;
    if (position < 0) begin
      error($sformatf("%s: ch %0d has no event %0d", what, ch, code));
      return;
    end
    rec = logged(ch, position);
    $display("%s: %s", what, rec.describe());
    if (!model.chan[ch].run_clamp) begin
      error($sformatf("%s: ch %0d model applied no clamp in the run", what, ch));
    end
    if (env.sb.clamp_per_ch[ch] == 0) begin
      error($sformatf("%s: ch %0d no event matched with the run clamp certain in the model", what,
                      ch));
    end
    if (!rec.run_clamp) begin
      error($sformatf("%s: ch %0d %s, run clamp expected", what, ch, rec.describe()));
    end
    if (position != env.rec_log[ch].size() - 1) begin
      error($sformatf("%s: ch %0d %s after the event", what, ch, logged(ch, position + 1).describe()
            ));
    end
  endfunction

  // ==========================================================================
  // loop_clamp_lost
  // ==========================================================================

  // Pull-in that can never reach LOCK_TRACK. The ramp takes the DLL rate to
  // its clamp, turns back at the same slope to 0.121 sample per chip and is
  // held there until the pull-in limit ends the run.
  task loop_clamp_lost();
    int ch;
    bit turned;
    int unsigned turn_segment;
    int unsigned segment;
    real turn_rate;
    real rate;
    longint unsigned deadline;
    ch = CLAMP_CHANNEL % num_channels;
    clamp_start(ch, CLAMP_LOCK_TRACK, CLAMP_PULLIN_LIMIT);
    deadline = env.cycles + CLAMP_BUDGET;

    turned = 0;
    turn_segment = 0;
    turn_rate = 0.0;
    while (running(ch) && !out_of_time(deadline)) begin
      env.wait_cycles(SEGMENT_LENGTH);
      segment = model.chan[ch].segment;
      if (!turned && rate_clamped(ch)) begin
        turned = 1;
        turn_segment = segment;
        turn_rate = ramp_rate(segment);
        $display("loop_clamp_lost: rate clamped by segment %0d, I %0.6f", segment - 1,
                 model.chan[ch].trace_log[$].integrator);
      end
      if (turned) begin
        rate = turn_rate - real'(segment - turn_segment) * RAMP_STEP;
        if (rate < RATE_BACK) rate = RATE_BACK;
      end else begin
        rate = ramp_rate(segment);
      end
      set_doppler(ch, doppler_for(rate));
    end
    drain(SETTLE_CLOCKS);
    check_dropped();
    show_clamp(ch, "loop_clamp_lost");

    if (!turned) error($sformatf("loop_clamp_lost: ch %0d rate never clamped", ch));
    if (model.chan[ch].state != ST_LOST) begin
      error($sformatf("loop_clamp_lost: ch %0d in state %0d at the end", ch, model.chan[ch].state));
    end
    if (env.sb.track_per_ch[ch] != 0) begin
      error($sformatf("loop_clamp_lost: ch %0d has %0d track records", ch, env.sb.track_per_ch[ch]));
    end
    check_clamp_event(ch, EV_LOCK_LOST, find_logged(ch, 0, KIND_EVENT, EV_LOCK_LOST),
                      "loop_clamp_lost");
    check_state(ch, ST_LOST, "loop_clamp_lost");
  endtask

  // ==========================================================================
  // loop_clamp_stop
  // ==========================================================================

  // The same ramp, stopped in pull-in some segments after the first clamp
  // was applied, so the STOP lies well clear of the model's window
  task loop_clamp_stop();
    int ch;
    int unsigned segment;
    longint unsigned deadline;
    glj_apb_req command;
    ch = CLAMP_CHANNEL % num_channels;
    clamp_start(ch, CLAMP_LOCK_TRACK, STOP_PULLIN_LIMIT);
    deadline = env.cycles + CLAMP_BUDGET;

    while (running(ch) && !out_of_time(deadline)) begin
      env.wait_cycles(SEGMENT_LENGTH);
      segment = model.chan[ch].segment;
      if (model.chan[ch].run_clamp && longint'(segment) >= model.chan[ch].run_clamp_first
          + longint'(STOP_AFTER)) begin
        break;
      end
      set_doppler(ch, doppler_for(ramp_rate(segment)));
    end
    if (model.chan[ch].state != ST_PULLIN || !model.chan[ch].run_clamp) begin
      error($sformatf("loop_clamp_stop: ch %0d in state %0d, run clamp %0d, before the STOP", ch,
                      model.chan[ch].state, model.chan[ch].run_clamp));
    end
    stop_now(ch, command);
    $display("loop_clamp_stop: STOP on clock %0d, %0d clocks after the first clamp applied",
             command.done_cycle, command.done_cycle - model.chan[ch].run_clamp_clock);
    drain(SETTLE_CLOCKS);
    check_dropped();
    show_clamp(ch, "loop_clamp_stop");
    check_clamp_event(ch, EV_STOPPED, find_logged(ch, 0, KIND_EVENT, EV_STOPPED),
                      "loop_clamp_stop");
    if (find_logged(ch, 0, KIND_EVENT, EV_STOPPED) >= 0) begin
      check_stopped(ch, find_logged(ch, 0, KIND_EVENT, EV_STOPPED), command, "loop_clamp_stop");
    end
    check_state(ch, ST_IDLE, "loop_clamp_stop");
  endtask

  // ==========================================================================
  // loop_clamp_track
  // ==========================================================================

  // Track from segment 0 with INTERVAL_N 150. The ramp is held at 0.122
  // sample per chip until an interval begins and then resumes, so the rate
  // clamps and the code slips off within that interval. The loss ends the
  // interval early, no track record carries the mark, and only the event
  // reports the clamp.
  task loop_clamp_track();
    int ch;
    bit held;
    bit resumed;
    int unsigned segment;
    int unsigned resume_segment;
    longint interval_first;
    longint lost_segment;
    real rate;
    longint unsigned deadline;
    glj_top_record rec;
    int position;
    ch = CLAMP_CHANNEL % num_channels;
    clamp_start(ch, TRACK_LOCK_TRACK, CLAMP_PULLIN_LIMIT);
    deadline = env.cycles + CLAMP_BUDGET;

    held = 0;
    resumed = 0;
    resume_segment = 0;
    while (running(ch) && !out_of_time(deadline)) begin
      env.wait_cycles(SEGMENT_LENGTH);
      segment = model.chan[ch].segment;
      rate = ramp_rate(segment);
      if (!held && rate >= TRACK_HOLD_RATE) held = 1;
      if (held && !resumed && model.chan[ch].state == ST_TRACK
          && (longint'(segment) - model.chan[ch].track_first) % longint'(RST_INTERVAL_N) == 0) begin
        resumed = 1;
        resume_segment = segment;
        $display("loop_clamp_track: ramp resumed at segment %0d", segment);
      end
      if (resumed) rate = TRACK_HOLD_RATE + real'(segment - resume_segment + 1) * RAMP_STEP;
      else if (held) rate = TRACK_HOLD_RATE;
      set_doppler(ch, doppler_for(rate));
    end
    drain(SETTLE_CLOCKS);
    check_dropped();
    show_clamp(ch, "loop_clamp_track");

    position = find_logged(ch, 0, KIND_EVENT, EV_LOCK_LOST);
    check_clamp_event(ch, EV_LOCK_LOST, position, "loop_clamp_track");
    if (position < 0) return;
    rec = logged(ch, position);

    // The stimulus must have put the first clamp in the interval that the loss cut short
    lost_segment = longint'(rec.segment);
    interval_first = model.chan[ch].track_first + (lost_segment - model.chan[ch].track_first)
        / longint'(RST_INTERVAL_N) * longint'(RST_INTERVAL_N);
    if (model.chan[ch].run_clamp_first < interval_first) begin
      error($sformatf("loop_clamp_track: ch %0d first clamp marks segment %0d, last interval from %0d",
                      ch, model.chan[ch].run_clamp_first, interval_first));
    end
    foreach (env.rec_log[ch][k]) begin
      if (kind_of(ch, k) == KIND_TRACK && logged(ch, k).sat) begin
        error($sformatf("loop_clamp_track: ch %0d %s carries a saturation", ch,
                        logged(ch, k).describe()));
      end
    end
    if (env.sb.track_per_ch[ch] == 0) begin
      error($sformatf("loop_clamp_track: ch %0d has no track record", ch));
    end
    $display("loop_clamp_track: %0d track records, last interval from segment %0d, lost at %0d",
             env.sb.track_per_ch[ch], interval_first, lost_segment);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  virtual task run(string name);
    if (name != "loop_clamp_lost" && name != "loop_clamp_stop" && name != "loop_clamp_track") begin
      super.run(name);
      return;
    end
    if (!polys.load(POLY_FILE)) begin
      error($sformatf("cannot read %s", POLY_FILE));
      return;
    end
    case (name)
      "loop_clamp_lost": loop_clamp_lost();
      "loop_clamp_stop": loop_clamp_stop();
      default: loop_clamp_track();
    endcase
  endtask
endclass
