// ============================================================================
// glj_top_ctrl_tests.svh
// Control, reset, interrupt and backpressure tests
// ============================================================================

class glj_top_ctrl_tests extends glj_top_tests;
  localparam int unsigned HALF_RANGE = 32'h8000_0000;
  localparam int unsigned FAR_BEHIND = 1000;
  localparam int ARM_LOW = -6;
  localparam int ARM_HIGH = 100;
  localparam int EVENT_WAIT = 600;
  localparam int unsigned ACQ_START_CLOCKS = 15;
  localparam int QUIET_SAMPLES = 24;
  localparam int CLEAR_LOW = -3;
  localparam int CLEAR_HIGH = 24;
  localparam int unsigned LOSS_INTERVAL = 8;
  localparam int OVERFLOW_CHANNELS = 16;
  localparam longint unsigned REPROGRAM_CLOCKS = 480000;
  localparam longint unsigned REPROGRAM_ORDER_SEED = 64'h5EED_0005;

  // Acquisition record and timing
  localparam int ACQUISITION_WORDS = 3;
  localparam int unsigned CAPTURE_LENGTH = 8192;
  localparam int unsigned BATCH_HALF_CHIPS = 256;
  localparam int unsigned BATCH_CLOCKS = 8704;
  localparam int unsigned HANDOFF_TAIL = 512;
  localparam int unsigned ACQ_RETRIES = 2;
  localparam real PEAK_TOLERANCE = 0.5;
  localparam int unsigned ACQ_BUDGET = 120000;
  localparam int ACQ_DEGREE = 8;
  localparam int QUICK_RESTARTS = 16;
  localparam int NEXT_TRIALS = 6;
  localparam int unsigned HOLD_LOW = 16;
  localparam int unsigned HOLD_HIGH = 800;
  localparam int unsigned QUIET_CLOCKS = 2000;
  localparam int unsigned AGC_BLOCK_LOG2 = 9;
  localparam int unsigned AGC_KP = 96;
  localparam int unsigned AGC_KI = 8192;
  localparam real RAMP_START_DBFS = -15.5;
  localparam real RAMP_STEP_DB = 0.5;
  localparam int unsigned RAMP_SAMPLES = 1024;
  localparam int RAMP_STEPS = 60;
  localparam int unsigned HANDOFF_GUARD = 40;
  localparam int MIN_WORDS_EACH_SIDE = 3;
  localparam int unsigned ORDER_INTERVAL = 16;

  // Last START_ACQ written
  glj_apb_req acq_command;

  function new(glj_top_env test_env);
    super.new(test_env);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  static function int unsigned cause(int number);
    return 32'd1 << number;
  endfunction

  // Record of the channel's log, decoded
  function glj_top_record logged(int ch, int position);
    glj_top_record rec;
    rec = new(env.rec_log[ch][position].words);
    return rec;
  endfunction

  task wait_log(int ch, int count, int unsigned budget);
    int unsigned waited;
    waited = 0;
    while (env.rec_log[ch].size() < count && waited < budget) begin
      env.wait_cycles(1);
      waited++;
    end
  endtask

  task wait_more_tracks(int ch, int unsigned count, longint unsigned budget, string what);
    longint unsigned deadline;
    int unsigned target;
    target   = env.sb.track_per_ch[ch] + count;
    deadline = env.cycles + budget;
    while (env.sb.track_per_ch[ch] < target && env.cycles < deadline) begin
      if (env.sb.errors > 0 && !keep_going) return;
      env.wait_cycles(100);
    end
    if (env.sb.track_per_ch[ch] < target) begin
      error($sformatf(
            "%s: ch %0d has %0d of %0d track records after %0d clocks",
            what,
            ch,
            env.sb.track_per_ch[ch],
            target,
            budget
            ));
    end
  endtask

  // Moves the code so that its phase at a block index is the given one
  function void place_phase_at(int ch, int unsigned index, real phase);
    glj_channel_config settings;
    settings = channelizer.settings(ch);
    settings.code_phase_chips += phase - channelizer.code_phase(ch, longint'(index));
    channelizer.configure(ch, settings);
  endfunction

  // START_AT from explicit fields, written back to back
  task start_fields(int ch, int unsigned index, int unsigned chip, int unsigned frac,
                    output glj_apb_req command);
    glj_apb_req req;
    req = env.post(1, bank(ch, CH_START_INDEX), index);
    req = env.post(1, bank(ch, CH_START_CHIP), chip);
    req = env.post(1, bank(ch, CH_START_FRAC), frac);
    command = env.post(1, bank(ch, CH_COMMAND), CMD_START_AT);
    while (!command.done) env.wait_cycles(1);
  endtask

  task check_irq_raw(int unsigned expected, int unsigned mask, string what);
    int unsigned value;
    env.read(REG_IRQ_RAW, value, 0);
    if (((value ^ expected) & mask) != 0) begin
      error($sformatf(
            "%s: IRQ_RAW 0x%02x, expected 0x%02x under 0x%02x", what, value, expected, mask));
    end
  endtask

  task check_irq_line(bit expected, string what);
    env.wait_cycles(2);
    if (env.vif.o_irq !== expected)
      error($sformatf("%s: o_irq %0b, expected %0b", what, env.vif.o_irq, expected));
  endtask

  // Block counts of every AGC channel away from block ends and index arrivals
  function bit gain_quiet(bit [MAX_CHANNELS-1:0] channels);
    int unsigned count;
    int unsigned length;
    for (int ch = 0; ch < num_channels; ch++) begin
      if (!channels[ch]) continue;
      count  = model.chan[ch].agc.count;
      length = model.chan[ch].agc.block_length;
      if (count < QUIET_SAMPLES || count + QUIET_SAMPLES > length) return 0;
      if (count + QUIET_SAMPLES > GAIN_LEAD && count < GAIN_LEAD + QUIET_SAMPLES) return 0;
    end
    return 1;
  endfunction

  task wait_gain_quiet(bit [MAX_CHANNELS-1:0] channels);
    while (!gain_quiet(channels)) env.wait_cycles(1);
  endtask

  // AGC of a channel enabled while none of its samples is in flight
  task enable_agc(bit [MAX_CHANNELS-1:0] enabled);
    env.pause_input(20);
    env.write(REG_AGC_ENABLE, enabled);
    env.resume_input();
  endtask

  // After a stopped or lost event a generation produces nothing until it starts again
  function void check_generations(int ch, string what);
    glj_top_record rec;
    bit running[16];
    foreach (running[g]) running[g] = 0;
    foreach (env.rec_log[ch][k]) begin
      rec = logged(ch, k);
      if (rec.kind == KIND_EVENT && rec.event_code == EV_STARTED) begin
        running[rec.gen] = 1;
      end else if (rec.kind == KIND_EVENT && (rec.event_code == EV_STOPPED
                   || rec.event_code == EV_LOCK_LOST || rec.event_code == EV_START_REFUSED)) begin
        running[rec.gen] = 0;
      end else if (!running[rec.gen]) begin
        error($sformatf(
              "%s: ch %0d record %0d of a generation that is not running, %s",
              what,
              ch,
              k,
              rec.describe()
              ));
        return;
      end
    end
  endfunction

  // ==========================================================================
  // Acquisition helpers
  // ==========================================================================

  typedef struct {
    int gen;
    bit detected;
    bit aborted;
    bit gain_change;
    int attempt;
    int unsigned first_index;
    int unsigned half_chips;
    int unsigned peak;
  } acq_fields_t;

  // L_H(W), samples from S0 to the handoff
  static function int unsigned handoff_distance(int unsigned window);
    int unsigned batches;
    batches = (2 * window + BATCH_HALF_CHIPS - 1) / BATCH_HALF_CHIPS;
    return CAPTURE_LENGTH + batches * BATCH_CLOCKS + HANDOFF_TAIL;
  endfunction

  function bit window_valid(int ch, int unsigned window);
    int unsigned limit;
    limit = (cfg[ch].period < WINDOW_MAX) ? cfg[ch].period : WINDOW_MAX;
    return window >= 1 && window <= limit;
  endfunction

  function int kind_of(int ch, int position);
    return int'(env.rec_log[ch][position].words[0][127:124]);
  endfunction

  function acq_fields_t acq_fields(int ch, int position);
    acq_fields_t fields;
    logic [127:0] first;
    logic [127:0] last;
    first = env.rec_log[ch][position].words[0];
    last = env.rec_log[ch][position].words[env.rec_log[ch][position].words.size()-1];
    fields.gen = int'(first[118:115]);
    fields.detected = first[114];
    fields.aborted = first[113];
    fields.gain_change = first[112];
    fields.attempt = int'(first[111:108]);
    fields.first_index = first[63:32];
    fields.half_chips = 32'(first[25:0]);
    fields.peak = 32'(last[107:81]);
    return fields;
  endfunction

  // First logged record of a kind (and event code) from a position on, or -1
  function int find_logged(int ch, int from, int kind, int event_code = 0);
    glj_top_record rec;
    for (int k = from; k < env.rec_log[ch].size(); k++) begin
      if (kind_of(ch, k) != kind) continue;
      if (kind != KIND_EVENT) return k;
      rec = logged(ch, k);
      if (rec.event_code == event_code) return k;
    end
    return -1;
  endfunction

  task wait_logged(int ch, int from, int kind, int event_code, int unsigned budget,
                   output int position);
    longint unsigned deadline;
    deadline = env.cycles + longint'(budget);
    position = find_logged(ch, from, kind, event_code);
    while (position < 0 && env.cycles < deadline) begin
      env.wait_cycles(1);
      position = find_logged(ch, from, kind, event_code);
    end
  endtask

  task wait_index(int ch, int unsigned index);
    while (int'(index - env.block_index(ch)) > 0) env.wait_cycles(1);
  endtask

  // START_ACQ over a window from chip 0, PSLVERR against the rule
  task start_acq(int ch, int unsigned window, string what, output bit accepted);
    glj_apb_req req;
    bit expected;
    state_e state;
    state = model.chan[ch].state;
    req = env.post(1, bank(ch, CH_ACQ_WINDOW), window);
    req = env.post(1, bank(ch, CH_START_CHIP), 0);
    acq_command = env.post(1, bank(ch, CH_COMMAND), CMD_START_ACQ);
    while (!acq_command.done) env.wait_cycles(1);
    expected = model.acq_en && window_valid(ch, window) && (state == ST_IDLE || state == ST_LOST);
    accepted = !acq_command.error;
    if (accepted != expected) begin
      error($sformatf(
            "%s: ch %0d START_ACQ with window %0d in state %0d %s",
            what,
            ch,
            window,
            state,
            accepted ? "accepted" : "refused"
            ));
    end
  endtask

  // The started event of an acquisition names the channel's next sample
  // after the command, which may already be in the input pipeline
  function void check_acq_started(int ch, int position, string what);
    glj_top_record rec;
    int unsigned   lag;
    rec = logged(ch, position);
    lag = glj_top_env::INDEX_LAG;
    // At most one sample per clock arrives in the 15 clocks the start takes
    if (rec.index + lag - acq_command.done_index > lag + 1 + ACQ_START_CLOCKS) begin
      error($sformatf(
            "%s: %s after START_ACQ at CH_SAMPLE_INDEX %0d",
            what,
            rec.describe(),
            acq_command.done_index
            ));
    end
  endfunction

  // STOP written at once
  task stop_now(int ch, output glj_apb_req command);
    command = env.post(1, bank(ch, CH_COMMAND), CMD_STOP);
    while (!command.done) env.wait_cycles(1);
  endtask

  // The stopped event names CH_SAMPLE_INDEX on the clock of the STOP
  task check_stopped(int ch, int position, glj_apb_req command, string what);
    glj_top_record rec;
    int unsigned   lag;
    rec = logged(ch, position);
    if (rec.kind != KIND_EVENT || rec.event_code != EV_STOPPED) begin
      error($sformatf("%s: %s where the stopped event belongs", what, rec.describe()));
      return;
    end
    lag = command.done_index - rec.index;
    if (lag > glj_top_env::INDEX_LAG) begin
      error($sformatf(
            "%s: %s, CH_SAMPLE_INDEX %0d when the STOP completed",
            what,
            rec.describe(),
            command.done_index
            ));
    end
  endtask

  // One acquisition run in record order, returning the handoff index
  task check_acq_run(int ch, int from, int unsigned window, string what,
                     output int unsigned handoff);
    int first;
    int result;
    int second;
    int unsigned period;
    real truth;
    real found;
    acq_fields_t fields;
    glj_top_record started;
    glj_top_record handed;
    handoff = 0;
    period  = cfg[ch].period;
    first   = find_logged(ch, from, KIND_EVENT, EV_STARTED);
    result  = find_logged(ch, from, KIND_ACQ);
    if (first < 0 || result < 0) begin
      error($sformatf("%s: ch %0d has no started event or no acquisition record", what, ch));
      return;
    end
    started = logged(ch, first);
    fields  = acq_fields(ch, result);
    if (result != first + 1) begin
      error($sformatf(
            "%s: ch %0d acquisition record at %0d, started event at %0d", what, ch, result, first));
    end
    if (env.rec_log[ch][result].words.size() != ACQUISITION_WORDS) begin
      error($sformatf(
            "%s: ch %0d acquisition record of %0d words",
            what,
            ch,
            env.rec_log[ch][result].words.size()
            ));
    end
    if (fields.gen != started.gen || fields.attempt != 0 || !fields.detected || fields.aborted) begin
      error($sformatf(
            "%s: ch %0d acquisition gen %0d attempt %0d detected %0d aborted %0d after %s",
            what,
            ch,
            fields.gen,
            fields.attempt,
            fields.detected,
            fields.aborted,
            started.describe()
            ));
      return;
    end
    // A gain word leaves every block, hence one in every capture
    if (fields.gain_change != model.globals[REG_AGC_ENABLE][ch]) begin
      error($sformatf(
            "%s: ch %0d gain change flag %0d with AGC_ENABLE 0x%08x",
            what,
            ch,
            fields.gain_change,
            model.globals[REG_AGC_ENABLE]
            ));
    end
    if (fields.half_chips != (fields.first_index - started.index) % (2 * period)) begin
      error($sformatf(
            "%s: ch %0d h0 %0d with S0 %0d and S_A %0d",
            what,
            ch,
            fields.half_chips,
            fields.first_index,
            started.index
            ));
    end

    // Peak 0 against the code phase of the stimulus at S0
    truth = channelizer.code_phase(ch, longint'(fields.first_index));
    found = real'(fields.peak) / 4.0;
    if (circular_distance(found, truth, real'(period)) > PEAK_TOLERANCE) begin
      error($sformatf(
            "%s: ch %0d peak 0 at %0.2f chips, code phase at S0 %0.2f", what, ch, found, truth));
    end

    // Handoff
    handoff = fields.first_index + handoff_distance(window);
    second  = find_logged(ch, result + 1, KIND_EVENT, EV_STARTED);
    if (second < 0) begin
      error($sformatf("%s: ch %0d no started event of the handoff", what, ch));
      return;
    end
    handed = logged(ch, second);
    if (second != result + 1 || handed.gen != fields.gen || handed.index != handoff) begin
      error($sformatf(
            "%s: ch %0d record %0d %s, expected the handoff start at %0d after record %0d",
            what,
            ch,
            second,
            handed.describe(),
            handoff,
            result
            ));
    end
  endtask

  // ==========================================================================
  // reprogram
  // ==========================================================================

  // One run from reset: every channel starts at the same index, the victim
  // (if any) is stopped, given new codes and started again mid-run
  task reprogram_run(int victim, glj_channel_config saved[MAX_CHANNELS],
                     chan_cfg_t saved_cfg[MAX_CHANNELS]);
    longint unsigned   input_start;
    glj_channel_config settings;
    env.pause_input(10);
    env.reset(8);
    channelizer.rewind();
    for (int ch = 0; ch < num_channels; ch++) begin
      channelizer.configure(ch, saved[ch]);
      cfg[ch] = saved_cfg[ch];
    end
    env.log_records = 1;
    foreach (env.rec_log[ch]) env.rec_log[ch].delete();

    setup();
    for (int ch = 0; ch < num_channels; ch++) begin
      program_channel(ch);
      start(ch, 400);
    end
    env.order(ORDER_RUNS, all_channels_mask(), 1.0, 1, 64, REPROGRAM_ORDER_SEED);
    input_start = env.cycles;

    if (victim >= 0) begin
      wait_more_tracks(victim, 1, REPROGRAM_CLOCKS, "reprogram");
      env.write(bank(victim, CH_COMMAND), CMD_STOP);
      settings = directed(victim, 11, 1500, -700.0, 10.0);
      program_channel(victim);
      start(victim, 300);
      wait_more_tracks(victim, 2, REPROGRAM_CLOCKS, "reprogram after new codes");
    end
    while (env.cycles < input_start + REPROGRAM_CLOCKS) env.wait_cycles(100);
    drain();
    check_dropped();
  endtask

  task reprogram();
    int victim;
    glj_channel_config saved[MAX_CHANNELS];
    chan_cfg_t saved_cfg[MAX_CHANNELS];
    glj_logged_record undisturbed[MAX_CHANNELS][$];
    glj_top_record rec;
    int compared;
    victim = 13 % num_channels;
    for (int ch = 0; ch < num_channels; ch++) begin
      drawn(ch);
      saved[ch] = channelizer.settings(ch);
      saved_cfg[ch] = cfg[ch];
    end

    // Undisturbed run, then the run with the victim reprogrammed
    reprogram_run(-1, saved, saved_cfg);
    foreach (env.rec_log[ch]) undisturbed[ch] = env.rec_log[ch];
    reprogram_run(victim, saved, saved_cfg);

    // Every record of the other channels, bit for bit
    compared = 0;
    for (int ch = 0; ch < num_channels; ch++) begin
      if (ch == victim) continue;
      if (env.rec_log[ch].size() != undisturbed[ch].size()) begin
        error($sformatf(
              "reprogram: ch %0d wrote %0d records, %0d undisturbed",
              ch,
              env.rec_log[ch].size(),
              undisturbed[ch].size()
              ));
        continue;
      end
      foreach (undisturbed[ch][k]) begin
        if (env.rec_log[ch][k].words != undisturbed[ch][k].words) begin
          rec = logged(ch, k);
          error($sformatf(
                "reprogram: ch %0d record %0d differs from the undisturbed run, %s",
                ch,
                k,
                rec.describe()
                ));
          break;
        end
        compared++;
      end
    end
    if (compared < 3 * (num_channels - 1)) begin
      error($sformatf("reprogram: only %0d records compared", compared));
    end
    check_generations(victim, "reprogram");
    $display("reprogram: %0d records of %0d channels identical, victim ch %0d", compared,
             num_channels - 1, victim);
  endtask

  // ==========================================================================
  // reset_all
  // ==========================================================================

  // Nothing may leave the block while every channel is idle and the AGC off
  task watch_quiet(int unsigned clocks, string what);
    repeat (clocks) begin
      env.wait_cycles(1);
      if (env.rec_acceptor.vif.monitor_cb.tvalid || env.gain_acceptor.vif.monitor_cb.tvalid) begin
        error($sformatf("%s: output word presented with every channel idle", what));
        return;
      end
    end
  endtask

  task check_reset_state(string what);
    int unsigned value;
    env.pause_input(20);
    for (int ch = 0; ch < num_channels; ch++) begin
      env.read(bank(ch, CH_STATUS), value);
      if (value != 0) error($sformatf("%s: ch %0d CH_STATUS 0x%08x after reset", what, ch, value));
      env.read(bank(ch, CH_SAMPLE_INDEX), value);
      if (value != env.block_index(ch)) begin
        error($sformatf(
              "%s: ch %0d CH_SAMPLE_INDEX %0d, %0d samples sent since reset",
              what,
              ch,
              value,
              env.block_index(
                  ch
              )
              ));
      end
      env.read(bank(ch, CH_AGC_COUNTS), value, 0);
      if (value != 0) error($sformatf("%s: ch %0d CH_AGC_COUNTS 0x%08x", what, ch, value));
      env.read(bank(ch, CH_AGC_GAIN), value, 0);
      if (value != 0) error($sformatf("%s: ch %0d CH_AGC_GAIN 0x%08x", what, ch, value));
    end
    env.read(REG_IRQ_ENABLE, value);
    env.read(REG_IRQ_RAW, value);
    if (value != 0) error($sformatf("%s: IRQ_RAW 0x%08x", what, value));
    env.read(REG_IRQ_STATUS, value);
    env.read(REG_REC_DROPPED, value, 0);
    if (value != 0) error($sformatf("%s: REC_DROPPED %0d", what, value));
    env.read(REG_AGC_ENABLE, value);
    env.read(REG_LOCK_CFG, value);
    env.read(REG_AGC_CFG, value);
    env.read(bank(num_channels - 1, CH_CODE), value);
    env.read(bank(num_channels - 1, CH_POLY_I), value);
    env.read(bank(num_channels - 1, CH_START_INDEX), value);
    if (env.vif.o_irq) error($sformatf("%s: o_irq high", what));
    env.resume_input();
  endtask

  task reset_all();
    glj_apb_req first;
    int ch;
    bit [MAX_CHANNELS-1:0] everyone;
    bit [MAX_CHANNELS-1:0] few;
    everyone = all_channels_mask();
    ch = 6 % num_channels;
    few = (32'd1 << ch) | (32'd1 << (21 % num_channels)) | (32'd1 << (30 % num_channels));
    setup();
    for (int k = 0; k < num_channels; k++) begin
      drawn(k);
      program_channel(k);
    end
    env.write(REG_AGC_CFG, 7);
    env.write(REG_AGC_ENABLE, everyone);
    env.order(ORDER_RUNS, everyone, 1.0, 1, 16);
    env.wait_cycles(1000);
    for (int k = 0; k < num_channels; k++) start(k, 400);
    wait_records(everyone, 1, 1000000, "reset_all");

    // Words waiting on both output streams when the reset comes
    env.ready(env.rec_ready, READY_NEVER);
    env.ready(env.gain_ready, READY_NEVER);
    env.wait_cycles(8000);
    if (!env.gain_acceptor.vif.monitor_cb.tvalid) error("reset_all: no gain word waiting");
    env.ready(env.rec_ready, READY_ALWAYS);
    env.ready(env.gain_ready, READY_ALWAYS);

    // Reset with APB traffic inside it and a write on the first clock after it
    first = new();
    first.write = 1;
    first.addr = REG_INTERVAL_N;
    first.data = 4;
    first.strb = 4'hF;
    first.check = 1;
    env.reset_poke = 1;
    env.reset(3, first);
    env.reset_poke = 0;
    if (env.pokes == 0) error("reset_all: no APB access attempted in reset");
    if (!env.release_sample) error("reset_all: no sample taken on the first clock after reset");
    if (!env.release_rec_ready || !env.release_gain_ready) begin
      error("reset_all: output TREADY low on the first clock after reset");
    end
    if (env.release_rec_valid || env.release_gain_valid) begin
      error("reset_all: output word valid on the first clock after reset");
    end

    // Idle, reset values and nothing on the outputs
    fork
      watch_quiet(6000, "reset_all");
    join_none
    check_reset_state("reset_all");
    env.wait_cycles(6000);

    // Start at a near index
    env.order(ORDER_RUNS, few, 1.0, 1, 16);
    setup();
    program_channel(ch);
    start(ch, 150);
    wait_records(32'd1 << ch, 2, 300000, "reset_all");

    // One clock of reset in track
    first = new();
    first.write = 0;
    first.addr = bank(ch, CH_SAMPLE_INDEX);
    first.check = 1;
    env.reset(1, first);
    fork
      watch_quiet(3000, "reset_all, one clock");
    join_none
    check_reset_state("reset_all, one clock");
    env.wait_cycles(3000);
    drain();
    check_dropped();
  endtask

  // ==========================================================================
  // start_arm
  // ==========================================================================

  // One START_AT at a distance from the channel's index at the command.
  // Returns the distance seen and whether the channel started.
  task arm_trial(int ch, int unsigned index, real phase, output int distance, output bit started,
                 output bit valid);
    glj_apb_req command;
    glj_top_record rec;
    int log_start;
    int unsigned chip;
    int unsigned frac;
    valid   = 0;
    started = 0;
    place_phase_at(ch, index, phase);
    chip = int'($floor(phase));
    frac = int'((phase - $floor(phase)) * PHASE_SCALE);
    log_start = env.rec_log[ch].size();
    start_fields(ch, index, chip, frac, command);
    distance = int'(index - command.done_index);
    if (command.error) begin
      error($sformatf("start_arm: START_AT at distance %0d refused with PSLVERR", distance));
    end

    // Exactly one started or refused event
    wait_log(ch, log_start + 1, EVENT_WAIT);
    if (env.rec_log[ch].size() <= log_start) begin
      error($sformatf("start_arm: no event for START_AT at distance %0d", distance));
      return;
    end
    rec = logged(ch, log_start);
    if (rec.kind != KIND_EVENT || !(rec.event_code == EV_STARTED
        || rec.event_code == EV_START_REFUSED)) begin
      error($sformatf("start_arm: %s after START_AT at distance %0d", rec.describe(), distance));
      return;
    end
    started = rec.event_code == EV_STARTED;
    if (rec.index != index) begin
      error($sformatf("start_arm: %s for start index %0d", rec.describe(), index));
    end
    if (distance < 0 && started) begin
      error($sformatf("start_arm: started %0d samples after the start index", -distance));
    end
    if (distance >= int'(model.chan[ch].arm_window) && !started) begin
      error($sformatf("start_arm: refused %0d samples ahead of the start index", distance));
    end
    env.wait_cycles(60);
    if (env.rec_log[ch].size() != log_start + 1) begin
      rec = logged(ch, log_start + 1);
      error($sformatf("start_arm: second record %s at distance %0d", rec.describe(), distance));
    end

    // Back to idle, with the stopped event out of the way of the next trial
    if (started) begin
      env.write(bank(ch, CH_COMMAND), CMD_STOP);
      wait_log(ch, log_start + 2, EVENT_WAIT);
      if (env.rec_log[ch].size() != log_start + 2) begin
        error($sformatf("start_arm: no single stopped event after a start at distance %0d", distance
              ));
      end
    end else begin
      env.write(REG_IRQ_STATUS, cause(IRQ_START_REFUSED));
    end
    valid = 1;
  endtask

  // START_AT with the input stopped, so the arm is in place before the next sample
  task quiet_arm(int ch, int unsigned distance, string what, output glj_top_record rec);
    glj_apb_req command;
    int log_start;
    int unsigned index;
    int unsigned window;
    rec = null;
    env.pause_input(20);
    window = model.chan[ch].arm_window;
    model.chan[ch].arm_window = 0;
    index = env.block_index(ch) + distance;
    log_start = env.rec_log[ch].size();
    start_fields(ch, index, 0, 0, command);
    model.chan[ch].arm_window = window;
    env.wait_cycles(100);
    env.resume_input();
    wait_log(ch, log_start + 1, 400);
    if (env.rec_log[ch].size() > log_start) rec = logged(ch, log_start);
    if (rec != null && rec.index != index)
      error($sformatf("start_arm: %s: %s", what, rec.describe()));
  endtask

  task start_arm();
    int ch;
    int distance;
    bit started;
    bit valid;
    bit accepted;
    int log_start;
    int position;
    glj_apb_req command;
    int unsigned value;
    int unsigned period;
    int unsigned calibration;
    int outcome[int];
    int transitions;
    int first_start;
    glj_top_record rec;
    glj_channel_config settings;
    ch = 10 % num_channels;
    env.log_records = 1;
    setup();
    settings = directed(ch, 9, 0, 200.0, 30.0);
    period   = cfg[ch].period;
    program_channel(ch);

    // START_ACQ without a window is refused in every build
    start_acq(ch, 0, "start_arm", accepted);
    env.read(bank(ch, CH_STATUS), value);

    // One sample of the channel per clock
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 1.0);
    env.wait_cycles(200);

    // With a valid window the default build starts on the next sample
    log_start = env.rec_log[ch].size();
    start_acq(ch, period, "start_arm", accepted);
    if (accepted) begin
      wait_logged(ch, log_start, KIND_EVENT, EV_STARTED, EVENT_WAIT, position);
      if (position != log_start) error("start_arm: no started event after START_ACQ");
      env.read(bank(ch, CH_STATUS), value);
      stop_now(ch, command);
      wait_logged(ch, log_start + 1, KIND_EVENT, EV_STOPPED, EVENT_WAIT, position);
      if (position != log_start + 1) error("start_arm: START_ACQ then STOP without stopped event");
      else check_stopped(ch, position, command, "start_arm");
    end

    // Samples from the read of CH_SAMPLE_INDEX to the command
    env.read(bank(ch, CH_SAMPLE_INDEX), value);
    arm_trial(ch, value + 200, real'(period) - 1.25, distance, started, valid);
    calibration = 200 - distance;

    // Arm before, on and after the start sample, always a jump to the last chip
    for (int k = ARM_LOW; k <= ARM_HIGH && (env.sb.errors == 0 || keep_going); k++) begin
      env.read(bank(ch, CH_SAMPLE_INDEX), value);
      arm_trial(ch, value + calibration + 32'(k), real'(period) - 1.25, distance, started, valid);
      if (valid) outcome[distance] = int'(started);
      env.wait_cycles(40);
    end
    transitions = 0;
    first_start = ARM_HIGH + 1;
    foreach (outcome[d]) begin
      if (outcome[d] != 0 && d < first_start) first_start = d;
      if (outcome.exists(d - 1) && outcome[d-1] != outcome[d]) transitions++;
    end
    $display("start_arm: %0d trials, first start at distance %0d, %0d changes of outcome",
             outcome.num(), first_start, transitions);

    // Distances of half the index range
    rec = null;
    quiet_arm(ch, 0, "start index of the next sample", rec);
    if (rec == null || rec.event_code != EV_STARTED)
      error("start_arm: no start at the next sample");
    env.write(bank(ch, CH_COMMAND), CMD_STOP);
    wait_log(ch, env.rec_log[ch].size() + 1, EVENT_WAIT);

    quiet_arm(ch, HALF_RANGE - 1, "2^31 - 1 ahead", rec);
    if (rec != null) error($sformatf("start_arm: 2^31 - 1 ahead gave %s", rec.describe()));
    env.read(bank(ch, CH_STATUS), value);
    env.write(bank(ch, CH_COMMAND), CMD_STOP);
    wait_log(ch, env.rec_log[ch].size() + 1, EVENT_WAIT);

    quiet_arm(ch, HALF_RANGE, "2^31 ahead", rec);
    if (rec == null || rec.event_code != EV_START_REFUSED)
      error("start_arm: 2^31 ahead not refused");
    quiet_arm(ch, HALF_RANGE + 1, "2^31 - 1 behind", rec);
    if (rec == null || rec.event_code != EV_START_REFUSED) begin
      error("start_arm: 2^31 - 1 behind not refused");
    end
    quiet_arm(ch, 32'hFFFF_FFFF, "one behind", rec);
    if (rec == null || rec.event_code != EV_START_REFUSED)
      error("start_arm: one behind not refused");
    env.read(REG_IRQ_STATUS, value);
    env.write(REG_IRQ_STATUS, cause(IRQ_START_REFUSED));

    // A run from the first chip of the period, to track
    place_phase_at(ch, env.block_index(ch) + 300, real'(period) - 0.25);
    start(ch, 300);
    wait_more_tracks(ch, 2, 100000, "start_arm");
    drain();
    check_dropped();
    check_generations(ch, "start_arm");
  endtask

  // ==========================================================================
  // restarts
  // ==========================================================================

  task wait_segment_end(int ch);
    int unsigned segment;
    segment = model.chan[ch].segment;
    while (model.chan[ch].segment == segment) env.wait_cycles(1);
  endtask

  task wait_track_made(int ch);
    int count;
    count = model.chan[ch].records.size();
    forever begin
      env.wait_cycles(1);
      if (model.chan[ch].records.size() > count
          && model.chan[ch].records[model.chan[ch].records.size()-1].kind == KIND_TRACK) begin
        break;
      end
      count = model.chan[ch].records.size();
    end
  endtask

  task restarts();
    int ch;
    int a;
    int b;
    int unsigned index;
    int unsigned hold;
    bit [MAX_CHANNELS-1:0] three;
    glj_channel_config settings;
    ch = 3 % num_channels;
    a = 17 % num_channels;
    b = 25 % num_channels;
    three = (32'd1 << ch) | (32'd1 << a) | (32'd1 << b);
    env.log_records = 1;
    setup();
    settings = directed(ch, 10, 0, 800.0, 10.0);
    settings = directed(a, 9, 0, -400.0, 10.0);
    settings = directed(b, 11, 0, 1500.0, 10.0);
    program_channel(ch);
    program_channel(a);
    program_channel(b);
    env.order(ORDER_RUNS, three, 1.0, 1, 16);
    env.wait_cycles(300);
    start(ch, 300);
    start(a, 300);
    start(b, 300);
    wait_records(three, 2, 400000, "restarts");

    // Stop with a segment in flight
    wait_segment_end(ch);
    env.write(bank(ch, CH_COMMAND), CMD_STOP);

    // Restart, stop during the jump, restart further ahead
    start(ch, 200);
    env.write(bank(ch, CH_COMMAND), CMD_STOP);
    start(ch, 400);
    wait_more_tracks(ch, 1, 200000, "restarts");

    // Stop with a track record in flight
    wait_track_made(ch);
    env.write(bank(ch, CH_COMMAND), CMD_STOP);

    // Sixteen quick restarts, clear of the start sample
    for (int round = 0; round < 16; round++) begin
      index = env.block_index(ch) + $urandom_range(400, 100);
      start(ch, index - env.block_index(ch));
      hold = $urandom_range(800);
      env.wait_cycles(hold);
      while (env.block_index(
          ch
      ) + 16 >= index && env.block_index(
          ch
      ) <= index + 16) begin
        env.wait_cycles(1);
      end
      env.write(bank(ch, CH_COMMAND), CMD_STOP);
    end

    // Last run to three records
    start(ch, 300);
    wait_more_tracks(ch, 3, 300000, "restarts, last run");
    drain();
    check_dropped();
    check_generations(ch, "restarts");
    check_generations(a, "restarts");
    check_generations(b, "restarts");
  endtask

  // ==========================================================================
  // apb_reads
  // ==========================================================================

  task apb_reads();
    glj_apb_req req;
    bit [MAX_CHANNELS-1:0] everyone;
    longint unsigned first_cycle;
    longint unsigned first_sample;
    longint unsigned read_clocks;
    longint unsigned reads;
    longint unsigned round_start;
    bit done;
    everyone = all_channels_mask();
    setup();
    for (int ch = 0; ch < num_channels; ch++) begin
      drawn(ch);
      program_channel(ch);
    end
    env.order(ORDER_RANDOM, everyone, 1.0);
    env.wait_cycles(500);
    for (int ch = 0; ch < num_channels; ch++) start(ch, 300);

    // Rounds of back-to-back reads until every channel tracks
    first_cycle = env.cycles;
    first_sample = env.accepted;
    read_clocks = 0;
    reads = 0;
    done = 0;
    while (!done && env.cycles < first_cycle + 1500000) begin
      round_start = env.cycles;
      for (int ch = 0; ch < num_channels; ch++) begin
        req = env.post(0, bank(ch, CH_STATUS));
        req = env.post(0, bank(ch, CH_SAMPLE_INDEX));
      end
      req = env.post(0, REG_IRQ_STATUS);
      req = env.post(0, REG_IRQ_RAW);
      req = env.post(0, REG_INTERVAL_N);
      env.apb_drain();
      read_clocks += env.cycles - round_start;
      reads += 2 * num_channels + 3;
      done = 1;
      for (int ch = 0; ch < num_channels; ch++) begin
        if (env.sb.track_per_ch[ch] < 2) done = 0;
      end
      if (env.sb.errors > 0 && !keep_going) done = 1;
    end
    if (!done) error("apb_reads: channels short of two track records");
    if (env.accepted - first_sample != env.cycles - first_cycle) begin
      error($sformatf(
            "apb_reads: %0d samples in %0d clocks of reads",
            env.accepted - first_sample,
            env.cycles - first_cycle
            ));
    end
    if (read_clocks > 2 * reads + 4 * (reads / (2 * num_channels + 3))) begin
      error($sformatf("apb_reads: %0d reads took %0d clocks", reads, read_clocks));
    end
    $display("apb_reads: %0d reads in %0d clocks, index lag up to %0d samples", reads, read_clocks,
             env.worst_index_lag);
    drain();
    check_dropped();
  endtask

  // ==========================================================================
  // gain_backpressure
  // ==========================================================================

  task gain_backpressure();
    int chans[4];
    bit [MAX_CHANNELS-1:0] channels;
    bit [MAX_CHANNELS-1:0] enabled;
    int unsigned stalls[8] = '{3000, 1200, 7000, 20000, 2500, 12000, 5000, 40000};
    int unsigned value;
    int late_total;
    int replaced_total;
    glj_channel_config settings;
    chans = '{1 % num_channels, 6 % num_channels, 19 % num_channels, 30 % num_channels};
    channels = '0;
    foreach (chans[k]) begin
      settings = directed(chans[k], 9, 0, real'($urandom_range(2000)) - 1000.0, 10.0);
      settings.level_dbfs = -30.0 + 5.0 * real'(k);
      channelizer.configure(chans[k], settings);
      channels[chans[k]] = 1'b1;
    end
    env.write(REG_AGC_CFG, 9);
    env.order(ORDER_ROUND_ROBIN, channels, 1.0);
    env.wait_cycles(100);

    // Blocks of the four channels a quarter of a block apart
    enabled = '0;
    foreach (chans[k]) begin
      enabled[chans[k]] = 1'b1;
      enable_agc(enabled);
      env.wait_cycles(512);
    end
    env.wait_cycles(6000);

    // Long stalls that start and end clear of block ends and index arrivals
    foreach (stalls[k]) begin
      wait_gain_quiet(channels);
      env.ready(env.gain_ready, READY_NEVER);
      env.wait_cycles(stalls[k]);
      wait_gain_quiet(channels);
      env.ready(env.gain_ready, READY_ALWAYS);
      env.wait_cycles($urandom_range(600, 300));
    end
    env.wait_cycles(3000);
    env.pause_input(3000);

    // Counts against the model of the gain stream and the words seen
    late_total = 0;
    replaced_total = 0;
    foreach (chans[k]) begin
      int ch;
      ch = chans[k];
      env.read(bank(ch, CH_AGC_COUNTS), value, 0);
      if ((value & MASK_HALF) != model.gain_stream.late_count[ch]
          || (value >> 16) != model.gain_stream.replaced_count[ch]) begin
        error($sformatf(
              "gain_backpressure: ch %0d CH_AGC_COUNTS late %0d replaced %0d, model %0d and %0d",
              ch,
              value & MASK_HALF,
              value >> 16,
              model.gain_stream.late_count[ch],
              model.gain_stream.replaced_count[ch]
              ));
      end
      if ((value & MASK_HALF) != env.sb.late_count[ch]
          || (value >> 16) != env.sb.replaced_count[ch]) begin
        error($sformatf(
              "gain_backpressure: ch %0d CH_AGC_COUNTS late %0d replaced %0d, words show %0d and %0d",
              ch,
              value & MASK_HALF,
              value >> 16,
              env.sb.late_count[ch],
              env.sb.replaced_count[ch]
              ));
      end
      if (env.sb.word_blocks[ch].size() != model.gain_stream.accepted[ch].size()) begin
        error($sformatf(
              "gain_backpressure: ch %0d %0d words, model %0d",
              ch,
              env.sb.word_blocks[ch].size(),
              model.gain_stream.accepted[ch].size()
              ));
      end else begin
        foreach (env.sb.word_blocks[ch][w]) begin
          if (env.sb.word_blocks[ch][w] != model.gain_stream.accepted[ch][w].block
              || env.sb.word_lates[ch][w] != model.gain_stream.accepted[ch][w].late) begin
            error($sformatf(
                  "gain_backpressure: ch %0d word %0d of block %0d (late %0d), model block %0d (late %0d)",
                  ch,
                  w,
                  env.sb.word_blocks[ch][w],
                  env.sb.word_lates[ch][w],
                  model.gain_stream.accepted[ch][w].block,
                  model.gain_stream.accepted[ch][w].late
                  ));
            break;
          end
        end
      end
      env.read(bank(ch, CH_AGC_GAIN), value, 0);
      if (sign_extend16(value) != env.sb.last_gain[ch]) begin
        error($sformatf(
              "gain_backpressure: ch %0d CH_AGC_GAIN %0d, last word %0d",
              ch,
              sign_extend16(
                  value
              ),
              env.sb.last_gain[ch]
              ));
      end
      late_total += int'(model.gain_stream.late_count[ch]);
      replaced_total += int'(model.gain_stream.replaced_count[ch]);
    end
    $display("gain_backpressure: %0d gain words, %0d late, %0d replaced", env.sb.gain_matched,
             late_total, replaced_total);
    if (late_total == 0 || replaced_total == 0)
      error("gain_backpressure: no late or no replaced word");
  endtask

  // ==========================================================================
  // rec_overflow
  // ==========================================================================

  task rec_overflow();
    bit [MAX_CHANNELS-1:0] channels;
    int unsigned value;
    int count;
    longint unsigned stall_start;
    glj_channel_config settings;
    count = (num_channels < OVERFLOW_CHANNELS) ? num_channels : OVERFLOW_CHANNELS;
    channels = '0;
    setup();
    env.write(REG_IRQ_ENABLE, cause(IRQ_START_REFUSED) | cause(IRQ_LOCK_LOST) | cause(
              IRQ_REC_DROPPED));
    env.log_records = 1;
    for (int ch = 0; ch < count; ch++) begin
      settings = directed(ch, 9 + ch % 3, 0, real'($urandom_range(2000)) - 1000.0, 10.0);
      program_channel(ch);
      channels[ch] = 1'b1;
    end
    env.sb.allow_drops = 1;
    env.order(ORDER_RUNS, channels, 1.0, 1, 32);
    env.wait_cycles(300);
    for (int ch = 0; ch < count; ch++) start(ch, 300);
    wait_records(channels, 2, 400000, "rec_overflow");
    check_irq_raw(0, cause(IRQ_REC_DROPPED), "rec_overflow before the stall");
    env.read(REG_REC_DROPPED, value, 0);
    if (value != 0) error($sformatf("rec_overflow: REC_DROPPED %0d before the stall", value));

    // Sustained stall until the FIFO drops records, then some more
    env.ready(env.rec_ready, READY_NEVER);
    stall_start = env.cycles;
    value = 0;
    while (value[IRQ_REC_DROPPED] == 0 && env.cycles < stall_start + 400000) begin
      env.wait_cycles(2000);
      env.read(REG_IRQ_RAW, value, 0);
    end
    if (value[IRQ_REC_DROPPED] == 0) begin
      error($sformatf(
            "rec_overflow: no record dropped after %0d clocks of stall", env.cycles - stall_start));
    end
    check_irq_line(1, "rec_overflow");
    $display("rec_overflow: first drop within %0d clocks of stall", env.cycles - stall_start);
    env.wait_cycles(20000);
    env.ready(env.rec_ready, READY_ALWAYS);
    env.wait_cycles(5000);

    // Stalls of up to 30,000 clocks
    env.ready(env.rec_ready, READY_STALLS, 0.5, 20, 30000);
    env.wait_cycles(80000);
    drain();
    check_dropped();
    if (env.sb.dropped == 0) error("rec_overflow: the scoreboard saw no dropped record");
    if (env.rec_acceptor.current != null) error("rec_overflow: record cut short at the end");
    env.read(REG_IRQ_STATUS, value, 0);
    if (value[IRQ_REC_DROPPED] == 0) error("rec_overflow: IRQ_STATUS without the dropped cause");
    env.write(REG_IRQ_STATUS, cause(IRQ_REC_DROPPED));
    check_irq_raw(0, cause(IRQ_REC_DROPPED), "rec_overflow after the clear");
    check_irq_line(0, "rec_overflow after the clear");
    for (int ch = 0; ch < count; ch++) check_generations(ch, "rec_overflow");
    $display("rec_overflow: %0d records dropped, %0d arrived", env.sb.dropped, env.rec_count);
  endtask

  // ==========================================================================
  // irq
  // ==========================================================================

  // START_AT whose start index has passed, refused on the channel's next sample
  task arm_refusal(int ch);
    env.write(bank(ch, CH_START_INDEX), env.block_index(ch) - FAR_BEHIND);
    env.write(bank(ch, CH_COMMAND), CMD_START_AT);
  endtask

  // Clear of the start-refused cause a number of clocks after the sample
  // that raises it. Returns whether the cause is still pending.
  task clear_race(int ch, int offset, output bit pending);
    glj_apb_req clear;
    int unsigned value;
    longint unsigned sample_cycle;
    env.pause_input(20);
    arm_refusal(ch);
    env.wait_cycles(100);
    env.write(REG_IRQ_STATUS, cause(IRQ_START_REFUSED), 4'hF, 0);

    // Sample taken at sample_cycle + 1, the clear completes two clocks after its post
    sample_cycle = env.cycles + 10;
    env.inject_at = sample_cycle;
    env.inject_channel = ch;
    clear = env.post(
        1,
        REG_IRQ_STATUS,
        cause(
            IRQ_START_REFUSED
        ),
        0,
        longint'(sample_cycle) + 1 + longint'(offset) - 2
    );
    while (!clear.done) env.wait_cycles(1);
    env.wait_cycles(100);
    env.read(REG_IRQ_RAW, value, 0);
    pending = value[IRQ_START_REFUSED];
    if (longint'(clear.done_cycle) != longint'(env.inject_cycle) + 1 + longint'(offset)) begin
      error($sformatf(
            "irq: clear at offset %0d completed at %0d, sample at %0d",
            offset,
            clear.done_cycle,
            env.inject_cycle + 1
            ));
    end

    // The model cannot know the clock of the event
    model.chan[ch].irq_start_refused = pending;
  endtask

  task irq();
    int a;
    int b;
    int c;
    int d;
    int e;
    int unsigned value;
    int unsigned raised;
    bit pending;
    int first_clear;
    bit [MAX_CHANNELS-1:0] five;
    longint unsigned deadline;
    glj_channel_config settings;
    a = 2 % num_channels;
    b = 8 % num_channels;
    c = 15 % num_channels;
    d = 23 % num_channels;
    e = 29 % num_channels;
    five = (32'd1 << a) | (32'd1 << b) | (32'd1 << c) | (32'd1 << d) | (32'd1 << e);
    env.log_records = 1;
    setup(LOSS_INTERVAL, 4, 4, 64);
    env.write(REG_IRQ_ENABLE, 0);
    settings = directed(a, 9, 0, 100.0, 20.0);
    settings = directed(b, 9, 0, 500.0, 20.0);
    settings = directed(c, 10, 0, -300.0, 20.0);
    settings = directed(d, 9, 0, 0.0, 10.0);
    settings = directed(e, 9, 0, 200.0, 20.0);
    settings.level_dbfs = 6.0;
    channelizer.configure(e, settings);
    foreach (cfg[ch]) if (five[ch]) program_channel(ch);
    check_irq_raw(0, '1, "irq at the start");
    check_irq_line(0, "irq at the start");

    // Start refused, masked, then enabled, disabled and cleared
    env.order(ORDER_ROUND_ROBIN, 32'd1 << a, 1.0);
    arm_refusal(a);
    env.wait_cycles(300);
    env.read(REG_IRQ_RAW, value);
    env.read(REG_IRQ_STATUS, value);
    check_irq_line(0, "start refused, masked");
    env.write(REG_IRQ_ENABLE, cause(IRQ_START_REFUSED));
    env.read(REG_IRQ_STATUS, value);
    check_irq_line(1, "start refused, enabled");
    repeat (200) begin
      env.wait_cycles(1);
      if (!env.vif.o_irq) begin
        error("irq: o_irq dropped while the cause is pending");
        break;
      end
    end
    env.write(REG_IRQ_ENABLE, 0);
    check_irq_line(0, "start refused, disabled again");
    env.write(REG_IRQ_STATUS, 0);
    env.write(REG_IRQ_RAW, '1);
    check_irq_raw(cause(IRQ_START_REFUSED), '1, "after writes of zero and to IRQ_RAW");
    env.write(REG_IRQ_STATUS, cause(IRQ_START_REFUSED));
    check_irq_raw(0, '1, "after the clear of a masked cause");

    // Clear and event near the same clock
    first_clear = CLEAR_HIGH + 1;
    for (int offset = CLEAR_LOW; offset <= CLEAR_HIGH; offset++) begin
      clear_race(a, offset, pending);
      if (offset <= 0 && !pending)
        error($sformatf("irq: clear %0d clocks before the sample won", -offset));
      if (!pending && offset < first_clear) first_clear = offset;
      if (pending && offset > first_clear) begin
        $display("irq: note, cause pending again for a clear %0d clocks after the sample", offset);
      end
    end
    if (first_clear > CLEAR_HIGH) begin
      error($sformatf("irq: a clear %0d clocks after the sample left the cause set", CLEAR_HIGH));
    end
    $display("irq: clears from %0d clocks after the sample remove the refusal", first_clear);
    env.write(REG_IRQ_STATUS, cause(IRQ_START_REFUSED), 4'hF, 0);
    model.chan[a].irq_start_refused = 0;
    arm_refusal(a);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << a, 1.0);
    env.wait_cycles(300);

    // Lock lost in track once the input goes to zero. The input stops just
    // after an interval ends, so the channel is lost before the next interval
    // ends and no record is made from samples without a defined phase.
    env.write(REG_IRQ_ENABLE, cause(IRQ_LOCK_LOST));
    env.order(ORDER_ROUND_ROBIN, 32'd1 << b, 1.0);
    start(b, 300);
    wait_more_tracks(b, 2, 100000, "irq");
    check_irq_line(0, "before lock lost");
    wait_track_made(b);
    settings = channelizer.settings(b);
    settings.signal_enable = 0;
    settings.noise_enable = 0;
    channelizer.configure(b, settings);
    deadline = env.cycles + 40000;
    while (model.chan[b].state != ST_LOST && env.cycles < deadline) env.wait_cycles(100);
    env.wait_cycles(2000);
    if (model.chan[b].state != ST_LOST) error("irq: ch b did not lose lock");
    check_irq_raw(cause(IRQ_START_REFUSED) | cause(IRQ_LOCK_LOST), '1, "lock lost");
    check_irq_line(1, "lock lost");

    // Record dropped under a stall
    env.write(REG_INTERVAL_N, 4);
    env.write(REG_IRQ_ENABLE, cause(IRQ_REC_DROPPED));
    check_irq_line(0, "lock lost masked");
    env.sb.allow_drops = 1;
    env.order(ORDER_ROUND_ROBIN, 32'd1 << c, 1.0);
    start(c, 300);
    wait_more_tracks(c, 2, 100000, "irq");
    env.ready(env.rec_ready, READY_NEVER);
    deadline = env.cycles + 400000;
    value = 0;
    while (value[IRQ_REC_DROPPED] == 0 && env.cycles < deadline) begin
      env.wait_cycles(1000);
      env.read(REG_IRQ_RAW, value, 0);
    end
    if (value[IRQ_REC_DROPPED] == 0) error("irq: no record dropped in 400,000 clocks of stall");
    check_irq_line(1, "record dropped");
    env.ready(env.rec_ready, READY_ALWAYS);
    env.wait_cycles(2000);
    wait_more_tracks(c, 2, 100000, "irq after the stall");
    env.write(bank(c, CH_COMMAND), CMD_STOP);
    env.wait_cycles(5000);

    // Gain word late after a stall that ends past the word's index
    env.write(REG_IRQ_ENABLE, cause(IRQ_GAIN_LATE));
    check_irq_line(0, "record dropped masked");
    env.write(REG_AGC_CFG, 9);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << d, 1.0);
    enable_agc(32'd1 << d);
    env.wait_cycles(3000);
    check_irq_raw(0, cause(IRQ_GAIN_LATE), "gain words on time");
    env.ready(env.gain_ready, READY_NEVER);
    env.wait_cycles(1500);
    while (model.chan[d].agc.count < GAIN_LEAD + QUIET_SAMPLES
           || model.chan[d].agc.count + QUIET_SAMPLES > model.chan[d].agc.block_length) begin
      env.wait_cycles(1);
    end
    env.ready(env.gain_ready, READY_ALWAYS);
    env.wait_cycles(200);
    if (env.sb.late_count[d] == 0) error("irq: no late gain word after the stall");
    check_irq_raw(cause(IRQ_GAIN_LATE), cause(IRQ_GAIN_LATE), "gain word late");
    check_irq_line(1, "gain word late");

    // Saturation: full-scale input with the AGC on and the channel tracking
    env.write(REG_IRQ_ENABLE, cause(IRQ_SATURATION));
    check_irq_line(0, "gain word late masked");
    check_irq_raw(0, cause(IRQ_SATURATION), "before full-scale input");
    env.order(ORDER_ROUND_ROBIN, 32'd1 << e, 1.0);
    enable_agc((32'd1 << d) | (32'd1 << e));
    start(e, 300);
    deadline = env.cycles + 20000;
    value = 0;
    while (value[IRQ_SATURATION] == 0 && env.cycles < deadline) begin
      env.wait_cycles(500);
      env.read(REG_IRQ_RAW, value, 0);
    end
    if (channelizer.full_scale_count(e) == 0) error("irq: input of ch e never reached full scale");
    if (value[IRQ_SATURATION] == 0) error("irq: no saturation cause after full-scale input");
    check_irq_line(1, "saturation");
    env.write(bank(e, CH_COMMAND), CMD_STOP);
    env.write(REG_AGC_ENABLE, 0);
    env.pause_input(5000);

    // Every cause pending: masking, level and clearing one at a time
    raised = cause(IRQ_START_REFUSED) | cause(IRQ_LOCK_LOST) | cause(IRQ_REC_DROPPED) |
        cause(IRQ_GAIN_LATE) | cause(IRQ_SATURATION);
    check_irq_raw(raised, '1, "every cause");
    env.write(REG_IRQ_ENABLE, 0);
    check_irq_line(0, "every cause masked");
    for (int bit_number = 0; bit_number < 5; bit_number++) begin
      env.write(REG_IRQ_ENABLE, cause(bit_number));
      env.read(REG_IRQ_STATUS, value, 0);
      if (value != cause(bit_number)) begin
        error($sformatf("irq: IRQ_STATUS 0x%02x with only cause %0d enabled", value, bit_number));
      end
      check_irq_line(1, $sformatf("cause %0d alone", bit_number));
    end
    env.write(REG_IRQ_ENABLE, MASK_IRQ);
    for (int bit_number = 0; bit_number < 5; bit_number++) begin
      env.write(REG_IRQ_STATUS, cause(bit_number), 4'hF, 0);
      raised &= ~cause(bit_number);
      env.read(REG_IRQ_STATUS, value, 0);
      if (value != raised) begin
        error($sformatf(
              "irq: IRQ_STATUS 0x%02x after clearing cause %0d, expected 0x%02x",
              value,
              bit_number,
              raised
              ));
      end
      check_irq_line(raised != 0, $sformatf("after clearing cause %0d", bit_number));
    end
    drain();
    check_dropped();
  endtask

  // ==========================================================================
  // start_acq_refused
  // ==========================================================================

  // START_ACQ refused without any effect
  task refused_acq(int ch, string what);
    int log_start;
    int position;
    int unsigned earlier;
    int unsigned later;
    int unsigned raw;
    bit accepted;
    glj_top_record rec;
    env.read(bank(ch, CH_STATUS), earlier, 0);
    log_start = env.rec_log[ch].size();
    start_acq(ch, cfg[ch].period, what, accepted);
    env.wait_cycles(QUIET_CLOCKS);
    env.read(bank(ch, CH_STATUS), later);
    if (((later ^ earlier) & STATUS_MASK_STATE_GEN) != 0) begin
      error($sformatf("%s: CH_STATUS 0x%08x before START_ACQ, 0x%08x after", what, earlier, later));
    end
    for (position = log_start; position < env.rec_log[ch].size(); position++) begin
      rec = logged(ch, position);
      if (rec.kind == KIND_ACQ || (rec.kind == KIND_EVENT
          && (rec.event_code == EV_STARTED || rec.event_code == EV_START_REFUSED))) begin
        error($sformatf("%s: %s after a refused START_ACQ", what, rec.describe()));
      end
    end
    env.read(REG_IRQ_RAW, raw, 0);
    if (raw[IRQ_START_REFUSED]) error($sformatf("%s: start-refused cause raised", what));
  endtask

  task start_acq_refused();
    int ch;
    int position;
    int log_start;
    int unsigned value;
    longint unsigned deadline;
    glj_top_record rec;
    glj_channel_config settings;
    glj_channel_config silent;
    ch = 12 % num_channels;
    env.log_records = 1;
    setup(LOSS_INTERVAL, 4, 4, 64);
    settings = directed(ch, ACQ_DEGREE, 0, 100.0, 20.0);
    program_channel(ch);
    env.write(REG_ACQ_CFG, (32'd1 << ACQ_AUTO_BIT) | ACQ_RETRIES);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 1.0);
    env.wait_cycles(200);

    // Idle with a valid configuration and window
    refused_acq(ch, "start_acq_refused in idle");

    // Running
    start(ch, 300);
    wait_more_tracks(ch, 1, 100000, "start_acq_refused");
    refused_acq(ch, "start_acq_refused in track");

    // Lost with AUTO_REACQUIRE set
    wait_track_made(ch);
    silent = settings.copy();
    silent.signal_enable = 0;
    silent.noise_enable = 0;
    channelizer.configure(ch, silent);
    log_start = env.rec_log[ch].size();
    wait_logged(ch, log_start, KIND_EVENT, EV_LOCK_LOST, 40000, position);
    if (position < 0) begin
      error("start_acq_refused: no lock-lost event with the input at zero");
    end else begin
      env.wait_cycles(QUIET_CLOCKS);
      if (env.rec_log[ch].size() != position + 1) begin
        rec = logged(ch, position + 1);
        error($sformatf("start_acq_refused: %s after lock lost with AUTO_REACQUIRE", rec.describe()
              ));
      end
      env.read(bank(ch, CH_STATUS), value);
      if ((value & 32'h7) != ST_LOST)
        error($sformatf("start_acq_refused: CH_STATUS 0x%08x after lock lost", value));
      env.write(REG_IRQ_STATUS, cause(IRQ_LOCK_LOST));
      refused_acq(ch, "start_acq_refused in lost");
    end

    // START_AT still runs from lost
    channelizer.configure(ch, settings);
    start(ch, 300);
    wait_more_tracks(ch, 1, 100000, "start_acq_refused after lost");
    env.write(bank(ch, CH_COMMAND), CMD_STOP);
    drain();
    check_dropped();
    check_generations(ch, "start_acq_refused");
  endtask

  // ==========================================================================
  // start_acq_next
  // ==========================================================================

  // Dense and sparse input around the command
  task start_acq_next();
    int ch;
    int position;
    int log_start;
    int unsigned value;
    real rates[2] = '{1.0, 0.05};
    glj_apb_req command;
    glj_top_record rec;
    glj_channel_config settings;
    ch = 14 % num_channels;
    env.log_records = 1;
    setup();
    settings = directed(ch, ACQ_DEGREE, 0, 100.0, 10.0);
    program_channel(ch);
    foreach (rates[r]) begin
      env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, rates[r]);
      env.wait_cycles(200);
      for (int trial = 0; trial < NEXT_TRIALS; trial++) begin
        log_start = env.rec_log[ch].size();
        acq_begin(ch, cfg[ch].period, "start_acq_next", position);
        if (position < 0) return;
        rec = logged(ch, position);
        $display("start_acq_next: rate %0.2f, START_ACQ at CH_SAMPLE_INDEX %0d, S_A %0d", rates[r],
                 acq_command.done_index, rec.index);
        check_acq_started(ch, position, "start_acq_next");
        env.read(bank(ch, CH_STATUS), value);
        env.wait_cycles($urandom_range(HOLD_HIGH, HOLD_LOW));
        acq_end(ch, log_start + 1, "start_acq_next");
      end
    end
    drain();
    check_dropped();
    check_generations(ch, "start_acq_next");
  endtask

  // ==========================================================================
  // agc_handoff
  // ==========================================================================

  // CH_AGC_GAIN against the last gain word, with the input held
  task check_agc_gain(int ch, string what);
    int unsigned value;
    env.pause_input(300);
    env.read(bank(ch, CH_AGC_GAIN), value, 0);
    if (sign_extend16(value) != env.sb.last_gain[ch]) begin
      error($sformatf(
            "%s: ch %0d CH_AGC_GAIN %0d, last word %0d at index %0d",
            what,
            ch,
            sign_extend16(
                value
            ),
            env.sb.last_gain[ch],
            env.block_index(
                ch
            )
            ));
    end
    env.resume_input();
  endtask

  // Matched gain words
  task watch_gain_words(int ch, ref int unsigned blocks[$], ref int gains[$], ref bit lates[$]);
    int seen;
    seen = 0;
    forever begin
      env.wait_cycles(1);
      while (seen < env.sb.word_blocks[ch].size()) begin
        blocks.push_back(env.sb.word_blocks[ch][seen]);
        lates.push_back(env.sb.word_lates[ch][seen]);
        gains.push_back(env.sb.last_gain[ch]);
        seen++;
      end
    end
  endtask

  // Input level falling slowly from near the setpoint, so that every block is
  // a loop update, the integrator carries the ramp and the gain climbs far
  // from zero. The steps are given two at a time as the channel reaches
  // them, because the channelizer does not keep a long list of level steps
  // in order.
  task ramp_level(int ch, glj_channel_config settings);
    glj_channel_config current;
    glj_level_step_t step;
    longint base;
    base = channelizer.channels[ch].next_model_index;
    for (int k = 1; k <= RAMP_STEPS; k++) begin
      current = settings.copy();
      current.level_steps.delete();
      step.index = 0;
      step.level_dbfs = RAMP_START_DBFS - RAMP_STEP_DB * real'(k - 1);
      current.level_steps.push_back(step);
      step.index = base + longint'(k) * longint'(RAMP_SAMPLES);
      step.level_dbfs = RAMP_START_DBFS - RAMP_STEP_DB * real'(k);
      current.level_steps.push_back(step);
      channelizer.configure(ch, current);
      while (channelizer.channels[ch].next_model_index < step.index) env.wait_cycles(1);
    end
  endtask

  task agc_handoff();
    int ch;
    int from;
    int position;
    bit accepted;
    int unsigned window;
    int unsigned first_index;
    int unsigned handoff;
    int unsigned word_blocks[$];
    int word_gains[$];
    bit word_lates[$];
    int earlier;
    int later;
    int straddle;
    real predicted;
    real integrator;
    real tolerance;
    glj_agc_block block;
    acq_fields_t fields;
    glj_channel_config settings;
    ch = 9 % num_channels;
    env.log_records = 1;
    setup();
    settings = directed(ch, ACQ_DEGREE, 0, 150.0, 10.0);

    settings.level_dbfs = RAMP_START_DBFS;
    channelizer.configure(ch, settings);
    program_channel(ch);
    window = cfg[ch].period;
    env.write(REG_AGC_CFG, AGC_BLOCK_LOG2);
    env.write(REG_AGC_GAINS, (AGC_KI << 16) | AGC_KP);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 1.0);
    env.wait_cycles(100);
    enable_agc(32'd1 << ch);
    fork
      watch_gain_words(ch, word_blocks, word_gains, word_lates);
      ramp_level(ch, settings);
    join_none
    env.wait_cycles(12000);
    check_agc_gain(ch, "agc_handoff before the start");

    // Acquisition with the loop running
    from = env.rec_log[ch].size();
    start_acq(ch, window, "agc_handoff", accepted);
    if (!accepted) return;
    wait_logged(ch, from, KIND_EVENT, EV_STARTED, EVENT_WAIT, position);
    if (position < 0) begin
      error("agc_handoff: no started event after START_ACQ");
      return;
    end
    check_agc_gain(ch, "agc_handoff in acquire");

    // Around the handoff sample
    wait_logged(ch, from, KIND_ACQ, 0, ACQ_BUDGET, position);
    if (position < 0) begin
      error("agc_handoff: no acquisition record");
      return;
    end
    fields = acq_fields(ch, position);
    first_index = fields.first_index;
    handoff = first_index + handoff_distance(window);
    wait_index(ch, handoff - HANDOFF_GUARD);
    check_agc_gain(ch, "agc_handoff just before the handoff");
    wait_index(ch, handoff + HANDOFF_GUARD);
    check_agc_gain(ch, "agc_handoff just after the handoff");
    wait_more_tracks(ch, 2, 100000, "agc_handoff");
    check_agc_gain(ch, "agc_handoff in track");
    check_acq_run(ch, from, window, "agc_handoff", handoff);
    env.write(bank(ch, CH_COMMAND), CMD_STOP);
    drain();
    check_dropped();
    check_generations(ch, "agc_handoff");

    // Words across the handoff
    earlier = -1;
    later = -1;
    straddle = 0;
    foreach (word_blocks[k]) begin
      block = model.chan[ch].agc.blocks[word_blocks[k]];
      if (int'(block.last_index - handoff) < 0) begin
        earlier = k;
      end else if (later < 0) begin
        later = k;
      end
      if (int'(block.last_index - handoff) >= 0
          && int'(block.last_index - handoff) < (1 << AGC_BLOCK_LOG2)) begin
        straddle++;
        if (word_lates[k])
          error($sformatf("agc_handoff: word of block %0d across the handoff late", word_blocks[k]
                ));
      end
    end
    if (earlier + 1 < MIN_WORDS_EACH_SIDE || word_blocks.size() - later < MIN_WORDS_EACH_SIDE
        || later != earlier + 1 || straddle != 1) begin
      error($sformatf(
            "agc_handoff: %0d words, last before the handoff %0d, first after %0d, %0d across",
            word_blocks.size(),
            earlier,
            later,
            straddle
            ));
      return;
    end
    predicted = real'(word_gains[earlier]);
    integrator = (earlier > 0 && word_blocks[earlier] == word_blocks[earlier-1] + 1)
        ? real'(word_gains[earlier] - word_gains[earlier-1])
        - real'(AGC_KP) * model.chan[ch].agc.blocks[word_blocks[earlier]].error / 256.0 : 0.0;
    for (int b = word_blocks[earlier] + 1; b <= word_blocks[later]; b++) begin
      predicted = glj_model_agc::loop_step(predicted, integrator, model.chan[ch].agc.blocks[b]);
    end
    tolerance = glj_top_scoreboard::gain_tolerance(word_blocks[later] - word_blocks[earlier],
                                                   model.chan[ch].agc.blocks[word_blocks[later]]);
    $display(
        "agc_handoff: handoff at %0d, words %0d and %0d of blocks %0d and %0d: %0d, %0d, predicted %0.2f",
        handoff, earlier, later, word_blocks[earlier], word_blocks[later], word_gains[earlier],
        word_gains[later], predicted);
    if (abs_real(predicted - real'(word_gains[later])) > tolerance) begin
      error($sformatf(
            "agc_handoff: first word after the handoff %0d, predicted %0.2f from %0d before it",
            word_gains[later],
            predicted,
            word_gains[earlier]
            ));
    end
  endtask

  // ==========================================================================
  // restarts_acq
  // ==========================================================================

  // START_ACQ and its started event, or -1
  task acq_begin(int ch, int unsigned window, string what, output int position);
    bit accepted;
    int from;
    position = -1;
    from = env.rec_log[ch].size();
    start_acq(ch, window, what, accepted);
    if (!accepted) return;
    wait_logged(ch, from, KIND_EVENT, EV_STARTED, EVENT_WAIT, position);
    if (position < 0) error($sformatf("%s: ch %0d no started event after START_ACQ", what, ch));
  endtask

  // STOP and its stopped event, which must follow the records given
  task acq_end(int ch, int records, string what);
    glj_apb_req command;
    int from;
    int position;
    from = env.rec_log[ch].size();
    stop_now(ch, command);
    wait_logged(ch, from, KIND_EVENT, EV_STOPPED, EVENT_WAIT, position);
    if (position < 0) begin
      error($sformatf("%s: ch %0d no stopped event", what, ch));
      return;
    end
    check_stopped(ch, position, command, what);
    if (position != records) begin
      error($sformatf(
            "%s: ch %0d stopped event is record %0d, expected %0d", what, ch, position, records));
    end
  endtask

  task restarts_acq();
    int ch;
    int position;
    int result;
    int unsigned window;
    int unsigned handoff;
    int unsigned started_gen;
    glj_top_record rec;
    glj_channel_config settings;
    ch = 21 % num_channels;
    env.log_records = 1;
    setup();
    settings = directed(ch, ACQ_DEGREE, 0, -250.0, 10.0);
    program_channel(ch);
    window = cfg[ch].period;
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 1.0);
    env.wait_cycles(200);

    // STOP with the capture in flight
    acq_begin(ch, window, "restarts_acq, capture", position);
    if (position < 0) return;
    rec = logged(ch, position);
    wait_index(ch, rec.index + CAPTURE_LENGTH / 2);
    acq_end(ch, position + 1, "restarts_acq, capture");

    // STOP with the search in flight
    acq_begin(ch, window, "restarts_acq, search", position);
    if (position < 0) return;
    rec = logged(ch, position);
    wait_index(ch, rec.index + CAPTURE_LENGTH + BATCH_CLOCKS / 2);
    if (find_logged(ch, position, KIND_ACQ) >= 0) error("restarts_acq: search ended early");
    acq_end(ch, position + 1, "restarts_acq, search");

    // STOP as soon as the result is out, with the handoff jump in flight
    acq_begin(ch, window, "restarts_acq, handoff", position);
    if (position < 0) return;
    wait_logged(ch, position, KIND_ACQ, 0, ACQ_BUDGET, result);
    if (result < 0) begin
      error("restarts_acq: no acquisition record");
      return;
    end
    acq_end(ch, result + 1, "restarts_acq, handoff");

    // Quick restarts, which wrap the generation twice
    rec = logged(ch, position);
    started_gen = rec.gen;
    for (int round = 0; round < QUICK_RESTARTS; round++) begin
      acq_begin(ch, window, "restarts_acq, quick", position);
      if (position < 0) return;
      rec = logged(ch, position);
      started_gen = (started_gen + 2) % 16;
      if (rec.gen != started_gen) begin
        error($sformatf("restarts_acq: %s, expected generation %0d", rec.describe(), started_gen));
      end
      env.wait_cycles($urandom_range(HOLD_HIGH, HOLD_LOW));
      acq_end(ch, position + 1, "restarts_acq, quick");
    end

    // Last run to track
    acq_begin(ch, window, "restarts_acq, last run", position);
    if (position < 0) return;
    wait_logged(ch, position, KIND_ACQ, 0, ACQ_BUDGET, result);
    wait_more_tracks(ch, 3, 200000, "restarts_acq, last run");
    check_acq_run(ch, position, window, "restarts_acq, last run", handoff);
    env.wait_cycles(QUIET_CLOCKS);
    drain();
    check_dropped();
    check_generations(ch, "restarts_acq");
  endtask

  // ==========================================================================
  // rec_order
  // ==========================================================================

  // First word of a record of the channel on the stream
  function bit presented(int ch, int kind, int event_code);
    logic [127:0] word;
    if (!env.rec_acceptor.vif.monitor_cb.tvalid || env.rec_acceptor.current != null) return 0;
    word = env.rec_acceptor.vif.monitor_cb.tdata;
    if (int'(word[127:124]) != kind || int'(word[123:119]) != ch) return 0;
    return kind != KIND_EVENT || int'(word[111:108]) == event_code;
  endfunction

  // STOP as soon as the record is out, which on a held stream is when its
  // first word is presented. The stopped event must be the channel's next
  // record.
  task stop_after(int ch, int kind, int event_code, bit held, longint unsigned budget, string what);
    int from;
    int position;
    longint unsigned deadline;
    glj_apb_req command;
    glj_top_record rec;
    glj_top_record stopped;
    bit on_stream;
    from = env.rec_log[ch].size();
    deadline = env.cycles + budget;
    if (held) begin
      env.ready(env.rec_ready, READY_NEVER);
      while (!presented(
          ch, kind, event_code
      ) && find_logged(
          ch, from, kind, event_code
      ) < 0 && env.cycles < deadline) begin
        env.wait_cycles(1);
      end
    end else begin
      while (find_logged(ch, from, kind, event_code) < 0 &&
             env.cycles < deadline) begin env.wait_cycles(1);
          end
    end
    if (env.cycles >= deadline) begin
      error($sformatf("%s: ch %0d no record of kind %0d (event %0d)", what, ch, kind, event_code));
      env.ready(env.rec_ready, READY_ALWAYS);
      return;
    end
    on_stream = presented(ch, kind, event_code);
    stop_now(ch, command);
    env.wait_cycles(300);
    if (held) env.ready(env.rec_ready, READY_RANDOM, 0.5);
    wait_logged(ch, from, KIND_EVENT, EV_STOPPED, EVENT_WAIT, position);
    position = find_logged(ch, from, kind, event_code);
    if (position < 0 || env.rec_log[ch].size() < position + 2) begin
      error($sformatf("%s: ch %0d record or stopped event missing", what, ch));
      return;
    end
    check_stopped(ch, position + 1, command, what);
    rec = logged(ch, position);
    stopped = logged(ch, position + 1);

    // A stop after a lock-lost event carries the generation after it
    if (stopped.gen != (rec.gen + ((kind == KIND_EVENT) ? 1 : 0)) % 16) begin
      error($sformatf("%s: %s after %s", what, stopped.describe(), rec.describe()));
    end
    $display("%s: STOP at index %0d, record %s, then %s", what, command.done_index,
             on_stream ? "held" : "out", stopped.describe());
  endtask

  task rec_order();
    int a;
    int b;
    int from;
    int position;
    bit held;
    bit accepted;
    int unsigned window;
    int unsigned handoff;
    glj_top_record rec;
    glj_channel_config settings;
    glj_channel_config silent;
    a = 5 % num_channels;
    b = 26 % num_channels;
    env.log_records = 1;
    setup(ORDER_INTERVAL, 4, 4, 64);
    settings = directed(b, ACQ_DEGREE, 0, 300.0, 10.0);
    program_channel(b);
    window   = cfg[b].period;
    settings = directed(a, 9, 0, -600.0, 20.0);
    program_channel(a);
    for (int pass = 0; pass < 2; pass++) begin
      held = pass == 1;
      env.ready(env.rec_ready, held ? READY_RANDOM : READY_ALWAYS, 0.5);
      channelizer.configure(a, settings);
      env.order(ORDER_ROUND_ROBIN, 32'd1 << a, 1.0);
      env.wait_cycles(200);

      // Track record, then STOP at once
      start(a, 300);
      wait_more_tracks(a, 1, 100000, "rec_order");
      stop_after(a, KIND_TRACK, 0, held, 60000, $sformatf("rec_order %0d, track", pass));

      // Lock lost, then STOP at once. The input goes to zero once an
      // interval has been written, so the channel is lost before the next
      // interval ends.
      start(a, 300);
      wait_more_tracks(a, 1, 100000, "rec_order");
      silent = settings.copy();
      silent.signal_enable = 0;
      silent.noise_enable = 0;
      channelizer.configure(a, silent);
      stop_after(a, KIND_EVENT, EV_LOCK_LOST, held, 60000, $sformatf(
                 "rec_order %0d, lock lost", pass));
      env.write(REG_IRQ_STATUS, cause(IRQ_LOCK_LOST));

      // Acquisition record and the started event of its handoff, held
      // together in the record FIFO on the second pass
      env.order(ORDER_ROUND_ROBIN, 32'd1 << b, 1.0);
      env.wait_cycles(200);
      from = env.rec_log[b].size();
      start_acq(b, window, "rec_order", accepted);
      if (!accepted) continue;
      wait_logged(b, from, KIND_EVENT, EV_STARTED, EVENT_WAIT, position);
      if (position < 0) begin
        error("rec_order: no started event after START_ACQ");
        continue;
      end
      rec = logged(b, position);
      if (held) begin
        wait_index(b, rec.index + CAPTURE_LENGTH);
        env.ready(env.rec_ready, READY_NEVER);
        wait_index(b, rec.index + handoff_distance(window) + 2 * HANDOFF_TAIL);
        if (env.rec_log[b].size() != from + 1) error("rec_order: record passed a held stream");
        env.ready(env.rec_ready, READY_RANDOM, 0.5);
      end
      wait_more_tracks(b, 1, longint'(ACQ_BUDGET), "rec_order");
      check_acq_run(b, from, window, $sformatf("rec_order %0d", pass), handoff);
      stop_after(b, KIND_TRACK, 0, held, 60000, $sformatf("rec_order %0d, acquired", pass));
    end
    drain();
    check_dropped();
    check_generations(a, "rec_order");
    check_generations(b, "rec_order");
  endtask

  // A mode entry of an old run must not switch a run whose generation has
  // wrapped to the same value, eight stop and start pairs later
  task gen_alias();
    int rounds;
    int ch;
    bit [MAX_CHANNELS-1:0] one;
    glj_channel_config settings;
    ch = 3 % num_channels;
    one = 32'd1 << ch;
    setup();
    settings = directed(ch, 10, 0, 800.0, 10.0);
    program_channel(ch);
    env.order(ORDER_RUNS, one, 1.0, 1, 16);
    env.wait_cycles(300);
    start(ch, 300);
    wait_records(one, 2, 400000, "gen_alias");
    env.write(bank(ch, CH_COMMAND), CMD_STOP);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 7;
    for (int round = 0; round < rounds; round++) begin
      start(ch, 3000);
      env.write(bank(ch, CH_COMMAND), CMD_STOP);
    end
    env.write(REG_LOCK_CFG, (64 << 16) | (12 << 8) | 16);
    start(ch, 300);
    wait_more_tracks(ch, 3, 400000, "gen_alias, last run");
    drain();
    check_generations(ch, "gen_alias");
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  virtual task run(string name);
    case (name)
      "reprogram", "reset_all", "start_arm", "restarts", "apb_reads", "gain_backpressure",
          "rec_overflow", "irq", "start_acq_refused", "start_acq_next", "agc_handoff",
          "restarts_acq", "rec_order", "gen_alias": begin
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
      "reprogram": reprogram();
      "reset_all": reset_all();
      "start_arm": start_arm();
      "restarts": restarts();
      "apb_reads": apb_reads();
      "gain_backpressure": gain_backpressure();
      "rec_overflow": rec_overflow();
      "start_acq_refused": start_acq_refused();
      "start_acq_next": start_acq_next();
      "agc_handoff": agc_handoff();
      "restarts_acq": restarts_acq();
      "rec_order": rec_order();
      "gen_alias": gen_alias();
      default: irq();
    endcase
  endtask
endclass
