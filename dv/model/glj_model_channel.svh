// ============================================================================
// glj_model_channel.svh
// Tracking model of one channel
// ============================================================================

class glj_model_channel;
  int ch;
  bit fll_en;
  state_e state;
  int unsigned gen;
  int unsigned next_index;
  int unsigned lock_count;
  bit irq_start_refused;
  bit irq_lock_lost;
  bit lost_irq_before;
  bit irq_acq_done;
  bit irq_acq_failed;
  bit irq_capture_aborted;

  // Arm window in samples of the channel, covers the jump and the head latency
  int unsigned arm_window;
  bit armed;
  bit arm_refuse;
  bit arm_ambiguous;

  // Start sample reached while the arm may not have been in place. The
  // samples from the start on wait here until the design's event says
  // whether the channel started.
  bit arm_pending;
  cplx_t pending_samples[$];

  chan_cfg_t cfg;
  loop_cfg_t loop;
  glj_model_code code;
  glj_model_agc agc;
  glj_exp_record records[$];

  bit trace;
  seg_trace_t trace_log[$];

  // Chips in double precision, exact angle and magnitudes rounded to nearest
  // instead of the CORDIC, for the self-test of the loops on clean input
  bit exact_angles;

  // ==========================================================================
  // Acquisition state
  // ==========================================================================

  localparam int RING_BITS = 19;
  localparam int RING_SIZE = 1 << RING_BITS;
  localparam int GAIN_HISTORY = 4096;

  // Every sample of the channel since the first acquisition, by index
  // Bound of the start latency, as for the arm of START_AT
  localparam int ORIGIN_LAG = 70;
  localparam int GAIN_MARGIN = 16;
  localparam int unsigned HALF_RANGE = 32'h8000_0000;
  int ring_i[];
  int ring_q[];
  int unsigned ring_clock[];
  int unsigned ring_start;

  // Clock of the model, for the transfer clocks of the ring
  static longint unsigned clock_now;

  // Window and retry settings of the run, whether a loss re-acquires and
  // the loop configuration that the re-acquisition loads
  int unsigned acq_window;
  int unsigned acq_offset;
  bit reacquire;
  loop_cfg_t reacquire_loop;

  // S_A is taken from the design's started event, which names the sample
  bit acq_origin_known;
  bit acq_origin_check;
  int unsigned acq_origin;
  int unsigned acq_command_index;
  int unsigned acq_attempt;
  longint unsigned attempt_clock;
  int unsigned last_capture;
  bit last_capture_valid;
  int unsigned acq_records;

  // Next index of the channel at every gain word taken
  int unsigned gain_taken[$];

  // Margin reports for decisions taken close to a threshold
  int unsigned close_calls;
  string close_call_log[$];
  int unsigned run_close_calls;

  // Status values that a read may still see
  int unsigned status_last;
  status_step_t status_steps[$];

  // ==========================================================================
  // Run state
  // ==========================================================================

  int unsigned start_index;
  longint rel;
  glj_model_chip chips;
  int unsigned nco_phase;
  real fll_now;
  real fll_used;
  longint spacing_offset;
  longint chip_time_next;
  longint chip_count;

  // Segment accumulation
  cplx_t acc_early;
  cplx_t acc_prompt;
  cplx_t acc_late;
  real mid_time;
  int unsigned mid_chip;
  real input_peak;

  // Segment path
  int unsigned segment;
  real last_angle;
  real unwrap_a;
  real unwrap_w;
  real dll_integrator;
  longint fll_drift;
  longint fll_value;
  real rate_table[longint];
  real fll_table[longint];
  real rate_now;

  // Saturation marks by segment, 1 when certain and 0 when the design's
  // term may lie on the other side of its limit
  bit sat_mark[longint];
  bit pullin_mark;
  bit pullin_open;

  // Bound of the design's DLL integrator against the model's, as a number
  // of segments of the discriminator's tolerance. The loop pulls the two
  // together, so the difference does not grow with the run. Once the
  // model's clamped excess has passed the bound the design's integrator is
  // at the limit too, and the two stay equal while it is held there.
  localparam real DLL_DOUBT_SEGMENTS = 64.0;
  real dll_excess;
  bit dll_pinned;

  // Run clamp: an update of the run that clamped I, r, R or C has been
  // applied. An applied open mark leaves the flag undecided unless a certain
  // one has been applied as well.
  bit run_clamp;
  bit run_clamp_open;
  longint unsigned run_clamp_clock;
  longint run_clamp_first;
  int unsigned run_clamps;

  // The model applies an update on the transfer of its sample, the design
  // after the head and the interpolator update stage. A STOP within this
  // many clocks of the first clamp applied leaves the stopped event's bit open.
  localparam longint unsigned STOP_CLAMP_WINDOW = 32;

  // Bound of the design's FLL correction against the model's
  int unsigned spread_sources;
  glj_model_spread spread_drift;
  glj_model_spread spread_value;
  glj_model_spread spread_now;
  glj_model_spread spread_interval;
  glj_model_spread spread_table[longint];

  // Track bookkeeping
  bit track_decided;
  longint track_first;
  real interval_fll;
  real interval_peak;
  bit interval_mark;
  bit interval_open;
  real seg_phase[$];
  real seg_prompt[$];
  real seg_coherent[$];
  real seg_power[$];
  real seg_time[$];
  int unsigned seg_chip[$];
  int unsigned seg_last_index[$];

  function new(int channel, bit fll_enable);
    ch = channel;
    fll_en = fll_enable;
    exact_angles = 0;
    code = new();
    chips = new();
    agc = new(channel);
    arm_window = 96;
    reset();
  endfunction

  function void reset();
    state = ST_IDLE;
    gen = 0;
    next_index = 0;
    lock_count = 0;
    armed = 0;
    arm_pending = 0;
    pending_samples.delete();
    irq_start_refused = 0;
    irq_lock_lost = 0;
    lost_irq_before = 0;
    irq_acq_done = 0;
    irq_acq_failed = 0;
    irq_capture_aborted = 0;
    acq_origin_known = 0;
    acq_attempt = 0;
    acq_records = 0;
    ring_i.delete();
    ring_q.delete();
    ring_clock.delete();
    gain_taken.delete();
    agc.disable_loop();
    agc.irq_saturation = 0;
    records.delete();
    run_close_calls = close_calls;
    clear_run_clamp();
    status_restart();
  endfunction

  // ==========================================================================
  // Status word
  // ==========================================================================

  function int unsigned status_word();
    return (32'(state) & 32'h7) | ((gen & 32'hF) << 4) | ((lock_count & 32'hFF) << 8);
  endfunction

  // Lock count only while running, because its value in idle and lost is open
  function int unsigned status_mask();
    if (close_calls != run_close_calls) begin
      return (state == ST_IDLE || state == ST_LOST) ? STATUS_MASK_STATE_GEN : STATUS_MASK_GEN;
    end
    if (state == ST_PULLIN || state == ST_TRACK) return STATUS_MASK_STATE_GEN | STATUS_MASK_LOCK;
    return STATUS_MASK_STATE_GEN;
  endfunction

  // A command changes the status on the clock of its write
  function void status_restart();
    status_steps.delete();
    status_last = status_word();
  endfunction

  // A sample changes it once the design has processed the sample
  function void status_follow();
    status_step_t step;
    if (status_word() != status_last) begin
      step.index = next_index;
      step.word  = status_last;
      step.mask  = status_mask();
      status_steps.push_back(step);
      status_last = status_word();
    end
    while (status_steps.size() > 0 && next_index - status_steps[0].index > STATUS_WINDOW) begin
      void'(status_steps.pop_front());
    end
    if (status_steps.size() > STATUS_ALTERNATIVES) void'(status_steps.pop_front());
  endfunction

  // ==========================================================================
  // Commands
  // ==========================================================================

  function void start_at(chan_cfg_t chan_cfg, loop_cfg_t loop_cfg);
    int unsigned distance;
    cfg = chan_cfg;
    loop = loop_cfg;
    acq_offset = cfg.start_chip;
    gen = (gen + 1) % 16;
    state = ST_STARTING;
    armed = 1;
    arm_pending = 0;
    pending_samples.delete();
    distance = cfg.start_index - next_index;
    arm_refuse = distance >= 32'h8000_0000;
    arm_ambiguous = !arm_refuse && distance < arm_window;
    clear_run_clamp();
    status_restart();
  endfunction

  function void stop();
    glj_exp_record rec;
    rec = new_event(EV_STOPPED, next_index, 0);
    rec.index_care = 0;
    if (state == ST_PULLIN || state == ST_TRACK) stop_clamp(rec);
    records.push_back(rec);
    gen = (gen + 1) % 16;
    state = ST_IDLE;
    lock_count = 0;
    armed = 0;
    arm_pending = 0;
    pending_samples.delete();
    acq_origin_known = 0;
    status_restart();
  endfunction

  function void note_close_call(string text);
    close_calls++;
    close_call_log.push_back($sformatf("ch %0d gen %0d: %s", ch, gen, text));
  endfunction

  // ==========================================================================
  // Acquisition
  // ==========================================================================

  function void start_acq(chan_cfg_t chan_cfg, loop_cfg_t loop_cfg, int unsigned window);
    cfg = chan_cfg;
    loop = loop_cfg;
    acq_window = window;
    acq_offset = cfg.start_chip;
    acquire(1);
  endfunction

  // Entry to acquire, by command or as a re-acquisition after a loss
  function void acquire(bit by_command);
    glj_exp_record rec;
    if (ring_i.size() == 0) begin
      ring_i = new[RING_SIZE];
      ring_q = new[RING_SIZE];
      ring_clock = new[RING_SIZE];
      ring_start = next_index;
    end
    cfg.start_chip = acq_offset;
    if (!by_command) loop = reacquire_loop;
    gen = (gen + 1) % 16;
    state = ST_ACQUIRE;
    lock_count = 0;
    armed = 0;
    arm_pending = 0;
    pending_samples.delete();
    acq_origin_known = 0;
    acq_origin_check = by_command;
    acq_command_index = next_index;
    acq_attempt = 0;
    attempt_clock = clock_now;
    last_capture_valid = 0;
    run_close_calls = close_calls;
    clear_run_clamp();
    rec = new_event(EV_STARTED, next_index, 0);
    rec.index_care = 0;
    records.push_back(rec);
    status_restart();
  endfunction

  // S_A as the design's started event gives it
  function string set_origin(int unsigned index);
    acq_origin_known = 1;
    acq_origin = index;
    if (acq_origin_check && index + 1 - acq_command_index > ORIGIN_LAG + 1) begin
      return $sformatf("acquisition starts at index %0d, command at index %0d", index,
                       acq_command_index);
    end
    if (!sample_kept(index) && index != next_index) begin
      return $sformatf("acquisition starts at index %0d, next index %0d", index, next_index);
    end
    return "";
  endfunction

  function bit sample_kept(int unsigned index);
    if (ring_i.size() == 0) return 0;
    return index - ring_start < next_index - ring_start && next_index - index <= RING_SIZE;
  endfunction

  function void gain_word_taken(int unsigned index);
    gain_taken.push_back(index);
    if (gain_taken.size() > GAIN_HISTORY) void'(gain_taken.pop_front());
  endfunction

  // Gain word taken during the capture, and whether that is certain
  function void gain_during(int unsigned capture_index, output bit seen, output bit care);
    int offset;
    bit border;
    seen   = 0;
    border = 0;
    foreach (gain_taken[k]) begin
      offset = int'(gain_taken[k] - capture_index);
      if (offset > GAIN_MARGIN && offset < CAPTURE_SAMPLES - GAIN_MARGIN) seen = 1;
      else if (offset > -GAIN_MARGIN && offset < CAPTURE_SAMPLES + GAIN_MARGIN) border = 1;
    end
    care = seen || !border;
  endfunction

  // Clock on which a kept sample was transferred
  function int unsigned sample_clock(int unsigned index);
    return ring_clock[index[RING_BITS-1:0]];
  endfunction

  // Whether ACQ_TIMEOUT clocks passed without a transfer of the channel at
  // some point from a clock until now
  function bit silent_since(longint unsigned from, int unsigned timeout);
    int unsigned index;
    int unsigned later;
    later = 32'(clock_now);
    index = next_index;
    while (sample_kept(index - 1) && sample_clock(index - 1) - 32'(from) < HALF_RANGE) begin
      if (later - sample_clock(index - 1) > timeout) return 1;
      later = sample_clock(index - 1);
      index--;
    end
    return later - 32'(from) > timeout;
  endfunction

  // Expected record of the attempt whose capture the design started at S0.
  // The clock on which a capture begins depends on the other channels, so
  // S0 is taken from the record. From S0 on the timeout follows the
  // transfer clocks of the capture's samples: the capture is aborted after
  // the first sample that is followed by more than ACQ_TIMEOUT clocks
  // without one.
  function glj_exp_record acq_expect(acq_seen_t seen, acq_cfg_t acq_cfg, output string problem);
    glj_exp_record rec;
    glj_model_acq  search;
    int unsigned   capture;
    int unsigned   at;
    int unsigned   timeout;
    int unsigned   cut;
    problem = "";
    capture = seen.capture_index;
    timeout = acq_cfg.timeout;
    rec = new_event(EV_STARTED, capture, 0);
    rec.kind = KIND_ACQ;
    rec.attempt = acq_attempt;
    rec.capture_index = capture;
    rec.half_chip = (capture - acq_origin) % (2 * cfg.period);
    rec.acq_aborted = 0;
    rec.acq_detected = 0;
    gain_during(capture, rec.gain_change, rec.gain_change_care);
    rec.search = null;
    if (!acq_origin_known) begin
      problem = "acquisition record before its started event";
      return rec;
    end

    // Aborted before the first sample, which leaves S0 and h0 zero
    if (seen.aborted && capture == 0 && capture - acq_origin >= HALF_RANGE) begin
      rec.half_chip = 0;
      rec.acq_aborted = 1;
      rec.gain_change_care = 0;
      if (timeout == 0 || !silent_since(attempt_clock, timeout)) begin
        problem = $sformatf(
            "capture aborted before its first sample, but the channel never went %0d clocks without one",
            timeout);
      end
      return rec;
    end

    if (capture - acq_origin >= HALF_RANGE) problem = "capture before the start index";
    else if (last_capture_valid && capture - last_capture < CAPTURE_SAMPLES) begin
      problem = $sformatf("capture at %0d overlaps the previous one at %0d", capture, last_capture);
    end
    if (problem != "") return rec;

    // Timeout over the capture
    if (!sample_kept(capture)) begin
      problem = $sformatf("capture sample %0d not held by the model", capture);
      return rec;
    end
    cut = CAPTURE_SAMPLES;
    for (int m = 1; m < CAPTURE_SAMPLES && cut == CAPTURE_SAMPLES; m++) begin
      at = capture + 32'(m);
      if (!sample_kept(at)) begin
        if (timeout != 0 && 32'(clock_now) - sample_clock(at - 1) > timeout) cut = m;
        else begin
          problem = $sformatf("record after %0d samples of the capture, last one %0d clocks ago",
                              m, 32'(clock_now) - sample_clock(at - 1));
          return rec;
        end
      end else if (timeout != 0 && sample_clock(at) - sample_clock(at - 1) > timeout) begin
        cut = m;
      end
    end
    if (cut < CAPTURE_SAMPLES) begin
      rec.acq_aborted = 1;
      return rec;
    end

    search = new();
    search.period = cfg.period;
    search.window = acq_window;
    search.offset = acq_offset;
    search.start_index = acq_origin;
    search.capture_index = capture;
    search.half_chip = rec.half_chip;
    search.shift = glj_model_acq::shift_of(int'(acq_cfg.setpoint));
    search.threshold = acq_cfg.threshold;
    search.nco_freq = cfg.nco_freq;
    for (int m = 0; m < CAPTURE_SAMPLES; m++) begin
      at = capture + 32'(m);
      search.raw_i[m] = ring_i[at[RING_BITS-1:0]];
      search.raw_q[m] = ring_q[at[RING_BITS-1:0]];
    end
    code.configure(cfg);
    search.run(code);
    rec.search = search;
    return rec;
  endfunction

  // Outcome of the attempt as the design reported it
  function void acq_outcome(acq_seen_t seen, acq_cfg_t acq_cfg);
    acq_records++;
    attempt_clock = clock_now;
    last_capture = seen.capture_index;
    last_capture_valid = !seen.aborted;
    if (seen.detected && !seen.aborted) begin
      irq_acq_done = 1;
      handoff(seen.capture_index, seen.position[0]);
      return;
    end
    if (seen.aborted) irq_capture_aborted = 1;
    if (acq_attempt < acq_cfg.retries) begin
      acq_attempt++;
      return;
    end
    gen = (gen + 1) % 16;
    state = ST_LOST;
    irq_acq_failed = 1;
    status_restart();
    if (reacquire) acquire(0);
  endfunction

  // Start as by START_AT at S = S0 + L_H(W) and the peak's phase carried to S
  function void handoff(int unsigned capture, int unsigned position);
    longint unsigned lead;
    int unsigned quarter;
    int unsigned index_now;
    lead = longint'(glj_model_acq::handoff_lead(acq_window));
    quarter = 32'((longint'(position) + 2 * lead) % (4 * longint'(cfg.period)));
    cfg.start_index = capture + 32'(lead);
    cfg.start_chip = quarter / 4;
    cfg.start_frac = (quarter % 4) * FRAC_UNIT;
    state = ST_STARTING;
    armed = 1;
    arm_refuse = 0;
    arm_ambiguous = 0;
    status_restart();

    // Start index already passed in the model: run the kept samples from it
    if (next_index - cfg.start_index - 1 < 32'h8000_0000) begin
      index_now  = next_index;
      next_index = cfg.start_index + 1;
      begin_run();
      for (int unsigned index = cfg.start_index; index != index_now; index++) begin
        next_index = index + 1;
        if (state == ST_PULLIN || state == ST_TRACK) begin
          run_sample(c_make(real'(ring_i[index[RING_BITS-1:0]]), real'(ring_q[index[RING_BITS-1:0]])
                     ));
        end
      end
      next_index = index_now;
      status_restart();
    end
  endfunction

  // ==========================================================================
  // Records
  // ==========================================================================

  function glj_exp_record new_event(event_e code_value, int unsigned index, int unsigned seg);
    glj_exp_record rec;
    rec = new();
    rec.kind = KIND_EVENT;
    rec.ch = ch;
    rec.gen = int'(gen);
    rec.event_code = code_value;
    rec.index = index;
    rec.index_care = 1;
    rec.index_time = 0.5;
    rec.segment = seg;
    rec.segment_care = 0;
    rec.made_at = next_index;
    rec.made_clock = clock_now;
    rec.run_clamp = 0;
    rec.run_clamp_care = 1;
    return rec;
  endfunction

  // ==========================================================================
  // Run clamp
  // ==========================================================================

  function void clear_run_clamp();
    run_clamp = 0;
    run_clamp_open = 0;
    run_clamp_clock = 0;
    run_clamp_first = -1;
    run_clamps = 0;
  endfunction

  // Updates that take effect from a segment, applied on the chip before it
  function void apply_marks(longint marked);
    if (!sat_mark.exists(marked)) return;
    if (!sat_mark[marked]) begin
      run_clamp_open = 1;
      return;
    end
    if (!run_clamp) begin
      run_clamp_clock = clock_now;
      run_clamp_first = marked;
    end
    run_clamp = 1;
    run_clamps++;
  endfunction

  function void stop_clamp(glj_exp_record rec);
    rec.run_clamp = run_clamp;
    if (run_clamp) rec.run_clamp_care = rec.made_clock - run_clamp_clock >= STOP_CLAMP_WINDOW;
    else rec.run_clamp_care = !run_clamp_open;
  endfunction

  // ==========================================================================
  // Samples
  // ==========================================================================

  function void sample (int i, int q, agc_cfg_t agc_cfg);
    int unsigned index;
    index = next_index;
    next_index++;
    agc.sample(index, i, q, agc_cfg);
    if (ring_i.size() != 0) begin
      ring_i[index[RING_BITS-1:0]] = i;
      ring_q[index[RING_BITS-1:0]] = q;
      ring_clock[index[RING_BITS-1:0]] = 32'(clock_now);
    end

    if (state == ST_STARTING && armed) begin
      if (arm_refuse) begin
        refuse();
      end else if (index == cfg.start_index && arm_ambiguous) begin
        armed = 0;
        arm_pending = 1;
      end else if (index == cfg.start_index) begin
        begin_run();
      end
    end

    if (arm_pending) begin
      pending_samples.push_back(c_make(real'(i), real'(q)));
    end else if (state == ST_PULLIN || state == ST_TRACK) begin
      run_sample(c_make(real'(i), real'(q)));
    end
    status_follow();
  endfunction

  // Outcome of an arm that may have come after its start sample, as the
  // design reported it
  function void resolve_arm(bit started);
    int unsigned index_now;
    if (!arm_pending) return;
    arm_pending = 0;
    if (!started) begin
      refuse();
      pending_samples.delete();
      status_restart();
      return;
    end
    index_now  = next_index;
    next_index = cfg.start_index + 1;
    begin_run();
    foreach (pending_samples[k]) begin
      next_index = cfg.start_index + 32'(k) + 1;
      if (state == ST_PULLIN || state == ST_TRACK) run_sample(pending_samples[k]);
    end
    next_index = index_now;
    pending_samples.delete();
    status_restart();
  endfunction

  function void refuse();
    glj_exp_record rec;
    rec = new_event(EV_START_REFUSED, cfg.start_index, 0);
    records.push_back(rec);
    armed = 0;
    state = ST_IDLE;
    irq_start_refused = 1;
  endfunction

  function void begin_run();
    glj_exp_record rec;
    int unsigned first_chip;

    armed = 0;
    state = ST_PULLIN;
    run_close_calls = close_calls;
    start_index = cfg.start_index;
    rec = new_event(EV_STARTED, start_index, 0);
    rec.made_at = start_index;
    records.push_back(rec);

    // First chip and its centre
    first_chip = cfg.start_chip + ((cfg.start_frac != 0) ? 1 : 0);
    chip_time_next = (((cfg.start_frac != 0) ? (64'sd1 <<< START_FRAC_BITS) : 64'sd0) -
                      longint'(cfg.start_frac)) <<< (CHIP_TIME_BITS - START_FRAC_BITS + 1);
    code.configure(cfg);
    code.jump(first_chip);

    chips.restart();
    chips.exact = exact_angles;
    rel = 0;
    nco_phase = 0;
    fll_now = 0.0;
    spacing_offset = longint'(cfg.spacing) <<< SPACING_SHIFT;
    chip_count = 0;
    clear_segment();

    segment = 0;
    lock_count = 0;
    last_angle = 0.0;
    unwrap_a = 0.0;
    unwrap_w = 0.0;
    dll_integrator = 0.0;
    fll_drift = 0;
    fll_value = 0;
    rate_table.delete();
    fll_table.delete();
    rate_now = 0.0;
    sat_mark.delete();
    pullin_mark = 0;
    pullin_open = 0;
    dll_excess = 0.0;
    dll_pinned = 0;
    clear_run_clamp();
    track_decided = 0;
    track_first = 0;
    clear_interval();

    spread_sources = 0;
    spread_drift = new();
    spread_value = new();
    spread_now = new();
    spread_interval = new();
    spread_table.delete();
  endfunction

  function void clear_segment();
    acc_early  = c_make(0.0, 0.0);
    acc_prompt = c_make(0.0, 0.0);
    acc_late   = c_make(0.0, 0.0);
    input_peak = 0.0;
  endfunction

  function void clear_interval();
    seg_phase.delete();
    seg_prompt.delete();
    seg_coherent.delete();
    seg_power.delete();
    seg_time.delete();
    seg_chip.delete();
    seg_last_index.delete();
    interval_peak = 0.0;
    interval_mark = 0;
    interval_open = 0;
  endfunction

  // ==========================================================================
  // Per-sample run
  // ==========================================================================

  function void run_sample(cplx_t x);
    longint due;
    chips.push(int'(x.re), int'(x.im));
    rel++;
    if (abs_real(x.re) > input_peak) input_peak = abs_real(x.re);
    if (abs_real(x.im) > input_peak) input_peak = abs_real(x.im);

    // Chip due on this sample
    due = cordic_floor(chip_time_next, CHIP_TIME_BITS) + longint'(EVAL_DELAY);
    fll_used = fll_now;
    if (due < rel - 1) begin
      $error("model ch %0d: chip at %f missed on sample %0d", ch, chip_time(chip_time_next),
             rel - 1);
    end
    if (due == rel - 1) begin
      chip(rel - 1);
    end

    // NCO advance after the sample
    if (state == ST_PULLIN || state == ST_TRACK) begin
      nco_phase += 32'(cfg.nco_freq) + 32'(longint'(fll_used));
    end
  endfunction

  function void chip(longint sample_rel);
    cplx_t pilot;
    cplx_t early;
    cplx_t prompt;
    cplx_t late;
    int unsigned position;
    longint now;
    longint next_segment;

    now = chip_time_next;
    position = 32'(chip_count % longint'(SEGMENT_CHIPS));
    pilot = code.value();
    early = chips.value_at(2 * now - spacing_offset, nco_phase);
    prompt = chips.value_at(2 * now, nco_phase);
    late = chips.value_at(2 * now + spacing_offset, nco_phase);
    acc_early = c_add(acc_early, c_mul_conj(early, pilot));
    acc_prompt = c_add(acc_prompt, c_mul_conj(prompt, pilot));
    acc_late = c_add(acc_late, c_mul_conj(late, pilot));
    if (position == MIDDLE_CHIP) begin
      mid_time = real'(cordic_floor(now, CHIP_MID_DROP)) / PHASE_SCALE;
      mid_chip = code.chip;
    end
    code.step();
    chip_count++;

    if (position == SEGMENT_CHIPS - 1) begin
      segment_end(sample_rel, chip_time(now));
      if (!(state == ST_PULLIN || state == ST_TRACK)) return;
      if (fll_table.exists(longint'(segment) - 1)) begin
        fll_now = fll_table[longint'(segment)-1];
        spread_now = spread_table[longint'(segment)-1];
      end
    end

    // Next chip centre with the rate in force for it
    next_segment = chip_count / longint'(SEGMENT_CHIPS);
    if (rate_table.exists(next_segment)) rate_now = rate_table[next_segment];
    chip_time_next = now + 2 * CHIP_TIME_ONE + longint'(rate_now * real'(CHIP_TIME_ONE));
  endfunction

  // Chip time in samples from the start sample
  function real chip_time(longint units);
    return real'(units) / real'(CHIP_TIME_ONE);
  endfunction

  // ==========================================================================
  // Segment path
  // ==========================================================================

  function void segment_end(longint sample_rel, real time_last);
    cordic_t early;
    cordic_t prompt;
    cordic_t late;
    real mag_early;
    real mag_prompt;
    real mag_late;
    real angle;
    real pred;
    real residual;
    real phase;
    real disc;
    real rate;
    real err;
    bit good;
    bit in_track;
    glj_model_spread err_spread;
    longint seg;
    int unsigned last_index;
    glj_exp_record rec;

    seg = longint'(segment);
    last_index = start_index + 32'(sample_rel);
    if (exact_angles) begin
      mag_early = $floor(clamp(c_abs(acc_early) / MAG_UNIT, 0.0, MAG_MAX) + 0.5);
      mag_prompt = $floor(clamp(c_abs(acc_prompt) / MAG_UNIT, 0.0, MAG_MAX) + 0.5);
      mag_late = $floor(clamp(c_abs(acc_late) / MAG_UNIT, 0.0, MAG_MAX) + 0.5);
      angle = c_turns(acc_prompt);
    end else begin
      early = c_cordic(acc_early);
      prompt = c_cordic(acc_prompt);
      late = c_cordic(acc_late);
      mag_early = real'(early.magnitude);
      mag_prompt = real'(prompt.magnitude);
      mag_late = real'(late.magnitude);
      angle = cordic_turns(prompt.angle);
    end

    // Phase unwrap against the prediction
    pred = unwrap_a + unwrap_w;
    residual = wrap_turn(angle - pred);
    if (abs_real(residual) > 0.5 - 1.0e-4) begin
      note_close_call($sformatf("segment %0d unwrap residual %f", seg, residual));
    end
    phase = pred + residual;
    unwrap_a = pred + residual / 2.0;
    unwrap_w = unwrap_w + residual / 8.0;

    // Lock count
    good = mag_prompt >= real'(loop.lock_threshold);
    if (abs_real(mag_prompt - real'(loop.lock_threshold)) < mag_tolerance(mag_prompt)) begin
      note_close_call($sformatf("segment %0d prompt %f at threshold", seg, mag_prompt));
    end
    if (good) begin
      if (lock_count < loop.lock_max) lock_count++;
    end else if (lock_count > 0) begin
      lock_count--;
    end

    // DLL
    // Discriminator from the 16-bit magnitudes, DLL in its fixed point
    begin
      real disc_lsb;
      real disc_spread;
      real integrator_spread;
      real rate_raw;
      disc = (mag_late + mag_early > 0.0) ? (mag_late - mag_early) / (mag_late + mag_early) : 0.0;
      disc_lsb = (disc < 0.0) ? -$floor(-disc * 32768.0 + 0.5) : $floor(disc * 32768.0 + 0.5);
      disc_lsb = clamp(disc_lsb, -32768.0, 32767.0);
      disc_spread = 1.0;
      if (mag_late + mag_early > 0.0) begin
        disc_spread += 65536.0 * (mag_tolerance(mag_late) + mag_tolerance(mag_early))
            / (mag_late + mag_early);
      end
      integrator_spread = dll_pinned ? 0.0 :
          DLL_DOUBT_SEGMENTS * real'(loop.dll_ki) * disc_spread / 17592186044416.0;
      dll_clamp_integrator(seg + 2, real'(loop.dll_ki) * disc_lsb / 17592186044416.0,
                           real'(loop.dll_ki) * disc_spread / 17592186044416.0);
      rate_raw = ($floor(dll_integrator * 16777216.0) +
                  $floor(real'(loop.dll_kp) * disc_lsb / 4096.0)) / 16777216.0;
      mark_limit(seg + 2, rate_raw, RATE_LIMIT, integrator_spread +
                 (real'(loop.dll_kp) * disc_spread / 4096.0 + 2.0) / 16777216.0);
      rate = clamp(rate_raw, -RATE_LIMIT, RATE_LIMIT);
    end
    rate_table[seg+2] = rate;

    if (trace) begin
      seg_trace_t entry;
      entry.segment = 32'(seg);
      entry.last_index = last_index;
      entry.mag_early = mag_early;
      entry.mag_prompt = mag_prompt;
      entry.mag_late = mag_late;
      entry.angle = angle;
      entry.phase = phase;
      entry.disc = disc;
      entry.integrator = dll_integrator;
      entry.rate = rate;
      entry.fll = fll_now;
      entry.lock_count = lock_count;
      trace_log.push_back(entry);
    end

    in_track = track_decided && seg >= track_first;

    // Marks of pull-in segments carried to the first track segment
    if (sat_mark.exists(seg)) begin
      if (in_track) begin
        if (sat_mark[seg]) interval_mark = 1;
        else interval_open = 1;
      end else begin
        if (sat_mark[seg]) pullin_mark = 1;
        else pullin_open = 1;
      end
      sat_mark.delete(seg);
    end
    if (in_track && seg == track_first) begin
      if (pullin_mark) interval_mark = 1;
      if (pullin_open) interval_open = 1;
    end

    // FLL from the segment in pull-in, none from the segment after the track decision
    if (!track_decided) begin
      err = (seg == 0) ? 0.0 : wrap_turn(angle - last_angle) * NCO_PER_TURN_PER_SEGMENT;
      if (seg != 0 && abs_real(wrap_turn(angle - last_angle)) > 0.5 - 1.0e-4) begin
        note_close_call($sformatf("segment %0d frequency error at half a turn", seg));
      end
      if (fll_en) begin
        if (seg != 0) begin
          err_spread = new();
          err_spread.add_term(spread_sources++, PULLIN_ERROR_SPREAD);
          spread_update(loop.fll_kp_pullin, loop.fll_ki_pullin, err_spread);
        end
        fll_update(seg + 2, loop.fll_kp_pullin, loop.fll_ki_pullin, err);
        fll_table[seg+1] = real'(fll_value);
        spread_table[seg+1] = spread_value.copy();
      end
    end
    last_angle = angle;

    if (in_track) begin
      if ((seg - track_first) % longint'(loop.interval_n) == 0) begin
        interval_fll = fll_now;
        spread_interval = spread_now;
      end
      seg_phase.push_back(phase);
      seg_prompt.push_back(mag_prompt);
      seg_coherent.push_back(c_mul_conj(c_sub(acc_late, acc_early), acc_prompt).re);
      seg_power.push_back(c_norm(acc_prompt));
      seg_time.push_back(mid_time);
      seg_chip.push_back(mid_chip);
      seg_last_index.push_back(last_index);
      if (input_peak > interval_peak) interval_peak = input_peak;
      if (seg_phase.size() == loop.interval_n) begin
        // The interval that ends on the segment losing lock writes no record
        rec = interval_end(seg);
        if (lock_count != 0) records.push_back(rec);
        clear_interval();
      end
    end

    // Updates that take effect from the next segment are applied on this
    // segment's last chip, ahead of the lock decision
    apply_marks(seg + 1);

    // State changes
    if (!track_decided && lock_count >= loop.lock_track) begin
      track_decided = 1;
      track_first = seg + 2;
      state = ST_TRACK;
      rec = new_event(EV_TRACK, last_index, 32'(seg));
      rec.segment_care = 1;
      rec.index_time = time_last - $floor(time_last);
      records.push_back(rec);
    end else if (!track_decided && seg >= longint'(loop.pullin_limit)) begin
      enter_lost(last_index, seg, time_last);
    end else if (track_decided && lock_count == 0) begin
      enter_lost(last_index, seg, time_last);
    end

    segment++;
    clear_segment();
  endfunction

  function void enter_lost(int unsigned last_index, longint seg, real time_last);
    glj_exp_record rec;
    rec = new_event(EV_LOCK_LOST, last_index, 32'(seg));
    rec.segment_care = 1;
    rec.index_time = time_last - $floor(time_last);
    rec.run_clamp = run_clamp;
    rec.run_clamp_care = run_clamp || !run_clamp_open;
    records.push_back(rec);
    gen = (gen + 1) % 16;
    state = ST_LOST;
    lost_irq_before = irq_lock_lost;
    irq_lock_lost = 1;
    if (reacquire) acquire(0);
  endfunction

  // A STOP that reached the design ahead of the report of the segment that
  // the model had already taken to lost. The loss is withdrawn and the stop
  // ends the run that was still going, as section 12 of the specification
  // has STOP win over a segment in flight. Returns 1 when the records still
  // expected allow it.
  function bit overtake_loss();
    int lost_at;
    int stop_at;
    lost_at = -1;
    stop_at = -1;
    foreach (records[k]) begin
      if (records[k].kind != KIND_EVENT) continue;
      if (records[k].event_code == EV_LOCK_LOST) lost_at = k;
      else if (records[k].event_code == EV_STOPPED && lost_at >= 0 && stop_at < 0) stop_at = k;
    end
    if (lost_at < 0 || stop_at != lost_at + 1 || stop_at != records.size() - 1) return 0;
    if (state != ST_IDLE || reacquire) return 0;
    records[stop_at].gen = records[lost_at].gen;
    stop_clamp(records[stop_at]);
    records.delete(lost_at);
    gen = (gen + 15) % 16;
    irq_lock_lost = lost_irq_before;
    status_restart();
    return 1;
  endfunction

  // ==========================================================================
  // Interval measurement
  // ==========================================================================

  function glj_exp_record interval_end(longint seg);
    glj_exp_record rec;
    int n;
    int m;
    real sum_phase;
    real sum_weighted;
    real slope;
    real residual_freq;
    real sum_coherent;
    real sum_power;
    real rho;
    real quotient;
    bit quotient_limited;
    bit quotient_care;
    bit error_limited;
    bit error_care;
    real mean_time;
    real sum_mag;
    longint ref_floor;
    real phase_rec;
    real err;
    glj_model_spread err_spread;

    n = int'(loop.interval_n);
    m = n / 2;
    sum_phase = 0.0;
    sum_weighted = 0.0;
    sum_coherent = 0.0;
    sum_power = 0.0;
    mean_time = 0.0;
    sum_mag = 0.0;
    for (int j = 0; j < n; j++) begin
      sum_phase += seg_phase[j];
      sum_weighted += real'(j) * seg_phase[j];
      sum_coherent += seg_coherent[j];
      sum_power += seg_power[j];
      mean_time += seg_time[j] / real'(n);
      sum_mag += seg_prompt[j];
    end

    // Regression slope and residual frequency
    slope = (n > 1) ? 12.0 * (sum_weighted - real'(n - 1) / 2.0 * sum_phase)
        / (real'(n) * (real'(n) * real'(n) - 1.0)) : 0.0;
    residual_freq = slope * NCO_PER_TURN_PER_SEGMENT;

    // Coherent timing residual and code phase
    quotient = (sum_power > 0.0) ? sum_coherent / sum_power : 0.0;
    quotient_limited = abs_real(quotient) > QUOTIENT_LIMIT;
    quotient_care = abs_real(abs_real(quotient) - QUOTIENT_LIMIT) > QUOTIENT_MARGIN;
    quotient = clamp(quotient, -QUOTIENT_LIMIT, QUOTIENT_LIMIT);
    rho = real'(loop.disc_gain) / 4096.0 * quotient;
    ref_floor = longint'($floor(seg_time[m]));
    phase_rec = real'(seg_chip[m]) + 256.0 * (real'(n - 1) / 2.0 - real'(m))
        - (mean_time - real'(ref_floor)) / 2.0 - rho;

    rec = new();
    rec.kind = KIND_TRACK;
    rec.ch = ch;
    rec.gen = int'(gen);
    rec.made_at = next_index;
    rec.interval = 32'((seg - track_first) / longint'(loop.interval_n));
    rec.segments = loop.interval_n;
    rec.sat = interval_mark || quotient_limited;
    rec.sat_care = interval_peak < QUIET_LEVEL &&
        (interval_mark || (quotient_limited && quotient_care) || (!interval_open && quotient_care));
    rec.code_lock = lock_count > 0;
    rec.freq_lock = abs_real(residual_freq) < real'(loop.freq_lock_threshold);
    rec.freq_lock_care = abs_real(abs_real(residual_freq) - real'(loop.freq_lock_threshold)) >
        freq_tolerance(n) + spread_interval.bound();
    rec.prompt_mag = $floor(sum_mag / real'(n));
    rec.ref_index = start_index + 32'(ref_floor);
    rec.ref_time = seg_time[m] - real'(ref_floor);
    rec.freq = record_freq(cfg.nco_freq, interval_fll, residual_freq);
    rec.period = cfg.period;
    rec.code_phase = mod_real(phase_rec, real'(cfg.period));
    rec.rho = rho;
    rec.mean_offset = mean_time - real'(ref_floor);

    // Without the FLL the specification does not say whether F_N is limited
    if (!fll_en && abs_real(residual_freq) > FLL_TRACK_ERROR_LIMIT - freq_tolerance(n) - 1.0) begin
      rec.sat_care = 0;
    end

    // FLL from the interval
    if (fll_en) begin
      err = $floor(residual_freq + 0.5);
      error_limited = abs_real(err) > FLL_TRACK_ERROR_LIMIT;
      error_care = abs_real(abs_real(residual_freq) - FLL_TRACK_ERROR_LIMIT) >
          freq_tolerance(n) + 1.0;
      if (error_limited && error_care && interval_peak < QUIET_LEVEL) rec.sat_care = 1;
      else if (!error_care && !rec.sat) rec.sat_care = 0;
      if (error_limited) rec.sat = 1;
      err = clamp(err, -FLL_TRACK_ERROR_LIMIT, FLL_TRACK_ERROR_LIMIT);

      // The design's error is its residual, which differs by the correction in force
      err_spread = new();
      err_spread.add(spread_interval, -1.0);
      err_spread.add_term(spread_sources++, freq_tolerance(n) + 1.0);
      spread_update(loop.fll_kp_track, loop.fll_ki_track, err_spread);
      fll_update(seg + longint'(loop.interval_n) + 1, loop.fll_kp_track, loop.fll_ki_track, err);
      fll_table[seg+longint'(loop.interval_n)] = real'(fll_value);
      spread_table[seg+longint'(loop.interval_n)] = spread_value.copy();
    end
    return rec;
  endfunction

  // Each floor may differ by one unit when its arguments differ
  function void spread_update(int unsigned kp, int unsigned ki, glj_model_spread err_spread);
    spread_drift.add(err_spread, real'(ki) / 16777216.0);
    spread_drift.add_term(spread_sources++, 1.0);
    spread_value.add(err_spread, real'(kp) / 65536.0);
    spread_value.add_term(spread_sources++, 1.0);
    spread_value.add(spread_drift, 1.0);
  endfunction

  // FLL in the fixed point of the specification, R and C in NCO units. A
  // saturation marks the segment from which the update takes effect.
  function void fll_update(longint marked, int unsigned kp, int unsigned ki, real err);
    longint drift_raw;
    longint value_raw;
    drift_raw = fll_drift + longint'($floor(real'(ki) * err / 16777216.0));
    mark_limit(marked, real'(drift_raw), real'(FLL_MAX), spread_drift.bound(), real'(FLL_MIN));
    fll_drift = saturate32(drift_raw);
    value_raw = fll_value + longint'($floor(real'(kp) * err / 65536.0)) + fll_drift;
    mark_limit(marked, real'(value_raw), real'(FLL_MAX), spread_value.bound(), real'(FLL_MIN));
    fll_value = saturate32(value_raw);
  endfunction

  // Mark of a loop term beyond its limit, doubtful when the design's value
  // may lie on the other side of it
  function void mark_limit(longint marked, real value, real upper, real spread,
                           real lower = -upper);
    bit beyond;
    bit certain;
    beyond  = value > upper || value < lower;
    certain = value > upper + spread || value < lower - spread ||
        (value <= upper - spread && value >= lower + spread);
    mark(marked, beyond, certain);
  endfunction

  // A certain mark wins over an open one of the same segment
  function void mark(longint marked, bit beyond, bit certain);
    if (beyond && certain) sat_mark[marked] = 1;
    else if (!certain && !sat_mark.exists(marked)) sat_mark[marked] = 0;
  endfunction

  // DLL integrator update with its clamp
  function void dll_clamp_integrator(longint marked, real increment, real tolerance);
    real raw;
    real excess;
    bit held;
    bit certain;
    raw = dll_integrator + increment;
    excess = abs_real(raw) - RATE_LIMIT;
    if (excess > 0.0) begin
      held = abs_real(dll_integrator) == RATE_LIMIT && (dll_integrator > 0.0) == (raw > 0.0);
      dll_excess = (held ? dll_excess : 0.0) + excess - tolerance;
      certain = dll_pinned ? excess > tolerance : dll_excess > DLL_DOUBT_SEGMENTS * tolerance;
      if (certain) dll_pinned = 1;
      mark(marked, 1, certain);
    end else begin
      dll_excess = 0.0;
      certain = -excess > (dll_pinned ? tolerance : DLL_DOUBT_SEGMENTS * tolerance);
      if (-excess > tolerance) dll_pinned = 0;
      mark(marked, 0, certain);
    end
    dll_integrator = clamp(raw, -RATE_LIMIT, RATE_LIMIT);
  endfunction
endclass
