// ============================================================================
// tb_dll.sv
// glj_dll integrator table under close same-channel discriminators
// ============================================================================

module tb_dll;

  import glj_pkg::*;
  import glj_tb_pkg::*;
  import glj_interp_model_pkg::*;

  localparam int NUM_CHANNELS = 32;
  localparam int LATENCY = 4;
  localparam int TRIALS = 24;
  localparam int CYCLES_PER_TRIAL = 3000;
  localparam int MIN_DISTANCE_HITS = 1000;
  localparam int DISTANCES = 3;

  // Clamp runs: a full-scale discriminator of each sign, long enough for I
  // to cross its whole range (2048 updates at full gain), then a small tail
  localparam int CLAMP_CHANNELS = 3;
  localparam int CLAMP_RISE = 1100;
  localparam int CLAMP_FALL = 3200;
  localparam int CLAMP_HOLD = 3300;
  localparam int CLAMP_STEPS = 3400;

  // Half a clock after the driving edge to the sampling edge
  localparam int OBSERVE_DELAY = LATENCY + 1;

  logic                 clk;
  logic                 rst_n;
  logic          [15:0] dll_kp;
  logic          [15:0] dll_ki;
  glj_disc_t            disc;
  glj_table_wr_t        dll_wr;

  glj_dll #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_dll_kp(dll_kp),
      .i_dll_ki(dll_ki),
      .i_disc  (disc),
      .o_dll_wr(dll_wr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Trial settings
  // ==========================================================================

  class Trial;
    rand int unsigned channel_span;
    rand int unsigned idle_percent;
    rand int unsigned new_gen_percent;
    rand int unsigned new_run_percent;
    rand int unsigned jump_percent;
    rand int unsigned wrap_percent;
    rand int unsigned large_percent;
    rand bit          reset_in_trial;
    rand int unsigned kp;
    rand int unsigned ki;

    constraint c_span {
      channel_span dist {
        1 := 3,
        2 := 3,
        3 := 2,
        4 := 1,
        NUM_CHANNELS := 1
      };
    }
    constraint c_idle {idle_percent inside {[0 : 40]};}
    constraint c_events {
      new_gen_percent inside {[0 : 3]};
      new_run_percent inside {[0 : 3]};
      jump_percent inside {[0 : 2]};
      wrap_percent inside {[0 : 2]};
      large_percent inside {[0 : 30]};
    }
    constraint c_reset {
      reset_in_trial dist {
        1 := 1,
        0 := 3
      };
    }
    constraint c_gain {
      kp inside {[0 : 65535]};
      ki inside {[0 : 65535]};
    }
  endclass

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  typedef struct {
    glj_table_wr_t wr;
    int            cycle;
  } expect_t;

  TestResult               result;
  InterpModel              model;
  Trial                    trial;
  expect_t                 expected      [           $];
  int                      cycle;
  int                      trial_index;
  logic       [ GEN_W-1:0] channel_gen   [NUM_CHANNELS];
  logic       [UNIT_W-1:0] channel_unit  [NUM_CHANNELS];
  int                      last_disc     [NUM_CHANNELS];
  int                      distance_count[ DISTANCES+1];
  int                      clamp_step    [NUM_CHANNELS];
  int                      clamp_count   [         4];

  function automatic void reset_channels();
    model.reset();
    model.dll_kp = int'(dll_kp);
    model.dll_ki = int'(dll_ki);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      channel_gen[ch]  = GEN_W'($urandom());
      channel_unit[ch] = '0;
      last_disc[ch]    = -DISTANCES - 1;
    end
  endfunction

  function automatic logic signed [DISC_W-1:0] random_disc();
    if ($urandom_range(99) < trial.large_percent) begin
      return ($urandom_range(1) == 0) ?
          {1'b0, {(DISC_W - 1) {1'b1}}} : {1'b1, {(DISC_W - 1) {1'b0}}};
    end
    return DISC_W'($urandom());
  endfunction

  task automatic drive_cycle();
    glj_disc_t word;
    int ch;
    word = '0;
    if ($urandom_range(99) >= trial.idle_percent) begin
      ch = $urandom_range(trial.channel_span - 1);

      // A new generation, a new run, a jump in the segment count, the wrap
      if ($urandom_range(99) < trial.new_gen_percent) begin
        channel_gen[ch]  = channel_gen[ch] + 1'b1;
        channel_unit[ch] = ($urandom_range(3) == 0) ? UNIT_W'($urandom()) : '0;
      end else if ($urandom_range(99) < trial.new_run_percent) begin
        channel_unit[ch] = '0;
      end else if ($urandom_range(99) < trial.jump_percent) begin
        channel_unit[ch] = UNIT_W'($urandom());
      end else if ($urandom_range(99) < trial.wrap_percent) begin
        channel_unit[ch] = '1;
      end

      word.valid       = 1'b1;
      word.ch          = CH_W'(ch);
      word.gen         = channel_gen[ch];
      word.seg_unit    = channel_unit[ch];
      word.disc        = random_disc();
      channel_unit[ch] = channel_unit[ch] + 1'b1;

      if (cycle - last_disc[ch] <= DISTANCES) begin
        distance_count[cycle-last_disc[ch]]++;
      end
      last_disc[ch] = cycle;
      expected.push_back('{wr: model.dll_update(word), cycle: cycle});
    end
    disc <= word;
  endtask

  // Clamp run update of one channel: I and r driven to +limit, then to
  // -limit, then held there by a zero discriminator, then small values
  function automatic logic signed [DISC_W-1:0] clamp_disc(int step);
    if (step < CLAMP_RISE) return DISC_W'(32767);
    if (step < CLAMP_FALL) return DISC_W'(-32768);
    if (step < CLAMP_HOLD) return '0;
    return DISC_W'($urandom_range(4) - 2);
  endfunction

  task automatic drive_clamp_cycle();
    glj_disc_t word;
    int ch;
    int category;
    word = '0;
    ch = $urandom_range(CLAMP_CHANNELS - 1);
    if (clamp_step[ch] >= CLAMP_STEPS) begin
      for (ch = 0; ch < CLAMP_CHANNELS; ch++) begin
        if (clamp_step[ch] < CLAMP_STEPS) break;
      end
    end
    if (ch < CLAMP_CHANNELS) begin
      word.valid       = 1'b1;
      word.ch          = CH_W'(ch);
      word.gen         = channel_gen[ch];
      word.seg_unit    = channel_unit[ch];
      word.disc        = clamp_disc(clamp_step[ch]);
      channel_unit[ch] = channel_unit[ch] + 1'b1;
      clamp_step[ch]++;
      if (cycle - last_disc[ch] <= DISTANCES) begin
        distance_count[cycle-last_disc[ch]]++;
      end
      last_disc[ch] = cycle;
      expected.push_back('{wr: model.dll_update(word), cycle: cycle});
      category = 2 * int'(model.channel[ch].rate_clamped) +
          int'(model.channel[ch].integrator_clamped);
      clamp_count[category]++;
    end
    disc <= word;
  endtask

  // One clamp run per channel under the given gains
  task automatic clamp_trial(int unsigned kp, int unsigned ki);
    @(posedge clk);
    disc <= '0;
    repeat (LATENCY + 2) @(posedge clk);
    dll_kp <= 16'(kp);
    dll_ki <= 16'(ki);
    model.dll_kp = int'(kp);
    model.dll_ki = int'(ki);
    for (int ch = 0; ch < CLAMP_CHANNELS; ch++) begin
      channel_gen[ch]  = channel_gen[ch] + 1'b1;
      channel_unit[ch] = '0;
      clamp_step[ch]   = 0;
    end
    while (clamp_step[0] < CLAMP_STEPS || clamp_step[1] < CLAMP_STEPS ||
           clamp_step[2] < CLAMP_STEPS) begin
      @(posedge clk);
      drive_clamp_cycle();
    end
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && dll_wr.valid) begin
      result.at(trial_index, cycle);
      if (expected.size() == 0) begin
        result.fail($sformatf("cycle %0d: DLL write for channel %0d not expected", cycle, dll_wr.ch
                    ));
      end else begin
        expect_t item;
        item = expected.pop_front();
        result.compare("latency", 32'(cycle - item.cycle), 32'(OBSERVE_DELAY));
        result.compare("channel", dll_wr.ch, item.wr.ch);
        result.compare("generation", dll_wr.entry.gen, item.wr.entry.gen);
        result.compare("kind", dll_wr.entry.kind, item.wr.entry.kind);
        result.compare("segment", dll_wr.entry.unit, item.wr.entry.unit);
        result.compare("rate", dll_wr.entry.value, item.wr.entry.value);
        result.compare("saturation", dll_wr.entry.sat, item.wr.entry.sat);
      end
    end
    if (rst_n && (expected.size() != 0) && (cycle - expected[0].cycle > OBSERVE_DELAY)) begin
      result.fail($sformatf("cycle %0d: DLL write of cycle %0d missing", cycle, expected[0].cycle));
      void'(expected.pop_front());
    end
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int unsigned seed;
    result = new(test_name("interp_dll"));
    seed   = seed_random();
    trial  = new();
    void'(trial.srandom(seed));
    model = new(NUM_CHANNELS, 1'b1);
    cycle = 0;
    trial_index = 0;
    for (int distance = 0; distance <= DISTANCES; distance++) begin
      distance_count[distance] = 0;
    end
    clamp_count = '{default: 0};
    disc   = '0;
    dll_kp = '0;
    dll_ki = '0;
    rst_n  = 1'b0;
    reset_channels();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (trial_index = 0; trial_index < TRIALS; trial_index++) begin
      if (trial.randomize() == 0) begin
        result.fail("trial randomize failed");
      end

      // Gains change only with the pipeline empty
      @(posedge clk);
      disc <= '0;
      repeat (LATENCY + 2) @(posedge clk);
      dll_kp <= 16'(trial.kp);
      dll_ki <= 16'(trial.ki);
      model.dll_kp = int'(trial.kp);
      model.dll_ki = int'(trial.ki);

      for (int step = 0; step < CYCLES_PER_TRIAL; step++) begin
        @(posedge clk);
        if (trial.reset_in_trial && (step == CYCLES_PER_TRIAL / 2)) begin
          rst_n <= 1'b0;
          disc  <= '0;
          repeat (3) @(posedge clk);
          expected.delete();
          reset_channels();
          rst_n <= 1'b1;
        end else begin
          drive_cycle();
        end
      end
    end

    // Clamps of r alone and of both under full gains, of I alone without KP
    trial_index = TRIALS;
    clamp_trial(65535, 65535);
    trial_index = TRIALS + 1;
    clamp_trial(0, 65535);

    @(posedge clk);
    disc <= '0;
    repeat (LATENCY + 4) @(posedge clk);
    result.check(expected.size() == 0, $sformatf("%0d DLL writes missing", expected.size()));
    $display("clamp runs: %0d updates unclamped, %0d I only, %0d r only, %0d both",
             clamp_count[0], clamp_count[1], clamp_count[2], clamp_count[3]);
    result.check(clamp_count[0] > 1000 && clamp_count[1] > 100 && clamp_count[2] > 100 &&
                     clamp_count[3] > 100, "clamp runs miss a kind of update");
    for (int distance = 1; distance <= DISTANCES; distance++) begin
      $display("same-channel discriminators at distance %0d: %0d", distance,
               distance_count[distance]);
      result.check(
          distance_count[distance] >= MIN_DISTANCE_HITS, $sformatf(
          "only %0d same-channel discriminators at distance %0d", distance_count[distance], distance
          ));
    end
    result.finish(TRIALS * CYCLES_PER_TRIAL);
  end

endmodule
