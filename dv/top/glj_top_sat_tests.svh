// ============================================================================
// glj_top_sat_tests.svh
// Saturation flags of records and of the AGC
// ============================================================================

class glj_top_sat_tests extends glj_top_bus_tests;

  // agc_integrator_sat
  localparam int AGC_CHANNEL = 9;
  localparam int unsigned AGC_BLOCK_LOG2 = 7;
  localparam int unsigned AGC_BLOCK = 128;
  localparam int unsigned AGC_KP = 16;
  localparam int unsigned AGC_KI = 65535;
  localparam int AGC_GAIN_MIN = -2000;
  localparam int AGC_GAIN_MAX = 0;
  localparam int unsigned CALIBRATION_BLOCKS = 64;
  localparam int MAX_ERROR = 110;
  localparam int MIN_ERROR = 32;
  localparam int STEP_GUARD = 8;
  localparam real CLAMP_GUARD_BLOCKS = 4.0;
  localparam int unsigned SETTLE_BLOCKS = 4;
  localparam longint unsigned AGC_BUDGET = 600000;

  // rho_limit
  localparam int RHO_LIMIT_CHANNELS = 3;
  localparam real RHO_LIMIT_OFFSET[RHO_LIMIT_CHANNELS] = '{0.0, 1.0, 0.9};
  localparam int unsigned WIDE_SPACING = 32;
  localparam int unsigned RHO_LIMIT_INTERVAL = 4;
  localparam int unsigned RHO_LIMIT_RECORDS = 6;
  localparam real RHO_LIMIT_AMPLITUDE = 1000.0;
  localparam real RHO_LIMIT_NOISE = 20.0;
  localparam longint unsigned RHO_LIMIT_BUDGET = 400000;

  // dll_clamp
  localparam int DLL_CHANNEL = 21;
  localparam int unsigned DLL_CLAMP_KP = 2048;
  localparam int unsigned DLL_CLAMP_KI = 65535;
  localparam int unsigned DLL_CLAMP_INTERVAL = 100;
  localparam real RATE_SLOPE = 3.0 / 65536.0;
  localparam real RATE_HOLD = 0.1248;
  localparam int unsigned RAMP_PAST = 6;
  localparam int unsigned RAMP_SAMPLES = 1024;
  localparam int unsigned HELD_INTERVALS = 3;
  localparam int unsigned DLL_CLAMP_SEGMENTS = 3600;
  localparam longint unsigned DLL_CLAMP_BUDGET = 2500000;

  // fn_limit
  localparam int FN_CHANNEL = 27;
  localparam int unsigned FN_INTERVAL = 4;
  localparam real FN_SLOPE = 0.01;
  localparam real FN_HOLD = 1.1;
  localparam int unsigned FN_HELD_SEGMENTS = 40;
  localparam int unsigned FN_SEGMENTS = 400;
  localparam longint unsigned FN_BUDGET = 400000;

  function new(glj_top_env test_env);
    super.new(test_env);
  endfunction

  // ==========================================================================
  // agc_integrator_sat
  // ==========================================================================

  task read_agc_gain(int ch, output int unsigned value);
    env.read(bank(ch, CH_AGC_GAIN), value, 0);
  endtask

  // Enable written while no sample is in flight, so blocks start on a known sample
  task write_agc_enable(int unsigned value);
    env.pause_input(20);
    env.write(REG_AGC_ENABLE, value);
    env.wait_cycles(20);
    env.resume_input();
  endtask

  task expect_flags(int ch, bit flag, bit cause, string what);
    int unsigned value;
    read_agc_gain(ch, value);
    if (value[16] != flag) begin
      error($sformatf("agc_integrator_sat %s: ch %0d CH_AGC_GAIN 0x%08x, J-saturated flag %0d expected",
                      what, ch, value, flag));
    end
    if (value[31:17] != 0) begin
      error($sformatf("agc_integrator_sat %s: ch %0d CH_AGC_GAIN 0x%08x, bits above 16 set", what,
                      ch, value));
    end
    if (sign_extend16(value) != env.sb.last_gain[ch]) begin
      error($sformatf("agc_integrator_sat %s: ch %0d CH_AGC_GAIN %0d, last word %0d", what, ch,
                      sign_extend16(value), env.sb.last_gain[ch]));
    end
    env.read(REG_IRQ_RAW, value, 0);
    if (value[IRQ_SATURATION] != cause) begin
      error($sformatf("agc_integrator_sat %s: IRQ_RAW 0x%08x, saturation cause %0d expected", what,
                      value, cause));
    end
  endtask

  task wait_blocks(int ch, int unsigned count, string what);
    longint unsigned deadline;
    deadline = env.cycles + AGC_BUDGET;
    while (model.chan[ch].agc.blocks.size() < count && env.cycles < deadline) begin
      env.wait_cycles(AGC_BLOCK);
    end
    if (model.chan[ch].agc.blocks.size() < count) begin
      error($sformatf("agc_integrator_sat %s: %0d of %0d blocks", what,
                      model.chan[ch].agc.blocks.size(), count));
    end
  endtask

  // J of a loop block at AGC_GAIN_MAX rising to its limit, the flag and the
  // cause on either side of the clamp, and the flag kept while disabled and
  // cleared by the next enable
  task agc_integrator_sat();
    int ch;
    int error_target;
    int setpoint;
    int unsigned clamp_block;
    real level_sum;
    real level_low;
    real level_high;
    real increment;
    real limit;
    glj_agc_block block;
    glj_channel_config settings;
    ch = AGC_CHANNEL % num_channels;
    settings = directed(ch, 9, 0, 100.0, 50.0);
    settings.level_dbfs = -20.0;
    channelizer.configure(ch, settings);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch);

    // Level of the channel at a gain held at zero
    env.write(REG_AGC_CFG, AGC_BLOCK_LOG2);
    env.write(REG_AGC_GAINS, 0);
    env.write(REG_AGC_LIMITS, 0);
    write_agc_enable(32'd1 << ch);
    wait_blocks(ch, CALIBRATION_BLOCKS, "calibration");
    write_agc_enable(0);
    env.wait_cycles(4 * AGC_BLOCK);
    level_sum  = 0.0;
    level_low  = 1.0e9;
    level_high = -1.0e9;
    for (int k = 0; k < CALIBRATION_BLOCKS; k++) begin
      block = model.chan[ch].agc.blocks[k];
      level_sum += block.level;
      if (block.level < level_low) level_low = block.level;
      if (block.level > level_high) level_high = block.level;
    end

    // Setpoint above the highest level by less than the step threshold
    error_target = MAX_ERROR;
    if (error_target > 128 - STEP_GUARD - int'($ceil(level_high - level_low))) begin
      error_target = 128 - STEP_GUARD - int'($ceil(level_high - level_low));
    end
    if (error_target < MIN_ERROR) begin
      error($sformatf("agc_integrator_sat: block levels spread over %0.1f to %0.1f", level_low,
                      level_high));
      return;
    end
    setpoint = int'($floor(level_low)) + error_target;
    $display("agc_integrator_sat: levels %0.1f to %0.1f (mean %0.1f), setpoint %0d", level_low,
             level_high, level_sum / real'(CALIBRATION_BLOCKS), setpoint);
    env.write(REG_AGC_SETPOINT, 32'(setpoint) & 32'hFFFF);
    env.write(REG_AGC_GAINS, (AGC_KI << 16) | AGC_KP);
    env.write(REG_AGC_LIMITS, (32'(AGC_GAIN_MAX) << 16) | (32'(AGC_GAIN_MIN) & 32'hFFFF));
    env.write(REG_IRQ_STATUS, 32'd1 << IRQ_SATURATION);
    expect_flags(ch, 1'b0, 1'b0, "before the run");

    // Run up to a few blocks short of the clamp
    write_agc_enable(32'd1 << ch);
    limit = 131072.0 - 1.0 / 65536.0;
    increment = real'(AGC_KI) * real'(128 - STEP_GUARD) / 65536.0;
    while (model.chan[ch].agc.integrator < limit - CLAMP_GUARD_BLOCKS * increment
           && !model.chan[ch].agc.integrator_sat && env.cycles < AGC_BUDGET * 2) begin
      env.wait_cycles(AGC_BLOCK);
    end
    if (model.chan[ch].agc.integrator_sat) begin
      error("agc_integrator_sat: J clamped before the check ahead of the clamp");
      return;
    end
    if (model.chan[ch].agc.integrator < limit - CLAMP_GUARD_BLOCKS * increment) begin
      error($sformatf("agc_integrator_sat: J %0.1f after %0d clocks", model.chan[ch].agc.integrator,
                      env.cycles));
      return;
    end
    foreach (model.chan[ch].agc.blocks[k]) begin
      block = model.chan[ch].agc.blocks[k];
      if (k >= CALIBRATION_BLOCKS && (block.attack || block.step)) begin
        error($sformatf("agc_integrator_sat: block %0d is an attack or step block (error %0.0f)",
                        block.number, block.error));
        return;
      end
    end
    expect_flags(ch, 1'b0, 1'b0, "ahead of the clamp");

    // Past the clamp
    while (!model.chan[ch].agc.integrator_sat && env.cycles < AGC_BUDGET * 2) begin
      env.wait_cycles(AGC_BLOCK);
    end
    if (!model.chan[ch].agc.integrator_sat) begin
      error("agc_integrator_sat: J never clamped in the model");
      return;
    end
    clamp_block = model.chan[ch].agc.blocks.size();
    wait_blocks(ch, clamp_block + SETTLE_BLOCKS, "after the clamp");
    $display("agc_integrator_sat: J clamped by block %0d of the run, %0d clocks",
             clamp_block - 1, env.cycles);
    expect_flags(ch, 1'b1, 1'b1, "after the clamp");

    // Kept while disabled and through a cause clear, cleared by the next enable
    write_agc_enable(0);
    env.wait_cycles(4 * AGC_BLOCK);
    env.write(REG_IRQ_STATUS, 32'd1 << IRQ_SATURATION);
    expect_flags(ch, 1'b1, 1'b0, "disabled");
    write_agc_enable(32'd1 << ch);
    env.wait_cycles(2 * AGC_BLOCK);
    wait_blocks(ch, SETTLE_BLOCKS, "enabled again");
    expect_flags(ch, 1'b0, 1'b0, "enabled again");
    env.pause_input(300);
  endtask

  // ==========================================================================
  // rho_limit
  // ==========================================================================

  // Channels held about a chip off their pilot, whose residual quotient is
  // limited, against one on its pilot
  task rho_limit();
    bit [MAX_CHANNELS-1:0] mask;
    glj_channel_config settings;
    int ch;
    setup(RHO_LIMIT_INTERVAL, 1);
    env.write(REG_LOCK_THRESHOLD, 1);
    env.write(REG_DLL_KP, 0);
    env.write(REG_DLL_KI, 0);
    mask = '0;
    for (int k = 0; k < RHO_LIMIT_CHANNELS; k++) begin
      ch = (6 + 8 * k) % num_channels;
      settings = directed(ch, 10, 1023, 0.0);
      set_pilot(ch, settings, RHO_LIMIT_AMPLITUDE, RHO_LIMIT_NOISE);
      cfg[ch].spacing = WIDE_SPACING;
      cfg[ch].nco_freq = 0;
      program_channel(ch);
      mask[ch] = 1'b1;
    end
    env.order(ORDER_ROUND_ROBIN, mask);
    env.wait_cycles(200);
    for (int k = 0; k < RHO_LIMIT_CHANNELS; k++) begin
      start((6 + 8 * k) % num_channels, RHO_LEAD, RHO_LIMIT_OFFSET[k]);
    end
    wait_records(mask, RHO_LIMIT_RECORDS, RHO_LIMIT_BUDGET, "rho_limit");
    drain(SETTLE_CLOCKS);
    check_dropped();

    // Records with the bit expected, none on the pilot
    for (int k = 0; k < RHO_LIMIT_CHANNELS; k++) begin
      ch = (6 + 8 * k) % num_channels;
      $display("rho_limit: ch %0d offset %0.2f chip, %0d of %0d records with saturation", ch,
               RHO_LIMIT_OFFSET[k], env.sb.sat_per_ch[ch], env.sb.track_per_ch[ch]);
      if ((RHO_LIMIT_OFFSET[k] == 0.0) != (env.sb.sat_per_ch[ch] == 0)) begin
        error($sformatf("rho_limit: ch %0d offset %0.2f chip has %0d records with saturation", ch,
                        RHO_LIMIT_OFFSET[k], env.sb.sat_per_ch[ch]));
      end
    end
  endtask

  // ==========================================================================
  // dll_clamp
  // ==========================================================================

  // Code Doppler for a DLL rate, in samples per chip over two
  static function real doppler_for(real rate);
    return 2.0 / (2.0 + rate) - 1.0;
  endfunction

  // New code Doppler from the channel's next sample on, code phase unbroken
  function void set_doppler(int ch, real doppler);
    glj_channel_config settings;
    longint index;
    real previous;
    index = longint'(env.block_index(ch));
    previous = channelizer.code_phase(ch, index);
    settings = channelizer.settings(ch);
    settings.code_doppler = doppler;
    channelizer.configure(ch, settings);
    settings.code_phase_chips += previous - channelizer.code_phase(ch, index);
    channelizer.configure(ch, settings);
  endfunction

  // Code Doppler ramped until the DLL rate reaches its clamp, then held just
  // inside it so that the channel stays in track for the marked intervals
  task dll_clamp();
    glj_channel_config settings;
    int ch;
    bit done;
    bit clamped;
    bit held;
    int unsigned clamp_segment;
    int unsigned held_segment;
    real rate;
    ch = DLL_CHANNEL % num_channels;
    setup(DLL_CLAMP_INTERVAL);
    env.write(REG_DLL_KP, DLL_CLAMP_KP);
    env.write(REG_DLL_KI, DLL_CLAMP_KI);
    settings = directed(ch, 10, 0, 0.0, 30.0);
    cfg[ch].spacing = WIDE_SPACING;
    cfg[ch].nco_freq = 0;
    program_channel(ch);
    model.chan[ch].trace = 1;
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch);
    env.wait_cycles(200);
    start(ch, RHO_LEAD);
    env.wait_cycles(RHO_LEAD);

    // Ramp by the model's segment count until a few segments past the
    // first clamp of the rate, so that the clamp is certain
    done = 0;
    clamped = 0;
    held = 0;
    clamp_segment = 0;
    held_segment = 0;
    while (!done) begin
      env.wait_cycles(RAMP_SAMPLES);
      if (!clamped && model.chan[ch].trace_log.size() > 0
          && model.chan[ch].trace_log[$].rate >= RATE_LIMIT) begin
        clamped = 1;
        clamp_segment = model.chan[ch].segment;
        $display("dll_clamp: rate clamped by segment %0d", clamp_segment - 1);
      end
      if (clamped && !held && model.chan[ch].segment >= clamp_segment + RAMP_PAST) begin
        held = 1;
        held_segment = model.chan[ch].segment;
      end
      rate = held ? RATE_HOLD : RATE_SLOPE * real'(model.chan[ch].segment);
      set_doppler(ch, doppler_for(rate));
      if (model.chan[ch].state != ST_PULLIN && model.chan[ch].state != ST_TRACK) done = 1;
      if (held && model.chan[ch].segment >= held_segment + HELD_INTERVALS * DLL_CLAMP_INTERVAL) begin
        done = 1;
      end
      if (model.chan[ch].segment >= DLL_CLAMP_SEGMENTS) done = 1;
      if (env.cycles > DLL_CLAMP_BUDGET) done = 1;
      if (env.sb.errors > 0 && !keep_going) done = 1;
    end
    drain(SETTLE_CLOCKS);
    check_dropped();
    $display("dll_clamp: ch %0d %0d track records, %0d with saturation, segment %0d, state %0d",
             ch, env.sb.track_per_ch[ch], env.sb.sat_per_ch[ch], model.chan[ch].segment,
             model.chan[ch].state);
    if (env.sb.sat_per_ch[ch] == 0) begin
      error($sformatf("dll_clamp: ch %0d has no record with saturation expected", ch));
    end
    if (env.sb.track_per_ch[ch] <= env.sb.sat_per_ch[ch]) begin
      error($sformatf("dll_clamp: ch %0d has no record ahead of the clamp", ch));
    end
  endtask

  // ==========================================================================
  // fn_limit
  // ==========================================================================

  // New carrier from the channel's next sample on, carrier phase unbroken
  function void set_carrier(int ch, real carrier_hz);
    glj_channel_config settings;
    real cycles;
    settings = channelizer.settings(ch);
    cycles = (settings.carrier_hz - carrier_hz) * real'(channelizer.channels[ch].next_model_index)
        / SAMPLE_RATE_HZ;
    settings.carrier_phase_rad += TWO_PI * (cycles - $floor(cycles));
    settings.carrier_hz = carrier_hz;
    channelizer.configure(ch, settings);
  endfunction

  // Carrier ramped in track with the FLL gains at zero past one turn per
  // segment. Near the prompt's null there the unwrap slips, and the slope of
  // the intervals around the slip passes one turn per segment, so their F_N
  // is limited.
  task fn_limit();
    int ch;
    bit done;
    bit held;
    int unsigned ramp_segment;
    int unsigned held_segment;
    real turns;
    ch = FN_CHANNEL % num_channels;
    setup(FN_INTERVAL);
    env.write(REG_LOCK_THRESHOLD, 1);
    env.write(REG_FLL_KP_PULLIN, 0);
    env.write(REG_FLL_KI_PULLIN, 0);
    env.write(REG_FLL_KP_TRACK, 0);
    env.write(REG_FLL_KI_TRACK, 0);
    void'(directed(ch, 10, 0, 0.0, 30.0));
    cfg[ch].nco_freq = 0;
    program_channel(ch);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch);
    env.wait_cycles(200);
    start(ch, RHO_LEAD);

    // Ramp in turns per segment by the model's segment count once in track
    done = 0;
    held = 0;
    ramp_segment = 0;
    held_segment = 0;
    while (!done) begin
      env.wait_cycles(SEGMENT_LENGTH);
      if (model.chan[ch].state == ST_TRACK && ramp_segment == 0) begin
        ramp_segment = model.chan[ch].segment;
      end
      if (ramp_segment != 0) begin
        turns = FN_SLOPE * real'(model.chan[ch].segment - ramp_segment);
        if (turns >= FN_HOLD && !held) begin
          held = 1;
          held_segment = model.chan[ch].segment;
        end
        if (turns > FN_HOLD) turns = FN_HOLD;
        set_carrier(ch, turns / real'(SEGMENT_LENGTH) * SAMPLE_RATE_HZ);
      end
      if (model.chan[ch].state != ST_PULLIN && model.chan[ch].state != ST_TRACK) done = 1;
      if (held && model.chan[ch].segment >= held_segment + FN_HELD_SEGMENTS) done = 1;
      if (model.chan[ch].segment >= FN_SEGMENTS || env.cycles > FN_BUDGET) done = 1;
      if (env.sb.errors > 0 && !keep_going) done = 1;
    end
    drain(SETTLE_CLOCKS);
    check_dropped();
    $display("fn_limit: ch %0d %0d track records, %0d with saturation, segment %0d, state %0d", ch,
             env.sb.track_per_ch[ch], env.sb.sat_per_ch[ch], model.chan[ch].segment,
             model.chan[ch].state);
    if (!held) begin
      error($sformatf("fn_limit: ch %0d left track before the carrier reached %0.2f turn per segment",
                      ch, FN_HOLD));
    end
    if (env.sb.sat_per_ch[ch] == 0) begin
      error($sformatf("fn_limit: ch %0d has no record with saturation expected", ch));
    end
    if (env.sb.track_per_ch[ch] <= env.sb.sat_per_ch[ch]) begin
      error($sformatf("fn_limit: ch %0d has no record ahead of the limit", ch));
    end
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  virtual task run(string name);
    if (name != "agc_integrator_sat" && name != "rho_limit" && name != "dll_clamp"
        && name != "fn_limit") begin
      super.run(name);
      return;
    end
    if (!polys.load(POLY_FILE)) begin
      error($sformatf("cannot read %s", POLY_FILE));
      return;
    end
    case (name)
      "agc_integrator_sat": agc_integrator_sat();
      "rho_limit": rho_limit();
      "fn_limit": fn_limit();
      default: dll_clamp();
    endcase
  endtask
endclass
