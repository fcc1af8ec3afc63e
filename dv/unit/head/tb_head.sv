// ============================================================================
// tb_head.sv
// glj_head against a channel model, random and directed
// ============================================================================

module tb_head #(
    parameter int NUM_CHANNELS = 8,
    parameter int TRIALS = 60,
    parameter int CYCLES_PER_TRIAL = 2000
);

  import glj_pkg::*;
  import glj_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = TRIALS * (CYCLES_PER_TRIAL + 20) + 2000;
  localparam int MIN_CHECKS = TRIALS * CYCLES_PER_TRIAL;
  localparam logic [INDEX_W-1:0] HALF_RANGE = 32'h8000_0000;

  logic                                clk;
  logic                                rst_n;
  logic                                tvalid;
  logic                                tready;
  logic             [            31:0] tdata;
  logic             [        CH_W-1:0] tuser;
  glj_arm_t                            arm;
  glj_stop_t                           stop;
  logic             [NUM_CHANNELS-1:0] agc_enable;
  glj_head_t                           head;
  glj_start_event_t                    start_event;
  logic             [     INDEX_W-1:0] index       [NUM_CHANNELS];

  glj_head #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .s_axis_sample_tvalid(tvalid),
      .s_axis_sample_tready(tready),
      .s_axis_sample_tdata (tdata),
      .s_axis_sample_tuser (tuser),
      .i_arm               (arm),
      .i_stop              (stop),
      .i_agc_enable        (agc_enable),
      .o_head              (head),
      .o_start_event       (start_event),
      .o_index             (index)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Channel model
  // ==========================================================================

  class HeadModel;
    logic        [INDEX_W-1:0] index       [NUM_CHANNELS];
    glj_run_e                  run         [NUM_CHANNELS];
    logic        [  GEN_W-1:0] gen         [NUM_CHANNELS];
    bit                        armed       [NUM_CHANNELS];
    bit                        arm_next    [NUM_CHANNELS];
    logic        [INDEX_W-1:0] arm_index   [NUM_CHANNELS];
    logic        [  GEN_W-1:0] arm_gen     [NUM_CHANNELS];
    glj_run_e                  arm_run     [NUM_CHANNELS];

    // Starts on the next sample and starts that leave acquire
    int unsigned               next_starts;
    int unsigned               handoffs;

    // Sample in the input register
    bit                        held_valid;
    logic        [   CH_W-1:0] held_ch;
    logic        [       31:0] held_data;

    function new();
      reset();
    endfunction

    function void reset();
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        index[ch]     = '0;
        run[ch]       = RUN_OFF;
        gen[ch]       = '0;
        armed[ch]     = 1'b0;
        arm_next[ch]  = 1'b0;
        arm_index[ch] = '0;
        arm_gen[ch]   = '0;
        arm_run[ch]   = RUN_OFF;
      end
      held_valid = 1'b0;
    endfunction

    // One clock edge: the held sample is decided with the state before this
    // edge's arm and stop, which then apply, and the new sample is held.
    function void clock(bit accept, logic [CH_W-1:0] ch_in, logic [31:0] data_in, glj_arm_t arm_in,
                        glj_stop_t stop_in, logic [NUM_CHANNELS-1:0] agc_in,
                        output glj_head_t head_out, output glj_start_event_t event_out);
      head_out  = '0;
      event_out = '0;

      if (held_valid) begin
        int ch;
        logic [INDEX_W-1:0] n;
        bit start;
        bit refused;
        ch      = held_ch;
        n       = index[ch];
        start   = armed[ch] && (arm_next[ch] || (arm_index[ch] == n));
        refused = armed[ch] && !start && ((arm_index[ch] - n) >= HALF_RANGE);
        if (start) begin
          if (arm_next[ch]) begin
            next_starts++;
          end
          if (run[ch] == RUN_ACQ && arm_run[ch] == RUN_TRACK) begin
            handoffs++;
          end
          run[ch] = arm_run[ch];
          gen[ch] = arm_gen[ch];
        end
        if (start || refused) begin
          armed[ch]         = 1'b0;
          event_out.valid   = 1'b1;
          event_out.ch      = held_ch;
          event_out.gen     = arm_gen[ch];
          event_out.refused = refused;
          event_out.index   = arm_next[ch] ? n : arm_index[ch];
        end
        head_out.valid     = 1'b1;
        head_out.sb.ch     = held_ch;
        head_out.sb.index  = n;
        head_out.sb.gen    = gen[ch];
        head_out.sb.active = (run[ch] != RUN_OFF);
        head_out.sb.start  = start;
        head_out.sb.acq    = (run[ch] == RUN_ACQ);
        head_out.sb.agc_en = agc_in[ch];
        head_out.sample    = held_data;
        index[ch]          = n + 1'b1;
      end

      if (arm_in.valid) begin
        armed[arm_in.ch]     = 1'b1;
        arm_next[arm_in.ch]  = arm_in.next_sample;
        arm_index[arm_in.ch] = arm_in.index;
        arm_gen[arm_in.ch]   = arm_in.gen;
        arm_run[arm_in.ch]   = arm_in.run;
      end
      if (stop_in.valid) begin
        run[stop_in.ch]   = RUN_OFF;
        gen[stop_in.ch]   = stop_in.gen;
        armed[stop_in.ch] = 1'b0;
      end

      held_valid = accept;
      held_ch    = ch_in;
      held_data  = data_in;
    endfunction

    // Index the next sample of the channel will carry once it reaches the head
    function logic [INDEX_W-1:0] next_index(int ch);
      return index[ch] + ((held_valid && (held_ch == CH_W'(ch))) ? 1 : 0);
    endfunction
  endclass

  // ==========================================================================
  // Trial settings
  // ==========================================================================

  class HeadTrial;
    rand int unsigned valid_percent;
    rand int unsigned run_percent;
    rand int unsigned arm_percent;
    rand int unsigned stop_percent;
    rand int unsigned reset_cycle;
    rand bit          mid_reset;

    constraint c_rates {
      valid_percent inside {[30 : 100]};
      valid_percent dist {
        100 :/ 2,
        [30 : 99] :/ 3
      };
      run_percent inside {[0 : 95]};
      arm_percent inside {[1 : 10]};
      stop_percent inside {[0 : 3]};
      reset_cycle inside {[100 : CYCLES_PER_TRIAL - 100]};
      mid_reset dist {
        1 :/ 1,
        0 :/ 3
      };
    }
  endclass

  // ==========================================================================
  // Stimulus and checking
  // ==========================================================================

  TestResult        result;
  HeadTrial         trial;
  HeadModel         model;
  glj_head_t        expected_head;
  glj_start_event_t expected_event;
  bit               expect_valid;

  int unsigned      starts;
  int unsigned      refusals;
  int unsigned      resets;
  int unsigned      stops_while_armed;
  int unsigned      near_arms         [6];
  int unsigned      far_arms;

  // Arm distances from the next index of the channel: near the head, and
  // the largest distances either side of the modulo boundary
  function automatic logic [INDEX_W-1:0] pick_arm_index(int ch, output int near_slot);
    logic [INDEX_W-1:0] base;
    int choice;
    base = model.next_index(ch);
    choice = $urandom_range(9);
    near_slot = -1;
    case (choice)
      0, 1, 2, 3: begin
        near_slot = $urandom_range(5);
        return base + INDEX_W'(near_slot) - 2;
      end
      4: return base + HALF_RANGE - 1;
      5: return base + HALF_RANGE;
      6: return base + HALF_RANGE + 1;
      7: return base - HALF_RANGE + 1;
      8: return base + INDEX_W'($urandom_range(40, 3));
      default: return base - INDEX_W'($urandom_range(1000, 1));
    endcase
  endfunction

  task automatic check_outputs(int trial_index, int cycle);
    string where;
    where = $sformatf("trial %0d cycle %0d", trial_index, cycle);

    result.check(tready == rst_n, $sformatf("%s: tready %0b with reset %0b", where, tready, rst_n));
    result.check(head.valid == expected_head.valid, $sformatf(
                 "%s: head valid %0b, expected %0b", where, head.valid, expected_head.valid));
    if (expected_head.valid && head.valid) begin
      result.check(head.sb == expected_head.sb, $sformatf(
                   "%s: sideband %p, expected %p", where, head.sb, expected_head.sb));
      result.check(head.sample == expected_head.sample, $sformatf(
                   "%s: sample %h, expected %h", where, head.sample, expected_head.sample));
    end
    result.check(
        start_event.valid == expected_event.valid, $sformatf(
        "%s: start event valid %0b, expected %0b", where, start_event.valid, expected_event.valid));
    if (expected_event.valid && start_event.valid) begin
      result.check(start_event == expected_event, $sformatf(
                   "%s: start event %p, expected %p", where, start_event, expected_event));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      result.check(index[ch] == model.index[ch], $sformatf(
                   "%s: channel %0d index %0d, expected %0d", where, ch, index[ch], model.index[ch]
                   ));
    end
  endtask

  // ==========================================================================
  // Arm around the matching sample
  // ==========================================================================

  // A channel sends on every clock and is armed for its sixth sample, on a
  // clock from three before that sample enters to two after. Offset 0 is the
  // arm on the entry clock, which takes the forwarding path of the arm table,
  // and offset 1 is the arm on the head clock of the matching sample.
  localparam int ARM_OFFSET_MIN = -3;
  localparam int ARM_OFFSET_MAX = 2;
  localparam int ARM_OFFSETS = ARM_OFFSET_MAX - ARM_OFFSET_MIN + 1;
  localparam int MATCH_SAMPLE = 5;
  localparam int RUN_SAMPLES = 12;

  int unsigned directed_cases[ARM_OFFSETS];

  task automatic directed_clock(int trial_index, int cycle, bit valid, int ch, glj_arm_t arm_in,
                                glj_stop_t stop_in, ref int unsigned events,
                                ref int unsigned started, ref int unsigned refused,
                                ref logic [INDEX_W-1:0] event_index);
    @(negedge clk);
    check_outputs(trial_index, cycle);
    if (start_event.valid && (start_event.ch == CH_W'(ch))) begin
      events++;
      event_index = start_event.index;
      if (start_event.refused) begin
        refused++;
      end else begin
        started++;
      end
    end
    tvalid = valid;
    tuser  = CH_W'(ch);
    tdata  = $urandom();
    arm    = arm_in;
    stop   = stop_in;
    model.clock(tvalid, tuser, tdata, arm, stop, agc_enable, expected_head, expected_event);
  endtask

  task automatic directed_arm(int trial_index, int offset);
    int                        ch;
    int                        arm_clock;
    int unsigned               events;
    int unsigned               started;
    int unsigned               refused;
    logic        [INDEX_W-1:0] event_index;
    logic        [INDEX_W-1:0] target;
    glj_arm_t                  arm_in;
    glj_stop_t                 stop_in;

    ch        = $urandom_range(NUM_CHANNELS - 1);
    arm_clock = MATCH_SAMPLE + offset;
    events    = 0;
    started   = 0;
    refused   = 0;

    // Stop first so that no earlier arm is open, then let the pipeline drain
    stop_in   = '{valid: 1'b1, ch: CH_W'(ch), gen: GEN_W'($urandom())};
    directed_clock(trial_index, 0, 1'b0, ch, '0, stop_in, events, started, refused, event_index);
    for (int idle = 1; idle < 4; idle++) begin
      directed_clock(trial_index, idle, 1'b0, ch, '0, '0, events, started, refused, event_index);
    end

    target = model.next_index(ch) + INDEX_W'(MATCH_SAMPLE);
    for (int step = 0; step < RUN_SAMPLES; step++) begin
      arm_in = '0;
      if (step == arm_clock) begin
        arm_in.valid       = 1'b1;
        arm_in.ch          = CH_W'(ch);
        arm_in.gen         = GEN_W'($urandom());
        arm_in.run         = RUN_TRACK;
        arm_in.next_sample = 1'b0;
        arm_in.index       = target;
      end
      directed_clock(trial_index, 4 + step, 1'b1, ch, arm_in, '0, events, started, refused,
                     event_index);
    end
    for (int idle = 0; idle < 3; idle++) begin
      directed_clock(trial_index, 4 + RUN_SAMPLES + idle, 1'b0, ch, '0, '0, events, started,
                     refused, event_index);
    end

    result.check(events == 1, $sformatf("arm at offset %0d: %0d start events", offset, events));
    result.check(event_index == target, $sformatf(
                 "arm at offset %0d: event index %0d, expected %0d", offset, event_index, target));
    if (offset <= 0) begin
      result.check(started == 1, $sformatf("arm at offset %0d: not started", offset));
    end else begin
      result.check(refused == 1, $sformatf("arm at offset %0d: not refused", offset));
    end
    directed_cases[offset-ARM_OFFSET_MIN]++;
  endtask

  initial begin
    int unsigned seed;
    int          run_ch;

    result = new(test_name("head"));
    seed   = seed_random();
    trial  = new();
    trial.srandom(seed);
    model = new();

    rst_n = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    tuser = '0;
    arm = '0;
    stop = '0;
    agc_enable = '0;
    expected_head = '0;
    expected_event = '0;
    run_ch = 0;

    repeat (3) @(negedge clk);

    for (int trial_index = 0; trial_index < TRIALS; trial_index++) begin
      if (!trial.randomize()) begin
        result.fail("trial randomize failed");
      end

      for (int cycle = 0; cycle < CYCLES_PER_TRIAL; cycle++) begin
        bit in_reset;
        int near_slot;

        @(negedge clk);
        if (cycle > 0 || trial_index > 0) begin
          check_outputs(trial_index, cycle);
        end

        // Reset in mid-traffic for a few clocks, with samples offered
        in_reset = trial.mid_reset && (cycle >= trial.reset_cycle) &&
            (cycle < trial.reset_cycle + 4);
        rst_n = !in_reset;

        if ($urandom_range(99) >= trial.run_percent) begin
          run_ch = $urandom_range(NUM_CHANNELS - 1);
        end
        tvalid = ($urandom_range(99) < trial.valid_percent);
        tuser  = CH_W'(run_ch);
        tdata  = $urandom();
        if ($urandom_range(49) == 0) begin
          agc_enable = NUM_CHANNELS'($urandom());
        end

        arm  = '0;
        stop = '0;
        if ($urandom_range(99) < trial.arm_percent) begin
          int ch;
          ch = ($urandom_range(3) == 0) ? $urandom_range(NUM_CHANNELS - 1) : run_ch;
          if (!model.armed[ch]) begin
            arm.valid = 1'b1;
            arm.ch    = CH_W'(ch);
            arm.gen   = GEN_W'($urandom());
            arm.run   = ($urandom_range(3) == 0) ? RUN_ACQ : RUN_TRACK;
            arm.index = pick_arm_index(ch, near_slot);
            arm.next_sample = 1'b0;

            // Acquisition starts on the next sample, whatever the index
            if ($urandom_range(4) == 0) begin
              arm.run         = RUN_ACQ;
              arm.next_sample = 1'b1;
              near_slot       = -1;
            end
            if (near_slot >= 0) begin
              near_arms[near_slot]++;
            end else begin
              far_arms++;
            end
          end
        end
        if ($urandom_range(99) < trial.stop_percent) begin
          stop.valid = 1'b1;
          stop.ch = ($urandom_range(1) == 0) ? CH_W'(run_ch) :
              CH_W'($urandom_range(NUM_CHANNELS - 1));
          stop.gen = GEN_W'($urandom());
          if (model.armed[stop.ch]) begin
            stops_while_armed++;
          end
        end

        if (in_reset) begin
          model.reset();
          expected_head  = '0;
          expected_event = '0;
          if (cycle == trial.reset_cycle) begin
            resets++;
          end
        end else begin
          model.clock(tvalid, tuser, tdata, arm, stop, agc_enable, expected_head, expected_event);
          if (expected_event.valid) begin
            if (expected_event.refused) begin
              refusals++;
            end else begin
              starts++;
            end
          end
        end
      end
    end

    // Directed arms, out of reset and with every AGC enable held
    @(negedge clk);
    check_outputs(TRIALS, 0);
    rst_n = 1'b1;
    tvalid = 1'b0;
    arm = '0;
    stop = '0;
    model.clock(1'b0, '0, '0, arm, stop, agc_enable, expected_head, expected_event);
    for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
      for (int offset = ARM_OFFSET_MIN; offset <= ARM_OFFSET_MAX; offset++) begin
        directed_arm(TRIALS + 1, offset);
      end
    end

    @(negedge clk);
    check_outputs(TRIALS + 2, 0);

    result.check(starts >= 100, $sformatf("only %0d starts", starts));
    result.check(refusals >= 100, $sformatf("only %0d refusals", refusals));
    result.check(resets >= 5, $sformatf("only %0d resets", resets));
    result.check(stops_while_armed >= 5, $sformatf("only %0d stops while armed", stops_while_armed
                 ));
    result.check(model.next_starts >= 50, $sformatf("only %0d next-sample starts", model.next_starts
                 ));
    result.check(model.handoffs >= 50, $sformatf("only %0d starts out of acquire", model.handoffs));
    for (int slot = 0; slot < 6; slot++) begin
      result.check(near_arms[slot] >= 10, $sformatf(
                   "only %0d arms at distance %0d", near_arms[slot], slot - 2));
    end
    for (int slot = 0; slot < ARM_OFFSETS; slot++) begin
      result.check(directed_cases[slot] == 4, $sformatf(
                   "%0d directed arms at offset %0d", directed_cases[slot], slot + ARM_OFFSET_MIN));
    end
    $display("starts %0d refusals %0d resets %0d stops while armed %0d far arms %0d", starts,
             refusals, resets, stops_while_armed, far_arms);
    $display("next-sample starts %0d handoffs %0d", model.next_starts, model.handoffs);
    result.finish(MIN_CHECKS);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("head"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
