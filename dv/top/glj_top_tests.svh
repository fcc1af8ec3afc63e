// ============================================================================
// glj_top_tests.svh
// Top-level test cases
// ============================================================================

class glj_top_tests;
  localparam string POLY_FILE = "dv/tests/cases/primitive_polys.txt";
  localparam int SETTLED_BLOCKS = 15;

  glj_top_env env;
  glj_model model;
  glj_channelizer channelizer;
  int num_channels;
  bit fll_en;
  bit keep_going;
  string errors[$];
  glj_poly_table polys;

  // Programmed code and NCO per channel
  chan_cfg_t cfg[MAX_CHANNELS];

  function new(glj_top_env test_env);
    env = test_env;
    model = test_env.model;
    channelizer = test_env.channelizer;
    num_channels = model.num_channels;
    fll_en = model.fll_en;
    keep_going = $test$plusargs("keep_going");
    polys = new();
  endfunction

  function void error(string text);
    errors.push_back(text);
    $display("test: %s", text);
  endfunction

  function bit [MAX_CHANNELS-1:0] all_channels_mask();
    bit [MAX_CHANNELS-1:0] mask;
    mask = '0;
    for (int ch = 0; ch < num_channels; ch++) mask[ch] = 1'b1;
    return mask;
  endfunction

  function int unsigned bank(int ch, int unsigned offset);
    return BANK_BASE + BANK_STRIDE * ch + offset;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================

  task setup(int unsigned interval_n = 4, int unsigned lock_track = 4, int unsigned lock_max = 16,
             int unsigned pullin_limit = 64);
    env.write(REG_INTERVAL_N, interval_n);
    env.write(REG_LOCK_CFG, (pullin_limit << 16) | (lock_track << 8) | lock_max);
    env.write(REG_IRQ_ENABLE, (32'd1 << IRQ_START_REFUSED) | (32'd1 << IRQ_LOCK_LOST));
  endtask

  // Chip centres near the middle of a sample interval, see the tolerances
  static function real mid_sample_delay(real delay);
    return $floor(delay) + 0.75 + (real'($urandom_range(200)) - 100.0) / 1000.0;
  endfunction

  // Registers of a channel from the channelizer's settings
  function void follow(int ch, glj_channel_config settings);
    real truth;
    cfg[ch].degree = 32'(settings.degree);
    cfg[ch].poly_i = 32'(settings.poly_i);
    cfg[ch].poly_q = 32'(settings.poly_q);
    cfg[ch].seed_i = 32'(settings.seed_i);
    cfg[ch].seed_q = 32'(settings.seed_q);
    cfg[ch].period = 32'(settings.period);
    cfg[ch].spacing = RST_SPACING;

    // Open loop builds start the NCO near the carrier
    truth = settings.carrier_hz / SAMPLE_RATE_HZ * TWO_POW_32;
    cfg[ch].nco_freq = fll_en ? 0 : int'($floor(truth + real'($urandom_range(20000)) - 10000.0));
    channelizer.configure(ch, settings);
  endfunction

  // Directed channel without a second ray
  function glj_channel_config directed(int ch, int degree, int unsigned period, real carrier_hz,
                                       real ecn0_db = 10.0, real doppler = 0.0);
    glj_channel_config settings;
    int unsigned pick_i;
    int unsigned pick_q;
    settings = new();
    pick_i = $urandom();
    pick_q = pick_i + $urandom_range(polys.count(degree) - 1, 1);
    settings.degree = degree;
    settings.poly_i = polys.pick(degree, pick_i);
    settings.poly_q = polys.pick(degree, pick_q);
    settings.seed_i = 64'($urandom_range((1 << degree) - 1, 1));
    settings.seed_q = 64'($urandom_range((1 << degree) - 1, 1));
    settings.period = (period == 0) ? (64'd1 << degree) - 1 : 64'(period);
    settings.delay_chips = mid_sample_delay(real'($urandom_range(400)));
    settings.code_doppler = doppler;
    settings.carrier_hz = carrier_hz;
    settings.carrier_phase_rad = real'($urandom_range(6283)) / 1000.0;
    settings.ecn0_db = ecn0_db;
    settings.noise_enable = ecn0_db < 40.0;
    settings.level_dbfs = -14.0 - real'($urandom_range(80)) / 10.0;
    settings.noise_seed = 64'($urandom());
    follow(ch, settings);
    return settings;
  endfunction

  // Random channel from the stimulus draw, narrowed for functional runs
  function void drawn(int ch);
    glj_channel_draw   draw;
    glj_channel_config settings;
    draw = new();
    draw.degree_low = 8;
    draw.degree_high = 12;
    draw.period_low = 100;
    draw.doppler_max_ppm = 0.0;
    draw.carrier_max_hz = 2000.0;
    draw.ecn0_low_db = 0.0;
    draw.ecn0_high_db = 10.0;
    draw.level_low_dbfs = -24.0;
    draw.level_high_dbfs = -14.0;
    if (draw.randomize() == 0) $fatal(1, "channel draw failed");
    settings = draw.make_config(polys);
    settings.delay_chips = mid_sample_delay(settings.delay_chips);
    follow(ch, settings);
  endfunction

  task program_channel(int ch);
    env.write(bank(ch, CH_POLY_I), cfg[ch].poly_i);
    env.write(bank(ch, CH_POLY_Q), cfg[ch].poly_q);
    env.write(bank(ch, CH_SEED_I), cfg[ch].seed_i);
    env.write(bank(ch, CH_SEED_Q), cfg[ch].seed_q);
    env.write(bank(ch, CH_CODE), (cfg[ch].spacing << 8) | cfg[ch].degree);
    env.write(bank(ch, CH_PERIOD), cfg[ch].period);
    env.write(bank(ch, CH_NCO_FREQ), cfg[ch].nco_freq);
  endtask

  // START_AT a number of the channel's samples ahead, at the true code phase
  task start(int ch, int unsigned lead, real phase_error = 0.0);
    int unsigned index;
    real phi;
    int unsigned chip;
    int unsigned frac;
    index = env.block_index(ch) + lead;
    phi =
        mod_real(channelizer.code_phase(ch, longint'(index)) + phase_error, real'(cfg[ch].period));
    chip = int'($floor(phi));
    frac = int'($floor((phi - real'(chip)) * PHASE_SCALE + 0.5));
    if (frac >= 65536) begin
      frac = 0;
      chip = (chip + 1) % cfg[ch].period;
    end
    env.write(bank(ch, CH_START_INDEX), index);
    env.write(bank(ch, CH_START_CHIP), chip);
    env.write(bank(ch, CH_START_FRAC), frac);
    env.write(bank(ch, CH_COMMAND), CMD_START_AT);
  endtask

  // Moves the code so that its phase at a block index ahead is the given one
  function void place_phase(int ch, int unsigned lead, real phase);
    glj_channel_config settings;
    real now;
    settings = channelizer.settings(ch);
    now = channelizer.code_phase(ch, longint'(env.block_index(ch)) + longint'(lead));
    settings.code_phase_chips += phase - now;
    channelizer.configure(ch, settings);
  endfunction

  // Track records per channel, with a clock budget
  task wait_records(bit [MAX_CHANNELS-1:0] channels, int unsigned count, longint unsigned budget,
                    string what);
    longint unsigned deadline;
    bit done;
    deadline = env.cycles + budget;
    done = 0;
    while (!done) begin
      env.wait_cycles(1000);
      done = 1;
      for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
        if (channels[ch] && env.sb.track_per_ch[ch] < count) done = 0;
      end
      if (env.sb.errors > 0 && !keep_going) done = 1;
      if (!done && env.cycles > deadline) begin
        for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
          if (channels[ch] && env.sb.track_per_ch[ch] < count) begin
            error($sformatf(
                  "%s: ch %0d has %0d of %0d track records after %0d clocks",
                  what,
                  ch,
                  env.sb.track_per_ch[ch],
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

  // Input stopped until every record of the samples sent has left the block
  task drain(int unsigned clocks = 20000);
    env.ready(env.gain_ready, READY_ALWAYS);
    env.ready(env.rec_ready, READY_ALWAYS);
    env.pause_input(clocks);
    env.sb.drained();
  endtask

  task check_dropped();
    int unsigned value;
    env.read(REG_REC_DROPPED, value, 0);
    if (value != env.sb.dropped) begin
      error($sformatf("REC_DROPPED %0d, scoreboard saw %0d dropped", value, env.sb.dropped));
    end
  endtask

  // ==========================================================================
  // one_channel
  // ==========================================================================

  task one_channel();
    int ch;
    int other;
    int unsigned value;
    glj_channel_config settings;
    ch = (num_channels > 7) ? 7 : num_channels - 1;
    other = (ch == 3) ? 0 : 3;

    // Identity and access rules
    env.read(REG_ID, value);
    env.read(REG_VERSION, value);
    env.read(REG_BUILD, value);
    env.read(REG_LOCK_CFG, value);
    env.read(bank(ch, CH_CODE), value);
    env.write(32'h00C, 32'h1234);
    env.write(REG_DLL_KP, 32'h55, 4'h3);
    env.read(REG_DLL_KP, value);
    env.write(REG_ID, 0);
    env.write(bank(ch, CH_COMMAND), CMD_STOP);
    env.write(bank(ch, CH_COMMAND), CMD_START_AT);
    env.write(bank(ch, CH_COMMAND), CMD_START_AT | CMD_STOP);
    env.write(bank(ch, CH_COMMAND), CMD_START_ACQ);
    setup();

    // Large initial offset for the frequency loop
    settings = directed(ch, 10, 0, fll_en ? 3000.0 : 1200.0, 50.0);
    settings = directed(other, 9, 300, 0.0, 50.0);
    program_channel(ch);
    program_channel(other);
    env.order(ORDER_RUNS, 32'd1 << ch, 0.8, 1, 1);
    env.wait_cycles(400);
    env.pause_input(30);
    env.read(bank(ch, CH_SAMPLE_INDEX), value);
    env.read(bank(ch, CH_STATUS), value);
    env.resume_input();

    // Start at a near index
    start(ch, 150);
    env.wait_cycles(200);
    env.write(bank(ch, CH_CODE), (cfg[ch].spacing << 8) | cfg[ch].degree);
    env.write(bank(ch, CH_COMMAND), CMD_START_AT);

    // Start on the other channel after its index has passed
    env.write(bank(other, CH_START_INDEX), 32'hFFFF_FF00);
    env.write(bank(other, CH_COMMAND), CMD_START_AT);
    env.order(ORDER_RUNS, (32'd1 << ch) | (32'd1 << other), 0.8, 1, 8);
    env.wait_cycles(200);
    if (!env.vif.o_irq) error("o_irq low after a refused start");

    wait_records(32'd1 << ch, 3, 200000, "one_channel");
    env.pause_input(2000);
    env.read(REG_IRQ_STATUS, value);
    env.write(REG_IRQ_STATUS, 32'd1 << IRQ_START_REFUSED);
    env.wait_cycles(2);
    if (env.vif.o_irq) error("o_irq high after the cause was cleared");
    env.read(bank(ch, CH_STATUS), value);
    env.read(bank(other, CH_STATUS), value);
    env.read(bank(ch, CH_SAMPLE_INDEX), value);
    env.resume_input();
    wait_records(32'd1 << ch, 4, 100000, "one_channel");

    // Stop in track
    env.write(bank(ch, CH_COMMAND), CMD_STOP);
    env.wait_cycles(100);
    drain();
    env.read(bank(ch, CH_STATUS), value);
    check_dropped();
  endtask

  // ==========================================================================
  // all_channels
  // ==========================================================================

  task all_channels();
    setup();
    for (int ch = 0; ch < num_channels; ch++) begin
      drawn(ch);
      program_channel(ch);
    end
    env.order(ORDER_RUNS, all_channels_mask(), 1.0, 1, 64);
    env.wait_cycles(2000);
    for (int ch = 0; ch < num_channels; ch++) start(ch, 400);
    wait_records(all_channels_mask(), 3, 1500000, "all_channels");
    drain();
    check_dropped();
  endtask

  // ==========================================================================
  // same_channel
  // ==========================================================================

  task same_channel();
    int a;
    int b;
    int c;
    bit [MAX_CHANNELS-1:0] three;
    glj_channel_config settings;
    a = 2 % num_channels;
    b = 9 % num_channels;
    c = 20 % num_channels;
    three = (32'd1 << a) | (32'd1 << b) | (32'd1 << c);
    setup();
    settings = directed(a, 10, 0, 700.0, 5.0);
    settings = directed(b, 11, 0, -1500.0, 5.0);
    settings = directed(c, 9, 0, 200.0, 5.0);
    program_channel(a);
    program_channel(b);
    program_channel(c);
    env.order(ORDER_ROUND_ROBIN, three);
    env.wait_cycles(300);
    start(a, 300);
    start(b, 300);
    start(c, 300);

    // Distance 1, 2 and 3, then runs of random length
    for (int round = 0; round < 12 && (env.sb.errors == 0 || keep_going); round++) begin
      case (round % 4)
        0: env.order(ORDER_ROUND_ROBIN, 32'd1 << a);
        1: env.order(ORDER_ROUND_ROBIN, (32'd1 << a) | (32'd1 << b));
        2: env.order(ORDER_ROUND_ROBIN, three);
        default: env.order(ORDER_RUNS, three, 1.0, 1, 4);
      endcase
      env.wait_cycles(2500);
    end
    env.order(ORDER_ROUND_ROBIN, three);
    wait_records(three, 3, 200000, "same_channel");
    drain();
    check_dropped();
  endtask

  // ==========================================================================
  // period_wrap
  // ==========================================================================

  task period_wrap();
    int a;
    int b;
    int c;
    bit [MAX_CHANNELS-1:0] channels;
    glj_channel_config settings;
    a = 4 % num_channels;
    b = 11 % num_channels;
    c = 17 % num_channels;
    channels = (32'd1 << a) | (32'd1 << b) | (32'd1 << c);
    setup();
    settings = directed(a, 7, 127, 40.0, 50.0, 8.0e-6);
    settings = directed(b, 10, 1000, -30.0, 50.0, -10.0e-6);
    settings = directed(c, 5, 3, 10.0, 50.0, 5.0e-6);
    cfg[a].spacing = 16;
    program_channel(a);
    program_channel(b);
    program_channel(c);
    env.order(ORDER_RUNS, channels, 0.9, 1, 16);
    env.wait_cycles(500);

    // Last chip of the period on one channel, first chip on another
    place_phase(a, 300, 125.75);
    place_phase(b, 300, 999.75);
    start(a, 300);
    start(b, 300);
    start(c, 300);
    wait_records(channels, 6, 400000, "period_wrap");
    drain();
    check_dropped();
  endtask

  // ==========================================================================
  // agc_run
  // ==========================================================================

  task agc_run();
    int a;
    int b;
    int unsigned value;
    glj_agc_block block;
    glj_channel_config settings;
    glj_level_step_t step;
    int blocks;
    real level_sum;
    a = 5 % num_channels;
    b = 12 % num_channels;
    settings = directed(a, 9, 0, 100.0, 0.0);
    settings.level_dbfs = -40.0;
    step.index = channelizer.channels[a].next_model_index + 8000;
    step.level_dbfs = -10.0;
    settings.level_steps.push_back(step);
    step.index += 8000;
    step.level_dbfs = -30.0;
    settings.level_steps.push_back(step);
    channelizer.configure(a, settings);
    settings = directed(b, 9, 0, -100.0, 0.0);
    settings.level_dbfs = -8.0;
    channelizer.configure(b, settings);

    // Enable while no sample is in flight, so blocks start on a known sample
    env.write(REG_AGC_ENABLE, (32'd1 << a) | (32'd1 << b));
    env.wait_cycles(20);

    // Long run of one channel with level steps, then two channels
    env.order(ORDER_ROUND_ROBIN, 32'd1 << a);
    env.wait_cycles(30000);
    env.order(ORDER_RUNS, (32'd1 << a) | (32'd1 << b), 0.95, 1, 200);
    env.wait_cycles(30000);

    env.pause_input(300);
    env.read(bank(a, CH_AGC_GAIN), value, 0);
    if (sign_extend16(value) != env.sb.last_gain[a]) begin
      error($sformatf("CH_AGC_GAIN %0d, last word %0d", sign_extend16(value), env.sb.last_gain[a]));
    end
    env.read(bank(a, CH_AGC_COUNTS), value, 0);
    if (value != 0) error($sformatf("CH_AGC_COUNTS 0x%08x with the gain stream ready", value));

    // Level settled at the setpoint after the last step
    blocks = model.chan[a].agc.blocks.size();
    level_sum = 0.0;
    for (int k = blocks - SETTLED_BLOCKS; k < blocks; k++) begin
      block = model.chan[a].agc.blocks[k];
      level_sum += block.level;
      if (abs_real(block.level - real'(RST_AGC_SETPOINT)) > 64.0) begin
        error(
            $sformatf(
            "ch %0d block %0d level %0.1f against setpoint %0d", a, k, block.level, RST_AGC_SETPOINT
            ));
      end
    end
    if (abs_real(level_sum / real'(SETTLED_BLOCKS) - real'(RST_AGC_SETPOINT)) > 16.0) begin
      error($sformatf(
            "ch %0d mean level %0.1f against setpoint %0d",
            a,
            level_sum / real'(SETTLED_BLOCKS),
            RST_AGC_SETPOINT
            ));
    end
    if (env.sb.apply_checked < 40) error($sformatf("%0d gain words", env.sb.apply_checked));
    $display("agc_run: %0d gain words, worst gain difference %0.2f", env.sb.gain_matched,
             env.sb.worst_gain);
  endtask

  // ==========================================================================
  // backpressure
  // ==========================================================================

  task backpressure();
    bit [MAX_CHANNELS-1:0] channels;
    int unsigned value;
    int count;
    glj_channel_config settings;
    count = (num_channels < 8) ? num_channels : 8;
    channels = '0;
    setup();
    for (int ch = 0; ch < count; ch++) begin
      settings = directed(ch, 9 + ch % 3, 0, real'($urandom_range(2000)) - 1000.0, 5.0);
      program_channel(ch);
      channels[ch] = 1'b1;
    end
    env.write(REG_AGC_CFG, 9);
    env.write(REG_AGC_ENABLE, channels);
    env.sb.allow_drops = 1;
    env.ready(env.rec_ready, READY_STALLS, 0.5, 400, 4000);
    env.ready(env.gain_ready, READY_STALLS, 0.5, 40, 8000);
    env.order(ORDER_BURSTS, channels, 0.7);
    env.wait_cycles(300);
    for (int ch = 0; ch < count; ch++) start(ch, 300);
    wait_records(channels, 3, 600000, "backpressure");
    drain();
    check_dropped();
    for (int ch = 0; ch < count; ch++) begin
      env.read(bank(ch, CH_AGC_COUNTS), value, 0);
      if ((value & 32'hFFFF) != env.sb.late_count[ch]) begin
        error($sformatf(
              "ch %0d late words %0d, scoreboard %0d", ch, value & 32'hFFFF, env.sb.late_count[ch]
              ));
      end
      if ((value >> 16) < env.sb.replaced_count[ch]) begin
        error(
            $sformatf(
            "ch %0d replaced words %0d, scoreboard %0d", ch, value >> 16, env.sb.replaced_count[ch]
            ));
      end
    end
    $display("backpressure: %0d gain words, %0d late, %0d replaced, %0d records dropped",
             env.sb.gain_matched, env.sb.gain_late, env.sb.gain_replaced, env.sb.dropped);
    if (env.sb.errors == 0 && (env.sb.gain_late == 0 || env.sb.gain_replaced == 0)) begin
      error("backpressure left no late or no replaced gain word");
    end
  endtask

  // ==========================================================================
  // reset_mid
  // ==========================================================================

  task reset_mid();
    glj_apb_req first;
    int unsigned value;
    int ch;
    setup();
    for (int k = 0; k < num_channels; k++) begin
      drawn(k);
      program_channel(k);
    end
    env.write(REG_AGC_ENABLE, all_channels_mask());
    env.order(ORDER_RUNS, all_channels_mask(), 1.0, 1, 16);
    env.wait_cycles(1000);
    for (int k = 0; k < num_channels; k++) start(k, 400);
    wait_records(all_channels_mask(), 1, 1000000, "reset_mid");

    // Reset in mid-traffic, with an access on the first clock after it
    first = new();
    first.write = 0;
    first.addr = bank(0, CH_STATUS);
    first.check = 1;
    env.reset(4, first);
    env.wait_cycles(200);
    for (int k = 0; k < num_channels; k++) env.read(bank(k, CH_STATUS), value);
    env.read(REG_INTERVAL_N, value);
    env.read(REG_AGC_ENABLE, value);
    env.wait_cycles(20000);

    // Start at a near index after the reset
    ch = 6 % num_channels;
    setup();
    program_channel(ch);
    start(ch, 300);
    wait_records(32'd1 << ch, 2, 300000, "reset_mid");
    drain();
    check_dropped();
  endtask

  // ==========================================================================
  // dll_gains
  // ==========================================================================

  task dll_gains();
    localparam int unsigned GAIN_KP = 4096;
    localparam int unsigned GAIN_KI = 16384;
    localparam int unsigned GAIN_INTERVAL_N = 32;
    localparam int GAIN_CHANNELS = 4;
    localparam real GAIN_ECN0_DB[GAIN_CHANNELS] = '{-3.0, 0.0, 0.0, 3.0};
    localparam real GAIN_PHASE_ERROR[GAIN_CHANNELS] = '{0.3, -0.3, 0.45, -0.1};
    bit [MAX_CHANNELS-1:0] mask;
    glj_channel_config settings;
    int ch;
    setup(GAIN_INTERVAL_N);
    env.write(REG_DLL_KP, GAIN_KP);
    env.write(REG_DLL_KI, GAIN_KI);

    // Channels spread over the banks
    mask = '0;
    for (int k = 0; k < GAIN_CHANNELS; k++) begin
      ch = (5 + 9 * k) % num_channels;
      settings = directed(ch, 10 + k, 0, 1500.0 - 1000.0 * real'(k), GAIN_ECN0_DB[k]);
      program_channel(ch);
      mask[ch] = 1'b1;
    end
    env.order(ORDER_RUNS, mask, 1.0, 1, 16);
    env.wait_cycles(2000);

    // Starts off the true code phase, so the DLL pulls in at the high gains
    for (int k = 0; k < GAIN_CHANNELS; k++) begin
      start((5 + 9 * k) % num_channels, 400, GAIN_PHASE_ERROR[k]);
    end
    wait_records(mask, 4, 1500000, "dll_gains");
    drain();
    check_dropped();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  virtual task run(string name);
    if (!polys.load(POLY_FILE)) begin
      error($sformatf("cannot read %s", POLY_FILE));
      return;
    end
    case (name)
      "one_channel": one_channel();
      "all_channels": all_channels();
      "same_channel": same_channel();
      "period_wrap": period_wrap();
      "agc_run": agc_run();
      "backpressure": backpressure();
      "reset_mid": reset_mid();
      "dll_gains": dll_gains();
      default: error($sformatf("no test named %s", name));
    endcase
  endtask
endclass
