// ============================================================================
// tb_pngen.sv
// Code bank against the bit-serial LFSR model
// ============================================================================

module tb_pngen;

  import glj_pkg::*;
  import glj_pngen_pkg::*;
  import glj_tb_pkg::*;
  import glj_pngen_tb_pkg::*;

  localparam int NUM_CHANNELS = MAX_CHANNELS;
  localparam int PHASES = 40;
  localparam int MAX_PHASE_CYCLES = 12000;
  localparam int WATCHDOG_CYCLES = PHASES * MAX_PHASE_CYCLES + 10000;
  localparam int MIN_CHECKS = 100000;
  localparam int CONFIG_SETTLE = 3;
  localparam int MIN_WRAPS = 200;
  localparam int MIN_RUNS_PER_DISTANCE = 1000;
  localparam int STEP_CHECK_CHIPS = 3000;

  typedef enum int {
    CH_IDLE,
    CH_CONFIG,
    CH_ARMED,
    CH_RUN
  } channel_state_e;

  typedef struct {
    logic            valid;
    logic            code_i;
    logic            code_q;
    int unsigned     chip;
    logic [CH_W-1:0] ch;
  } expected_t;

  logic                     clk;
  logic                     rst_n;
  glj_cfg_wr_t              cfg_wr;
  logic                     in_valid;
  logic        [  CH_W-1:0] in_ch;
  logic                     in_start;
  logic                     in_active;
  logic                     in_chip;
  logic                     out_valid;
  logic                     out_code_i;
  logic                     out_code_q;
  logic        [CHIP_W-1:0] out_chip_index;

  glj_pngen #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg_wr    (cfg_wr),
      .i_valid     (in_valid),
      .i_ch        (in_ch),
      .i_start     (in_start),
      .i_active    (in_active),
      .i_chip      (in_chip),
      .o_valid     (out_valid),
      .o_code_i    (out_code_i),
      .o_code_q    (out_code_q),
      .o_chip_index(out_chip_index)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Traffic settings, one set per phase
  // ==========================================================================

  class Phase;
    rand int unsigned cycles;
    rand int unsigned hot_channels;
    rand int unsigned idle_percent;
    rand int unsigned chip_percent;
    rand int unsigned repeat_percent[3];

    constraint c_cycles {cycles inside {[2000 : MAX_PHASE_CYCLES]};}
    constraint c_hot {
      hot_channels inside {[1 : NUM_CHANNELS]};
      hot_channels dist {
        [1 : 3] :/ 1,
        [4 : NUM_CHANNELS] :/ 1
      };
    }
    constraint c_rates {
      idle_percent inside {[0 : 30]};
      chip_percent inside {[50 : 100]};
      foreach (repeat_percent[distance]) repeat_percent[distance] inside {[0 : 30]};
    }
  endclass

  // ==========================================================================
  // Stimulus and checking
  // ==========================================================================

  TestResult      result;
  CodeConfig      config_item;
  CodeModel       model          [    NUM_CHANNELS];
  channel_state_e channel_state  [    NUM_CHANNELS];
  int unsigned    chips_left     [    NUM_CHANNELS];
  int             last_chip_time [    NUM_CHANNELS];
  glj_cfg_wr_t    cfg_queue      [               $];
  int             config_channel;
  int             config_settle;
  expected_t      expected       [               $];
  int             history        [               3];
  int             hot            [    NUM_CHANNELS];
  int unsigned    wraps;
  int unsigned    runs_at        [               4];
  int unsigned    kind_seen      [NUM_PERIOD_KINDS];
  int unsigned    starts;
  int             cycle;

  task automatic check_outputs();
    expected_t item;
    if (expected.size() < PNGEN_LATENCY) begin
      return;
    end
    item = expected.pop_front();
    result.check(out_valid == item.valid, $sformatf(
                 "cycle %0d: o_valid %0b, expected %0b", cycle, out_valid, item.valid));
    if (item.valid && out_valid) begin
      result.check(
          (out_code_i == item.code_i) && (out_code_q == item.code_q) &&
              (32'(out_chip_index) == item.chip),
          $sformatf(
          "cycle %0d ch %0d: chip %0d bits %0b%0b, expected chip %0d bits %0b%0b",
          cycle,
          item.ch,
          out_chip_index,
          out_code_i,
          out_code_q,
          item.chip,
          item.code_i,
          item.code_q
          ));
    end
  endtask

  // Field writes in random order with unrelated fields mixed in
  task automatic queue_config(int ch);
    glj_cfg_wr_t writes[$];
    glj_cfg_wr_t write;
    glj_cfg_field_e fields[9];
    logic [31:0] values[9];
    config_item.pick();
    model[ch].configure(config_item);
    kind_seen[config_item.kind]++;
    fields = '{
        CFG_POLY_I,
        CFG_POLY_Q,
        CFG_SEED_I,
        CFG_SEED_Q,
        CFG_DEGREE,
        CFG_PERIOD,
        CFG_START_LFSR_I,
        CFG_START_LFSR_Q,
        CFG_START_CHIP
    };
    values = '{
        32'(config_item.poly_i),
        32'(config_item.poly_q),
        32'(config_item.seed_i),
        32'(config_item.seed_q),
        config_item.degree,
        config_item.period,
        32'(
        chip_state
        (
            config_item.seed_i, config_item.start_chip, config_item.poly_i, config_item.degree
        )
        ),
        32'(
        chip_state
        (
            config_item.seed_q, config_item.start_chip, config_item.poly_q, config_item.degree
        )
        ),
        config_item.start_chip
    };
    for (int field = 0; field < 9; field++) begin
      write.valid = 1'b1;
      write.ch = CH_W'(ch);
      write.field = fields[field];
      write.data = values[field];
      // Bits above the field must be ignored
      if ($urandom_range(3) == 0) begin
        if (fields[field] == CFG_DEGREE) begin
          write.data[31:DEGREE_W] = $urandom();
        end else begin
          write.data[31:LFSR_W] = $urandom();
        end
      end
      writes.push_back(write);
    end
    writes.shuffle();
    foreach (writes[index]) cfg_queue.push_back(writes[index]);
    config_channel = ch;
    channel_state[ch] = CH_CONFIG;
  endtask

  task automatic drive_config();
    glj_cfg_wr_t write;
    write = '0;
    if ((cfg_queue.size() == 0) && (config_channel >= 0)) begin
      if (config_settle == 0) begin
        channel_state[config_channel] = CH_ARMED;
        config_channel = -1;
      end else begin
        config_settle--;
      end
    end
    if ((cfg_queue.size() == 0) && (config_channel < 0)) begin
      int first = $urandom_range(NUM_CHANNELS - 1);
      for (int offset = 0; offset < NUM_CHANNELS; offset++) begin
        int ch = (first + offset) % NUM_CHANNELS;
        if (channel_state[ch] == CH_IDLE) begin
          queue_config(ch);
          config_settle = CONFIG_SETTLE;
          break;
        end
      end
    end
    if ((cfg_queue.size() != 0) && ($urandom_range(3) != 0)) begin
      write = cfg_queue.pop_front();
    end else if ($urandom_range(7) == 0) begin
      // Fields the code bank does not keep, to any channel
      write.valid = 1'b1;
      write.ch = CH_W'($urandom_range(NUM_CHANNELS - 1));
      write.field = ($urandom_range(1) == 0) ? CFG_NCO_FREQ : CFG_START_OFFSET;
      write.data = $urandom();
    end
    cfg_wr <= write;
  endtask

  function automatic int pick_channel(Phase phase);
    int unsigned draw;
    int unsigned limit;
    draw  = $urandom_range(99);
    limit = 0;
    for (int distance = 0; distance < 3; distance++) begin
      limit += phase.repeat_percent[distance];
      if ((draw < limit) && (history[distance] >= 0)) begin
        return history[distance];
      end
    end
    return hot[$urandom_range(phase.hot_channels-1)];
  endfunction

  task automatic drive_sample(Phase phase);
    expected_t item;
    int ch;
    item = '{valid: 1'b0, code_i: 1'b0, code_q: 1'b0, chip: 0, ch: '0};
    in_valid <= 1'b0;
    in_ch <= CH_W'($urandom());
    in_start <= 1'($urandom());
    in_active <= 1'($urandom());
    in_chip <= 1'b0;
    ch = -1;
    if ($urandom_range(99) >= phase.idle_percent) begin
      ch = pick_channel(phase);
      in_valid <= 1'b1;
      in_ch <= CH_W'(ch);
      in_start <= 1'b0;
      in_active <= 1'b0;
      case (channel_state[ch])
        CH_ARMED: begin
          in_start  <= 1'b1;
          in_active <= 1'b1;
          model[ch].start(model[ch].start_chip);
          chips_left[ch] = $urandom_range(1500, 1);
          channel_state[ch] = CH_RUN;
          last_chip_time[ch] = -100;
          starts++;
        end
        CH_RUN: begin
          in_active <= 1'b1;
          if ($urandom_range(99) < phase.chip_percent) begin
            int unsigned chip;
            in_chip <= 1'b1;
            model[ch].next_chip(item.code_i, item.code_q, chip);
            item.valid = 1'b1;
            item.chip = chip;
            item.ch = CH_W'(ch);
            if ((chip + 1 == model[ch].period) && (chips_left[ch] > 1)) begin
              wraps++;
            end
            if (cycle - last_chip_time[ch] <= 3) begin
              runs_at[cycle-last_chip_time[ch]]++;
            end
            last_chip_time[ch] = cycle;
            chips_left[ch]--;
            if (chips_left[ch] == 0) begin
              channel_state[ch] = CH_IDLE;
            end
          end
        end
        default: ;
      endcase
    end
    history[2] = history[1];
    history[1] = history[0];
    history[0] = ch;
    expected.push_back(item);
  endtask

  function automatic void check_models();
    CodeConfig probe;
    probe = new();
    for (int trial = 0; trial < 50; trial++) begin
      int unsigned k;
      probe.pick();
      k = $urandom_range(STEP_CHECK_CHIPS);
      result.check(chip_state(probe.seed_i, k, probe.poly_i, probe.degree) == chip_state_stepped(
                   probe.seed_i, k, probe.poly_i, probe.degree), $sformatf(
                   "model self-check degree %0d poly %h seed %h k %0d",
                   probe.degree,
                   probe.poly_i,
                   probe.seed_i,
                   k
                   ));
    end
  endfunction

  initial begin
    Phase phase;
    result = new(test_name("pngen"));
    void'(seed_random());
    config_item = new();
    phase = new();
    foreach (model[ch]) model[ch] = new();
    foreach (channel_state[ch]) channel_state[ch] = CH_IDLE;
    foreach (history[distance]) history[distance] = -1;
    foreach (last_chip_time[ch]) last_chip_time[ch] = -100;
    foreach (runs_at[distance]) runs_at[distance] = 0;
    foreach (kind_seen[kind]) kind_seen[kind] = 0;
    config_channel = -1;
    config_settle = 0;
    wraps = 0;
    starts = 0;
    cycle = 0;

    check_models();

    rst_n = 1'b0;
    cfg_wr = '0;
    in_valid = 1'b0;
    in_ch = '0;
    in_start = 1'b0;
    in_active = 1'b0;
    in_chip = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int phase_index = 0; phase_index < PHASES; phase_index++) begin
      if (!phase.randomize()) begin
        result.fail("phase randomize failed");
        break;
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) hot[ch] = ch;
      hot.shuffle();
      repeat (phase.cycles) begin
        @(negedge clk);
        cycle++;
        check_outputs();
        drive_config();
        drive_sample(phase);
      end
    end

    repeat (PNGEN_LATENCY) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      in_valid <= 1'b0;
      cfg_wr   <= '0;
      expected.push_back('{valid: 1'b0, code_i: 1'b0, code_q: 1'b0, chip: 0, ch: '0});
    end

    $display("starts %0d, wraps %0d, same-channel chips at distance 1/2/3: %0d/%0d/%0d", starts,
             wraps, runs_at[1], runs_at[2], runs_at[3]);
    $display("period kinds: two %0d, three %0d, 127 %0d, short %0d, long %0d, repeating %0d",
             kind_seen[PERIOD_TWO], kind_seen[PERIOD_THREE], kind_seen[PERIOD_127],
             kind_seen[PERIOD_SHORT], kind_seen[PERIOD_LONG], kind_seen[PERIOD_REPEAT]);
    result.check(wraps >= MIN_WRAPS, $sformatf("only %0d period wraps", wraps));
    for (int distance = 1; distance <= 3; distance++) begin
      result.check(runs_at[distance] >= MIN_RUNS_PER_DISTANCE, $sformatf(
                   "only %0d same-channel chips at distance %0d", runs_at[distance], distance));
    end
    foreach (kind_seen[kind]) begin
      result.check(kind_seen[kind] != 0, $sformatf("period kind %0d never configured", kind));
    end
    result.finish(MIN_CHECKS);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("pngen"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
