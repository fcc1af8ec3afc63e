// ============================================================================
// tb_track.sv
// Correlator against a chip-by-chip segment model
// ============================================================================

module tb_track;

  import glj_pkg::*;
  import glj_pngen_pkg::*;
  import glj_track_pkg::*;
  import glj_tb_pkg::*;
  import glj_pngen_tb_pkg::*;

  localparam int NUM_CHANNELS = MAX_CHANNELS;
  localparam int PHASES = 60;
  localparam int MAX_PHASE_CYCLES = 12000;
  localparam int WATCHDOG_CYCLES = PHASES * MAX_PHASE_CYCLES + 10000;
  localparam int MIN_SEGMENTS = 800;
  localparam int MIN_SATURATED = 10;
  localparam int MIN_RUNS_PER_DISTANCE = 1000;
  localparam int MIN_CHECKS = 200000;
  localparam int CONFIG_SETTLE = 3;
  localparam int NUM_FIELDS = 9;
  localparam int IQ_MAX = (1 << (IQ_W - 1)) - 1;
  localparam int IQ_MIN = -(1 << (IQ_W - 1));
  localparam int ACC_MAX = (1 << (ACC_W - 1)) - 1;
  localparam int ACC_MIN = -(1 << (ACC_W - 1));
  localparam int TAPS = 3;

  typedef enum int {
    CH_IDLE,
    CH_CONFIG,
    CH_ARMED,
    CH_RUN
  } channel_state_e;

  // Context as the RAM should hold it after the write
  typedef struct {
    logic            write;
    logic [CH_W-1:0] ch;
    int              sum_i[TAPS];
    int              sum_q[TAPS];
    logic            sat;
    logic            mid_known;
    int unsigned     mid_chip;
  } context_t;

  typedef struct {
    logic            seg_valid;
    glj_seg_result_t seg;
    context_t        context_after;
  } expected_t;

  logic            clk;
  logic            rst_n;
  glj_cfg_wr_t     cfg_wr;
  glj_nco_out_t    nco;
  logic            seg_valid;
  glj_seg_result_t seg;

  glj_track #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg_wr   (cfg_wr),
      .i_nco      (nco),
      .o_seg_valid(seg_valid),
      .o_seg      (seg)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Channel model
  // ==========================================================================

  class TrackChannel;
    CodeModel                      code;
    channel_state_e                state;
    logic            [INDEX_W-1:0] index;
    int unsigned                   chips_left;
    int unsigned                   chip_in_segment;
    int unsigned                   segment_length;
    bit                            aligned;
    int unsigned                   rotation;
    logic            [ UNIT_W-1:0] seg_unit;
    logic            [  GEN_W-1:0] gen;
    glj_seg_result_t               tag;
    int                            sum_i           [TAPS];
    int                            sum_q           [TAPS];
    logic                          sat;
    logic                          mid_known;
    int unsigned                   mid_chip;
    int                            last_chip_time;

    function new();
      code = new();
      state = CH_IDLE;
      index = INDEX_W'($urandom());
      gen = GEN_W'($urandom());
      last_chip_time = -100;
    endfunction

    function void clear();
      foreach (sum_i[tap]) begin
        sum_i[tap] = 0;
        sum_q[tap] = 0;
      end
      sat = 1'b0;
    endfunction

    // Tags of the coming segment, taken by the design from its last chip
    function void new_segment();
      tag                 = '0;
      tag.loop_mode       = glj_loop_e'($urandom_range(1));
      tag.seg_unit        = seg_unit;
      tag.interval_unit   = UNIT_W'($urandom());
      tag.seg_in_interval = INTERVAL_W'($urandom_range(MAX_INTERVAL - 1));
      tag.interval_last   = 1'($urandom());
      tag.mid_time        = {$urandom(), 16'($urandom())};
      chip_in_segment     = 0;
    endfunction

    function void start(bit long_segments);
      code.start(code.start_chip);
      gen = gen + 1'b1;
      clear();
      mid_known = 1'b0;
      seg_unit = '0;
      segment_length = long_segments ? $urandom_range(2000, 600) : SEG_CHIPS;
      aligned = long_segments || ($urandom_range(3) == 0);
      rotation = $urandom_range(3);
      chips_left = $urandom_range(6000, 1);
      state = CH_RUN;
      new_segment();
    endfunction

    static function int saturate(longint value, ref logic sat);
      if (value > ACC_MAX) begin
        sat = 1'b1;
        return ACC_MAX;
      end
      if (value < ACC_MIN) begin
        sat = 1'b1;
        return ACC_MIN;
      end
      return int'(value);
    endfunction

    // x conj(c) over the three taps
    function void accumulate(glj_iq_t taps[TAPS], logic code_i, logic code_q);
      int a_i;
      int a_q;
      int x_i;
      int x_q;
      a_i = code_i ? -1 : 1;
      a_q = code_q ? -1 : 1;
      for (int tap = 0; tap < TAPS; tap++) begin
        x_i = taps[tap].i;
        x_q = taps[tap].q;
        sum_i[tap] = saturate(longint'(sum_i[tap]) + x_i * a_i + x_q * a_q, sat);
        sum_q[tap] = saturate(longint'(sum_q[tap]) + x_q * a_i - x_i * a_q, sat);
      end
    endfunction
  endclass

  // ==========================================================================
  // Traffic settings, one set per phase
  // ==========================================================================

  class Phase;
    rand int unsigned cycles;
    rand int unsigned hot_channels;
    rand int unsigned idle_percent;
    rand int unsigned chip_percent;
    rand int unsigned long_percent;
    rand int unsigned repeat_percent[3];

    constraint c_cycles {cycles inside {[4000 : MAX_PHASE_CYCLES]};}
    constraint c_hot {
      hot_channels inside {[1 : NUM_CHANNELS]};
      hot_channels dist {
        [1 : 3] :/ 2,
        [4 : NUM_CHANNELS] :/ 1
      };
    }
    constraint c_rates {
      idle_percent inside {[0 : 20]};
      chip_percent inside {[60 : 100]};
      long_percent inside {[0 : 10]};
      foreach (repeat_percent[distance]) repeat_percent[distance] inside {[0 : 30]};
    }
  endclass

  // ==========================================================================
  // Stimulus and checking
  // ==========================================================================

  TestResult   result;
  CodeConfig   config_item;
  TrackChannel channel              [NUM_CHANNELS];
  glj_cfg_wr_t cfg_queue            [           $];
  int          config_channel;
  int          config_settle;
  expected_t   expected             [           $];
  int          history              [           3];
  int          hot                  [NUM_CHANNELS];
  int unsigned segments;
  int unsigned saturated;
  int unsigned starts;
  int unsigned restarts_mid_segment;
  int unsigned runs_at              [           4];
  int          cycle;

  function automatic glj_iq_t random_iq();
    glj_iq_t value;
    case ($urandom_range(
        19
    ))
      0:       value = '{i: IQ_W'(IQ_MIN), q: IQ_W'(IQ_MIN)};
      1:       value = '{i: IQ_W'(IQ_MAX), q: IQ_W'(IQ_MIN)};
      2:       value = '{i: IQ_W'(IQ_MIN), q: IQ_W'(IQ_MAX)};
      default: value = '{i: IQ_W'($urandom()), q: IQ_W'($urandom())};
    endcase
    return value;
  endfunction

  // Full-scale chip along the code, turned by a multiple of a quarter
  function automatic glj_iq_t aligned_iq(logic code_i, logic code_q, int unsigned rotation);
    int a_i;
    int a_q;
    int x_i;
    int x_q;
    a_i = code_i ? -IQ_MAX : IQ_MAX;
    a_q = code_q ? -IQ_MAX : IQ_MAX;
    case (rotation)
      0: begin
        x_i = a_i;
        x_q = a_q;
      end
      1: begin
        x_i = -a_q;
        x_q = a_i;
      end
      2: begin
        x_i = -a_i;
        x_q = -a_q;
      end
      default: begin
        x_i = a_q;
        x_q = -a_i;
      end
    endcase
    return '{i: IQ_W'(x_i), q: IQ_W'(x_q)};
  endfunction

  // Junk in every field, so unused fields are seen to be ignored
  function automatic glj_nco_out_t random_sample();
    logic [$bits(glj_nco_out_t)-1:0] bits;
    for (int base = 0; base < $bits(glj_nco_out_t); base += 32) begin
      bits[base+:32] = $urandom();
    end
    return glj_nco_out_t'(bits);
  endfunction

  function automatic context_t snapshot(TrackChannel model, int ch);
    context_t context_item;
    context_item.write = 1'b1;
    context_item.ch = CH_W'(ch);
    context_item.sum_i = model.sum_i;
    context_item.sum_q = model.sum_q;
    context_item.sat = model.sat;
    context_item.mid_known = model.mid_known;
    context_item.mid_chip = model.mid_chip;
    return context_item;
  endfunction

  task automatic check_segment(expected_t item);
    glj_seg_result_t want;
    want = item.seg;
    result.check(seg_valid == item.seg_valid, $sformatf(
                 "cycle %0d: o_seg_valid %0b, expected %0b", cycle, seg_valid, item.seg_valid));
    if (!(item.seg_valid && seg_valid)) begin
      return;
    end
    result.check(seg.ch == want.ch, $sformatf("ch %0d, expected %0d", seg.ch, want.ch));
    result.check(seg.gen == want.gen, $sformatf(
                 "ch %0d gen %0d, expected %0d", want.ch, seg.gen, want.gen));
    result.check(seg.loop_mode == want.loop_mode, $sformatf("ch %0d loop_mode", want.ch));
    result.check(seg.seg_unit == want.seg_unit, $sformatf(
                 "ch %0d seg_unit %0d, expected %0d", want.ch, seg.seg_unit, want.seg_unit));
    result.check(seg.interval_unit == want.interval_unit, $sformatf("ch %0d interval_unit", want.ch
                 ));
    result.check(seg.seg_in_interval == want.seg_in_interval, $sformatf(
                 "ch %0d seg_in_interval", want.ch));
    result.check(seg.interval_last == want.interval_last, $sformatf("ch %0d interval_last", want.ch
                 ));
    result.check(seg.last_index == want.last_index, $sformatf(
                 "ch %0d last_index %0d, expected %0d", want.ch, seg.last_index, want.last_index));
    result.check(seg.mid_time == want.mid_time, $sformatf(
                 "ch %0d mid_time %h, expected %h", want.ch, seg.mid_time, want.mid_time));
    result.check(seg.mid_chip == want.mid_chip, $sformatf(
                 "ch %0d segment %0d mid_chip %0d, expected %0d",
                 want.ch,
                 want.seg_unit,
                 seg.mid_chip,
                 want.mid_chip
                 ));
    result.check(
        seg.sat == want.sat, $sformatf(
        "ch %0d segment %0d sat %0b, expected %0b", want.ch, want.seg_unit, seg.sat, want.sat));
    result.check(seg.early == want.early, $sformatf(
                 "ch %0d segment %0d early %0d %0d, expected %0d %0d",
                 want.ch,
                 want.seg_unit,
                 seg.early.i,
                 seg.early.q,
                 want.early.i,
                 want.early.q
                 ));
    result.check(seg.prompt == want.prompt, $sformatf(
                 "ch %0d segment %0d prompt %0d %0d, expected %0d %0d",
                 want.ch,
                 want.seg_unit,
                 seg.prompt.i,
                 seg.prompt.q,
                 want.prompt.i,
                 want.prompt.q
                 ));
    result.check(seg.late == want.late, $sformatf("ch %0d segment %0d late", want.ch, want.seg_unit
                 ));
  endtask

`ifndef GLJ_MACROS
  // Each write must leave its own channel's row exactly as the model has it
  task automatic check_context(context_t item);
    glj_track_ctx_t row;
    if (!item.write) begin
      return;
    end
    row = glj_track_ctx_t'(u_dut.u_ctx_ram.g_array.mem[item.ch]);
    result.check(
        (row.early.i == ACC_W'(item.sum_i[0])) && (row.early.q == ACC_W'(item.sum_q[0]))
                 && (row.prompt.i == ACC_W'(item.sum_i[1])) &&
                 (row.prompt.q == ACC_W'(item.sum_q[1])) &&
                 (row.late.i == ACC_W'(item.sum_i[2])) && (row.late.q == ACC_W'(item.sum_q[2]))
                 && (row.sat == item.sat),
        $sformatf("cycle %0d: context of ch %0d differs from the model", cycle, item.ch));
    if (item.mid_known) begin
      result.check(32'(row.mid_chip) == item.mid_chip, $sformatf(
                   "cycle %0d: latched middle chip of ch %0d", cycle, item.ch));
    end
  endtask
`endif

  task automatic check_outputs();
    if (expected.size() == TRACK_LATENCY + 1) begin
`ifndef GLJ_MACROS
      check_context(expected[0].context_after);
`endif
      void'(expected.pop_front());
    end
    if (expected.size() == TRACK_LATENCY) begin
      check_segment(expected[0]);
    end
  endtask

  task automatic queue_config(int ch);
    glj_cfg_wr_t writes[$];
    glj_cfg_wr_t write;
    glj_cfg_field_e fields[NUM_FIELDS];
    logic [31:0] values[NUM_FIELDS];
    config_item.pick();
    channel[ch].code.configure(config_item);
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
    for (int field = 0; field < NUM_FIELDS; field++) begin
      write.valid = 1'b1;
      write.ch = CH_W'(ch);
      write.field = fields[field];
      write.data = values[field];
      writes.push_back(write);
    end
    writes.shuffle();
    foreach (writes[index]) cfg_queue.push_back(writes[index]);
    config_channel = ch;
    channel[ch].state = CH_CONFIG;
  endtask

  task automatic drive_config();
    glj_cfg_wr_t write;
    write = '0;
    if ((cfg_queue.size() == 0) && (config_channel >= 0)) begin
      if (config_settle == 0) begin
        channel[config_channel].state = CH_ARMED;
        config_channel = -1;
      end else begin
        config_settle--;
      end
    end
    if ((cfg_queue.size() == 0) && (config_channel < 0)) begin
      int first = $urandom_range(NUM_CHANNELS - 1);
      for (int offset = 0; offset < NUM_CHANNELS; offset++) begin
        int ch = (first + offset) % NUM_CHANNELS;
        if (channel[ch].state == CH_IDLE) begin
          queue_config(ch);
          config_settle = CONFIG_SETTLE;
          break;
        end
      end
    end
    if ((cfg_queue.size() != 0) && ($urandom_range(3) != 0)) begin
      write = cfg_queue.pop_front();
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

  // One chip of a running channel, model first, then the expected result
  function automatic void drive_chip(int ch, ref glj_nco_out_t sample, ref expected_t item);
    TrackChannel model;
    logic code_i;
    logic code_q;
    int unsigned chip;
    glj_iq_t taps[TAPS];
    logic chip_sat;

    model = channel[ch];
    model.code.next_chip(code_i, code_q, chip);
    for (int tap = 0; tap < TAPS; tap++) begin
      taps[tap] = model.aligned ? aligned_iq(code_i, code_q, model.rotation) : random_iq();
    end
    chip_sat = ($urandom_range(1999) == 0);

    sample.chip.valid = 1'b1;
    sample.chip.seg_first = (model.chip_in_segment == 0);
    sample.chip.seg_mid = (model.chip_in_segment == SEG_MID_CHIP);
    sample.chip.seg_last = (model.chip_in_segment == model.segment_length - 1);
    sample.chip.interval_last = model.tag.interval_last;
    sample.chip.loop_mode = model.tag.loop_mode;
    sample.chip.seg_unit = model.seg_unit;
    sample.chip.interval_unit = model.tag.interval_unit;
    sample.chip.seg_in_interval = model.tag.seg_in_interval;
    sample.chip.seg_time = sample.chip.seg_last ? model.tag.mid_time :
        SEG_TIME_W'({$urandom(), $urandom()});
    sample.chip.sat = chip_sat;
    sample.chip.early = taps[0];
    sample.chip.prompt = taps[1];
    sample.chip.late = taps[2];

    model.accumulate(taps, code_i, code_q);
    model.sat |= chip_sat;
    if (sample.chip.seg_mid) begin
      model.mid_known = 1'b1;
      model.mid_chip  = chip;
    end

    if (sample.chip.seg_last) begin
      item.seg_valid = 1'b1;
      item.seg = model.tag;
      item.seg.ch = CH_W'(ch);
      item.seg.gen = sample.sb.gen;
      item.seg.last_index = sample.sb.index;
      item.seg.mid_chip = CHIP_W'(model.mid_chip);
      item.seg.sat = model.sat;
      item.seg.early = '{i: ACC_W'(model.sum_i[0]), q: ACC_W'(model.sum_q[0])};
      item.seg.prompt = '{i: ACC_W'(model.sum_i[1]), q: ACC_W'(model.sum_q[1])};
      item.seg.late = '{i: ACC_W'(model.sum_i[2]), q: ACC_W'(model.sum_q[2])};
      segments++;
      if (model.sat) begin
        saturated++;
      end
      model.clear();
      model.seg_unit++;
      model.new_segment();
    end else begin
      model.chip_in_segment++;
    end
    item.context_after = snapshot(model, ch);
  endfunction

  task automatic drive_sample(Phase phase);
    expected_t item;
    glj_nco_out_t sample;
    TrackChannel model;
    int ch;

    item.seg_valid = 1'b0;
    item.seg = '0;
    item.context_after.write = 1'b0;
    sample = random_sample();
    sample.valid = 1'b0;
    sample.chip.valid = 1'b0;
    ch = -1;

    if ($urandom_range(99) >= phase.idle_percent) begin
      ch = pick_channel(phase);
      model = channel[ch];
      sample.valid = 1'b1;
      sample.sb.ch = CH_W'(ch);
      sample.sb.index = model.index;
      sample.sb.start = 1'b0;
      sample.sb.active = 1'b0;
      sample.sb.acq = 1'b0;
      sample.sb.gen = model.gen;
      model.index++;
      case (model.state)
        CH_ARMED: begin
          sample.sb.active = 1'b1;
          if ($urandom_range(3) == 0) begin
            // Waiting in acquisition, no chips
            sample.sb.acq = 1'b1;
          end else begin
            sample.sb.start = 1'b1;
            model.start($urandom_range(99) < phase.long_percent);
            item.context_after = snapshot(model, ch);
            item.context_after.mid_known = 1'b0;
            starts++;
          end
        end
        CH_RUN: begin
          sample.sb.active = 1'b1;
          if ($urandom_range(99) < phase.chip_percent) begin
            if (cycle - model.last_chip_time <= 3) begin
              runs_at[cycle-model.last_chip_time]++;
            end
            model.last_chip_time = cycle;
            drive_chip(ch, sample, item);
            model.chips_left--;
            if (model.chips_left == 0) begin
              if (model.chip_in_segment != 0) begin
                restarts_mid_segment++;
              end
              model.state = CH_IDLE;
            end
          end
        end
        default: ;
      endcase
    end

    history[2] = history[1];
    history[1] = history[0];
    history[0] = ch;
    nco <= sample;
    expected.push_back(item);
  endtask

  initial begin
    Phase phase;
    result = new(test_name("track"));
    void'(seed_random());
    config_item = new();
    phase = new();
    foreach (channel[ch]) channel[ch] = new();
    foreach (history[distance]) history[distance] = -1;
    foreach (runs_at[distance]) runs_at[distance] = 0;
    config_channel = -1;
    config_settle = 0;
    segments = 0;
    saturated = 0;
    starts = 0;
    restarts_mid_segment = 0;
    cycle = 0;

    rst_n = 1'b0;
    cfg_wr = '0;
    nco = '0;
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

    repeat (TRACK_LATENCY + 1) begin
      expected_t item;
      @(negedge clk);
      cycle++;
      check_outputs();
      cfg_wr <= '0;
      nco <= '0;
      item.seg_valid = 1'b0;
      item.seg = '0;
      item.context_after.write = 1'b0;
      expected.push_back(item);
    end

    $display("starts %0d, segments %0d, saturated %0d, stops inside a segment %0d", starts,
             segments, saturated, restarts_mid_segment);
    $display("same-channel chips at distance 1/2/3: %0d/%0d/%0d", runs_at[1], runs_at[2],
             runs_at[3]);
    result.check(segments >= MIN_SEGMENTS, $sformatf("only %0d segments", segments));
    result.check(saturated >= MIN_SATURATED, $sformatf("only %0d saturated segments", saturated));
    for (int distance = 1; distance <= 3; distance++) begin
      result.check(runs_at[distance] >= MIN_RUNS_PER_DISTANCE, $sformatf(
                   "only %0d same-channel chips at distance %0d", runs_at[distance], distance));
    end
    result.finish(MIN_CHECKS);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("track"), WATCHDOG_CYCLES);
    $finish;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef GLJ_MACROS
  // Sampled on the falling edge, where the RAM array is settled. The previous
  // row is kept in a register because Verilator evaluates $stable only when
  // the antecedent holds, against the last time it was evaluated.
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_other_rows
    logic [$bits(glj_track_ctx_t)-1:0] row;
    logic [$bits(glj_track_ctx_t)-1:0] row_prev;
    logic                              written;

    assign row = u_dut.u_ctx_ram.g_array.mem[ch];

    always @(negedge clk) begin
      row_prev <= row;
      written  <= u_dut.s4_write_r && (u_dut.s4_addr_r == ch);
    end

    a_row_stable :
    assert property (@(negedge clk) disable iff (!rst_n) !written |-> (row == row_prev))
    else $error("context of channel %0d changed without its own write", ch);
  end
`endif

endmodule
