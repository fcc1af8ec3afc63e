// ============================================================================
// tb_ctrl.sv
// Registers, start sequence, states and records of glj_ctrl
// ============================================================================

module tb_ctrl #(
    parameter int NUM_CHANNELS = 8,
    parameter int RANDOM_RUNS  = 24,
    parameter bit ACQ_EN       = 1'b1
);

  import glj_pkg::*;
  import glj_tb_pkg::*;
  import glj_ctrl_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MIN_CHECKS = 2000;
  localparam int ARM_TIMEOUT = 400;
  localparam int FIELDS = 13;
  localparam int RECORD_FIFO_WORDS = 64;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                                    clk;
  logic                                    rst_n;
  logic                 [            11:0] paddr;
  logic                                    psel;
  logic                                    penable;
  logic                                    pwrite;
  logic                 [            31:0] pwdata;
  logic                 [             3:0] pstrb;
  logic                 [             2:0] pprot;
  logic                 [            31:0] prdata;
  logic                                    pready;
  logic                                    pslverr;
  logic                                    irq;
  glj_cfg_wr_t                             cfg_wr;
  glj_loop_cfg_t                           loop_cfg;
  glj_agc_cfg_t                            agc_cfg;
  logic                 [NUM_CHANNELS-1:0] agc_enable;
  glj_arm_t                                arm;
  glj_stop_t                               stop;
  glj_start_event_t                        start_event;
  logic                                    jump_req_valid;
  logic                                    jump_req_ready;
  glj_jump_req_t                           jump_req;
  logic                                    jump_rsp_valid;
  glj_jump_rsp_t                           jump_rsp;
  logic                                    acq_cmd_valid;
  logic                                    acq_cmd_ready;
  glj_acq_cmd_t                            acq_cmd;
  logic                                    acq_result_valid;
  glj_acq_result_t                         acq_result;
  glj_table_wr_t                           mode_wr;
  glj_track_note_t                         track_note;
  glj_lock_t                               lock;
  glj_loop_clamp_t                         loop_clamp;
  logic                                    interval_valid;
  glj_interval_result_t                    interval;
  logic                 [     INDEX_W-1:0] index            [NUM_CHANNELS];
  logic signed          [      GAIN_W-1:0] gain             [NUM_CHANNELS];
  logic                                    j_sat            [NUM_CHANNELS];
  glj_gain_wr_t                            gain_wr;
  logic                 [     COUNT_W-1:0] late_count       [NUM_CHANNELS];
  logic                 [     COUNT_W-1:0] replaced_count   [NUM_CHANNELS];
  logic                                    late_event;
  logic                                    sat_event;
  logic                 [       GEN_W-1:0] gen              [NUM_CHANNELS];
  logic                                    rec_tvalid;
  logic                                    rec_tready;
  logic                 [           127:0] rec_tdata;
  logic                                    rec_tlast;

  glj_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ACQ_EN      (ACQ_EN),
      .FLL_EN      (1'b1)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .o_irq             (irq),
      .o_cfg_wr          (cfg_wr),
      .o_loop_cfg        (loop_cfg),
      .o_agc_cfg         (agc_cfg),
      .o_agc_enable      (agc_enable),
      .o_arm             (arm),
      .o_stop            (stop),
      .i_start_event     (start_event),
      .o_jump_req_valid  (jump_req_valid),
      .i_jump_req_ready  (jump_req_ready),
      .o_jump_req        (jump_req),
      .i_jump_rsp_valid  (jump_rsp_valid),
      .i_jump_rsp        (jump_rsp),
      .o_acq_cmd_valid   (acq_cmd_valid),
      .i_acq_cmd_ready   (acq_cmd_ready),
      .o_acq_cmd         (acq_cmd),
      .i_acq_result_valid(acq_result_valid),
      .i_acq_result      (acq_result),
      .o_mode_wr         (mode_wr),
      .o_track_note      (track_note),
      .i_lock            (lock),
      .i_loop_clamp      (loop_clamp),
      .i_interval_valid  (interval_valid),
      .i_interval        (interval),
      .i_index           (index),
      .i_gain_wr         (gain_wr),
      .i_late_count      (late_count),
      .i_replaced_count  (replaced_count),
      .i_late_event      (late_event),
      .i_sat_event       (sat_event),
      .i_table_error     (1'b0),
      .o_gen             (gen),
      .m_axis_rec_tvalid (rec_tvalid),
      .m_axis_rec_tready (rec_tready),
      .m_axis_rec_tdata  (rec_tdata),
      .m_axis_rec_tlast  (rec_tlast)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial gain_wr = '0;

  TestResult result;

  // ==========================================================================
  // Channel model
  // ==========================================================================

  class ChannelConfig;
    rand int unsigned degree;
    int unsigned      poly_i;
    int unsigned      poly_q;
    int unsigned      seed_i;
    int unsigned      seed_q;
    rand int unsigned spacing;
    int unsigned      period;
    int unsigned      nco_freq;
    int unsigned      start_index;
    int unsigned      start_chip;
    int unsigned      start_frac;
    int unsigned      acq_window;

    rand bit          short_period;

    constraint c_code {
      degree inside {[2 : 25]};
      spacing inside {[2 : 32]};
    }

    // Values that depend on the degree and period are drawn here, because
    // the solver handles the wide dependent ranges poorly.
    function void post_randomize();
      int unsigned mask;
      mask   = (32'd1 << degree) - 1;
      poly_i = $urandom() & mask;
      poly_q = $urandom() & mask;
      seed_i = ($urandom_range(mask - 1) + 1) & mask;
      seed_q = ($urandom_range(mask - 1) + 1) & mask;
      period = short_period ? $urandom_range(300, 2) : $urandom_range(32'h01FF_FFFF, 2);
      case ($urandom_range(
          3
      ))
        0:       start_chip = 0;
        1:       start_chip = period - 1;
        default: start_chip = $urandom_range(period - 1);
      endcase
      start_frac = ($urandom_range(3) == 0) ? 0 : $urandom_range(16'hFFFF, 1);
      nco_freq = $urandom();
      start_index = $urandom();
      acq_window = $urandom_range((period < 4096) ? period : 4096, 1);
    endfunction

    // c_1 = ceil(phi_S) mod P and 2 (c_1' - phi_S) samples at 2^-24
    function int unsigned first_chip();
      int unsigned chip;
      chip = start_chip + ((start_frac != 0) ? 1 : 0);
      return (chip == period) ? 0 : chip;
    endfunction

    function int unsigned offset();
      longint unsigned distance;
      distance = (start_frac == 0) ? 0 : (64'd65536 - start_frac);
      return int'((distance * 2 * (64'd1 << 24)) >> 16);
    endfunction
  endclass

  int unsigned model_state[NUM_CHANNELS];
  int unsigned model_gen  [NUM_CHANNELS];

  // Run marked by a live loop clamp report: the flag and the run's generation
  bit          model_clamp    [NUM_CHANNELS];
  int unsigned model_clamp_gen[NUM_CHANNELS];

  // INTERVAL_N as written, and the value each channel's run took
  int unsigned reg_interval_n;
  int unsigned run_interval_n [NUM_CHANNELS];

  // ==========================================================================
  // APB master
  // ==========================================================================

  // Wait states of interface section 9.2: one for a read of a configuration
  // register or CH_AGC_GAIN and for a write of START_AT or START_ACQ, none
  // for any other access
  function automatic int expected_waits(bit write, int addr, int unsigned data);
    int offset;
    if ((addr & 3) != 0 || addr < CH_BASE || (addr - CH_BASE) / CH_STRIDE >= NUM_CHANNELS) begin
      return 0;
    end
    offset = (addr - CH_BASE) % CH_STRIDE;
    if (!write) begin
      return ((offset >= CH_POLY_I && offset <= CH_START_FRAC) || offset == CH_ACQ_WINDOW ||
              offset == CH_AGC_GAIN) ? 1 : 0;
    end
    return (offset == CH_COMMAND && (data == CMD_START_AT || data == CMD_START_ACQ)) ? 1 : 0;
  endfunction

  task automatic apb(input bit write, input int addr, input int unsigned data,
                     input logic [3:0] strb, output int unsigned rdata, output bit err);
    int waits;
    @(negedge clk);
    paddr   = 12'(addr);
    pwrite  = write;
    pwdata  = data;
    pstrb   = strb;
    pprot   = 3'($urandom());
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    waits = 0;
    while (pready !== 1'b1 && waits < 8) begin
      result.check(pslverr === 1'b0, $sformatf("pslverr in a wait state of %h", addr));
      @(negedge clk);
      #0.5;
      waits++;
    end
    result.check(pready === 1'b1, $sformatf("pready low in access to %h", addr));
    result.check(waits == expected_waits(write, addr, data), $sformatf(
                 "%0d wait states in access to %h, expected %0d",
                 waits,
                 addr,
                 expected_waits(
                     write, addr, data
                 )
                 ));
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input int addr, input int unsigned data, input bit expect_error = 1'b0);
    int unsigned rdata;
    bit err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    result.check(err == expect_error, $sformatf(
                 "write %h to %h: pslverr %0b, expected %0b", data, addr, err, expect_error));
    if (addr == INTERVAL_N && !err) begin
      reg_interval_n = data & 32'hFF;
    end
  endtask

  task automatic read_reg(input int addr, output int unsigned data, input bit expect_error = 1'b0);
    bit err;
    apb(1'b0, addr, 0, 4'h0, data, err);
    result.check(err == expect_error, $sformatf(
                 "read %h: pslverr %0b, expected %0b", addr, err, expect_error));
  endtask

  task automatic expect_reg(input int addr, input int unsigned value, input string what);
    int unsigned data;
    read_reg(addr, data);
    result.check(data == value, $sformatf("%s at %h reads %h, expected %h", what, addr, data, value
                 ));
  endtask

  function automatic int ch_addr(int ch, int offset);
    return CH_BASE + CH_STRIDE * ch + offset;
  endfunction

  task automatic check_status(int ch, string where);
    int unsigned data;
    read_reg(ch_addr(ch, CH_STATUS), data);
    result.check(data[2:0] == model_state[ch] && data[7:4] == 4'(model_gen[ch]), $sformatf(
                 "%s: channel %0d status %h, expected state %0d generation %0d",
                 where,
                 ch,
                 data,
                 model_state[ch],
                 model_gen[ch] & 15
                 ));
  endtask

  task automatic command(int ch, int cmd, bit expect_error = 1'b0);
    write_reg(ch_addr(ch, CH_COMMAND), cmd, expect_error);
    if (!expect_error && (cmd == CMD_START_AT || cmd == CMD_START_ACQ)) begin
      run_interval_n[ch] = reg_interval_n;
    end
  endtask

  // The pipeline copy holds the INTERVAL_N the run took at its start
  function automatic void check_run_interval_n(int ch, string where);
    result.check(pipe_cfg[ch][CFG_INTERVAL_N] == run_interval_n[ch], $sformatf(
                 "channel %0d %s: INTERVAL_N %0d loaded, the run took %0d",
                 ch,
                 where,
                 pipe_cfg[ch][CFG_INTERVAL_N],
                 run_interval_n[ch]
                 ));
  endfunction

  task automatic program_channel(int ch, ChannelConfig cfg);
    write_reg(ch_addr(ch, CH_POLY_I), cfg.poly_i);
    write_reg(ch_addr(ch, CH_POLY_Q), cfg.poly_q);
    write_reg(ch_addr(ch, CH_SEED_I), cfg.seed_i);
    write_reg(ch_addr(ch, CH_SEED_Q), cfg.seed_q);
    write_reg(ch_addr(ch, CH_CODE), cfg.degree | (cfg.spacing << 8));
    write_reg(ch_addr(ch, CH_PERIOD), cfg.period);
    write_reg(ch_addr(ch, CH_NCO_FREQ), cfg.nco_freq);
    write_reg(ch_addr(ch, CH_START_INDEX), cfg.start_index);
    write_reg(ch_addr(ch, CH_START_CHIP), cfg.start_chip);
    write_reg(ch_addr(ch, CH_START_FRAC), cfg.start_frac);
    write_reg(ch_addr(ch, CH_ACQ_WINDOW), cfg.acq_window);
  endtask

  // ==========================================================================
  // Jump engine model
  // ==========================================================================

  bit            jump_busy;
  int            jump_countdown;
  int            jump_latency;
  glj_jump_req_t jump_log       [$];
  glj_jump_req_t jump_current;

  initial begin
    jump_req_ready = 1'b0;
    jump_rsp_valid = 1'b0;
    jump_rsp       = '0;
    jump_busy      = 1'b0;
    jump_latency   = 30;
    forever begin
      @(negedge clk);
      #0.2;
      jump_rsp_valid = 1'b0;
      if (!rst_n) begin
        jump_busy      = 1'b0;
        jump_req_ready = 1'b0;
      end else if (jump_busy) begin
        jump_req_ready = 1'b0;
        jump_countdown--;
        if (jump_countdown <= 0) begin
          jump_rsp_valid = 1'b1;
          jump_rsp.ch = jump_current.ch;
          jump_rsp.gen = jump_current.gen;
          jump_rsp.state_i = LFSR_W'(chip_state(jump_current.seed_i, jump_current.poly_i,
                                                jump_current.degree, jump_current.chip));
          jump_rsp.state_q = LFSR_W'(chip_state(jump_current.seed_q, jump_current.poly_q,
                                                jump_current.degree, jump_current.chip));
          jump_busy = 1'b0;
        end
      end else begin
        // Ready applies to the coming edge, so a request seen with it is taken.
        jump_req_ready = ($urandom_range(3) != 0);
        if (jump_req_ready && jump_req_valid) begin
          jump_current = jump_req;
          jump_log.push_back(jump_req);
          jump_busy      = 1'b1;
          jump_countdown = jump_latency;
        end
      end
    end
  end

  // ==========================================================================
  // Output monitors
  // ==========================================================================

  function automatic int record_words(logic [3:0] record_type);
    case (record_type)
      4'd1:    return 2;
      4'd3:    return 3;
      default: return 1;
    endcase
  endfunction

  logic            [31:0] pipe_cfg          [NUM_CHANNELS] [FIELDS];
  int                     pipe_written      [NUM_CHANNELS];
  glj_arm_t               arm_log           [           $];
  realtime                arm_time          [           $];
  glj_stop_t              stop_log          [           $];
  glj_table_wr_t          mode_log          [           $];
  glj_track_note_t        note_log          [           $];
  record_t                received          [           $];
  word_t                  partial           [           $];
  int                     rec_ready_percent;
  bit                     last_valid;
  word_t                  last_data;
  bit                     last_tlast;
  bit                     last_ready;

  initial begin
    rec_tready = 1'b0;
    rec_ready_percent = 100;
    last_valid = 1'b0;
    last_ready = 1'b0;
    forever begin
      @(negedge clk);
      #0.2;
      if (rst_n) begin
        if (cfg_wr.valid) begin
          pipe_cfg[cfg_wr.ch][cfg_wr.field] = cfg_wr.data;
          pipe_written[cfg_wr.ch] |= 1 << cfg_wr.field;
        end
        if (arm.valid) begin
          arm_log.push_back(arm);
          arm_time.push_back($realtime);
          result.check(pipe_written[arm.ch] == (1 << FIELDS) - 1, $sformatf(
                       "arm of channel %0d after fields %h only", arm.ch, pipe_written[arm.ch]));
        end
        if (stop.valid) begin
          stop_log.push_back(stop);
        end
        if (mode_wr.valid) begin
          mode_log.push_back(mode_wr);
        end
        if (track_note.valid) begin
          note_log.push_back(track_note);
        end

        // Record words, held until accepted. The ready set here applies to
        // the coming edge.
        rec_tready = ($urandom_range(99) < rec_ready_percent);
        if (last_valid && !last_ready) begin
          result.check(rec_tvalid && rec_tdata == last_data && rec_tlast == last_tlast,
                       "record word changed before it was accepted");
        end
        if (rec_tvalid && rec_tready) begin
          partial.push_back(rec_tdata);
          if (rec_tlast) begin
            record_t record;
            record.words = partial.size();
            record.ch = int'(partial[0][123:119]);
            record.word[0] = partial[0];
            record.word[1] = (partial.size() > 1) ? partial[1] : '0;
            record.word[2] = (partial.size() > 2) ? partial[2] : '0;
            result.check(partial.size() == record_words(partial[0][127:124]), $sformatf(
                         "record of type %0d with %0d words", partial[0][127:124], partial.size()));
            received.push_back(record);
            partial.delete();
          end
        end
        last_valid = rec_tvalid;
        last_data  = rec_tdata;
        last_tlast = rec_tlast;
        last_ready = rec_tready;
      end else begin
        result.check(!rec_tvalid, "record valid in reset");
        result.check(!pready, "pready high in reset");
        partial.delete();
        last_valid = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Record scoreboard
  // ==========================================================================

  record_t     expected     [$];
  int unsigned dropped_seen;

  // Received records must follow each channel's expected order. With drops
  // allowed, expected records of the channel may be skipped and are counted.
  task automatic drain_records(string where, bit allow_drops = 1'b0);
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      quiet = (rec_tvalid || jump_busy) ? 0 : quiet + 1;
    end
    #0.5;
    while (received.size() != 0) begin
      record_t got;
      bit matched;
      got = received.pop_front();
      matched = 1'b0;
      for (int slot = 0; slot < expected.size(); slot++) begin
        if (expected[slot].ch == got.ch) begin
          if (expected[slot].words == got.words && expected[slot].word[0] == got.word[0] &&
              (got.words < 2 || expected[slot].word[1] == got.word[1]) &&
              (got.words < 3 || expected[slot].word[2] == got.word[2])) begin
            expected.delete(slot);
            matched = 1'b1;
            break;
          end else if (allow_drops) begin
            expected.delete(slot);
            dropped_seen++;
            slot--;
          end else begin
            break;
          end
        end
      end
      result.check(matched, $sformatf(
                   "%s: unexpected record %h %h %h on channel %0d",
                   where,
                   got.word[0],
                   got.word[1],
                   got.word[2],
                   got.ch
                   ));
    end
    if (allow_drops) begin
      dropped_seen += expected.size();
      expected.delete();
    end
    result.check(expected.size() == 0, $sformatf(
                 "%s: %0d expected records missing, first on channel %0d",
                 where,
                 expected.size(),
                 (expected.size() != 0) ? expected[0].ch : -1
                 ));
    expected.delete();
  endtask

  // ==========================================================================
  // Report drivers
  // ==========================================================================

  task automatic send_start_event(int ch, int event_gen, bit refused, int unsigned event_index);
    @(negedge clk);
    start_event.valid   = 1'b1;
    start_event.ch      = CH_W'(ch);
    start_event.gen     = GEN_W'(event_gen);
    start_event.refused = refused;
    start_event.index   = event_index;
    @(negedge clk);
    start_event.valid = 1'b0;
  endtask

  // With with_clamp, a loop clamp report of the same run goes on the same clock
  task automatic send_lock(int ch, int lock_gen, int seg_unit, int count, bit with_clamp = 1'b0);
    @(negedge clk);
    lock.valid      = 1'b1;
    lock.ch         = CH_W'(ch);
    lock.gen        = GEN_W'(lock_gen);
    lock.loop_mode  = LOOP_PULLIN;
    lock.seg_unit   = UNIT_W'(seg_unit);
    lock.code_lock  = (count != 0);
    lock.freq_lock  = 1'b1;
    lock.lock_count = 8'(count);
    if (with_clamp) begin
      drive_clamp(ch, lock_gen);
    end
    @(negedge clk);
    lock.valid       = 1'b0;
    loop_clamp.valid = 1'b0;
  endtask

  function automatic interval_t random_interval(int ch, int result_gen, int number);
    interval_t value;
    value.ch         = ch;
    value.gen        = result_gen;
    value.interval   = number;
    value.segments   = $urandom_range(150, 1);
    value.ref_index  = $urandom();
    value.freq       = {$urandom(), $urandom()};
    value.code_phase = {$urandom(), $urandom()};
    value.prompt_mag = $urandom_range(16'hFFFF);
    value.sat        = $urandom_range(1);
    value.code_lock  = $urandom_range(1);
    value.freq_lock  = $urandom_range(1);
    return value;
  endfunction

  task automatic send_interval(interval_t value, bit hold = 1'b0);
    if (!hold) begin
      @(negedge clk);
    end
    interval_valid         = 1'b1;
    interval.ch            = CH_W'(value.ch);
    interval.gen           = GEN_W'(value.gen);
    interval.interval_unit = UNIT_W'(value.interval);
    interval.segments      = INTERVAL_W'(value.segments);
    interval.ref_index     = value.ref_index;
    interval.freq          = REC_FREQ_W'(value.freq);
    interval.code_phase    = CODE_PHASE_W'(value.code_phase);
    interval.prompt_mag    = MAG_W'(value.prompt_mag);
    interval.sat           = value.sat;
    interval.code_lock     = value.code_lock;
    interval.freq_lock     = value.freq_lock;
    if (!hold) begin
      @(negedge clk);
      interval_valid = 1'b0;
    end
  endtask

  // ==========================================================================
  // Loop clamp reports
  // ==========================================================================

  // Reports by outcome, and run-end events by their run-clamp bit
  int clamp_reports[string];
  int run_end_events[string];

  function automatic string state_name(int unsigned state);
    case (state)
      ST_IDLE:     return "idle";
      ST_STARTING: return "starting";
      ST_ACQUIRE:  return "acquire";
      ST_PULLIN:   return "pull-in";
      ST_TRACK:    return "track";
      default:     return "lost";
    endcase
  endfunction

  // A report marks the run of its generation while the channel is in pull-in
  // or track. Generations compare in their 4 bits, as the block sees them.
  function automatic void note_clamp(int ch, int unsigned report_gen);
    string outcome;
    if (GEN_W'(report_gen) != GEN_W'(model_gen[ch])) begin
      outcome = "stale";
    end else if (model_state[ch] == ST_PULLIN || model_state[ch] == ST_TRACK) begin
      outcome             = "live";
      model_clamp[ch]     = 1'b1;
      model_clamp_gen[ch] = model_gen[ch];
    end else begin
      outcome = state_name(model_state[ch]);
    end
    clamp_reports[outcome] = clamp_reports.exists(outcome) ? clamp_reports[outcome] + 1 : 1;
  endfunction

  function automatic bit run_clamp_of(int ch, int unsigned run_gen);
    return model_clamp[ch] && (model_clamp_gen[ch] == run_gen);
  endfunction

  function automatic record_t run_end_record(int ch, int unsigned run_gen, int code,
                                             int unsigned event_index, int seg_unit);
    bit    clamp;
    string what;
    clamp = run_clamp_of(ch, run_gen);
    if (code == EV_LOST) begin
      what = clamp ? "lost set" : "lost clear";
    end else begin
      what = clamp ? "stopped set" : "stopped clear";
    end
    run_end_events[what] = run_end_events.exists(what) ? run_end_events[what] + 1 : 1;
    return event_record(ch, run_gen, code, event_index, seg_unit, clamp);
  endfunction

  function automatic record_t lost_record(int ch, int unsigned lost_gen, int seg_unit);
    return run_end_record(ch, lost_gen, EV_LOST, 0, seg_unit);
  endfunction

  function automatic void drive_clamp(int ch, int unsigned report_gen);
    loop_clamp.valid = 1'b1;
    loop_clamp.ch    = CH_W'(ch);
    loop_clamp.gen   = GEN_W'(report_gen);
    note_clamp(ch, report_gen);
  endfunction

  task automatic send_clamp(int ch, int unsigned report_gen);
    @(negedge clk);
    drive_clamp(ch, report_gen);
    @(negedge clk);
    loop_clamp.valid = 1'b0;
  endtask

  // Live reports when allowed, and now and then one of another generation
  task automatic random_clamps(int ch, bit live);
    if (live && $urandom_range(2) == 0) begin
      send_clamp(ch, model_gen[ch]);
    end
    if ($urandom_range(3) == 0) begin
      send_clamp(ch, model_gen[ch] + $urandom_range(15, 1));
    end
  endtask

  // Report on clock access_clock of a STOP of the channel (0 setup, 1
  // completion, 2 the clock after). The caller notes it in the model, because
  // the stopped event is expected before the command is written.
  task automatic clamp_at_stop(int ch, int unsigned report_gen, int access_clock);
    repeat (access_clock + 1) @(negedge clk);
    loop_clamp.valid = 1'b1;
    loop_clamp.ch    = CH_W'(ch);
    loop_clamp.gen   = GEN_W'(report_gen);
    #0.5;
    case (access_clock)
      0: result.check(psel && !penable, "clamp report not on the setup clock of the STOP");
      1: result.check(psel && penable && pready, "clamp report not on the STOP clock");
      default: result.check(!psel, "clamp report not after the STOP");
    endcase
    @(negedge clk);
    loop_clamp.valid = 1'b0;
  endtask

  // ==========================================================================
  // Start sequence
  // ==========================================================================

  // Commands START_AT and checks the jump request, every pipeline field and
  // the arm against the configuration.
  task automatic start_channel(int ch, ChannelConfig cfg, output bit armed);
    int waited;
    int jumps_before;
    int arms_before;
    glj_jump_req_t request;
    glj_arm_t armed_with;
    longint unsigned state_i;
    longint unsigned state_q;

    jumps_before = jump_log.size();
    arms_before = arm_log.size();
    pipe_written[ch] = 0;
    command(ch, CMD_START_AT);
    model_gen[ch]++;
    model_state[ch] = ST_STARTING;

    waited = 0;
    while (arm_log.size() == arms_before && waited < ARM_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    armed = (arm_log.size() > arms_before);
    result.check(armed, $sformatf("channel %0d never armed", ch));
    if (!armed) begin
      return;
    end

    result.check(jump_log.size() == jumps_before + 1, $sformatf(
                 "channel %0d: %0d jump requests", ch, jump_log.size() - jumps_before));
    request = jump_log[jump_log.size()-1];
    result.check(
        request.ch == CH_W'(ch) && request.gen == GEN_W'(model_gen[ch]) &&
                 request.degree == DEGREE_W'(cfg.degree) && request.poly_i == LFSR_W'(cfg.poly_i) &&
                 request.poly_q == LFSR_W'(cfg.poly_q) && request.seed_i == LFSR_W'(cfg.seed_i) &&
                 request.seed_q == LFSR_W'(cfg.seed_q) && request.chip == CHIP_W'(cfg.first_chip()),
        $sformatf("channel %0d: jump request %p", ch, request));

    state_i = chip_state(cfg.seed_i, cfg.poly_i, cfg.degree, cfg.first_chip());
    state_q = chip_state(cfg.seed_q, cfg.poly_q, cfg.degree, cfg.first_chip());
    result.check(
        pipe_cfg[ch][CFG_POLY_I] == cfg.poly_i && pipe_cfg[ch][CFG_POLY_Q] == cfg.poly_q &&
                 pipe_cfg[ch][CFG_SEED_I] == cfg.seed_i && pipe_cfg[ch][CFG_SEED_Q] == cfg.seed_q &&
                 pipe_cfg[ch][CFG_DEGREE] == cfg.degree && pipe_cfg[ch][CFG_SPACING] == cfg.spacing &&
                 pipe_cfg[ch][CFG_PERIOD] == cfg.period && pipe_cfg[ch][CFG_NCO_FREQ] == cfg.nco_freq,
        $sformatf("channel %0d: pipeline configuration differs", ch));
    result.check(pipe_cfg[ch][CFG_START_CHIP] == cfg.first_chip(), $sformatf(
                 "channel %0d: start chip %0d, expected %0d (chip %0d frac %h period %0d)",
                 ch,
                 pipe_cfg[ch][CFG_START_CHIP],
                 cfg.first_chip(),
                 cfg.start_chip,
                 cfg.start_frac,
                 cfg.period
                 ));
    result.check(pipe_cfg[ch][CFG_START_OFFSET] == cfg.offset(), $sformatf(
                 "channel %0d: start offset %h, expected %h",
                 ch,
                 pipe_cfg[ch][CFG_START_OFFSET],
                 cfg.offset()
                 ));
    result.check(
        pipe_cfg[ch][CFG_START_LFSR_I] == 32'(state_i) &&
                 pipe_cfg[ch][CFG_START_LFSR_Q] == 32'(state_q),
        $sformatf(
        "channel %0d: start LFSR states %h %h, expected %h %h",
        ch,
        pipe_cfg[ch][CFG_START_LFSR_I],
        pipe_cfg[ch][CFG_START_LFSR_Q],
        state_i,
        state_q
        ));
    check_run_interval_n(ch, "START_AT");

    armed_with = arm_log[arm_log.size()-1];
    result.check(
        armed_with.ch == CH_W'(ch) && armed_with.gen == GEN_W'(model_gen[ch]) &&
                 armed_with.run == RUN_TRACK && armed_with.index == cfg.start_index,
        $sformatf("channel %0d: arm %p", ch, armed_with));
    check_status(ch, "armed");
  endtask

  task automatic begin_run(int ch, ChannelConfig cfg);
    send_start_event(ch, model_gen[ch], 1'b0, cfg.start_index);
    expected.push_back(event_record(ch, model_gen[ch], EV_STARTED, cfg.start_index, 0));
    model_state[ch] = ST_PULLIN;
  endtask

  task automatic enter_track(int ch, int seg_unit, bit with_clamp = 1'b0);
    int modes_before;
    modes_before = mode_log.size();
    send_lock(ch, model_gen[ch], seg_unit, 32, with_clamp);
    repeat (2) @(negedge clk);
    result.check(mode_log.size() == modes_before + 1 && note_log.size() == mode_log.size(),
                 $sformatf("channel %0d: no mode entry or track note", ch));
    if (mode_log.size() == modes_before + 1) begin
      glj_table_wr_t   entry;
      glj_track_note_t note;
      entry = mode_log[mode_log.size()-1];
      note  = note_log[note_log.size()-1];
      result.check(
          entry.ch == CH_W'(ch) && entry.entry.gen == GEN_W'(model_gen[ch]) &&
                   entry.entry.kind == UNIT_SEGMENT && entry.entry.unit == UNIT_W'(seg_unit) &&
                   entry.entry.value == TABLE_VALUE_W'(LOOP_TRACK),
          $sformatf("channel %0d: mode entry %p", ch, entry));
      result.check(
          note.ch == CH_W'(ch) && note.gen == GEN_W'(model_gen[ch]) &&
                   note.seg_unit == UNIT_W'(seg_unit),
          $sformatf("channel %0d: note %p", ch, note));
    end
    expected.push_back(event_record(ch, model_gen[ch], EV_TRACK, 0, seg_unit));
    model_state[ch] = ST_TRACK;
  endtask

  task automatic stop_channel(int ch);
    int stops_before;
    stops_before = stop_log.size();
    expected.push_back(run_end_record(ch, model_gen[ch], EV_STOPPED, index[ch], 0));
    command(ch, CMD_STOP);
    model_gen[ch]++;
    model_state[ch] = ST_IDLE;
    repeat (NUM_CHANNELS + 2) @(negedge clk);
    result.check(stop_log.size() == stops_before + 1, $sformatf(
                 "channel %0d: %0d stops", ch, stop_log.size() - stops_before));
    if (stop_log.size() > stops_before) begin
      result.check(
          stop_log[stop_log.size()-1].ch == CH_W'(ch) &&
                   stop_log[stop_log.size()-1].gen == GEN_W'(model_gen[ch]),
          $sformatf("channel %0d: stop %p", ch, stop_log[stop_log.size()-1]));
    end
    check_status(ch, "stopped");
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  reg_info_t globals[$];
  reg_info_t bank[$];

  // Gains reach glj_ctrl as block-end writes, one channel a clock, and are
  // lost in reset
  task automatic drive_status_inputs();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      index[ch]          = $urandom();
      gain[ch]           = rst_n ? GAIN_W'($urandom()) : '0;
      j_sat[ch]          = rst_n ? 1'($urandom()) : 1'b0;
      late_count[ch]     = COUNT_W'($urandom());
      replaced_count[ch] = COUNT_W'($urandom());
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      @(negedge clk);
      gain_wr.valid = 1'b1;
      gain_wr.ch    = CH_W'(ch);
      gain_wr.gain  = gain[ch];
      gain_wr.integrator_sat = j_sat[ch];
    end
    @(negedge clk);
    gain_wr.valid = 1'b0;
  endtask

  function automatic int unsigned status_value(int ch, int offset);
    case (offset)
      CH_SAMPLE_INDEX: return index[ch];
      CH_AGC_GAIN:     return {15'd0, j_sat[ch], gain[ch]};
      CH_AGC_COUNTS:   return {replaced_count[ch], late_count[ch]};
      CH_STATUS:       return model_state[ch] | ((model_gen[ch] & 15) << 4);
      default:         return 0;
    endcase
  endfunction

  task automatic check_reset_values(string where);
    int unsigned data;
    foreach (globals[slot]) begin
      read_reg(globals[slot].offset, data);
      result.check(data == globals[slot].reset, $sformatf(
                   "%s: %s reads %h, reset %h", where, globals[slot].name, data, globals[slot].reset
                   ));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      foreach (bank[slot]) begin
        int unsigned value;
        value = (bank[slot].access == ACCESS_RO) ? status_value(ch, bank[slot].offset) :
            bank[slot].reset;
        read_reg(ch_addr(ch, bank[slot].offset), data);
        result.check(
            data == value, $sformatf(
            "%s: channel %0d %s reads %h, expected %h", where, ch, bank[slot].name, data, value));
      end
    end
  endtask

  task automatic phase_access_rules();
    int unsigned data;
    int unsigned value;
    int holes[$];

    // Read-write registers keep their field bits, read-only ones refuse writes
    foreach (globals[slot]) begin
      if (globals[slot].access == ACCESS_RW) begin
        value = $urandom();
        write_reg(globals[slot].offset, value);
        expect_reg(globals[slot].offset, value & globals[slot].mask, globals[slot].name);
        write_reg(globals[slot].offset, globals[slot].reset);
      end else if (globals[slot].access == ACCESS_RO) begin
        write_reg(globals[slot].offset, $urandom(), 1'b1);
        expect_reg(globals[slot].offset, globals[slot].reset, globals[slot].name);
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      foreach (bank[slot]) begin
        if (bank[slot].access == ACCESS_RW) begin
          value = $urandom();
          write_reg(ch_addr(ch, bank[slot].offset), value);
          expect_reg(ch_addr(ch, bank[slot].offset), value & bank[slot].mask, bank[slot].name);
          write_reg(ch_addr(ch, bank[slot].offset), bank[slot].reset);
        end else if (bank[slot].access == ACCESS_RO) begin
          write_reg(ch_addr(ch, bank[slot].offset), $urandom(), 1'b1);
          expect_reg(ch_addr(ch, bank[slot].offset), status_value(ch, bank[slot].offset),
                     bank[slot].name);
        end
      end
    end

    // Partial strobes are refused without effect
    begin
      bit err;
      apb(1'b1, INTERVAL_N, 77, 4'h1, data, err);
      result.check(err, "partial write to INTERVAL_N accepted");
      expect_reg(INTERVAL_N, 150, "INTERVAL_N after partial write");
      apb(1'b1, ch_addr(0, CH_PERIOD), 77, 4'h7, data, err);
      result.check(err, "partial write to CH_PERIOD accepted");
      expect_reg(ch_addr(0, CH_PERIOD), 0, "CH_PERIOD after partial write");
    end

    // Unmapped and unaligned addresses
    holes = '{'h00C, 'h04C, 'h068, 'h06C, 'h07C, 'h100, 'h7FC, 'h021, 'h802, 'h83E, 'h801};
    if (NUM_CHANNELS < 32) begin
      holes.push_back(ch_addr(NUM_CHANNELS, CH_STATUS));
      holes.push_back(ch_addr(31, CH_POLY_I));
    end
    foreach (holes[slot]) begin
      read_reg(holes[slot], data, 1'b1);
      result.check(data == 0, $sformatf("unmapped read of %h returns %h", holes[slot], data));
      write_reg(holes[slot], $urandom(), 1'b1);
    end
  endtask

  typedef struct {
    int period;
    int window;
  } window_case_t;

  window_case_t bad_windows[] = '{
      '{1000, 0},
      '{1000, 1001},
      '{5000, 4097},
      '{127, 128},
      '{200000, 8191}
  };

  task automatic phase_invalid_starts();
    ChannelConfig cfg;
    cfg = new();
    void'(cfg.randomize() with {degree == 10;});
    cfg.period = 1000;
    cfg.start_chip = 5;
    cfg.acq_window = 500;

    for (int variant = 0; variant < 16; variant++) begin
      int jumps_before;
      int arms_before;
      program_channel(0, cfg);
      write_reg(INTERVAL_N, 150);
      case (variant)
        0: write_reg(ch_addr(0, CH_CODE), 1 | (cfg.spacing << 8));
        1: write_reg(ch_addr(0, CH_CODE), 26 | (cfg.spacing << 8));
        2: write_reg(ch_addr(0, CH_PERIOD), 1);
        3: write_reg(ch_addr(0, CH_PERIOD), 0);
        4: write_reg(ch_addr(0, CH_CODE), cfg.degree | (1 << 8));
        5: write_reg(ch_addr(0, CH_CODE), cfg.degree | (33 << 8));
        6: write_reg(ch_addr(0, CH_SEED_I), 0);
        7: write_reg(ch_addr(0, CH_SEED_Q), 0);
        8: write_reg(ch_addr(0, CH_SEED_I), cfg.seed_i | (1 << cfg.degree));
        9: write_reg(ch_addr(0, CH_SEED_Q), 1 << 24);
        10: write_reg(ch_addr(0, CH_POLY_I), cfg.poly_i | (1 << cfg.degree));
        11: write_reg(ch_addr(0, CH_POLY_Q), 1 << 20);
        12: write_reg(ch_addr(0, CH_START_CHIP), cfg.period);
        13: write_reg(INTERVAL_N, 0);
        14: write_reg(INTERVAL_N, 151);
        default: write_reg(ch_addr(0, CH_START_CHIP), 32'h01FF_FFFF);
      endcase
      jumps_before = jump_log.size();
      arms_before  = arm_log.size();
      command(0, CMD_START_AT, 1'b1);
      command(0, CMD_START_ACQ, 1'b1);
      repeat (20) @(negedge clk);
      result.check(jump_log.size() == jumps_before && !jump_req_valid, $sformatf(
                   "invalid configuration %0d started a jump", variant));
      result.check(arm_log.size() == arms_before, $sformatf(
                   "invalid configuration %0d armed a start", variant));
      check_status(0, $sformatf("invalid configuration %0d", variant));
    end
    write_reg(INTERVAL_N, 150);

    // Acquisition windows outside 1 to min(4096, P)
    foreach (bad_windows[slot]) begin
      int arms_before;
      cfg.period = bad_windows[slot].period;
      cfg.acq_window = bad_windows[slot].window;
      program_channel(0, cfg);
      arms_before = arm_log.size();
      command(0, CMD_START_ACQ, 1'b1);
      repeat (20) @(negedge clk);
      result.check(arm_log.size() == arms_before, $sformatf(
                   "window %0d with period %0d armed a start", cfg.acq_window, cfg.period));
      check_status(0, $sformatf("window %0d with period %0d", cfg.acq_window, cfg.period));
    end
    cfg.period = 1000;
    cfg.acq_window = 500;
    program_channel(0, cfg);

    // Commands refused in idle and malformed commands
    if (!ACQ_EN) begin
      command(0, CMD_START_ACQ, 1'b1);
    end
    command(0, CMD_STOP, 1'b1);
    command(0, 0, 1'b1);
    command(0, CMD_START_AT | CMD_STOP, 1'b1);
    command(0, CMD_START_ACQ | CMD_START_AT, 1'b1);
    command(0, 8, 1'b1);
    command(0, 32'h8000_0001, 1'b1);
    check_status(0, "malformed commands");
  endtask

  task automatic phase_full_run(int ch, ChannelConfig cfg);
    bit armed;
    int unsigned data;
    int segment;
    int lost_gen;
    bit pullin_clamps;
    bit track_clamps;

    // Loop clamp reports in pull-in, in track, in both or in neither
    pullin_clamps = 1'($urandom_range(1));
    track_clamps  = 1'($urandom_range(1));

    program_channel(ch, cfg);
    start_channel(ch, cfg, armed);
    if (!armed) begin
      return;
    end
    command(ch, CMD_START_AT, 1'b1);
    command(ch, CMD_STOP | CMD_START_AT, 1'b1);
    command(ch, CMD_STOP | 32'h0100_0000, 1'b1);
    write_reg(ch_addr(ch, CH_POLY_I), 0, 1'b1);
    random_clamps(ch, 1'b1);
    begin_run(ch, cfg);
    check_status(ch, "started");

    // Pull-in, lock count shown in the status
    segment = 0;
    repeat ($urandom_range(
        5, 1
    )) begin
      int count;
      count = $urandom_range(31);
      random_clamps(ch, pullin_clamps);
      send_lock(ch, model_gen[ch], segment, count);
      read_reg(ch_addr(ch, CH_STATUS), data);
      result.check(data[15:8] == 8'(count), $sformatf(
                   "lock count %0d, expected %0d", data[15:8], count));
      segment++;
    end
    enter_track(ch, segment);
    check_status(ch, "track");
    write_reg(ch_addr(ch, CH_CODE), cfg.degree, 1'b1);
    command(ch, CMD_START_AT, 1'b1);

    // Track records, with a stale one in between
    for (int number = 0; number < 3; number++) begin
      interval_t value;
      value = random_interval(ch, model_gen[ch], number);
      send_interval(value);
      expected.push_back(track_record(value));
      send_interval(random_interval(ch, model_gen[ch] + 3, number));
      random_clamps(ch, track_clamps);
      send_lock(ch, model_gen[ch], segment + number, 20);
    end

    // Lock lost, now and then with a clamp report on the same clock
    lost_gen = model_gen[ch];
    send_lock(ch, model_gen[ch], segment + 3, 0, $urandom_range(3) == 0);
    expected.push_back(lost_record(ch, lost_gen, segment + 3));
    model_gen[ch]++;
    model_state[ch] = ST_LOST;
    repeat (NUM_CHANNELS + 2) @(negedge clk);
    result.check(
        stop_log.size() != 0 && stop_log[stop_log.size()-1].ch == CH_W'(ch) &&
                 stop_log[stop_log.size()-1].gen == GEN_W'(model_gen[ch]),
        $sformatf("channel %0d: no stop on lock loss", ch));
    read_reg(IRQ_RAW, data);
    result.check(data[IRQ_BIT_LOST], "lock-lost cause not raised");
    write_reg(IRQ_STATUS, 1 << IRQ_BIT_LOST);
    check_status(ch, "lost");

    // Reports of the lost run change nothing
    send_lock(ch, lost_gen, segment + 4, 0);
    send_interval(random_interval(ch, lost_gen, 3));
    send_clamp(ch, lost_gen);
    random_clamps(ch, 1'b1);
    write_reg(ch_addr(ch, CH_NCO_FREQ), cfg.nco_freq);
    drain_records($sformatf("full run on channel %0d", ch));
    stop_channel(ch);
    drain_records($sformatf("stop after loss on channel %0d", ch));
  endtask

  // STOP at each step of a run: queued, jump in flight, loading, armed,
  // pull-in, track and lost
  task automatic phase_stop_steps();
    ChannelConfig cfg;
    ChannelConfig other;
    bit armed;
    cfg   = new();
    other = new();

    for (int step = 0; step < 7; step++) begin
      int ch;
      int blocker;
      int jumps_before;
      int arms_before;
      int stale_gen;
      realtime stop_time;
      ch = 1 + (step % (NUM_CHANNELS - 1));
      blocker = 0;
      void'(cfg.randomize());
      void'(other.randomize());
      program_channel(ch, cfg);
      program_channel(blocker, other);
      jumps_before = jump_log.size();
      arms_before  = arm_log.size();

      case (step)
        0, 1, 2: begin
          jump_latency = (step == 2) ? 1 : 120;
          if (step == 0) begin
            command(blocker, CMD_START_AT);
            model_gen[blocker]++;
            model_state[blocker] = ST_STARTING;
          end
          command(ch, CMD_START_AT);
          model_gen[ch]++;
          model_state[ch] = ST_STARTING;
          repeat ((step == 2) ? 12 : 6) @(negedge clk);
          stale_gen = model_gen[ch];
          stop_time = $realtime;
          stop_channel(ch);
          repeat (200) @(negedge clk);
          foreach (arm_log[slot]) begin
            // An arm registered on the clock that takes the STOP was decided
            // before it.
            if (slot >= arms_before && arm_time[slot] > stop_time + 7.0) begin
              result.check(arm_log[slot].ch != CH_W'(ch), $sformatf(
                           "stop at step %0d: channel %0d armed after its stop (%0t, stop %0t)",
                           step,
                           ch,
                           arm_time[slot],
                           stop_time
                           ));
            end
          end
          if (step == 0) begin
            foreach (jump_log[slot]) begin
              if (slot >= jumps_before) begin
                result.check(jump_log[slot].ch != CH_W'(ch), $sformatf(
                             "stop while queued: channel %0d still jumped", ch));
              end
            end
            stop_channel(blocker);
          end
          jump_latency = 30;
        end
        default: begin
          start_channel(ch, cfg, armed);
          stale_gen = model_gen[ch];
          if (step >= 4) begin
            begin_run(ch, cfg);
          end
          if (step >= 5) begin
            enter_track(ch, 7);
          end
          if (step == 6) begin
            send_lock(ch, model_gen[ch], 8, 0);
            expected.push_back(lost_record(ch, model_gen[ch], 8));
            model_gen[ch]++;
            model_state[ch] = ST_LOST;
            repeat (4) @(negedge clk);
          end
          stop_channel(ch);
          send_start_event(ch, stale_gen, 1'b0, cfg.start_index);
          send_lock(ch, stale_gen, 9, 40);
          send_interval(random_interval(ch, stale_gen, 0));
        end
      endcase
      drain_records($sformatf("stop at step %0d", step));
      check_status(ch, $sformatf("after stop at step %0d", step));
    end
  endtask

  task automatic phase_refused_and_limit();
    ChannelConfig cfg;
    bit armed;
    int unsigned data;
    int ch;
    cfg = new();
    ch  = NUM_CHANNELS - 1;

    void'(cfg.randomize());
    program_channel(ch, cfg);
    write_reg(IRQ_STATUS, 32'hFF);
    start_channel(ch, cfg, armed);
    send_start_event(ch, model_gen[ch], 1'b1, cfg.start_index);
    expected.push_back(event_record(ch, model_gen[ch], EV_REFUSED, cfg.start_index, 0));
    model_state[ch] = ST_IDLE;
    check_status(ch, "refused");
    read_reg(IRQ_RAW, data);
    result.check(data[IRQ_BIT_REFUSED], "start-refused cause not raised");
    drain_records("refused start");

    // Pull-in limit of 5 segments with LOCK_TRACK out of reach
    write_reg(LOCK_CFG, 32'h0005_FF40);
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    for (int segment = 0; segment < 5; segment++) begin
      send_lock(ch, model_gen[ch], segment, 3);
    end
    check_status(ch, "pull-in below the limit");
    send_lock(ch, model_gen[ch], 5, 3);
    expected.push_back(lost_record(ch, model_gen[ch], 5));
    model_gen[ch]++;
    model_state[ch] = ST_LOST;
    repeat (4) @(negedge clk);
    check_status(ch, "pull-in limit");
    write_reg(LOCK_CFG, 32'h0400_2040);

    // Restart from lost
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    stop_channel(ch);
    drain_records("pull-in limit");
  endtask

  task automatic phase_queue_order();
    ChannelConfig cfg;
    int order[$];
    int jumps_before;
    bit armed;
    cfg = new();

    jump_latency = 60;
    jumps_before = jump_log.size();
    for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
      order.push_back(slot);
    end
    order.shuffle();
    foreach (order[slot]) begin
      void'(cfg.randomize());
      program_channel(order[slot], cfg);
    end
    // Each start takes the INTERVAL_N written before its command, while the
    // queue is still loading the starts ahead of it
    foreach (order[slot]) begin
      write_reg(INTERVAL_N, 1 + (37 * slot) % 150);
      command(order[slot], CMD_START_AT);
      model_gen[order[slot]]++;
      model_state[order[slot]] = ST_STARTING;
    end
    write_reg(INTERVAL_N, 0);
    repeat (NUM_CHANNELS * 70 + 100) @(negedge clk);
    foreach (order[slot]) begin
      check_run_interval_n(order[slot], "queued");
    end
    write_reg(INTERVAL_N, 150);
    result.check(jump_log.size() == jumps_before + NUM_CHANNELS, $sformatf(
                 "queue: %0d jumps for %0d starts", jump_log.size() - jumps_before, NUM_CHANNELS));
    foreach (order[slot]) begin
      if (jumps_before + slot < jump_log.size()) begin
        result.check(jump_log[jumps_before+slot].ch == CH_W'(order[slot]), $sformatf(
                     "queue: jump %0d for channel %0d, expected %0d",
                     slot,
                     jump_log[jumps_before+slot].ch,
                     order[slot]
                     ));
      end
    end
    foreach (order[slot]) begin
      stop_channel(order[slot]);
    end
    jump_latency = 30;
    drain_records("queue order");
    armed = 1'b0;
  endtask

  task automatic phase_overflow();
    ChannelConfig cfg;
    bit armed;
    int unsigned data;
    int sent;
    int ch;
    cfg = new();
    ch  = 0;

    void'(cfg.randomize());
    program_channel(ch, cfg);
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    enter_track(ch, 3);
    drain_records("before overflow");

    write_reg(IRQ_STATUS, 32'hFF);
    rec_ready_percent = 0;
    sent = 0;
    repeat (3) @(negedge clk);
    for (int number = 0; number < 60; number++) begin
      interval_t value;
      value = random_interval(ch, model_gen[ch], number);
      @(negedge clk);
      send_interval(value, 1'b1);
      expected.push_back(track_record(value));
      sent++;
      if (number % 3 == 0) begin
        @(negedge clk);
        interval_valid = 1'b0;
      end
    end
    @(negedge clk);
    interval_valid = 1'b0;
    repeat (20) @(negedge clk);
    read_reg(IRQ_RAW, data);
    result.check(data[IRQ_BIT_DROPPED], "record-dropped cause not raised");
    rec_ready_percent = 50;
    dropped_seen = 0;
    drain_records("overflow", 1'b1);
    read_reg(REC_DROPPED, data);
    result.check(data == dropped_seen && data != 0, $sformatf(
                 "REC_DROPPED %0d, %0d of %0d records missing", data, dropped_seen, sent));
    result.check(sent - dropped_seen >= RECORD_FIFO_WORDS / 2, $sformatf(
                 "only %0d records kept", sent - dropped_seen));
    rec_ready_percent = 100;
    stop_channel(ch);
    drain_records("after overflow");
  endtask

  task automatic phase_irq();
    int unsigned data;

    write_reg(IRQ_STATUS, 32'hFF);
    write_reg(IRQ_ENABLE, 0);
    @(negedge clk);
    late_event = 1'b1;
    @(negedge clk);
    late_event = 1'b0;
    sat_event  = 1'b1;
    @(negedge clk);
    sat_event = 1'b0;
    expect_reg(IRQ_RAW, (1 << IRQ_BIT_LATE) | (1 << IRQ_BIT_SAT), "IRQ_RAW");
    expect_reg(IRQ_STATUS, 0, "IRQ_STATUS with causes disabled");
    result.check(!irq, "interrupt with every cause disabled");
    write_reg(IRQ_ENABLE, 1 << IRQ_BIT_SAT);
    @(negedge clk);
    result.check(irq, "enabled saturation cause gives no interrupt");
    expect_reg(IRQ_STATUS, 1 << IRQ_BIT_SAT, "IRQ_STATUS");

    // Clear on the clock of a new event keeps the bit
    fork
      write_reg(IRQ_STATUS, 1 << IRQ_BIT_SAT);
      begin
        repeat (2) @(negedge clk);
        sat_event = 1'b1;
        @(negedge clk);
        sat_event = 1'b0;
      end
    join
    expect_reg(IRQ_RAW, (1 << IRQ_BIT_LATE) | (1 << IRQ_BIT_SAT), "IRQ_RAW after clear with event");
    write_reg(IRQ_STATUS, 1 << IRQ_BIT_SAT);
    @(negedge clk);
    result.check(!irq, "interrupt after clear");
    expect_reg(IRQ_RAW, 1 << IRQ_BIT_LATE, "IRQ_RAW after clear");
    write_reg(IRQ_STATUS, 32'hFF);
    expect_reg(IRQ_RAW, 0, "IRQ_RAW after clearing all");
    write_reg(IRQ_ENABLE, 0);
  endtask

  // A gain word written before the setup clock of a CH_AGC_GAIN read is
  // returned. One written on the setup or the wait clock is not.
  task automatic phase_gain_read_races();
    int unsigned        data;
    int                 ch;
    logic        [15:0] old_gain;
    logic        [15:0] new_gain;
    logic               old_sat;
    logic               new_sat;

    for (int lead = 1; lead >= -1; lead--) begin
      ch       = $urandom_range(NUM_CHANNELS - 1);
      old_gain = gain[ch];
      new_gain = ~old_gain;
      old_sat  = j_sat[ch];
      new_sat  = !old_sat;
      fork
        begin
          repeat (lead + 1) @(negedge clk);
          read_reg(ch_addr(ch, CH_AGC_GAIN), data);
        end
        begin
          repeat (2) @(negedge clk);
          gain_wr.valid = 1'b1;
          gain_wr.ch    = CH_W'(ch);
          gain_wr.gain  = new_gain;
          gain_wr.integrator_sat = new_sat;
          @(negedge clk);
          gain_wr.valid = 1'b0;
        end
      join
      gain[ch]  = new_gain;
      j_sat[ch] = new_sat;
      result.check(data == ((lead > 0) ? {15'd0, new_sat, new_gain} : {15'd0, old_sat, old_gain}),
                   $sformatf(
                   "CH_AGC_GAIN of channel %0d with the gain written %0d clocks after setup: %h",
                   ch,
                   -lead,
                   data
                   ));
      expect_reg(ch_addr(ch, CH_AGC_GAIN), {15'd0, new_sat, new_gain},
                 "CH_AGC_GAIN after the race");
    end
  endtask

  // The J-saturated flag of a gain write reads as bit 16 beside g, and the
  // clear write of a new run takes both to zero
  task automatic phase_gain_j_sat();
    int ch;
    ch = NUM_CHANNELS - 1;

    @(negedge clk);
    gain_wr.valid = 1'b1;
    gain_wr.ch = CH_W'(ch);
    gain_wr.gain = -16'sd1234;
    gain_wr.integrator_sat = 1'b1;
    @(negedge clk);
    gain_wr.valid = 1'b0;
    gain[ch]  = -16'sd1234;
    j_sat[ch] = 1'b1;
    expect_reg(ch_addr(ch, CH_AGC_GAIN), 32'h0001_FB2E, "CH_AGC_GAIN with J saturated");

    @(negedge clk);
    gain_wr.valid = 1'b1;
    gain_wr.gain = '0;
    gain_wr.integrator_sat = 1'b0;
    @(negedge clk);
    gain_wr.valid = 1'b0;
    gain[ch]  = '0;
    j_sat[ch] = 1'b0;
    expect_reg(ch_addr(ch, CH_AGC_GAIN), 32'h0000_0000, "CH_AGC_GAIN after the clear write");
  endtask

  task automatic phase_outputs();
    write_reg('h024, 16'h1234);
    write_reg('h044, 32'h1122_3344);
    write_reg('h05C, 32'hABCD_0123);
    write_reg('h064, 32'h0100_FF00);
    write_reg(AGC_ENABLE, 32'hFFFF_FFFF);
    @(negedge clk);
    result.check(loop_cfg.dll_kp == 16'h1234 && loop_cfg.lock_max == 8'h44, "loop outputs");
    result.check(
        agc_cfg.kp == 16'h0123 && agc_cfg.ki == 16'hABCD && agc_cfg.gain_min == 16'hFF00 &&
                 agc_cfg.gain_max == 16'h0100,
        "AGC outputs");
    result.check(&agc_enable, "AGC enable output");
    write_reg('h024, 256);
    write_reg('h044, 32'h0400_2040);
    write_reg('h05C, 32'h0000_0100);
    write_reg('h064, 32'h7FFF_8000);
    write_reg(AGC_ENABLE, 0);
  endtask

  // Reports of the command's channel on the wait clock of a START_AT and on
  // the completion clock of a command. The state check takes the state of the
  // completion clock, and only an accepted command wins over a report.
  task automatic lock_at_access(int ch, int lock_gen, int seg_unit, int access_clock,
                                bit completion);
    repeat (access_clock + 1) @(negedge clk);
    lock.valid      = 1'b1;
    lock.ch         = CH_W'(ch);
    lock.gen        = GEN_W'(lock_gen);
    lock.loop_mode  = LOOP_TRACK;
    lock.seg_unit   = UNIT_W'(seg_unit);
    lock.code_lock  = 1'b0;
    lock.freq_lock  = 1'b1;
    lock.lock_count = '0;
    #0.5;
    result.check(psel && penable && (pready == completion), $sformatf(
                 "lock report of channel %0d not on access clock %0d", ch, access_clock));
    @(negedge clk);
    lock.valid = 1'b0;
  endtask

  task automatic phase_command_races();
    ChannelConfig cfg;
    bit armed;
    int ch;
    int lost_gen;
    int unsigned data;
    cfg = new();
    ch  = 1;

    write_reg(ACQ_CFG, 32'h2);
    void'(cfg.randomize());
    program_channel(ch, cfg);

    // Lock loss on the wait clock of START_AT, accepted from lost
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    enter_track(ch, 3);
    lost_gen = model_gen[ch];
    fork
      start_channel(ch, cfg, armed);
      begin
        lock_at_access(ch, lost_gen, 4, 1, 1'b0);
        expected.push_back(lost_record(ch, lost_gen, 4));
        model_gen[ch]++;
      end
    join
    result.check(model_gen[ch] == lost_gen + 2, "START_AT after a loss on the wait clock");
    begin_run(ch, cfg);
    enter_track(ch, 5);
    drain_records("loss on the wait clock");

    // Lock loss on the completion clock of START_AT, refused in track
    lost_gen = model_gen[ch];
    fork
      command(ch, CMD_START_AT, 1'b1);
      lock_at_access(ch, lost_gen, 6, 2, 1'b1);
    join
    expected.push_back(lost_record(ch, lost_gen, 6));
    model_gen[ch]++;
    model_state[ch] = ST_LOST;
    repeat (4) @(negedge clk);
    check_status(ch, "START_AT against a loss on the completion clock");
    drain_records("loss on the completion clock");

    // Refused start on the wait clock of START_AT, accepted from idle
    start_channel(ch, cfg, armed);
    lost_gen = model_gen[ch];
    fork
      start_channel(ch, cfg, armed);
      begin
        @(negedge clk);
        send_start_event(ch, lost_gen, 1'b1, cfg.start_index);
        expected.push_back(event_record(ch, lost_gen, EV_REFUSED, cfg.start_index, 0));
      end
    join
    result.check(model_gen[ch] == lost_gen + 1, "START_AT after a refusal on the wait clock");
    read_reg(IRQ_RAW, data);
    result.check(data[IRQ_BIT_REFUSED], "start-refused cause not raised on the wait clock");
    write_reg(IRQ_STATUS, 32'hFF);

    // STOP on the clock of a lock loss, the loss is dropped
    begin_run(ch, cfg);
    enter_track(ch, 7);
    lost_gen = model_gen[ch];
    fork
      stop_channel(ch);
      lock_at_access(ch, lost_gen, 8, 1, 1'b1);
    join
    read_reg(IRQ_RAW, data);
    result.check(!data[IRQ_BIT_LOST], "lock-lost cause raised against a STOP");
    drain_records("STOP against a loss");
  endtask

  task automatic lose_channel(int ch, int seg_unit, int count, bit with_clamp = 1'b0);
    send_lock(ch, model_gen[ch], seg_unit, count, with_clamp);
    expected.push_back(lost_record(ch, model_gen[ch], seg_unit));
    model_gen[ch]++;
    model_state[ch] = ST_LOST;
    repeat (4) @(negedge clk);
  endtask

  // Run-clamp bit of lock-lost and stopped events, each run ended with the
  // bit that the model's live reports give
  task automatic phase_run_clamp();
    ChannelConfig cfg;
    bit armed;
    int ch;
    int other;
    int unsigned run_gen;
    cfg   = new();
    ch    = NUM_CHANNELS - 2;
    other = NUM_CHANNELS - 1;
    void'(cfg.randomize());

    // Both channels from idle, an earlier phase may have left them lost
    if (model_state[ch] != ST_IDLE) begin
      stop_channel(ch);
    end
    if (model_state[other] != ST_IDLE) begin
      stop_channel(other);
    end
    drain_records("before the clamp phase");
    program_channel(ch, cfg);
    program_channel(other, cfg);

    // Reports in idle, in starting and of other generations. Starting keeps
    // its generation into pull-in, so a report taken there would show.
    send_clamp(ch, model_gen[ch]);
    start_channel(ch, cfg, armed);
    send_clamp(ch, model_gen[ch]);
    begin_run(ch, cfg);
    send_clamp(ch, model_gen[ch] - 1);
    send_clamp(ch, model_gen[ch] + 1);
    enter_track(ch, 2);
    stop_channel(ch);
    drain_records("clamp reports outside a run");

    // Clamp in pull-in, lost at the pull-in limit, then a clean run from lost
    write_reg(LOCK_CFG, 32'h0003_FF40);
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    send_lock(ch, model_gen[ch], 0, 3);
    send_clamp(ch, model_gen[ch]);
    send_lock(ch, model_gen[ch], 1, 3);
    send_lock(ch, model_gen[ch], 2, 3);
    lose_channel(ch, 3, 3);
    write_reg(LOCK_CFG, 32'h0400_2040);
    send_clamp(ch, model_gen[ch] - 1);
    send_clamp(ch, model_gen[ch]);
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    enter_track(ch, 0);
    lose_channel(ch, 1, 0);
    drain_records("clamp in pull-in");

    // Clamp in track and STOP, then a clean run from idle
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    enter_track(ch, 0);
    send_clamp(ch, model_gen[ch]);
    stop_channel(ch);
    send_clamp(ch, model_gen[ch] - 1);
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    enter_track(ch, 0);
    stop_channel(ch);
    drain_records("clamp in track");

    // Report on the clock of the lock-lost report and one on the clock after,
    // which the new generation drops
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    enter_track(ch, 1);
    run_gen = model_gen[ch];
    send_lock(ch, run_gen, 2, 0, 1'b1);
    expected.push_back(lost_record(ch, run_gen, 2));
    model_gen[ch]++;
    model_state[ch] = ST_LOST;
    drive_clamp(ch, run_gen);
    @(negedge clk);
    loop_clamp.valid = 1'b0;
    repeat (4) @(negedge clk);
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    stop_channel(ch);
    drain_records("clamp with the lock loss");

    // Report on the clock of the track decision: the track event is clear,
    // the flag stays for the run
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    enter_track(ch, 0, 1'b1);
    lose_channel(ch, 1, 0);
    drain_records("clamp with the track decision");

    // Reports on the setup and completion clocks of a STOP count, one on the
    // clock after it does not
    for (int access_clock = 0; access_clock <= 2; access_clock++) begin
      start_channel(ch, cfg, armed);
      begin_run(ch, cfg);
      if (access_clock == 1) begin
        enter_track(ch, 0);
      end
      run_gen = model_gen[ch];
      if (access_clock < 2) begin
        note_clamp(ch, run_gen);
      end
      fork
        stop_channel(ch);
        clamp_at_stop(ch, run_gen, access_clock);
      join
      if (access_clock == 2) begin
        note_clamp(ch, run_gen);
      end
      drain_records($sformatf("clamp on STOP clock %0d", access_clock));
    end

    // Two channels, the report of one leaves the other clear
    start_channel(ch, cfg, armed);
    begin_run(ch, cfg);
    start_channel(other, cfg, armed);
    begin_run(other, cfg);
    send_clamp(other, model_gen[other]);
    stop_channel(ch);
    stop_channel(other);
    drain_records("clamp of another channel");
  endtask

  // Every kind of report and both values of the bit in both run-end events
  function automatic void check_clamp_coverage();
    string reports[$];
    string ends[$];
    reports = '{"live", "stale", "idle", "starting", "lost"};
    if (ACQ_EN) begin
      reports.push_back("acquire");
    end
    ends = '{"lost set", "lost clear", "stopped set", "stopped clear"};
    foreach (reports[slot]) begin
      result.check(clamp_reports.exists(reports[slot]), $sformatf(
                   "no clamp report with outcome %s", reports[slot]));
    end
    foreach (ends[slot]) begin
      result.check(run_end_events.exists(ends[slot]), $sformatf(
                   "no run-end event %s", ends[slot]));
    end
    foreach (clamp_reports[outcome]) begin
      $display("clamp reports %s: %0d", outcome, clamp_reports[outcome]);
    end
    foreach (run_end_events[what]) begin
      $display("run-end events %s: %0d", what, run_end_events[what]);
    end
  endfunction

  function automatic void model_reset();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      model_state[ch] = ST_IDLE;
      model_gen[ch]   = 0;
      model_clamp[ch] = 1'b0;
      gain[ch]        = '0;
      j_sat[ch]       = 1'b0;
    end
    reg_interval_n = 150;
    expected.delete();
    received.delete();
  endfunction

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // ==========================================================================
  // APB access held across a reset
  // ==========================================================================

  // The master sets up an access and holds it until PREADY, while the block
  // is reset for length clocks from clock start of the access (0 the setup
  // clock, 1 the first access clock, 2 the clock after a wait clock). The
  // block never saw the setup, so the first clock after the reset must refuse
  // the access.
  task automatic held_across_reset(input bit write, input int addr, input int unsigned data,
                                   input int start, input int length);
    string what;
    what = $sformatf(
        "%s %h held across a reset of %0d clocks from its clock %0d",
        write ? "write" : "read",
        addr,
        length,
        start
    );
    for (int clock = 0; clock <= start + length; clock++) begin
      @(negedge clk);
      if (clock == 0) begin
        paddr   = 12'(addr);
        pwrite  = write;
        pwdata  = write ? data : 0;
        pstrb   = write ? 4'hF : 4'h0;
        psel    = 1'b1;
        penable = 1'b0;
      end else begin
        penable = 1'b1;
      end
      if (clock == start) rst_n = 1'b0;
    end
    rst_n = 1'b1;
    model_reset();
    #0.5;
    result.check((pready === 1'b1) && (pslverr === 1'b1), $sformatf(
                 "%s: pready %b pslverr %b on the first clock after it", what, pready, pslverr));
    if (!write) begin
      result.check(prdata === '0, $sformatf("%s: read data %h", what, prdata));
    end
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // An access set up on the first clock after a reset is an ordinary one
  task automatic write_after_reset(input int addr, input int unsigned data);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    paddr   = 12'(addr);
    pwrite  = 1'b1;
    pwdata  = data;
    pstrb   = 4'hF;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    result.check(
        (pready === 1'b1) && (pslverr === 1'b0), $sformatf(
        "write %h on the first clock after a reset: pready %b pslverr %b", addr, pready, pslverr));
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic phase_reset_in_access();
    ChannelConfig cfg;
    int arms_before;
    int jumps_before;

    cfg = new();
    void'(cfg.randomize());
    for (int length = 1; length <= 3; length++) begin
      // Reset from the setup clock or from the access clock
      for (int start = 0; start <= 1; start++) begin
        write_reg(IRQ_ENABLE, 'hFF);
        held_across_reset(1'b1, IRQ_ENABLE, 'h0F, start, length);
        expect_reg(IRQ_ENABLE, 0, "IRQ_ENABLE after a write held across a reset");

        write_reg(IRQ_ENABLE, 'hFF);
        held_across_reset(1'b0, IRQ_ENABLE, 0, start, length);
        expect_reg(IRQ_ENABLE, 0, "IRQ_ENABLE after a read held across a reset");
      end

      // Accesses with a wait state, reset from the wait clock or from the clock after it
      for (int start = 1; start <= 2; start++) begin
        program_channel(1, cfg);
        arms_before  = arm_log.size();
        jumps_before = jump_log.size();
        held_across_reset(1'b1, ch_addr(1, CH_COMMAND), CMD_START_AT, start, length);
        repeat (ARM_TIMEOUT) @(negedge clk);
        result.check((arm_log.size() == arms_before) && (jump_log.size() == jumps_before),
                     "START_AT held across a reset reached the start sequence");
        check_status(1, "after a START_AT held across a reset");

        write_reg(ch_addr(1, CH_PERIOD), cfg.period);
        held_across_reset(1'b0, ch_addr(1, CH_PERIOD), 0, start, length);
        expect_reg(ch_addr(1, CH_PERIOD), 0, "CH_PERIOD after a read held across a reset");
      end
    end

    write_after_reset(IRQ_ENABLE, 'h0F);
    expect_reg(IRQ_ENABLE, 'h0F, "IRQ_ENABLE written on the first clock after a reset");
    write_reg(IRQ_ENABLE, 0);
  endtask

  `include "tb_ctrl_acq.svh"

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned  seed;
    ChannelConfig cfg;

    result = new(test_name("ctrl"));
    seed = seed_random();
    cfg = new();
    cfg.srandom(seed);

    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    start_event = '0;
    lock = '0;
    loop_clamp = '0;
    interval_valid = 1'b0;
    interval = '0;
    late_event = 1'b0;
    sat_event = 1'b0;
    acq_setpoint = 4818;
    acq_threshold = 32'h2940;
    acq_timeout = 32'hFFFF;
    reg_interval_n = 150;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      model_state[ch] = ST_IDLE;
      model_gen[ch] = 0;
      model_clamp[ch] = 1'b0;
      pipe_written[ch] = 0;
      run_interval_n[ch] = 0;
    end
    drive_status_inputs();
    global_regs(globals, NUM_CHANNELS, ACQ_EN, 1'b1);
    channel_regs(bank);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    check_reset_values("after reset");
    phase_access_rules();
    phase_outputs();
    phase_invalid_starts();
    phase_irq();
    phase_gain_read_races();
    phase_gain_j_sat();

    for (int run = 0; run < RANDOM_RUNS; run++) begin
      if (!cfg.randomize()) begin
        result.fail("configuration randomize failed");
      end
      rec_ready_percent = $urandom_range(100, 30);
      jump_latency = $urandom_range(55, 2);
      phase_full_run($urandom_range(NUM_CHANNELS - 1), cfg);
    end
    rec_ready_percent = 100;
    jump_latency = 30;

    phase_stop_steps();
    phase_refused_and_limit();
    phase_queue_order();
    phase_overflow();

    if (ACQ_EN) begin
      phase_acq_handoff();
      phase_acq_retry();
      phase_acq_queue();
      phase_acq_stop();
      phase_acq_stop_after_start();
      phase_acq_restarts();
      phase_acq_refused_handoff();
    end
    phase_command_races();
    phase_run_clamp();
    phase_reset_in_access();

    // Reset while a channel runs, then a start from the first clock
    void'(cfg.randomize());
    program_channel(2, cfg);
    begin
      bit armed;
      start_channel(2, cfg, armed);
      begin_run(2, cfg);
      send_clamp(2, model_gen[2]);
    end
    drive_status_inputs();
    apply_reset();
    check_reset_values("after reset in a run");
    void'(cfg.randomize());
    program_channel(2, cfg);
    begin
      bit armed;
      start_channel(2, cfg, armed);
      begin_run(2, cfg);
      stop_channel(2);
    end
    drain_records("after reset");
    check_clamp_coverage();

    $display("%0d checks, %0d jumps, %0d arms, %0d stops, %0d acquisition commands", result.checks,
             jump_log.size(), arm_log.size(), stop_log.size(), acq_model.log.size());
    result.finish(MIN_CHECKS);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("ctrl"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
