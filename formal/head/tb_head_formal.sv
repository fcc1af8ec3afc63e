// ============================================================================
// tb_head_formal.sv
// Random simulation of the glj_head proof wrapper
// ============================================================================

module tb_head_formal #(
    parameter int NUM_CHANNELS = 4,
    parameter int TRIALS = 40,
    parameter int CYCLES_PER_TRIAL = 500
);

  import glj_pkg::*;
  import glj_tb_pkg::*;

  localparam int RESET_CYCLES = 2;
  localparam int WATCHDOG_CYCLES = TRIALS * (CYCLES_PER_TRIAL + RESET_CYCLES + 2) + 1000;
  localparam int MIN_STARTS = TRIALS;
  localparam int MIN_REFUSALS = TRIALS / 4;
  localparam int NEAR_RANGE = 40;

  logic                                clk;
  logic                                rst_n;
  logic                                sample_valid;
  logic                                sample_ready;
  logic             [            31:0] sample_data;
  logic             [        CH_W-1:0] sample_ch;
  glj_arm_t                            arm;
  glj_stop_t                           stop;
  logic             [NUM_CHANNELS-1:0] agc_enable;
  glj_head_t                           head;
  glj_start_event_t                    start_event;

  glj_head_formal #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_wrapper (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .s_axis_sample_tvalid(sample_valid),
      .s_axis_sample_tready(sample_ready),
      .s_axis_sample_tdata (sample_data),
      .s_axis_sample_tuser (sample_ch),
      .i_arm               (arm),
      .i_stop              (stop),
      .i_agc_enable        (agc_enable),
      .o_head              (head),
      .o_start_event       (start_event)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Trial settings
  // ==========================================================================

  // Arm indices fall near the channel's index, far ahead or far behind, so
  // starts, refusals and long waits all occur.
  class HeadTrial;
    rand int unsigned sample_percent;
    rand int unsigned arm_percent;
    rand int unsigned stop_percent;
    rand int unsigned next_percent;
    rand int unsigned far_percent;
    rand int unsigned foreign_percent;

    constraint c_rates {
      sample_percent inside {[20 : 100]};
      arm_percent inside {[1 : 30]};
      stop_percent inside {[0 : 5]};
      next_percent inside {[0 : 30]};
      far_percent inside {[0 : 30]};
      foreign_percent inside {[0 : 10]};
    }
  endclass

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  TestResult   result;
  HeadTrial    trial;
  int unsigned starts_seen = 0;
  int unsigned refusals_seen = 0;

  always @(posedge clk) begin
    if (rst_n && start_event.valid) begin
      if (start_event.refused) begin
        refusals_seen <= refusals_seen + 1;
      end else begin
        starts_seen <= starts_seen + 1;
      end
    end
  end

  function automatic logic [INDEX_W-1:0] arm_index(int ch);
    logic [INDEX_W-1:0] base;
    base = u_wrapper.model_index_r[ch];
    if ($urandom_range(99) < trial.far_percent) begin
      return base + INDEX_W'($urandom());
    end
    return base + INDEX_W'($urandom_range(2 * NEAR_RANGE)) - INDEX_W'(NEAR_RANGE / 4);
  endfunction

  // Drives one clock of arms and stops under the rules of glj_ctrl.
  task automatic drive_requests();
    int ch;
    arm  = '0;
    stop = '0;
    if ($urandom_range(99) < trial.stop_percent) begin
      stop.valid = 1'b1;
      stop.ch    = CH_W'($urandom_range(NUM_CHANNELS - 1));
      stop.gen   = GEN_W'($urandom());
    end
    if ($urandom_range(99) < trial.arm_percent) begin
      ch = $urandom_range(NUM_CHANNELS - 1);
      if (!u_wrapper.model_armed_r[ch]) begin
        arm.valid       = 1'b1;
        arm.ch          = CH_W'(ch);
        arm.gen         = GEN_W'($urandom());
        arm.run         = ($urandom_range(1) == 0) ? RUN_ACQ : RUN_TRACK;
        arm.next_sample = ($urandom_range(99) < trial.next_percent);
        arm.index       = arm_index(ch);
      end
    end
  endtask

  initial begin
    int unsigned seed;

    result = new(test_name("formal_head"));
    seed   = seed_random();
    trial  = new();
    trial.srandom(seed);

    rst_n        = 1'b0;
    sample_valid = 1'b0;
    sample_data  = '0;
    sample_ch    = '0;
    arm          = '0;
    stop         = '0;
    agc_enable   = '0;

    for (int trial_index = 0; trial_index < TRIALS; trial_index++) begin
      if (trial.randomize() == 0) begin
        result.fail("trial randomize failed");
      end

      if ((trial_index % 4) == 0) begin
        @(negedge clk);
        rst_n        = 1'b0;
        sample_valid = 1'b0;
        arm          = '0;
        stop         = '0;
        repeat (RESET_CYCLES) @(negedge clk);
        rst_n = 1'b1;
      end

      for (int cycle = 0; cycle < CYCLES_PER_TRIAL; cycle++) begin
        @(negedge clk);
        sample_valid = ($urandom_range(99) < trial.sample_percent);
        sample_data  = $urandom();
        agc_enable   = NUM_CHANNELS'($urandom());
        if ($urandom_range(99) < trial.foreign_percent) begin
          sample_ch = CH_W'($urandom_range(MAX_CHANNELS - 1));
        end else begin
          sample_ch = CH_W'($urandom_range(NUM_CHANNELS - 1));
        end
        drive_requests();
        result.check(1'b1, "");
      end
    end

    @(negedge clk);
    result.check(starts_seen >= MIN_STARTS, $sformatf("only %0d starts", starts_seen));
    result.check(refusals_seen >= MIN_REFUSALS, $sformatf("only %0d refusals", refusals_seen));
    result.finish(TRIALS * CYCLES_PER_TRIAL);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("formal_head"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
