// ============================================================================
// glj_top_acq_tests.svh
// Top-level acquisition tests against the model
// ============================================================================

class glj_top_acq_tests extends glj_top_ctrl_tests;
  // Level of an rms of 4096 per component, the reset AGC setpoint
  localparam real SEARCH_LEVEL_DBFS = -15.05;
  localparam real SEARCH_ECN0_DB = -6.0;
  localparam real SEARCH_CARRIER_HZ = 300.0;
  localparam real TRUTH_TOLERANCE = 0.75;
  localparam int unsigned SEARCH_SETTLE = 400;
  localparam int unsigned ACQ_IRQ_MASK = 32'h0000_00E0;
  localparam int unsigned SEARCH_TIMEOUT = 3000;
  localparam int unsigned TRAFFIC_OTHERS = 4;
  localparam int unsigned STATUS_STATE_MASK = 32'h0000_0007;
  localparam int unsigned STATUS_GEN_SHIFT = 4;
  localparam real AGC_STEP_DB = 1.0;
  localparam longint unsigned SEARCH_BUDGET = 400000;
  localparam int TIMEOUT_CHANNEL = 28;
  localparam int SILENT_CHANNEL = 3;
  localparam int unsigned SHORT_TIMEOUTS[5] = '{1, 13, 16, 23, 0};
  localparam int unsigned SHORT_PERIOD = 255;
  localparam int unsigned SHORT_OFFSET = 100;
  localparam int unsigned SHORT_WINDOW = 4;
  localparam int unsigned SHORT_BUDGET = 40000;
  localparam int unsigned ABORT_TIMEOUT = 2000;
  localparam int unsigned ABORT_SETTLE = 1000;
  localparam int unsigned ABORT_WINDOW = 64;
  localparam int unsigned LONGEST_TIMEOUT = 32'h0000_FFFF;
  localparam int unsigned UNLIMITED_HOLDS[2] = '{65537, 131074};

  // S_A expected for each channel's latest START_ACQ
  int unsigned search_origin[MAX_CHANNELS];

  function new(glj_top_env test_env);
    super.new(test_env);
    env.log_records = 1;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task search_setup(int unsigned retries = 2, bit auto_reacquire = 0);
    setup();
    env.write(REG_IRQ_ENABLE, cause(IRQ_START_REFUSED) | cause(IRQ_LOCK_LOST) | ACQ_IRQ_MASK);
    env.write(REG_ACQ_CFG, (32'(auto_reacquire) << ACQ_AUTO_BIT) | retries);
  endtask

  // Pilot at the acquisition level, registers written with the window
  task search_channel(int ch, int degree, int unsigned period, int unsigned offset,
                      int unsigned window, real ecn0_db = SEARCH_ECN0_DB);
    glj_channel_config settings;
    settings = directed(ch, degree, period, SEARCH_CARRIER_HZ, ecn0_db);
    settings.level_dbfs = SEARCH_LEVEL_DBFS;
    channelizer.configure(ch, settings);
    program_channel(ch);
    env.write(bank(ch, CH_START_CHIP), offset);
    env.write(bank(ch, CH_ACQ_WINDOW), window);
  endtask

  // START_ACQ with the input held, so that S_A is the channel's next index,
  // and the true code phase at S_A placed at the given chip. The input stays
  // held for a while after the command unless the test resumes it at once.
  task search_start(int ch, real phase, bit at_once = 0);
    int unsigned index;
    bit running;
    running = env.driver.enable;
    env.pause_input(20);
    index = env.block_index(ch);
    if (phase >= 0.0) place_phase_at(ch, index, mod_real(phase, real'(cfg[ch].period)));
    env.write(bank(ch, CH_COMMAND), CMD_START_ACQ);
    search_origin[ch] = index;
    // The start takes 15 clocks from the access phase, so the input held one
    // clock more makes the next sample S_A.
    if (at_once) env.wait_cycles(ACQ_START_CLOCKS + 1);
    else env.wait_cycles(SEARCH_SETTLE);
    if (running) env.resume_input();
  endtask

  function int search_records(int ch);
    int count;
    count = 0;
    foreach (env.rec_log[ch][k]) begin
      if (kind_of(ch, k) == KIND_ACQ) count++;
    end
    return count;
  endfunction

  function glj_top_record search_record(int ch, int number);
    int count;
    count = 0;
    foreach (env.rec_log[ch][k]) begin
      if (kind_of(ch, k) != KIND_ACQ) continue;
      if (count == number) return logged(ch, k);
      count++;
    end
    return null;
  endfunction

  task search_wait(bit [MAX_CHANNELS-1:0] channels, int count, longint unsigned budget,
                   string what);
    longint unsigned deadline;
    bit done;
    deadline = env.cycles + budget;
    done = 0;
    while (!done) begin
      env.wait_cycles(200);
      done = 1;
      for (int ch = 0; ch < num_channels; ch++) begin
        if (channels[ch] && search_records(ch) < count) done = 0;
      end
      if (env.sb.errors > 0 && !keep_going) done = 1;
      if (!done && env.cycles > deadline) begin
        for (int ch = 0; ch < num_channels; ch++) begin
          if (channels[ch] && search_records(ch) < count) begin
            error($sformatf(
                  "%s: ch %0d has %0d of %0d acquisition records after %0d clocks",
                  what,
                  ch,
                  search_records(
                      ch
                  ),
                  count,
                  budget
                  ));
            break;
          end
        end
        done = 1;
      end
    end
  endtask

  // Started event at S_A, detection near the true code phase at S0, and the
  // handoff started event at S0 + L_H(W)
  function void search_truth(int ch, int number, string what);
    glj_top_record rec;
    glj_top_record started;
    int position;
    int count;
    real truth;
    real found;
    int unsigned handoff;
    rec = search_record(ch, number);
    if (rec == null) begin
      error($sformatf("%s: ch %0d has no acquisition record %0d", what, ch, number));
      return;
    end
    if (!rec.acq.detected) begin
      error($sformatf("%s: ch %0d not detected, %s", what, ch, rec.describe()));
      return;
    end
    truth = channelizer.code_phase(ch, longint'(rec.acq.capture_index));
    found = real'(rec.acq.position[0]) / 4.0;
    if (circular_distance(found, truth, real'(cfg[ch].period)) > TRUTH_TOLERANCE) begin
      error($sformatf(
            "%s: ch %0d peak at %0.2f chip, true code phase at S0 %0.3f", what, ch, found, truth));
    end

    // Events around the record
    position = -1;
    count = 0;
    foreach (env.rec_log[ch][k]) begin
      if (kind_of(ch, k) != KIND_ACQ) continue;
      if (count == number) position = k;
      count++;
    end
    handoff = rec.acq.capture_index + glj_model_acq::handoff_lead(model.chan[ch].acq_window);
    if (position + 1 < env.rec_log[ch].size()) begin
      started = logged(ch, position + 1);
      if (started.kind != KIND_EVENT || started.event_code != EV_STARTED
          || started.index != handoff) begin
        error($sformatf(
              "%s: ch %0d %s after the detection, handoff at %0d",
              what,
              ch,
              started.describe(),
              handoff
              ));
      end
    end
    if (number == 0) begin
      started = logged(ch, 0);
      if (started.kind != KIND_EVENT || started.event_code != EV_STARTED
          || started.index != search_origin[ch]) begin
        error($sformatf(
              "%s: ch %0d first record %s, START_ACQ at index %0d",
              what,
              ch,
              started.describe(),
              search_origin[ch]
              ));
      end
    end
    $display("%s: ch %0d S0 %0d (S_A %0d) peak %0.2f chip, truth %0.3f, E0 %0d, noise %0d/%0d",
             what, ch, rec.acq.capture_index, search_origin[ch], found, truth, rec.acq.energy[0],
             rec.acq.noise_sum, rec.acq.cells);
  endfunction

  task check_state(int ch, state_e state, string what);
    int unsigned value;
    env.read(bank(ch, CH_STATUS), value, 0);
    if ((value & STATUS_STATE_MASK) != 32'(state)) begin
      error($sformatf("%s: ch %0d CH_STATUS 0x%08x, expected state %0d", what, ch, value, state));
    end
  endtask

  task check_acq_irq(int unsigned expected, string what);
    int unsigned value;
    env.read(REG_IRQ_RAW, value, 0);
    if ((value & ACQ_IRQ_MASK) != expected) begin
      error($sformatf(
            "%s: IRQ_RAW 0x%02x, acquisition causes 0x%02x expected", what, value, expected));
    end
    env.write(REG_IRQ_STATUS, ACQ_IRQ_MASK);
  endtask

  task finish_run(bit [MAX_CHANNELS-1:0] channels, string what);
    for (int ch = 0; ch < num_channels; ch++) begin
      if (channels[ch]) env.write(bank(ch, CH_COMMAND), CMD_STOP);
    end
    env.wait_cycles(100);
    drain();
    check_dropped();
    $display("%s: %0d acquisition records matched, %0d by the model", what, env.sb.acq_matched,
             glj_model_acq::matched_at);
  endtask

  // ==========================================================================
  // acq_one
  // ==========================================================================

  task acq_one();
    int ch;
    ch = 7 % num_channels;
    search_setup();
    search_channel(ch, 11, 0, 300, 1024);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 0.9);
    env.wait_cycles(500);

    // Input resumed as soon as the start is loaded, so that S_A must be the
    // first sample after that
    search_start(ch, 300.0 + 517.3, 1);
    search_wait(32'd1 << ch, 1, SEARCH_BUDGET, "acq_one");
    search_truth(ch, 0, "acq_one");
    check_acq_irq(cause(IRQ_ACQ_DONE), "acq_one");
    wait_records(32'd1 << ch, 2, 300000, "acq_one");
    check_state(ch, ST_TRACK, "acq_one");
    finish_run(32'd1 << ch, "acq_one");
  endtask

  // ==========================================================================
  // acq_wrap
  // ==========================================================================

  // Window from chip 900 of 1023 over the period end, one pilot just before
  // the end and one in the last chips of the window
  task acq_wrap();
    int a;
    int b;
    bit [MAX_CHANNELS-1:0] both;
    a = 4 % num_channels;
    b = 13 % num_channels;
    both = (32'd1 << a) | (32'd1 << b);
    search_setup();
    search_channel(a, 10, 0, 900, 256);
    search_channel(b, 10, 0, 900, 256);
    env.order(ORDER_ROUND_ROBIN, both);
    env.wait_cycles(500);
    search_start(a, 1022.6);
    search_start(b, 900.0 + 254.6);
    search_wait(both, 1, SEARCH_BUDGET, "acq_wrap");
    search_truth(a, 0, "acq_wrap");
    search_truth(b, 0, "acq_wrap");
    wait_records(both, 2, 400000, "acq_wrap");
    finish_run(both, "acq_wrap");
  endtask

  // ==========================================================================
  // acq_short
  // ==========================================================================

  task acq_short();
    int a;
    int b;
    bit [MAX_CHANNELS-1:0] both;
    a = 20 % num_channels;
    b = 21 % num_channels;
    both = (32'd1 << a) | (32'd1 << b);
    search_setup();
    search_channel(a, 7, 127, 0, 127);
    search_channel(b, 7, 127, 50, 127);
    env.order(ORDER_RUNS, both, 1.0, 1, 16);
    env.wait_cycles(500);
    search_start(a, 77.3);
    search_start(b, 126.8);
    search_wait(both, 1, SEARCH_BUDGET, "acq_short");
    search_truth(a, 0, "acq_short");
    search_truth(b, 0, "acq_short");
    wait_records(both, 2, 300000, "acq_short");
    finish_run(both, "acq_short");
  endtask

  // ==========================================================================
  // acq_traffic
  // ==========================================================================

  // One channel searched alone, then again from reset with START_AT traffic
  // on others. S_A and S0 are its first sample in both runs.
  task traffic_run(int ch, bit [MAX_CHANNELS-1:0] others, glj_channel_config saved[MAX_CHANNELS],
                   output glj_logged_record result[$]);
    for (int k = 0; k < num_channels; k++) begin
      if (k == ch || others[k]) begin
        channelizer.configure(k, saved[k]);
        program_channel(k);
      end
    end
    env.write(bank(ch, CH_START_CHIP), 600);
    env.write(bank(ch, CH_ACQ_WINDOW), 256);
    if (others != '0) begin
      env.order(ORDER_RUNS, others, 1.0, 1, 32);
      env.wait_cycles(2000);
      for (int k = 0; k < num_channels; k++) begin
        if (others[k]) start(k, 300);
      end
    end
    search_start(ch, -1.0);
    env.pause_input(SEARCH_SETTLE);
    env.order(ORDER_RUNS, others | (32'd1 << ch), 1.0, 1, 32);
    search_wait(32'd1 << ch, 1, 2 * SEARCH_BUDGET, "acq_traffic");
    wait_records(32'd1 << ch, 1, 600000, "acq_traffic");
    if (others != '0) wait_records(others, 2, 600000, "acq_traffic");
    search_truth(ch, 0, "acq_traffic");
    result = env.rec_log[ch];
  endtask

  task acq_traffic();
    int ch;
    bit [MAX_CHANNELS-1:0] others;
    glj_channel_config saved[MAX_CHANNELS];
    glj_logged_record alone[$];
    glj_logged_record busy[$];
    glj_channel_config settings;
    int count;
    ch = 9 % num_channels;
    others = '0;
    settings = directed(ch, 10, 0, SEARCH_CARRIER_HZ, SEARCH_ECN0_DB);
    settings.level_dbfs = SEARCH_LEVEL_DBFS;
    settings.code_phase_chips += 600.0 + 131.4 - channelizer.code_phase(ch, 0);
    saved[ch] = settings;
    for (int k = 0; k < TRAFFIC_OTHERS && k + 1 < num_channels; k++) begin
      others[(ch+1+k)%num_channels] = 1'b1;
      settings = directed((ch + 1 + k) % num_channels, 9, 0, 400.0, 5.0);
      saved[(ch+1+k)%num_channels] = settings;
    end

    // Alone
    env.pause_input(20);
    search_setup();
    traffic_run(ch, '0, saved, alone);

    // From reset, with traffic
    env.pause_input(SEARCH_SETTLE);
    env.reset(4);
    channelizer.rewind();
    foreach (env.rec_log[k]) env.rec_log[k].delete();
    foreach (env.sb.track_per_ch[k]) env.sb.track_per_ch[k] = 0;
    search_setup();
    traffic_run(ch, others, saved, busy);

    // Acquisition records and the events around them, bit for bit
    count = 0;
    for (int k = 0; k < alone.size() && k < busy.size(); k++) begin
      if (int'(alone[k].words[0][127:124]) == KIND_TRACK) break;
      count++;
      if (alone[k].words != busy[k].words) begin
        error($sformatf(
              "acq_traffic: ch %0d record %0d differs with traffic: %h against %h",
              ch,
              k,
              busy[k].words[0],
              alone[k].words[0]
              ));
      end
    end
    if (count < 3) error($sformatf("acq_traffic: only %0d records compared", count));
    finish_run(others | (32'd1 << ch), "acq_traffic");
  endtask

  // ==========================================================================
  // acq_capture_stop
  // ==========================================================================

  // The captured channel's input stops half-way, ACQ_TIMEOUT aborts the
  // capture and the channel is stopped. The channel queued behind it then
  // acquires.
  task acq_capture_stop();
    int a;
    int b;
    bit [MAX_CHANNELS-1:0] both;
    glj_top_record rec;
    longint unsigned last_sample;
    longint unsigned aborted_at;
    a = 2 % num_channels;
    b = 3 % num_channels;
    both = (32'd1 << a) | (32'd1 << b);
    search_setup();
    env.write(REG_ACQ_TIMEOUT, SEARCH_TIMEOUT);
    search_channel(a, 9, 0, 100, 64);
    search_channel(b, 9, 0, 200, 64);
    env.order(ORDER_ROUND_ROBIN, both);
    env.wait_cycles(500);
    search_start(a, 130.2);
    search_start(b, 233.7);

    // Input of the captured channel stops after half a capture
    while (env.block_index(a) - search_origin[a] < CAPTURE_SAMPLES / 2) env.wait_cycles(10);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << b);
    last_sample = env.cycles;
    search_wait(32'd1 << a, 1, 4 * SEARCH_TIMEOUT, "acq_capture_stop");
    aborted_at = env.cycles;
    rec = search_record(a, 0);
    if (rec == null || !rec.acq.aborted) begin
      error("acq_capture_stop: no aborted capture");
    end else if (aborted_at < last_sample + SEARCH_TIMEOUT) begin
      error($sformatf(
            "acq_capture_stop: capture aborted %0d clocks after the last sample",
            aborted_at - last_sample
            ));
    end
    env.write(bank(a, CH_COMMAND), CMD_STOP);
    check_irq_line(1'b1, "acq_capture_stop");
    check_acq_irq(cause(IRQ_CAPTURE_ABORTED), "acq_capture_stop");
    check_irq_line(1'b0, "acq_capture_stop");

    // The next channel in the queue
    search_wait(32'd1 << b, 1, SEARCH_BUDGET, "acq_capture_stop");
    search_truth(b, 0, "acq_capture_stop");
    wait_records(32'd1 << b, 1, 200000, "acq_capture_stop");
    if (search_records(a) != 1) begin
      error($sformatf(
            "acq_capture_stop: %0d acquisition records of the stopped channel", search_records(a)));
    end
    finish_run(32'd1 << b, "acq_capture_stop");
  endtask

  // ==========================================================================
  // acq_agc_step
  // ==========================================================================

  task acq_agc_step();
    int ch;
    int other;
    glj_channel_config settings;
    glj_level_step_t step;
    glj_top_record rec;
    ch = 5 % num_channels;
    other = 6 % num_channels;
    search_setup();
    search_channel(ch, 10, 0, 400, 128);
    search_channel(other, 10, 0, 400, 128);
    enable_agc(32'd1 << ch);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch);
    env.wait_cycles(20000);

    // Level step a third into the capture, small enough that every block
    // error stays within 2 dB and the gain follows the loop alone
    search_start(ch, 400.0 + 77.7);
    settings = channelizer.settings(ch);
    step.index = channelizer.channels[ch].next_model_index + CAPTURE_SAMPLES / 3;
    step.level_dbfs = settings.level_dbfs + AGC_STEP_DB;
    settings.level_steps.push_back(step);
    channelizer.configure(ch, settings);
    search_wait(32'd1 << ch, 1, SEARCH_BUDGET, "acq_agc_step");
    rec = search_record(ch, 0);
    if (rec != null && !rec.acq.gain_change) begin
      error($sformatf("acq_agc_step: no gain change in %s", rec.describe()));
    end
    search_truth(ch, 0, "acq_agc_step");

    // Same search without the AGC
    search_start(other, 400.0 + 12.2);
    env.order(ORDER_ROUND_ROBIN, (32'd1 << ch) | (32'd1 << other));
    search_wait(32'd1 << other, 1, SEARCH_BUDGET, "acq_agc_step");
    rec = search_record(other, 0);
    if (rec != null && rec.acq.gain_change) begin
      error($sformatf("acq_agc_step: gain change without the AGC in %s", rec.describe()));
    end
    wait_records((32'd1 << ch) | (32'd1 << other), 1, 300000, "acq_agc_step");
    finish_run((32'd1 << ch) | (32'd1 << other), "acq_agc_step");
  endtask

  // ==========================================================================
  // acq_all
  // ==========================================================================

  // All channels started at once. The channel under capture is fed alone
  // until its result, so that 32 captures fit the run. Results must come in
  // the order of the commands.
  task acq_all();
    int order[$];
    int head;
    int unsigned offset;
    longint unsigned result_cycle[MAX_CHANNELS];
    search_setup();
    for (int ch = 0; ch < num_channels; ch++) begin
      offset = $urandom_range(1000);
      search_channel(ch, 10, 0, offset, 64);
      order.push_back(ch);
    end
    order.shuffle();
    env.order(ORDER_RUNS, all_channels_mask(), 1.0, 1, 64);
    env.wait_cycles(2000);
    env.pause_input(20);
    foreach (order[k]) begin
      search_start(order[k],
                   real'(model.bank[order[k]][CH_START_CHIP/4]) + 2.0 + real'($urandom_range(5800
                   )) / 100.0);
    end

    foreach (order[k]) begin
      head = order[k];
      env.order(ORDER_ROUND_ROBIN, 32'd1 << head);
      search_wait(32'd1 << head, 1, 60000, "acq_all");
      result_cycle[head] = env.cycles;
      for (int ch = 0; ch < num_channels; ch++) begin
        if (ch != head && search_records(ch) != 0 && result_cycle[ch] == 0) begin
          error($sformatf("acq_all: ch %0d result before ch %0d, which was started first", ch, head
                ));
        end
      end
      if (env.sb.errors > 0 && !keep_going) break;
    end
    foreach (order[k]) search_truth(order[k], 0, "acq_all");
    env.order(ORDER_RUNS, all_channels_mask(), 1.0, 1, 64);
    wait_records(all_channels_mask(), 1, 1500000, "acq_all");
    finish_run(all_channels_mask(), "acq_all");
  endtask

  // ==========================================================================
  // acq_retry
  // ==========================================================================

  // Noise alone: three attempts, then lost with acquisition failed. Again
  // with AUTO_REACQUIRE, which starts a new acquisition after the loss.
  task acq_retry();
    int ch;
    int unsigned value;
    int unsigned first_gen;
    glj_channel_config settings;
    glj_top_record rec;
    ch = 11 % num_channels;
    search_setup(2, 0);
    search_channel(ch, 9, 0, 40, 32);
    settings = channelizer.settings(ch);
    settings.signal_enable = 0;
    channelizer.configure(ch, settings);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch);
    env.wait_cycles(500);
    search_start(ch, -1.0);
    search_wait(32'd1 << ch, 3, SEARCH_BUDGET, "acq_retry");
    env.wait_cycles(200);
    for (int k = 0; k < 3; k++) begin
      rec = search_record(ch, k);
      if (rec != null && (rec.acq.detected || rec.acq.attempt != k)) begin
        error($sformatf("acq_retry: attempt %0d gave %s", k, rec.describe()));
      end
    end
    check_state(ch, ST_LOST, "acq_retry");
    check_acq_irq(cause(IRQ_ACQ_FAILED), "acq_retry");
    env.read(bank(ch, CH_STATUS), first_gen, 0);
    first_gen = (first_gen >> STATUS_GEN_SHIFT) & MASK_NIBBLE;

    // Automatic re-acquisition after the loss
    env.write(REG_ACQ_CFG, (32'd1 << ACQ_AUTO_BIT) | 2);
    search_start(ch, -1.0);
    search_wait(32'd1 << ch, 7, SEARCH_BUDGET, "acq_retry");
    env.wait_cycles(200);
    rec = search_record(ch, 6);
    if (rec != null && rec.acq.attempt != 0) begin
      error($sformatf("acq_retry: re-acquisition starts with %s", rec.describe()));
    end
    if (rec != null && rec.gen != int'((first_gen + 3) % 16)) begin
      error($sformatf("acq_retry: re-acquisition generation %0d after %0d", rec.gen, first_gen));
    end
    check_state(ch, ST_ACQUIRE, "acq_retry");
    env.read(REG_IRQ_RAW, value, 0);
    if ((value & cause(IRQ_ACQ_FAILED)) == 0) error("acq_retry: no acquisition failed cause");
    finish_run(32'd1 << ch, "acq_retry");
  endtask

  // ==========================================================================
  // acq_timeout_short
  // ==========================================================================

  // Next acquisition record of a channel from a log position, or null
  task next_search(int ch, int from, int unsigned budget, string what, output glj_top_record rec,
                   output int position);
    wait_logged(ch, from, KIND_ACQ, 0, budget, position);
    rec = null;
    if (position < 0) begin
      error($sformatf("%s: ch %0d has no acquisition record after %0d clocks", what, ch, budget));
      return;
    end
    rec = logged(ch, position);
  endtask

  // S_A of the run, from the last started event before a log position
  function int unsigned origin_before(int ch, int position);
    glj_top_record rec;
    for (int k = position - 1; k >= 0; k--) begin
      rec = logged(ch, k);
      if (rec.kind == KIND_EVENT && rec.event_code == EV_STARTED) return rec.index;
    end
    return 0;
  endfunction

  // A capture of a channel that never goes ACQ_TIMEOUT clocks without a
  // sample, S0 and h0 by the rule
  function void check_full_capture(int ch, glj_top_record rec, int position, int unsigned shown,
                                   string what);
    int unsigned origin;
    origin = origin_before(ch, position);
    $display("%s: ch %0d S_A %0d, %s, index %0d at the record", what, ch, origin, rec.describe(),
             shown);
    if (rec.acq.aborted) begin
      error($sformatf(
            "%s: ch %0d capture aborted at S0 %0d h0 %0d, no gap of ACQ_TIMEOUT clocks",
            what,
            ch,
            rec.acq.capture_index,
            rec.acq.half_chip
            ));
      return;
    end
    if (rec.acq.capture_index - origin >= HALF_RANGE || shown - rec.acq.capture_index
        < CAPTURE_SAMPLES) begin
      error($sformatf(
            "%s: ch %0d capture from S0 %0d with S_A %0d, index %0d at the record",
            what,
            ch,
            rec.acq.capture_index,
            origin,
            shown
            ));
    end
    if (rec.acq.half_chip != (rec.acq.capture_index - origin) % (2 * cfg[ch].period)) begin
      error($sformatf(
            "%s: ch %0d h0 %0d for S0 %0d and S_A %0d",
            what,
            ch,
            rec.acq.half_chip,
            rec.acq.capture_index,
            origin
            ));
    end
  endfunction

  // One sample of a channel every so many clocks while spacing_on is set
  bit spacing_on;

  task spaced_feed(int ch, int unsigned spacing);
    longint unsigned next;
    next = env.cycles + 1;
    while (spacing_on) begin
      env.inject_channel = ch;
      env.inject_at = next;
      while (env.inject_channel >= 0) env.wait_cycles(1);
      next = env.inject_cycle + longint'(spacing);
    end
  endtask

  // START_ACQ while the channel sends one sample every spacing clocks and
  // nothing else is sent
  task spaced_timeout_run(int ch, int unsigned spacing, int unsigned timeout, string what);
    glj_top_record rec;
    int from;
    int position;
    glj_apb_req stop;
    env.pause_input(20);
    env.write(REG_ACQ_TIMEOUT, timeout);
    spacing_on = 1;
    fork
      spaced_feed(ch, spacing);
    join_none
    env.wait_cycles(4 * spacing);
    from = env.rec_log[ch].size();
    env.write(bank(ch, CH_COMMAND), CMD_START_ACQ);
    next_search(ch, from, spacing * CAPTURE_SAMPLES + SHORT_BUDGET, what, rec, position);
    spacing_on = 0;
    env.wait_cycles(2 * spacing);
    if (rec != null && spacing <= timeout) begin
      check_full_capture(ch, rec, position, env.block_index(ch), what);
    end else if (rec != null) begin
      $display("%s: ch %0d %s", what, ch, rec.describe());
      if (!rec.acq.aborted) error($sformatf("%s: ch %0d %s not aborted", what, ch, rec.describe()));
    end
    stop_now(ch, stop);
    env.wait_cycles(200);
    env.resume_input();
  endtask

  // START_ACQ while the channel sends one sample on every clock, so that no
  // clock of the run is without a sample of the channel
  task short_timeout_run(int ch, int unsigned timeout, string what);
    glj_top_record rec;
    int from;
    int position;
    glj_apb_req stop;
    env.write(REG_ACQ_TIMEOUT, timeout);
    from = env.rec_log[ch].size();
    place_phase(ch, ACQ_START_CLOCKS + 4, real'(SHORT_OFFSET) + 1.75);
    env.write(bank(ch, CH_COMMAND), CMD_START_ACQ);
    next_search(ch, from, SHORT_BUDGET, what, rec, position);
    if (rec != null) check_full_capture(ch, rec, position, env.block_index(ch), what);
    stop_now(ch, stop);
    env.wait_cycles(200);
  endtask

  task acq_timeout_short();
    int ch;
    int silent;
    int from;
    int position;
    int unsigned value;
    glj_top_record rec;
    glj_apb_req stop;
    string what;
    ch = TIMEOUT_CHANNEL % num_channels;
    silent = SILENT_CHANNEL % num_channels;
    search_setup(0);
    search_channel(ch, 8, SHORT_PERIOD, SHORT_OFFSET, SHORT_WINDOW);
    search_channel(silent, 8, SHORT_PERIOD, SHORT_OFFSET, SHORT_WINDOW);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 1.0);
    env.wait_cycles(300);
    foreach (SHORT_TIMEOUTS[k]) begin
      short_timeout_run(ch, SHORT_TIMEOUTS[k], $sformatf(
                        "acq_timeout_short, timeout %0d", SHORT_TIMEOUTS[k]));
    end

    // Samples exactly ACQ_TIMEOUT clocks apart are never aborted, one clock
    // more apart they are
    spaced_timeout_run(ch, SHORT_TIMEOUTS[1], SHORT_TIMEOUTS[1], $sformatf(
                       "acq_timeout_short, every %0d clocks", SHORT_TIMEOUTS[1]));
    spaced_timeout_run(ch, SHORT_TIMEOUTS[1] + 1, SHORT_TIMEOUTS[1], $sformatf(
                       "acq_timeout_short, every %0d clocks", SHORT_TIMEOUTS[1] + 1));

    // A channel that never sends after its start sample is aborted behind
    // the capture of one that sends on every clock
    what = "acq_timeout_short, silent channel";
    env.write(REG_ACQ_TIMEOUT, SHORT_TIMEOUTS[1]);
    from = env.rec_log[silent].size();
    position = env.rec_log[ch].size();
    place_phase(ch, ACQ_START_CLOCKS + 4, real'(SHORT_OFFSET) + 1.75);
    env.write(bank(ch, CH_COMMAND), CMD_START_ACQ);
    env.write(bank(silent, CH_COMMAND), CMD_START_ACQ);
    env.inject_channel = silent;
    env.inject_at = env.cycles + 4 * ACQ_START_CLOCKS;
    next_search(ch, position, SHORT_BUDGET, what, rec, position);
    if (rec != null) check_full_capture(ch, rec, position, env.block_index(ch), what);
    next_search(silent, from, SHORT_BUDGET, what, rec, position);
    if (rec != null) begin
      $display("%s: ch %0d %s", what, silent, rec.describe());
      if (!rec.acq.aborted || rec.acq.capture_index != 0 || rec.acq.half_chip != 0) begin
        error($sformatf(
              "%s: ch %0d %s, expected aborted with S0 0 and h0 0", what, silent, rec.describe()));
      end
      if (env.block_index(silent) != origin_before(silent, position) + 1) begin
        error($sformatf("%s: ch %0d sent %0d samples", what, silent, env.block_index(silent)));
      end
    end
    check_state(silent, ST_LOST, what);
    env.read(REG_IRQ_RAW, value, 0);
    if ((value & cause(IRQ_CAPTURE_ABORTED)) == 0) error({what, ": no capture aborted cause"});
    stop_now(ch, stop);
    finish_run(32'd1 << silent, "acq_timeout_short");
  endtask

  // ==========================================================================
  // acq_abort_h0
  // ==========================================================================

  // The second channel's capture starts behind the first one's search and
  // its samples stop in mid-capture. Its aborted record keeps S0 and h0.
  task acq_abort_h0();
    int a;
    int b;
    int from_a;
    int from_b;
    int position;
    int unsigned origin;
    int unsigned half_chip;
    glj_top_record rec;
    glj_apb_req stop;
    string what;
    what = "acq_abort_h0";
    a = 12 % num_channels;
    b = 13 % num_channels;
    search_setup(0);
    env.write(REG_ACQ_TIMEOUT, ABORT_TIMEOUT);
    search_channel(a, 8, SHORT_PERIOD, SHORT_OFFSET, ABORT_WINDOW);
    search_channel(b, 8, SHORT_PERIOD, SHORT_OFFSET, ABORT_WINDOW);
    env.order(ORDER_ROUND_ROBIN, (32'd1 << a) | (32'd1 << b), 1.0);
    env.wait_cycles(300);
    from_a = env.rec_log[a].size();
    from_b = env.rec_log[b].size();
    place_phase(a, ACQ_START_CLOCKS + 4, real'(SHORT_OFFSET) + 20.3);
    env.write(bank(a, CH_COMMAND), CMD_START_ACQ);
    env.write(bank(b, CH_COMMAND), CMD_START_ACQ);

    // The first result leaves the second channel in mid-capture
    next_search(a, from_a, 2 * SHORT_BUDGET, what, rec, position);
    if (rec == null) return;
    stop_now(a, stop);
    env.wait_cycles(ABORT_SETTLE);
    if (env.rec_log[b].size() > from_b + 1) begin
      error($sformatf(
            "%s: ch %0d has %0d records before its input stops",
            what,
            b,
            env.rec_log[b].size() - from_b
            ));
    end
    env.order(ORDER_ROUND_ROBIN, 32'd1 << a, 1.0);
    next_search(b, from_b, 4 * ABORT_TIMEOUT, what, rec, position);
    if (rec == null) return;
    origin = origin_before(b, position);
    half_chip = (rec.acq.capture_index - origin) % (2 * cfg[b].period);
    $display("%s: ch %0d S_A %0d, %s, h0 %0d by the rule", what, b, origin, rec.describe(),
             half_chip);
    if (!rec.acq.aborted) error($sformatf("%s: ch %0d %s not aborted", what, b, rec.describe()));
    if (rec.acq.capture_index - origin >= HALF_RANGE || rec.acq.capture_index == 0) begin
      error($sformatf(
            "%s: ch %0d %s took no sample before its input stopped", what, b, rec.describe()));
    end else if (rec.acq.half_chip != half_chip) begin
      error($sformatf(
            "%s: ch %0d S0 %0d S_A %0d P %0d: h0 %0d, expected %0d",
            what,
            b,
            rec.acq.capture_index,
            origin,
            cfg[b].period,
            rec.acq.half_chip,
            half_chip
            ));
    end
    check_state(b, ST_LOST, what);
    finish_run(32'd1 << b, what);
  endtask

  // ==========================================================================
  // acq_timeout_max
  // ==========================================================================

  // Input held after the channel's last transfer, so that its next transfer
  // comes exactly spacing clocks later and on its own
  task hold_channel(int ch, int unsigned spacing, bit resume, string what,
                    output longint unsigned last, output int unsigned index);
    longint unsigned deadline;
    env.pause_input(0);
    last  = env.accept_cycles[ch][$];
    index = env.block_index(ch);

    // An injected sample is transferred on the clock after inject_at
    env.inject_channel = ch;
    env.inject_at = last + longint'(spacing) - 1;
    deadline = env.inject_at + 100;
    while (env.block_index(ch) == index && env.cycles < deadline) env.wait_cycles(1);
    if (env.block_index(ch) == index || env.accept_cycles[ch][$] != last + longint'(spacing)) begin
      error($sformatf(
            "%s: ch %0d sample %0d sent %0d clocks after the one before, not %0d",
            what,
            ch,
            index,
            env.accept_cycles[ch][$] - last,
            spacing
            ));
    end
    if (resume) env.resume_input();
  endtask

  // A sample index past S0 and within the capture
  function bit inside_capture(glj_top_record rec, int unsigned index);
    return index - rec.acq.capture_index - 1 < 32'(CAPTURE_SAMPLES - 1);
  endfunction

  // Acquisition causes of the only attempt of a run
  function int unsigned outcome_causes(glj_top_record rec);
    if (rec.acq.aborted) return cause(IRQ_CAPTURE_ABORTED) | cause(IRQ_ACQ_FAILED);
    if (rec.acq.detected) return cause(IRQ_ACQ_DONE);
    return cause(IRQ_ACQ_FAILED);
  endfunction

  // START_ACQ with the channel sending on every clock but for one hold
  // halfway through the capture. Two transfers spacing clocks apart leave
  // spacing - 1 clocks without one, so the capture is aborted exactly when
  // spacing exceeds ACQ_TIMEOUT.
  task long_hold_run(int ch, int unsigned spacing, int unsigned timeout, bit resume, string what,
                     output bit done);
    glj_top_record rec;
    glj_apb_req stop;
    int from;
    int position;
    int unsigned matched;
    int unsigned origin;
    int unsigned index;
    longint unsigned last;
    longint unsigned shown;
    done = 0;
    from = env.rec_log[ch].size();
    matched = env.sb.acq_matched;
    search_start(ch, real'(SHORT_OFFSET) + 1.75, 1);
    while (env.block_index(ch) - search_origin[ch] < CAPTURE_SAMPLES / 2) env.wait_cycles(10);
    hold_channel(ch, spacing, resume, what, last, index);
    next_search(ch, from, SHORT_BUDGET, what, rec, position);
    if (rec == null) return;
    done = 1;

    // Position of the hold in the capture
    origin = origin_before(ch, position);
    shown = env.rec_log[ch][position].cycle;
    $display("%s: ch %0d S_A %0d, %s, sample %0d %0d clocks after clock %0d, record on clock %0d",
             what, ch, origin, rec.describe(), index, spacing, last, shown);
    if (!inside_capture(rec, index)) begin
      error($sformatf(
            "%s: ch %0d capture from S0 %0d does not span the hold before sample %0d",
            what,
            ch,
            rec.acq.capture_index,
            index
            ));
    end

    // Outcome against the limit
    if (spacing <= timeout) begin
      check_full_capture(ch, rec, position, env.block_index(ch), what);
    end else begin
      if (!rec.acq.aborted) error($sformatf("%s: ch %0d %s not aborted", what, ch, rec.describe()));
      if (shown < last + longint'(timeout)) begin
        error($sformatf(
              "%s: ch %0d capture aborted %0d clocks after the last sample, ACQ_TIMEOUT %0d",
              what,
              ch,
              shown - last,
              timeout
              ));
      end
      if (rec.acq.half_chip != (rec.acq.capture_index - origin) % (2 * cfg[ch].period)) begin
        error($sformatf(
              "%s: ch %0d h0 %0d for S0 %0d and S_A %0d",
              what,
              ch,
              rec.acq.half_chip,
              rec.acq.capture_index,
              origin
              ));
      end
      check_state(ch, ST_LOST, what);
    end
    if (env.sb.acq_matched != matched + 1) begin
      error($sformatf("%s: ch %0d record not matched against the model", what, ch));
    end
    check_acq_irq(outcome_causes(rec), what);
    stop_now(ch, stop);
    env.wait_cycles(200);
    env.resume_input();
  endtask

  // The longest limit, at its reset value and written after another value.
  // The capture survives a hold of 65,534 clocks without a transfer and is
  // aborted by one of 65,535. The aborted channel stays silent after the
  // hold on the reset value and sends again on the written one.
  task acq_timeout_max();
    int ch;
    int unsigned value;
    bit done;
    string what;
    ch = TIMEOUT_CHANNEL % num_channels;
    search_setup(0);
    search_channel(ch, 8, SHORT_PERIOD, SHORT_OFFSET, SHORT_WINDOW);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 1.0);
    env.wait_cycles(300);
    for (int pass = 0; pass < 2; pass++) begin
      what = pass == 0 ? "acq_timeout_max, reset value" : "acq_timeout_max, written";
      if (pass == 1) begin
        env.write(REG_ACQ_TIMEOUT, 0);
        env.write(REG_ACQ_TIMEOUT, LONGEST_TIMEOUT);
      end
      env.read(REG_ACQ_TIMEOUT, value);
      if (value != LONGEST_TIMEOUT) error($sformatf("%s: ACQ_TIMEOUT reads 0x%08x", what, value));
      long_hold_run(ch, LONGEST_TIMEOUT, LONGEST_TIMEOUT, 1, $sformatf(
                    "%s, %0d clocks apart", what, LONGEST_TIMEOUT), done);
      if (!done) return;
      long_hold_run(ch, LONGEST_TIMEOUT + 1, LONGEST_TIMEOUT, pass == 1, $sformatf(
                    "%s, %0d clocks apart", what, LONGEST_TIMEOUT + 1), done);
      if (!done) return;
    end
    drain();
    check_dropped();
    $display("acq_timeout_max: %0d acquisition records matched", env.sb.acq_matched);
  endtask

  // ==========================================================================
  // acq_timeout_none
  // ==========================================================================

  // No limit: two holds in one capture, past the wrap of a 16-bit and of a
  // 17-bit count of clocks without a transfer, and the capture completes
  // with the samples sent after them
  task acq_timeout_none();
    int ch;
    int from;
    int position;
    int unsigned matched;
    int unsigned index[2];
    longint unsigned last[2];
    longint unsigned shown;
    glj_top_record rec;
    glj_apb_req stop;
    string what;
    what = "acq_timeout_none";
    ch = TIMEOUT_CHANNEL % num_channels;
    search_setup(0);
    search_channel(ch, 8, SHORT_PERIOD, SHORT_OFFSET, SHORT_WINDOW);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 1.0);
    env.wait_cycles(300);
    env.write(REG_ACQ_TIMEOUT, 0);

    // Holds a quarter and half-way through the capture
    from = env.rec_log[ch].size();
    matched = env.sb.acq_matched;
    search_start(ch, real'(SHORT_OFFSET) + 1.75, 1);
    foreach (UNLIMITED_HOLDS[k]) begin
      while (env.block_index(ch) - search_origin[ch] < (k + 1) * CAPTURE_SAMPLES / 4) begin
        env.wait_cycles(10);
      end
      hold_channel(ch, UNLIMITED_HOLDS[k], 1, $sformatf(
                   "%s, %0d clocks apart", what, UNLIMITED_HOLDS[k]), last[k], index[k]);
    end
    next_search(ch, from, SHORT_BUDGET, what, rec, position);
    if (rec == null) return;

    // Complete capture over both holds
    shown = env.rec_log[ch][position].cycle;
    check_full_capture(ch, rec, position, env.block_index(ch), what);
    foreach (index[k]) begin
      if (!inside_capture(rec, index[k])) begin
        error($sformatf(
              "%s: ch %0d capture from S0 %0d does not span the hold before sample %0d",
              what,
              ch,
              rec.acq.capture_index,
              index[k]
              ));
      end
    end
    if (shown <= last[1] + longint'(UNLIMITED_HOLDS[1])) begin
      error($sformatf(
            "%s: ch %0d record on clock %0d, before sample %0d on clock %0d",
            what,
            ch,
            shown,
            index[1],
            last[1] + longint'(UNLIMITED_HOLDS[1])
            ));
    end
    if (env.sb.acq_matched != matched + 1) begin
      error($sformatf("%s: ch %0d record not matched against the model", what, ch));
    end
    check_acq_irq(outcome_causes(rec), what);
    stop_now(ch, stop);
    env.wait_cycles(200);
    drain();
    check_dropped();
    $display("%s: %0d acquisition records matched", what, env.sb.acq_matched);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  virtual task run(string name);
    case (name)
      "acq_one", "acq_wrap", "acq_short", "acq_traffic", "acq_capture_stop", "acq_agc_step",
          "acq_all", "acq_retry", "acq_timeout_short", "acq_abort_h0", "acq_timeout_max",
          "acq_timeout_none": begin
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
      "acq_one": acq_one();
      "acq_wrap": acq_wrap();
      "acq_short": acq_short();
      "acq_traffic": acq_traffic();
      "acq_capture_stop": acq_capture_stop();
      "acq_agc_step": acq_agc_step();
      "acq_all": acq_all();
      "acq_timeout_short": acq_timeout_short();
      "acq_abort_h0": acq_abort_h0();
      "acq_timeout_max": acq_timeout_max();
      "acq_timeout_none": acq_timeout_none();
      default: acq_retry();
    endcase
  endtask
endclass
