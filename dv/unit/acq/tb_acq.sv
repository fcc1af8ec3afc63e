// ============================================================================
// tb_acq.sv
// glj_acq against the integer search model
// ============================================================================

module tb_acq
  import glj_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
);

  import glj_tb_pkg::*;
  import glj_acq_pkg::glj_acq_final_t;
  import glj_acq_model_pkg::*;
  import glj_acq_tb_pkg::*;

  localparam longint WATCHDOG_CYCLES = 40_000_000;
  localparam int IQ_MAX = (1 << (IQ_W - 1)) - 1;
  localparam int IQ_MIN = -(1 << (IQ_W - 1));
  localparam int RESET_CYCLES = 5;
  localparam int STOP_QUIET = 3000;
  localparam int ABORT_SLACK = 3;

  // Samples reach the tap 29 clocks after their transfer on s_axis_sample
  // (interface specification, section 11.2), so the port clock of the command
  // is at the tap 28 clocks after the command is taken. An aborted capture
  // with a sample also waits for h0, 36 clocks after its first sample.
  localparam int TAP_DELAY = 29;
  localparam int H0_CLOCKS = 36;
  localparam int CONTENTION_RATE = 30;
  localparam int GAIN_RATE = 400;
  localparam int MIN_CHECKS = 2000;
  localparam real TWO_PI = 6.283185307179586;

  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  // ==========================================================================
  // Device under test and the shared jump engine
  // ==========================================================================

  glj_nco_out_t    tap;
  logic            cmd_valid;
  logic            cmd_ready;
  glj_acq_cmd_t    cmd;
  glj_stop_t       stop;
  glj_gain_taken_t gain_taken;
  logic            jump_req_valid;
  logic            jump_req_ready;
  glj_jump_req_t   jump_req;
  logic            jump_rsp_valid;
  glj_jump_rsp_t   jump_rsp;
  logic            result_valid;
  glj_acq_result_t result;
  logic            busy;

  glj_acq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tap           (tap),
      .i_cmd_valid     (cmd_valid),
      .o_cmd_ready     (cmd_ready),
      .i_cmd           (cmd),
      .i_stop          (stop),
      .i_gain_taken    (gain_taken),
      .o_jump_req_valid(jump_req_valid),
      .i_jump_req_ready(jump_req_ready),
      .o_jump_req      (jump_req),
      .i_jump_rsp_valid(jump_rsp_valid),
      .i_jump_rsp      (jump_rsp),
      .o_result_valid  (result_valid),
      .o_result        (result),
      .o_busy          (busy)
  );

  // The replica lane has priority, a second requester stands for the starts
  logic          other_valid;
  glj_jump_req_t other_req;
  logic          engine_req_valid;
  logic          engine_ready;
  glj_jump_req_t engine_req;
  logic          engine_rsp_valid;
  glj_jump_rsp_t engine_rsp;
  logic          engine_busy;
  logic          owner_acq_r;

  assign engine_req_valid = jump_req_valid || other_valid;
  assign engine_req       = jump_req_valid ? jump_req : other_req;
  assign jump_req_ready   = engine_ready;
  assign jump_rsp_valid   = engine_rsp_valid && owner_acq_r;
  assign jump_rsp         = engine_rsp;

  always @(posedge clk) begin
    if (engine_req_valid && engine_ready) begin
      owner_acq_r <= jump_req_valid;
    end
  end

  glj_jump u_jump (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req_valid(engine_req_valid),
      .o_req_ready(engine_ready),
      .i_req      (engine_req),
      .o_rsp_valid(engine_rsp_valid),
      .o_rsp      (engine_rsp),
      .o_busy     (engine_busy)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  TestResult              test;
  SearchSpec              plan                [           $];
  PolyTable               polys;
  SearchSpec              spec;
  bit                     target_enabled;
  bit                     contention_on;
  int                     noise_seed;
  int unsigned            chan_index          [NUM_CHANNELS];

  bit                     cmd_pending;
  glj_acq_cmd_t           cmd_next;
  bit                     stop_pending;
  glj_stop_t              stop_next;

  bit                     capturing;
  int                     captured;
  int                     raw_i               [     CAPTURE];
  int                     raw_q               [     CAPTURE];
  int unsigned            s0_seen;
  int unsigned            last_index;
  longint                 accept_cycle;
  longint                 first_capture_cycle;
  longint                 last_capture_cycle;
  longint                 last_target_cycle;
  bit                     gain_expected;
  bit                     gap_opened;
  longint                 gap_start;
  int unsigned            gap_index;

  glj_acq_result_t        results             [           $];
  longint                 result_cycles       [           $];
  logic            [31:0] buffer_words        [           $];
  int                     buffer_addrs        [           $];
  glj_acq_final_t         finals              [           $];

  int                     searches_checked;
  int                     detections;
  int                     aborts_checked;
  int                     stops_checked;

  function automatic bit is_target(glj_nco_out_t sample);
    return (spec != null) && sample.valid && sample.sb.active && sample.sb.acq &&
        (32'(sample.sb.ch) == spec.ch) && (32'(sample.sb.gen) == spec.gen);
  endfunction

  // A lead-in keeps the channel's samples away from the tap until that many
  // clocks after the command, as the input pipeline does after a start
  function automatic bit target_open();
    return (spec.lead_in < 0) || (capturing && (cycle >= accept_cycle + spec.lead_in));
  endfunction

  // A gap keeps the channel off the tap for exactly spec.gap clocks, and the
  // sample that closes it is always sent
  function automatic bit in_gap();
    return gap_opened && (cycle < gap_start + longint'(spec.gap));
  endfunction

  function automatic bit gap_end();
    return gap_opened && (cycle == gap_start + longint'(spec.gap));
  endfunction

  function automatic void open_gap(longint start);
    gap_opened = 1'b1;
    gap_start  = start;
    gap_index  = chan_index[spec.ch];
  endfunction

  function automatic int clip(real value);
    if (value > real'(IQ_MAX)) return IQ_MAX;
    if (value < real'(IQ_MIN)) return IQ_MIN;
    return $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Sample n carries code half-chip 2 W0 + (n - start) + h_true, or the mean
  // of it and the next half-chip for a quarter-chip offset
  function automatic void pilot_sample(int unsigned n, output int value_i, output int value_q);
    longint phase;
    int a_i, a_q, b_i, b_q;
    real chip_i, chip_q, angle, re, im;
    phase  = 2 * longint'(spec.offset) + longint'(uint_t'(n - spec.start_index)) + spec.h_true;
    a_i    = ((spec.code.half_chip(phase) & 1) != 0) ? -1 : 1;
    a_q    = ((spec.code.half_chip(phase) & 2) != 0) ? -1 : 1;
    b_i    = ((spec.code.half_chip(phase + 1) & 1) != 0) ? -1 : 1;
    b_q    = ((spec.code.half_chip(phase + 1) & 2) != 0) ? -1 : 1;
    chip_i = spec.quarter ? 0.5 * real'(a_i + b_i) : real'(a_i);
    chip_q = spec.quarter ? 0.5 * real'(a_q + b_q) : real'(a_q);
    angle  = TWO_PI * spec.carrier * real'(uint_t'(n - spec.start_index));
    re     = 0.0;
    im     = 0.0;
    if (spec.pilot_on) begin
      re = spec.amplitude * (chip_i * $cos(angle) - chip_q * $sin(angle));
      im = spec.amplitude * (chip_i * $sin(angle) + chip_q * $cos(angle));
    end
    re += real'($dist_normal(noise_seed, 0, 1_000_000)) * 1.0e-6 * spec.sigma;
    im += real'($dist_normal(noise_seed, 0, 1_000_000)) * 1.0e-6 * spec.sigma;
    value_i = clip(re);
    value_q = clip(im);
  endfunction

  function automatic glj_nco_out_t next_tap();
    glj_nco_out_t sample;
    word_t junk;
    int roll;
    int ch;
    int value_i;
    int value_q;
    junk = random_word($bits(glj_nco_out_t));
    sample = junk[$bits(glj_nco_out_t)-1:0];
    sample.valid = 1'b0;
    roll = $urandom_range(99);
    if ((spec != null) && target_enabled && target_open() && !in_gap() &&
        ((roll < spec.density) || gap_end())) begin
      ch = spec.ch;
      pilot_sample(chan_index[ch], value_i, value_q);
      sample.valid        = 1'b1;
      sample.sb.ch        = CH_W'(ch);
      sample.sb.gen       = GEN_W'(spec.gen);
      sample.sb.index     = chan_index[ch];
      sample.sb.active    = 1'b1;
      sample.sb.acq       = 1'b1;
      sample.sb.start     = 1'b0;
      sample.acq_sample.i = IQ_W'(value_i);
      sample.acq_sample.q = IQ_W'(value_q);
      chan_index[ch]++;
    end else if ((spec != null) && (roll < spec.density + spec.stray)) begin
      // The channel's number with a stale generation, or not in acquire
      sample.valid     = 1'b1;
      sample.sb.ch     = CH_W'(spec.ch);
      sample.sb.index  = chan_index[spec.ch];
      sample.sb.gen    = GEN_W'(spec.gen);
      sample.sb.active = 1'b1;
      sample.sb.acq    = 1'b1;
      case ($urandom_range(
          2
      ))
        0:       sample.sb.gen = GEN_W'(spec.gen + 1 + $urandom_range(14));
        1:       sample.sb.acq = 1'b0;
        default: sample.sb.active = 1'b0;
      endcase
    end else if (roll < 85) begin
      do begin
        ch = $urandom_range(NUM_CHANNELS - 1);
      end while ((spec != null) && (ch == spec.ch) && (NUM_CHANNELS > 1));
      if ((spec == null) || (ch != spec.ch)) begin
        sample.valid     = 1'b1;
        sample.sb.ch     = CH_W'(ch);
        sample.sb.index  = chan_index[ch];
        sample.sb.active = 1'b1;
        chan_index[ch]++;
      end
    end
    return sample;
  endfunction

  // ==========================================================================
  // Driver and monitors
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      tap        <= '0;
      cmd_valid  <= 1'b0;
      cmd        <= '0;
      stop       <= '0;
      gain_taken <= '0;
    end else begin
      // What the DUT takes on this edge
      if (gain_taken.valid && (spec != null) && (32'(gain_taken.ch) == spec.ch) && capturing &&
          (captured < CAPTURE)) begin
        gain_expected = 1'b1;
      end
      if (is_target(tap)) begin
        last_target_cycle = cycle;
        if (capturing && (captured < CAPTURE)) begin
          if (captured == 0) begin
            s0_seen = tap.sb.index;
            first_capture_cycle = cycle;
          end
          raw_i[captured] = int'(tap.acq_sample.i);
          raw_q[captured] = int'(tap.acq_sample.q);
          captured++;
          last_capture_cycle = cycle;
          last_index = tap.sb.index;
          if (captured == spec.gap_after) open_gap(cycle);
        end
      end
      if (cmd_valid && cmd_ready) begin
        capturing    = 1'b1;
        accept_cycle = cycle;
        if ((spec != null) && (spec.gap_after == 0)) open_gap(accept_cycle + TAP_DELAY - 1);
      end
      if (result_valid) begin
        results.push_back(result);
        result_cycles.push_back(cycle);
      end

      // Inputs for the next edge
      if (cmd_valid && cmd_ready) begin
        cmd_valid <= 1'b0;
      end
      if (cmd_pending) begin
        cmd_valid <= 1'b1;
        cmd       <= cmd_next;
        cmd_pending = 1'b0;
      end

      stop <= '0;
      if (stop_pending) begin
        stop <= stop_next;
        stop_pending = 1'b0;
      end

      gain_taken <= '0;
      if ((spec != null) && (spec.gain_mode != GAIN_NONE) && ($urandom_range(GAIN_RATE) == 0)) begin
        gain_taken.valid <= 1'b1;
        gain_taken.index <= GAIN_INDEX_W'($urandom());
        if ((spec.gain_mode == GAIN_TARGET) && capturing && (captured > 100) &&
            (captured < CAPTURE - 100)) begin
          gain_taken.ch <= CH_W'(spec.ch);
        end else if ((spec.gain_mode == GAIN_OTHERS) && (captured == CAPTURE)) begin
          gain_taken.ch <= CH_W'(spec.ch);
        end else begin
          gain_taken.ch <= CH_W'((spec.ch + 1 + $urandom_range(NUM_CHANNELS - 2)) % NUM_CHANNELS);
        end
      end

      if ((spec != null) && (spec.stop_after >= 0) && (captured >= spec.stop_after)) begin
        target_enabled = 1'b0;
      end
      tap <= next_tap();
    end
  end

  // Competing jump requests
  always @(posedge clk) begin
    if (!rst_n) begin
      other_valid <= 1'b0;
    end else if (other_valid && engine_ready && !jump_req_valid) begin
      other_valid <= 1'b0;
    end else if (!other_valid && contention_on && ($urandom_range(CONTENTION_RATE) == 0)) begin
      other_valid      <= 1'b1;
      other_req        <= '0;
      other_req.ch     <= CH_W'($urandom());
      other_req.gen    <= GEN_W'($urandom());
      other_req.degree <= DEGREE_W'(MAX_DEGREE);
      other_req.poly_i <= LFSR_W'(9);
      other_req.poly_q <= LFSR_W'(9);
      other_req.seed_i <= LFSR_W'(1);
      other_req.seed_q <= LFSR_W'(3);
      other_req.chip   <= CHIP_W'($urandom());
    end
  end

  // Capture words and final energies as they leave the DUT's pipeline
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.buf_wr_en) begin
        buffer_words.push_back(u_dut.buf_wr_data);
        buffer_addrs.push_back(int'(u_dut.buf_wr_addr));
      end
      if (u_dut.final_cells.valid) begin
        finals.push_back(u_dut.final_cells);
      end
    end
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    test.fail("watchdog expired");
    test.finish(0);
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_result(SearchSpec s, glj_acq_cmd_t command);
    AcqOutcome expected;
    glj_acq_result_t actual;
    longint latency;
    longint true_pos;
    longint miss;

    expected = AcqModel::run(command, s.code, s0_seen, raw_i, raw_q);
    actual   = results.pop_front();
    latency  = result_cycles.pop_front() - last_capture_cycle;
    test.at(searches_checked, int'(cycle));

    // Capture buffer, four samples a word
    test.compare({s.label, " capture words"}, buffer_words.size(), CAPTURE / 4);
    for (int word = 0; word < buffer_words.size() && word < CAPTURE / 4; word++) begin
      logic [31:0] packed_word;
      for (int lane = 0; lane < 4; lane++) begin
        packed_word[8*lane+:4]   = 4'(expected.qi[4*word+lane]);
        packed_word[8*lane+4+:4] = 4'(expected.qq[4*word+lane]);
      end
      test.compare($sformatf("%s capture address %0d", s.label, word), buffer_addrs[word], word);
      test.compare($sformatf("%s capture word %0d", s.label, word), buffer_words[word],
                   packed_word);
    end

    // Every final energy
    test.compare({s.label, " final cells"}, finals.size(), s.batches() * LAGS);
    for (int h = 0; h < finals.size() && h < s.batches() * LAGS; h++) begin
      test.compare($sformatf("%s hypothesis of cell %0d", s.label, h), finals[h].hyp, h);
      test.compare($sformatf("%s cell %0d in window", s.label, h), finals[h].ord_ok,
                   expected.ord_ok[h]);
      test.compare($sformatf("%s straddle %0d in window", s.label, h), finals[h].str_ok,
                   expected.str_ok[h]);
      test.compare($sformatf("%s energy %0d", s.label, h), finals[h].ord, expected.ord_energy[h]);
      if ((h % LAGS) != LAGS - 1) begin
        test.compare($sformatf("%s straddle energy %0d", s.label, h), finals[h].str,
                     expected.str_energy[h]);
      end
    end

    // Result fields
    test.compare({s.label, " channel"}, actual.ch, s.ch);
    test.compare({s.label, " generation"}, actual.gen, s.gen);
    test.compare({s.label, " aborted"}, actual.aborted, 0);
    test.compare({s.label, " gain change"}, actual.gain_change, gain_expected);
    test.compare({s.label, " s0"}, actual.s0, expected.s0);
    test.compare({s.label, " h0"}, actual.h0, expected.h0);
    test.compare({s.label, " noise sum"}, actual.noise_sum, expected.noise_sum);
    test.compare({s.label, " cells"}, actual.cells, expected.cells);
    for (int rank = 0; rank < PEAKS; rank++) begin
      test.compare($sformatf("%s peak %0d position", s.label, rank), actual.peaks[rank].position,
                   expected.peaks[rank].valid ? expected.peaks[rank].position : 0);
      test.compare($sformatf("%s peak %0d energy", s.label, rank), actual.peaks[rank].energy,
                   expected.peaks[rank].valid ? expected.peaks[rank].energy : 0);
    end
    test.compare({s.label, " detected"}, actual.detected, expected.detected);

    // Search time from the last captured sample
    test.check(latency <= longint'(s.batches()) * ACQ_BATCH_CLOCKS, $sformatf(
               "%s: result %0d clocks after the capture, budget %0d",
               s.label,
               latency,
               s.batches() * ACQ_BATCH_CLOCKS
               ));

    // A strong pilot must be found at its own code phase. A pilot between two
    // hypotheses may fall on a missing straddle cell at a batch or window
    // edge, so it is allowed one quarter-chip.
    true_pos = s.true_position(expected.base0);
    miss = ring_distance(expected.peaks[0].position, true_pos, 4 * longint'(s.code.period));
    if (s.sanity) begin
      test.check(
          expected.detected && (miss <= longint'(s.quarter)), $sformatf(
          "%s: model peak at %0d, pilot at %0d", s.label, expected.peaks[0].position, true_pos));
    end
    if (actual.detected) detections++;
    $display("%s: W %0d P %0d batches %0d latency %0d peak %0d at %0d pilot %0d detected %0d",
             s.label, s.window, s.code.period, s.batches(), latency, actual.peaks[0].energy,
             actual.peaks[0].position, true_pos, actual.detected);
    searches_checked++;
  endtask

  // The quiet count starts on the command's port clock, at the tap
  // TAP_DELAY - 1 clocks after the command, or at the last captured sample
  function automatic longint quiet_start();
    longint start;
    start = accept_cycle + TAP_DELAY - 1;
    if ((captured != 0) && (last_capture_cycle > start)) start = last_capture_cycle;
    return start;
  endfunction

  function automatic string quiet_origin();
    return (captured == 0) ? "the command" : $sformatf("sample index %0d", last_index);
  endfunction

  task automatic check_abort(SearchSpec s);
    glj_acq_result_t actual;
    longint count_start;
    longint quiet;
    longint latest;
    longint h0;
    longint report_delay;
    actual = results.pop_front();
    count_start = quiet_start();
    quiet = result_cycles.pop_front() - count_start;
    latest = s.timeout;
    if ((captured != 0) && (first_capture_cycle + H0_CLOCKS - count_start > latest)) begin
      latest = first_capture_cycle + H0_CLOCKS - count_start;
    end
    h0 = (captured == 0) ? 0 :
        modulo(longint'(uint_t'(s0_seen - s.start_index)), 2 * longint'(s.code.period));
    test.compare({s.label, " abort channel"}, actual.ch, s.ch);
    test.compare({s.label, " abort generation"}, actual.gen, s.gen);
    test.compare({s.label, " aborted"}, actual.aborted, 1);
    test.compare({s.label, " abort detected"}, actual.detected, 0);
    test.compare({s.label, " abort gain change"}, actual.gain_change, gain_expected);
    test.compare({s.label, " abort s0"}, actual.s0, (captured == 0) ? 0 : s0_seen);
    test.compare({s.label, " abort h0"}, actual.h0, h0);
    test.compare({s.label, " abort noise sum"}, actual.noise_sum, 0);
    test.compare({s.label, " abort cells"}, actual.cells, 0);
    for (int rank = 0; rank < PEAKS; rank++) begin
      test.compare($sformatf("%s abort peak %0d position", s.label, rank),
                   actual.peaks[rank].position, 0);
      test.compare($sformatf("%s abort peak %0d energy", s.label, rank), actual.peaks[rank].energy,
                   0);
    end
    test.check((quiet >= s.timeout) && (quiet <= latest + ABORT_SLACK), $sformatf(
               "%s: aborted %0d clocks after the last sample or the command's port clock, timeout %0d",
               s.label,
               quiet,
               s.timeout
               ));

    // Exact abort clock. The result comes one clock after the abort without
    // a sample and two with one, unless the h0 wait holds it back.
    report_delay = (captured == 0) ? 1 : 2;
    if ((captured == 0) || (count_start + s.timeout + 2 > first_capture_cycle + H0_CLOCKS)) begin
      test.check(quiet - report_delay == s.timeout, $sformatf(
                 "%s: channel %0d aborted on quiet clock %0d after %s, expected %0d",
                 s.label,
                 s.ch,
                 quiet - report_delay,
                 quiet_origin(),
                 s.timeout
                 ));
    end
    $display("%s: aborted after %0d samples, %0d quiet clocks, s0 %0d h0 %0d", s.label, captured,
             quiet, actual.s0, actual.h0);
    aborts_checked++;
  endtask

  // ==========================================================================
  // Running one search
  // ==========================================================================

  task automatic wait_clocks(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic issue_stop(SearchSpec s);
    stop_next.valid = 1'b1;
    stop_next.ch    = CH_W'(s.ch);
    stop_next.gen   = GEN_W'(s.gen + 1);
    stop_pending    = 1'b1;
    wait_clocks(3);
    test.check(!busy, $sformatf("%s: still busy after the STOP", s.label));
    wait_clocks(STOP_QUIET);
    test.check(results.size() == 0, $sformatf("%s: result after the STOP", s.label));
    test.check(!busy, $sformatf("%s: busy again after the STOP", s.label));
    results.delete();
    result_cycles.delete();
    stops_checked++;
    $display("%s: stopped", s.label);
  endtask

  task automatic run_search(SearchSpec s);
    glj_acq_cmd_t command;
    longint deadline;

    command = s.command();
    wait_clocks(1);
    spec           = s;
    target_enabled = 1'b1;
    contention_on  = s.contention;
    capturing      = 1'b0;
    captured       = 0;
    gain_expected  = 1'b0;
    gap_opened     = 1'b0;
    buffer_words.delete();
    buffer_addrs.delete();
    finals.delete();
    test.check(results.size() == 0, {s.label, ": stray result before the command"});
    results.delete();
    result_cycles.delete();

    // A STOP on the command's clock drops the command
    if (s.stop_mode == STOP_COMMAND) begin
      stop_next.valid = 1'b1;
      stop_next.ch    = CH_W'(s.ch);
      stop_next.gen   = GEN_W'(s.gen + 1);
      stop_pending    = 1'b1;
      cmd_next        = command;
      cmd_pending     = 1'b1;
      wait_clocks(3);
      test.check(!busy && !cmd_valid && capturing, {s.label, ": command not dropped"});
      issue_stop(s);
      spec = null;
      return;
    end

    cmd_next    = command;
    cmd_pending = 1'b1;
    deadline    = cycle + 100_000;
    while (!capturing && (cycle < deadline)) wait_clocks(1);
    test.check(capturing, {s.label, ": command not taken"});

    if (s.stop_mode == STOP_CAPTURE) begin
      while (captured < s.stop_delay) wait_clocks(1);
      issue_stop(s);
      spec = null;
      return;
    end

    if (s.stop_mode == STOP_SEARCH) begin
      while (captured < CAPTURE) wait_clocks(1);
      wait_clocks(s.stop_delay);
      test.check(busy && (results.size() == 0), {s.label, ": search over before the STOP"});
      issue_stop(s);
      spec = null;
      return;
    end

    deadline = cycle + 50 * CAPTURE + longint'(s.batches()) * ACQ_BATCH_CLOCKS + longint'(s.gap) +
        1000;
    while ((results.size() == 0) && (cycle < deadline)) wait_clocks(1);
    if (results.size() == 0) begin
      test.fail($sformatf(
                "%s: no result on channel %0d, %0d clocks after %s, timeout %0d",
                s.label,
                s.ch,
                cycle - quiet_start(),
                quiet_origin(),
                s.timeout
                ));

      // A STOP frees the unit for the searches that follow
      issue_stop(s);
      spec = null;
      return;
    end
    wait_clocks(2);
    test.check(results.size() == 1, {s.label, ": more than one result"});

    if (s.stop_after >= 0 && captured < CAPTURE) begin
      check_abort(s);
    end else begin
      if (gap_opened) begin
        test.check(!results[0].aborted, $sformatf(
                   "%s: ch %0d aborted on quiet clock %0d of %0d before index %0d, timeout %0d",
                   s.label,
                   s.ch,
                   result_cycles[0] - gap_start - ((s.gap_after == 0) ? 1 : 2),
                   s.gap,
                   gap_index,
                   s.timeout
                   ));
      end
      check_result(s, command);
    end
    if (s.need_gain) begin
      test.check(gain_expected, {s.label, ": no gain word was sent in the capture"});
    end
    results.delete();
    result_cycles.delete();
    spec = null;
  endtask

  // ==========================================================================
  // Searches
  // ==========================================================================

  function automatic AcqCode primitive_code(int degree, int unsigned period);
    AcqCode code;
    code = new(
        degree,
        polys.pick(
            degree
        ),
        polys.pick(
            degree
        ),
        random_seed(
            degree
        ),
        random_seed(
            degree
        ),
        period
    );
    return code;
  endfunction

  function automatic AcqCode random_code(int degree, int unsigned period);
    AcqCode code;
    int unsigned mask;
    mask = (32'd1 << degree) - 1;
    code = new(
        degree,
        $urandom() & mask,
        $urandom() & mask,
        random_seed(
            degree
        ),
        random_seed(
            degree
        ),
        period
    );
    return code;
  endfunction

  function automatic int max_window(AcqCode code);
    return (code.period < ACQ_MAX_WINDOW) ? int'(code.period) : ACQ_MAX_WINDOW;
  endfunction

  function automatic SearchSpec pilot_search(string label, AcqCode code, int window);
    SearchSpec s;
    s           = new(label, code, window);
    s.quarter   = $urandom_range(1);
    s.carrier   = real'($urandom_range(200)) * 1.0e-6;
    s.amplitude = real'($urandom_range(600, 2000));
    s.sanity    = (code.period >= 31);
    return s;
  endfunction

  function automatic void plan_basic();
    for (int trial = 0; trial < 5; trial++) begin
      int degree;
      int unsigned period;
      AcqCode code;
      degree = $urandom_range(5, 11);
      period = (trial % 2 == 0) ? ((32'd1 << degree) - 1) : $urandom_range(31, (1 << degree) - 1);
      code   = primitive_code(degree, period);
      plan.push_back(pilot_search(
                     $sformatf(
                         "basic %0d", trial
                     ),
                     code,
                     $urandom_range(
                         1, (max_window(code) < 400) ? max_window(code) : 400)
                     ));
    end
    begin
      SearchSpec s;
      s          = new("noise only", primitive_code(9, 511), 200);
      s.pilot_on = 1'b0;
      plan.push_back(s);
    end
  endfunction

  function automatic void plan_p127();
    AcqCode code;
    SearchSpec s;
    code = primitive_code(7, 127);

    // Pilot on the last hypothesis and across the window wrap
    s = pilot_search("p127 last", code, 127);
    s.h_true = 2 * 127 - 1;
    s.quarter = 1'b0;
    plan.push_back(s);

    s = pilot_search("p127 wrap", code, 127);
    s.h_true = 2 * 127 - 1;
    s.quarter = 1'b1;
    plan.push_back(s);

    s = pilot_search("p127 first", code, 127);
    s.h_true = 0;
    plan.push_back(s);

    // Part of the period, the window running past chip P - 1
    s = pilot_search("p127 partial", code, 100);
    s.offset = 127 - 20;
    s.h_true = 60;
    plan.push_back(s);
  endfunction

  function automatic void plan_wrap();
    AcqCode code;
    SearchSpec s;
    code = primitive_code(12, 3000);
    s = pilot_search("wrap three batches", code, 300);
    s.offset = 3000 - 150;
    s.h_true = 2 * 150 + 40;
    plan.push_back(s);

    s = pilot_search("wrap odd window", code, 129);
    s.offset = 3000 - 64;
    s.h_true = 250;
    plan.push_back(s);
  endfunction

  function automatic void plan_w1();
    AcqCode code;
    SearchSpec s;
    for (int trial = 0; trial < 2; trial++) begin
      code = primitive_code(6, 63);
      s = pilot_search($sformatf("w1 %0d", trial), code, 1);
      s.h_true = trial;
      s.sanity = 1'b0;
      plan.push_back(s);
    end
    code = primitive_code(2, 3);
    s = pilot_search("w1 period 3", code, 1);
    s.sanity = 1'b0;
    plan.push_back(s);
    code = random_code(2, 2);
    s = pilot_search("period 2", code, 2);
    s.sanity = 1'b0;
    plan.push_back(s);
  endfunction

  function automatic void plan_random();
    for (int trial = 0; trial < 6; trial++) begin
      int degree;
      int unsigned period;
      AcqCode code;
      SearchSpec s;
      degree = $urandom_range(2, 12);
      case (trial % 3)
        0:       period = $urandom_range(2, 7);
        1:       period = $urandom_range(2, (1 << degree) - 1);
        default: period = $urandom_range((1 << degree), (1 << degree) + 600);
      endcase
      code = random_code(degree, period);
      s = pilot_search(
          $sformatf(
              "random %0d", trial
          ),
          code,
          $urandom_range(
              1, (max_window(code) < 300) ? max_window(code) : 300)
      );
      s.sanity = 1'b0;
      s.shift = $urandom_range(0, 12);
      s.threshold = $urandom_range(0, 65535);
      s.stray = 10;
      plan.push_back(s);
    end
  endfunction

  function automatic void plan_long();
    AcqCode code;
    SearchSpec s;
    code = primitive_code(25, (1 << 25) - 1);
    s = pilot_search("long code", code, 600);
    s.offset = code.period - 300;
    s.h_true = 700;
    s.contention = 1'b1;
    plan.push_back(s);
  endfunction

  function automatic void plan_timeout();
    AcqCode code;
    SearchSpec s;
    code = primitive_code(8, 255);

    s = pilot_search("timeout mid capture", code, 50);
    s.stop_after = 1000;
    s.timeout = 700;
    s.gain_mode = GAIN_TARGET;
    plan.push_back(s);

    s = pilot_search("timeout no sample", code, 50);
    s.stop_after = 0;
    s.timeout = 300;
    plan.push_back(s);

    s = pilot_search("sparse capture", code, 50);
    s.density = 8;
    s.timeout = 1500;
    plan.push_back(s);

    // The channel's first samples reach the tap 20 clocks after the command
    // and then come every clock, which a short timeout must not abort
    s = pilot_search("timeout 13 every clock", code, 50);
    s.density = 100;
    s.lead_in = 20;
    s.timeout = 13;
    plan.push_back(s);

    // First sample on the command's own port clock, timeout of one clock
    s = pilot_search("timeout 1 every clock", code, 50);
    s.density = 100;
    s.lead_in = TAP_DELAY - 1;
    s.timeout = 1;
    plan.push_back(s);

    s = pilot_search("timeout 13 no sample", code, 50);
    s.stop_after = 0;
    s.timeout = 13;
    plan.push_back(s);

    // One sample, then nothing, so the abort waits for h0
    s = pilot_search("timeout 1 after one sample", code, 50);
    s.density = 100;
    s.lead_in = 25;
    s.stop_after = 1;
    s.timeout = 1;
    plan.push_back(s);
  endfunction

  function automatic void plan_timeout_range();
    AcqCode code;
    SearchSpec s;
    int unsigned gaps[3] = '{32'h1_0000, 32'h1_0001, 32'h2_0001};
    code = primitive_code(8, 255);

    // Largest limit, the reset value
    s = pilot_search("timeout FFFF no sample", code, 50);
    s.stop_after = 0;
    s.timeout = 'hFFFF;
    plan.push_back(s);

    s = pilot_search("timeout FFFF channel stops", code, 50);
    s.stop_after = 3000;
    s.stray = 20;
    s.timeout = 'hFFFF;
    plan.push_back(s);

    // Three samples sent before the command, then nothing
    s = pilot_search("timeout FFFF samples before the command", code, 50);
    s.density = 100;
    s.lead_in = 10;
    s.stop_after = 3;
    s.timeout = 'hFFFF;
    plan.push_back(s);

    s = pilot_search("timeout FFFF gap 65534", code, 50);
    s.gap_after = $urandom_range(1, CAPTURE - 1);
    s.gap = 'hFFFF - 1;
    s.timeout = 'hFFFF;
    plan.push_back(s);

    // First sample sent on the 65,535th clock from the command
    s = pilot_search("timeout FFFF first sample late", code, 50);
    s.gap_after = 0;
    s.gap = 'hFFFF - 1;
    s.timeout = 'hFFFF;
    plan.push_back(s);

    // One below
    s = pilot_search("timeout FFFE channel stops", code, 50);
    s.stop_after = 5000;
    s.timeout = 'hFFFE;
    plan.push_back(s);

    s = pilot_search("timeout FFFE gap 65533", code, 50);
    s.gap_after = $urandom_range(1, CAPTURE - 1);
    s.gap = 'hFFFE - 1;
    s.timeout = 'hFFFE;
    plan.push_back(s);

    // No limit, across one and two turns of a 16-bit count
    foreach (gaps[index]) begin
      s = pilot_search($sformatf("timeout 0 gap %0d", gaps[index]), code, 50);
      s.gap_after = $urandom_range(1, CAPTURE - 1);
      s.gap = gaps[index];
      s.timeout = 0;
      s.contention = (index == 2);
      plan.push_back(s);
    end

    s = pilot_search("timeout 0 first sample late", code, 50);
    s.gap_after = 0;
    s.gap = 'h1_0000;
    s.timeout = 0;
    plan.push_back(s);
  endfunction

  function automatic void plan_stop();
    AcqCode code;
    SearchSpec s;
    code = primitive_code(10, 1023);

    s = pilot_search("stop with the command", code, 300);
    s.stop_mode = STOP_COMMAND;
    plan.push_back(s);

    s = pilot_search("stop in capture", code, 300);
    s.stop_mode = STOP_CAPTURE;
    s.stop_delay = 3000;
    s.contention = 1'b1;
    plan.push_back(s);

    for (int trial = 0; trial < 3; trial++) begin
      s = pilot_search($sformatf("stop in search %0d", trial), code, 300);
      s.stop_mode = STOP_SEARCH;
      s.contention = 1'b1;
      case (trial)
        0:       s.stop_delay = $urandom_range(5, 60);
        1:       s.stop_delay = CAPTURE + $urandom_range(20, 200);
        default: s.stop_delay = CAPTURE + 400 + $urandom_range(0, 2000);
      endcase
      plan.push_back(s);
    end

    s = pilot_search("after stops", code, 300);
    s.contention = 1'b1;
    plan.push_back(s);
  endfunction

  function automatic void plan_gain();
    AcqCode code;
    SearchSpec s;
    code = primitive_code(9, 511);
    s = pilot_search("gain in capture", code, 100);
    s.gain_mode = GAIN_TARGET;
    s.need_gain = 1'b1;
    plan.push_back(s);

    s = pilot_search("gain elsewhere", code, 100);
    s.gain_mode = GAIN_OTHERS;
    plan.push_back(s);
  endfunction

  function automatic void plan_budget();
    AcqCode code;
    SearchSpec s;
    code = primitive_code(13, 8191);
    s = pilot_search("full window", code, ACQ_MAX_WINDOW);
    s.contention = 1'b1;
    s.density = 95;
    plan.push_back(s);
  endfunction

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string name;
    string scenario;
    int unsigned seed;
    name       = test_name("acq_search");
    seed       = seed_random();
    noise_seed = int'(seed);
    test       = new(name);
    polys      = new();
    spec       = null;
    foreach (chan_index[ch]) chan_index[ch] = $urandom();
    cmd_pending = 1'b0;
    stop_pending = 1'b0;
    contention_on = 1'b0;
    target_enabled = 1'b0;

    @(posedge rst_n);
    wait_clocks(10);

    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = name;
    end
    case (scenario)
      "acq_search": begin
        plan_basic();
        plan_p127();
        plan_wrap();
        plan_w1();
      end
      "acq_codes": begin
        plan_random();
        plan_long();
      end
      "acq_control": begin
        plan_timeout();
        plan_stop();
        plan_gain();
      end
      "acq_budget":        plan_budget();
      "acq_timeout_range": plan_timeout_range();
      "basic":             plan_basic();
      "p127":              plan_p127();
      "wrap":              plan_wrap();
      "w1":                plan_w1();
      "random":            plan_random();
      "long":              plan_long();
      "timeout":           plan_timeout();
      "timeout_range":     plan_timeout_range();
      "stop":              plan_stop();
      "gain":              plan_gain();
      default:             test.fail({"unknown scenario ", scenario});
    endcase

    // One call site keeps the search task from being expanded per search
    foreach (plan[index]) begin
      run_search(plan[index]);
    end

    wait_clocks(100);
    test.check(results.size() == 0, "stray result at the end");
    $display("searches %0d, detections %0d, aborts %0d, stops %0d", searches_checked, detections,
             aborts_checked, stops_checked);
    test.finish(MIN_CHECKS);
  end

endmodule
