// ============================================================================
// tb_nco.sv
// Phase recurrence and derotation test of glj_nco
// ============================================================================

module tb_nco;

  import glj_pkg::*;
  import glj_tb_pkg::*;

  localparam int NUM_CHANNELS = 32;
  localparam int LATENCY = 10;
  localparam int TRIALS = 24;
  localparam int CYCLES_PER_TRIAL = 4000;
  localparam int WATCHDOG_CYCLES = TRIALS * (CYCLES_PER_TRIAL + 200) + 1000;
  localparam int MIN_CHECKS = TRIALS * CYCLES_PER_TRIAL;
  localparam int MIN_DISTANCE_HITS = 1000;

  localparam real TWO_PI = 6.283185307179586;
  localparam real PHASE_SCALE = 4294967296.0;
  localparam real IQ_LIMIT = 131071.0;
  localparam real IQ_FLOOR = -131072.0;

  // A derotated component may differ from the exact product by the output
  // rounding plus the phasor error (below 2 LSB of 2^17) times |x|.
  localparam real ROUND_TOLERANCE = 0.5;
  localparam real PHASOR_TOLERANCE = 2.0 / 131072.0;
  localparam real LIMIT_MARGIN = 3.0;

  logic            clk;
  logic            rst_n;
  glj_cfg_wr_t     cfg_wr;
  glj_interp_out_t interp;
  glj_nco_out_t    nco;

  glj_nco #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cfg_wr(cfg_wr),
      .i_interp(interp),
      .o_nco   (nco)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Trial profile
  // ==========================================================================

  class NcoTrial;
    rand int unsigned idle_percent;
    rand int unsigned run_percent;
    rand int unsigned channel_span;
    rand int unsigned start_percent;
    rand int unsigned stop_percent;
    rand int unsigned acquire_percent;
    rand int unsigned chip_percent;
    rand int unsigned amplitude_log2;
    rand bit          reset_in_trial;

    constraint c_idle {idle_percent inside {[0 : 40]};}
    constraint c_run {run_percent inside {[0 : 90]};}
    constraint c_span {channel_span inside {[1 : NUM_CHANNELS]};}
    constraint c_start {start_percent inside {[1 : 10]};}
    constraint c_stop {stop_percent inside {[0 : 2]};}
    constraint c_acquire {acquire_percent inside {[0 : 50]};}
    constraint c_chip {chip_percent inside {[20 : 100]};}
    constraint c_amplitude {amplitude_log2 inside {[4 : 18]};}
    constraint c_reset {
      reset_in_trial dist {
        1'b0 := 3,
        1'b1 := 1
      };
    }
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef struct {
    glj_interp_out_t in;
    logic [PHASE_W-1:0] phase;
    bit checked_phase;
    longint unsigned cycle;
  } expect_t;

  TestResult result;
  NcoTrial trial;
  expect_t expected[$];

  logic [FREQ_W-1:0] model_freq[NUM_CHANNELS];
  logic [PHASE_W-1:0] model_phase[NUM_CHANNELS];
  bit model_started[NUM_CHANNELS];
  bit channel_active[NUM_CHANNELS];
  bit channel_acquire[NUM_CHANNELS];
  int unsigned last_channel;
  longint unsigned cycle;
  real worst_error;
  longint unsigned last_sample_cycle[NUM_CHANNELS];
  int unsigned distance_count[1:3];
  int unsigned reset_edges;

  function automatic void model_reset();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      model_freq[ch] = '0;
      model_started[ch] = 1'b0;
      channel_active[ch] = 1'b0;
      channel_acquire[ch] = 1'b0;
      last_sample_cycle[ch] = 0;
    end
    expected.delete();
  endfunction

  // Phase of one sample, then the advance by the frequency in force
  function automatic logic [PHASE_W-1:0] model_sample(glj_interp_out_t in);
    logic [PHASE_W-1:0] phase;
    int ch;
    ch = int'(in.sb.ch);
    if (in.sb.start) begin
      model_phase[ch]   = '0;
      model_started[ch] = 1'b1;
    end
    phase = model_phase[ch];
    if (in.sb.active) begin
      model_phase[ch] = model_phase[ch] + model_freq[ch] + in.fll_corr;
    end
    return phase;
  endfunction

  function automatic real rotate_i(real x_i, real x_q, logic [PHASE_W-1:0] phase);
    real angle;
    angle = TWO_PI * real'(phase) / PHASE_SCALE;
    return x_i * $cos(angle) + x_q * $sin(angle);
  endfunction

  function automatic real rotate_q(real x_i, real x_q, logic [PHASE_W-1:0] phase);
    real angle;
    angle = TWO_PI * real'(phase) / PHASE_SCALE;
    return x_q * $cos(angle) - x_i * $sin(angle);
  endfunction

  function automatic real clip(real value);
    if (value > IQ_LIMIT) return IQ_LIMIT;
    if (value < IQ_FLOOR) return IQ_FLOOR;
    return value;
  endfunction

  function automatic bit near_limit(real value);
    return (value > IQ_LIMIT - LIMIT_MARGIN) || (value < IQ_FLOOR + LIMIT_MARGIN);
  endfunction

  // One component against the exact value; returns 1 when it was clipped
  function automatic bit check_component(real exact, real magnitude, logic signed [IQ_W-1:0] seen,
                                         string what);
    real error;
    real tolerance;
    error = real'(seen) - clip(exact);
    if (error < 0.0) error = -error;
    tolerance = ROUND_TOLERANCE + PHASOR_TOLERANCE * magnitude;
    if (error > worst_error) worst_error = error;
    result.check(error <= tolerance, $sformatf("%s: seen %0d, expected %.2f", what, seen, exact));
    return (exact > IQ_LIMIT + 0.5) || (exact < IQ_FLOOR - 0.5);
  endfunction

  function automatic bit check_lane(glj_iq_t in, glj_iq_t out, logic [PHASE_W-1:0] phase,
                                    string what, output bit near);
    real exact_i;
    real exact_q;
    real magnitude;
    bit  clipped;
    exact_i = rotate_i(real'(in.i), real'(in.q), phase);
    exact_q = rotate_q(real'(in.i), real'(in.q), phase);
    magnitude = $sqrt(real'(in.i) * real'(in.i) + real'(in.q) * real'(in.q));
    near = near_limit(exact_i) || near_limit(exact_q);
    clipped = check_component(exact_i, magnitude, out.i, {what, ".i"});
    clipped |= check_component(exact_q, magnitude, out.q, {what, ".q"});
    return clipped;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  function automatic void check_output(glj_nco_out_t out);
    expect_t item;
    glj_chip_t chip_in;
    glj_chip_t chip_seen;
    glj_chip_t chip_bare;
    glj_iq_t sample_iq;
    bit clipped;
    bit near;
    bit any_near;
    string where;

    if (expected.size() == 0) begin
      result.fail("output without input");
      return;
    end
    item  = expected.pop_front();
    where = $sformatf("ch %0d index %0d", item.in.sb.ch, item.in.sb.index);
    result.check(cycle - item.cycle == 64'(LATENCY + 1), $sformatf(
                 "%s: latency %0d", where, cycle - item.cycle));
    result.check(out.sb == item.in.sb, $sformatf("%s: sideband changed", where));

    // Fields that pass unchanged
    chip_in = item.in.chip;
    chip_seen = out.chip;
    chip_bare = chip_seen;
    chip_bare.early = chip_in.early;
    chip_bare.prompt = chip_in.prompt;
    chip_bare.late = chip_in.late;
    chip_bare.sat = chip_in.sat;
    result.check(chip_bare == chip_in, $sformatf("%s: chip fields changed", where));

    if (!item.checked_phase) begin
      result.check(chip_seen.sat == chip_in.sat, $sformatf("%s: sat set without chip", where));
      return;
    end

    if (item.in.sb.acq) begin
      sample_iq.i = IQ_W'(item.in.sample.i);
      sample_iq.q = IQ_W'(item.in.sample.q);
      void'(check_lane(sample_iq, out.acq_sample, item.phase, {where, " acq"}, near));
      return;
    end

    if (chip_in.valid) begin
      clipped  = check_lane(chip_in.early, chip_seen.early, item.phase, {where, " early"}, near);
      any_near = near;
      clipped |= check_lane(chip_in.prompt, chip_seen.prompt, item.phase, {where, " prompt"}, near);
      any_near |= near;
      clipped |= check_lane(chip_in.late, chip_seen.late, item.phase, {where, " late"}, near);
      any_near |= near;
      if (!any_near) begin
        result.check(chip_seen.sat == (chip_in.sat || clipped), $sformatf(
                     "%s: sat %0b, expected %0b", where, chip_seen.sat, chip_in.sat || clipped));
      end
    end else begin
      result.check(chip_seen.sat == chip_in.sat, $sformatf("%s: sat set without chip", where));
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic glj_iq_t random_iq();
    glj_iq_t value;
    int unsigned span;
    span = 1 << trial.amplitude_log2;
    value.i = IQ_W'($signed($urandom_range(2 * span - 1)) - $signed(span));
    value.q = IQ_W'($signed($urandom_range(2 * span - 1)) - $signed(span));
    if (trial.amplitude_log2 >= IQ_W) begin
      value.i = IQ_W'($urandom());
      value.q = IQ_W'($urandom());
    end
    return value;
  endfunction

  function automatic int unsigned pick_channel();
    if (($urandom_range(99) < trial.run_percent)) begin
      return last_channel;
    end
    return $urandom_range(trial.channel_span - 1);
  endfunction

  // Configuration writes, only to channels that are not running
  function automatic glj_cfg_wr_t random_cfg(int unsigned busy_channel);
    glj_cfg_wr_t write;
    int unsigned ch;
    write = '0;
    if ($urandom_range(99) >= 5) begin
      return write;
    end
    ch = $urandom_range(NUM_CHANNELS - 1);
    if (channel_active[ch] || (ch == busy_channel)) begin
      return write;
    end
    write.valid = 1'b1;
    write.ch = CH_W'(ch);
    write.field = ($urandom_range(3) == 0) ? CFG_PERIOD : CFG_NCO_FREQ;
    write.data = $urandom();
    if (write.field == CFG_NCO_FREQ) begin
      model_freq[ch] = write.data;
    end
    return write;
  endfunction

  task automatic drive_cycle();
    glj_interp_out_t in;
    glj_cfg_wr_t write;
    expect_t item;
    int unsigned ch;

    in = '0;
    ch = NUM_CHANNELS;
    if ($urandom_range(99) >= trial.idle_percent) begin
      ch = pick_channel();
      last_channel = ch;
      in.valid = 1'b1;
      in.sb.ch = CH_W'(ch);
      in.sb.index = $urandom();
      in.sb.gen = GEN_W'($urandom());
      in.sb.agc_en = 1'($urandom());

      // Channel starts and stops
      if (!channel_active[ch] && ($urandom_range(99) < trial.start_percent)) begin
        channel_active[ch] = 1'b1;
        channel_acquire[ch] = $urandom_range(99) < trial.acquire_percent;
        in.sb.start = 1'b1;
      end else if (channel_active[ch] && ($urandom_range(999) < 10 * trial.stop_percent)) begin
        channel_active[ch] = 1'b0;
      end
      in.sb.active = channel_active[ch];
      in.sb.acq = channel_active[ch] && channel_acquire[ch];

      in.sample.i = SAMPLE_W'($urandom());
      in.sample.q = SAMPLE_W'($urandom());
      in.fll_corr = in.sb.acq ? '0 : FREQ_W'($urandom());
      in.chip = glj_chip_t'(random_word($bits(glj_chip_t)));
      in.chip.valid = in.sb.active && !in.sb.acq && ($urandom_range(99) < trial.chip_percent);
      in.chip.early = random_iq();
      in.chip.prompt = random_iq();
      in.chip.late = random_iq();
      in.chip.sat = ($urandom_range(15) == 0);

      item.in = in;
      item.phase = model_sample(in);
      item.checked_phase = in.sb.active && model_started[ch];
      item.cycle = cycle;
      expected.push_back(item);

      // Forwarding coverage, active samples only
      if (in.sb.active && !in.sb.start && (cycle - last_sample_cycle[ch] <= 3)) begin
        distance_count[cycle-last_sample_cycle[ch]]++;
      end
      if (in.sb.active) begin
        last_sample_cycle[ch] = cycle;
      end
    end

    write = random_cfg(ch);
    interp <= in;
    cfg_wr <= write;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  // Inputs are driven after an edge and outputs sampled before one, so the
  // cycle count between them is LATENCY + 1.
  always @(posedge clk) begin
    if (rst_n && nco.valid) begin
      check_output(nco);
    end
    if (!rst_n && (reset_edges > 0)) begin
      result.check(!nco.valid, "valid during reset");
    end
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    cycle <= cycle + 1;
  end

  initial begin
    int unsigned seed;
    result = new(test_name("nco_phase"));
    seed   = seed_random();
    trial  = new();
    void'(trial.srandom(seed));
    cycle = 0;
    worst_error = 0.0;
    for (int distance = 1; distance <= 3; distance++) begin
      distance_count[distance] = 0;
    end
    reset_edges = 0;
    last_channel = 0;
    interp = '0;
    cfg_wr = '0;
    rst_n = 1'b0;
    model_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int trial_index = 0; trial_index < TRIALS; trial_index++) begin
      if (trial.randomize() == 0) begin
        result.fail("trial randomize failed");
      end
      for (int step = 0; step < CYCLES_PER_TRIAL; step++) begin
        @(posedge clk);
        if (trial.reset_in_trial && (step == CYCLES_PER_TRIAL / 2)) begin
          rst_n  <= 1'b0;
          interp <= '0;
          cfg_wr <= '0;
          repeat (3) @(posedge clk);
          model_reset();
          rst_n <= 1'b1;
        end else begin
          drive_cycle();
        end
      end
    end

    @(posedge clk);
    interp <= '0;
    cfg_wr <= '0;
    repeat (LATENCY + 4) @(posedge clk);
    result.check(expected.size() == 0, $sformatf("%0d outputs missing", expected.size()));
    $display("worst derotation error %.3f LSB", worst_error);
    for (int distance = 1; distance <= 3; distance++) begin
      $display("same-channel samples at distance %0d: %0d", distance, distance_count[distance]);
      result.check(
          distance_count[distance] >= MIN_DISTANCE_HITS, $sformatf(
          "only %0d same-channel samples at distance %0d", distance_count[distance], distance));
    end
    result.finish(MIN_CHECKS);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", result.name, WATCHDOG_CYCLES);
    $finish;
  end

endmodule
