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
  localparam int QUIET_SAMPLES = 24;
  localparam int CLEAR_LOW = -3;
  localparam int CLEAR_HIGH = 24;
  localparam int unsigned LOSS_INTERVAL = 8;
  localparam int OVERFLOW_CHANNELS = 16;
  localparam longint unsigned REPROGRAM_CLOCKS = 480000;
  localparam longint unsigned REPROGRAM_ORDER_SEED = 64'h5EED_0005;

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

    // START_ACQ is refused in every build, also with a valid configuration
    env.write(bank(ch, CH_COMMAND), CMD_START_ACQ);
    env.read(bank(ch, CH_STATUS), value);

    // One sample of the channel per clock
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 1.0);
    env.wait_cycles(200);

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
  // Dispatch
  // ==========================================================================

  virtual task run(string name);
    case (name)
      "reprogram", "reset_all", "start_arm", "restarts", "apb_reads", "gain_backpressure",
          "rec_overflow", "irq": begin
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
      default: irq();
    endcase
  endtask
endclass
