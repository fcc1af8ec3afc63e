// ============================================================================
// glj_top_cmd_tests.svh
// Channel command timing and report race tests
// ============================================================================

class glj_top_cmd_tests extends glj_top_pullin_tests;
  // Clocks from the pick of an access to its completion with no wait state
  localparam int unsigned APB_LEAD = 2;

  // Wait states
  localparam int unsigned RAM_WAITS = 1;
  localparam int unsigned START_WAITS = 1;
  localparam int WAIT_ROUNDS = 4;
  localparam int unsigned WAIT_GAP_HIGH = 4;
  localparam int unsigned WAIT_START_LEAD = 400;
  localparam int unsigned WAIT_SETTLE = 3000;
  localparam int unsigned WAIT_START_CLOCKS = 16000;
  localparam int unsigned SEARCH_WINDOW = 64;
  localparam int unsigned BAD_DEGREE = 1;
  localparam bit [3:0] FULL_STROBE = 4'hF;

  // Report races
  localparam int unsigned RACE_CHIP = 37;
  localparam int unsigned RACE_LEAD = 300;
  localparam int unsigned RACE_PLAN = 40;
  localparam int unsigned RACE_CLOCKS_PER_SAMPLE = 2;
  localparam int RACE_LOW = -3;
  localparam int RACE_NEAR = 64;
  localparam int RACE_FAR = 2000;
  localparam int RACE_FINE_LOW = -4;
  localparam int RACE_FINE_HIGH = 3;
  localparam int unsigned RACE_SETTLE = 2600;
  localparam int unsigned LOCK_NEVER = 32'h0000_FFFF;
  localparam int unsigned LOCK_ALWAYS = 0;
  localparam int unsigned RACE_TRACK_AT = 2;
  localparam int unsigned RACE_LOSS_AT = 2;
  localparam int unsigned RACE_INTERVAL = 2;
  localparam int unsigned RACE_LOCK_MAX = 16;
  localparam int unsigned RACE_PULLIN = 64;
  localparam int unsigned TRACK_LOCK_LIMIT = 4;
  localparam int PROBE_READS = 12;
  localparam int RESTART_LOW = -2;
  localparam int RESTART_HIGH = 2;
  localparam int unsigned RESTART_STOP_LEAD = 12;
  localparam int unsigned RACE_WINDOW = 64;
  localparam int PROBE_BEFORE = 7;
  localparam int unsigned STATE_MASK = 32'h7;

  // Started events and STOP
  localparam int unsigned ACQ_PERIOD = 127;
  localparam int ACQ_PERIOD_DEGREE = 7;
  localparam real ACQ_ECN0_DB = 20.0;
  localparam int unsigned INJECT_LEAD = 10;
  localparam int unsigned LOAD_CLOCKS = 80;
  localparam int unsigned FRESH_BUDGET = 400000;

  typedef enum int {
    RACE_START,
    RACE_TRACK,
    RACE_INTERVAL_END,
    RACE_LOST
  } race_e;

  // Accesses as seen on the bus, with their wait states
  longint unsigned bus_accesses;
  int unsigned bus_waits;
  int unsigned waits_seen[2];
  int unsigned bus_errors;

  // Report race state, read by the record watch
  int race_ch;
  int race_other;
  bit race_overtake;
  int race_run_gen;
  int unsigned race_overtakes;
  string race_table[$];

  // Switch of each report kind less the first clock whose CH_STATUS read shows the report
  int race_lead[race_e];

  // Clock of the report, one before the first CH_STATUS read that shows it
  int race_report[race_e];

  function new(glj_top_env test_env);
    super.new(test_env);
    bus_accesses = 0;
    bus_waits = 0;
    bus_errors = 0;
    waits_seen[0] = 0;
    waits_seen[1] = 0;
    race_ch = 0;
    race_other = 1;
    race_overtake = 0;
    race_run_gen = 0;
    race_overtakes = 0;
  endfunction

  // ==========================================================================
  // Clock helpers
  // ==========================================================================

  // Between edges, once the environment has handled the last one
  task between_edges();
    @(negedge env.vif.i_clk);
  endtask

  task until_cycle(longint unsigned target, string what);
    between_edges();
    if (env.cycles > target) begin
      error($sformatf(
            "%s: seed %0d, test timing, clock %0d already passed at %0d",
            what,
            env.seed,
            target,
            env.cycles
            ));
      return;
    end
    while (env.cycles < target) between_edges();
  endtask

  // ==========================================================================
  // Wait states on the bus
  // ==========================================================================

  // Wait states of an access by the table of section 9.2
  function int unsigned spec_waits(bit write, int unsigned addr, int unsigned data);
    int ch;
    int unsigned offset;
    if (addr[1:0] != 2'b00 || addr < BANK_BASE) return 0;
    ch = int'((addr - BANK_BASE) / BANK_STRIDE);
    offset = (addr - BANK_BASE) % BANK_STRIDE;
    if (ch >= num_channels) return 0;
    if (write) begin
      return (offset == CH_COMMAND && (data == CMD_START_AT || data == CMD_START_ACQ)) ?
          START_WAITS : 0;
    end
    if (offset >= CH_POLY_I && offset <= CH_START_FRAC) return RAM_WAITS;
    if (offset == CH_ACQ_WINDOW || offset == CH_AGC_GAIN) return RAM_WAITS;
    return 0;
  endfunction

  // Every access of the run, counted from the port signals between edges
  task watch_bus();
    int unsigned expected;
    forever begin
      between_edges();
      if (!env.vif.i_rst_n || !env.vif.psel) begin
        bus_waits = 0;
        continue;
      end
      if (!env.vif.penable) continue;
      if (env.vif.pready !== 1'b1) begin
        bus_waits++;
        continue;
      end
      expected = spec_waits(env.vif.pwrite, 32'(env.vif.paddr), env.vif.pwdata);
      bus_accesses++;
      if (bus_waits < 2) waits_seen[bus_waits]++;
      if (bus_waits != expected) begin
        bus_errors++;
        error($sformatf(
              "seed %0d, clock %0d: %s of 0x%08x at 0x%03x with strobe 0x%x took %0d wait states, expected %0d",
              env.seed,
              env.cycles + 1,
              env.vif.pwrite ? "write" : "read",
              env.vif.pwrite ? env.vif.pwdata : 32'h0,
              env.vif.paddr,
              env.vif.pstrb,
              bus_waits,
              expected
              ));
      end
      bus_waits = 0;
    end
  endtask

  // ==========================================================================
  // cmd_wait_states
  // ==========================================================================

  // Command accesses posted in a round, kept to count outcomes
  glj_apb_req command_log[$];

  function glj_apb_req command(int ch, int unsigned value, bit [3:0] strb = FULL_STROBE);
    glj_apb_req req;
    req = env.post(1, bank(ch, CH_COMMAND), value);
    req.strb = strb;
    command_log.push_back(req);
    return req;
  endfunction

  // Every register of a bank, both ways for the writable ones in idle
  task bank_sweep(int ch, bit write_too);
    glj_apb_req req;
    for (int unsigned offset = 0; offset < BANK_STRIDE; offset += 4) begin
      req = env.post(0, bank(ch, offset));
    end
    if (!write_too) return;
    req = env.post(1, bank(ch, CH_STATUS), 0);
    req = env.post(1, bank(ch, CH_SAMPLE_INDEX), 0);
    req = env.post(1, bank(ch, CH_AGC_GAIN), 0);
    req = env.post(1, bank(ch, CH_AGC_COUNTS), 0);
    req = env.post(1, bank(ch, CH_NCO_FREQ), cfg[ch].nco_freq);
    req = env.post(1, bank(ch, CH_START_FRAC), 32'h1234);
  endtask

  // Reads that the specification refuses with PSLVERR and zero
  glj_apb_req refused_reads[$];

  // Globals, unmapped and unaligned addresses
  task global_sweep();
    glj_apb_req req;
    int unsigned odd[8] = '{32'h00C, 32'h04C, 32'h06C, 32'h080, 32'h0FC, 32'h100, 32'h400, 32'h7FC};
    int unsigned misaligned[4] = '{32'h001, 32'h012, 32'h80A, 32'h83E};
    for (int unsigned addr = 0; addr <= REG_ACQ_TIMEOUT; addr += 4) req = env.post(0, addr);
    foreach (odd[k]) refused_reads.push_back(env.post(0, odd[k]));
    foreach (misaligned[k]) refused_reads.push_back(env.post(0, misaligned[k]));
    foreach (odd[k]) req = env.post(1, odd[k], 32'h5A5A_0001);
    foreach (misaligned[k]) req = env.post(1, misaligned[k], CMD_START_AT);
    req = env.post(1, REG_ID, 0);
    req = env.post(1, REG_IRQ_RAW, 0);
    req = env.post(1, REG_IRQ_STATUS, 0);
    req = env.post(1, REG_IRQ_ENABLE, model.globals[REG_IRQ_ENABLE]);
    req = env.post(1, REG_DLL_KP, model.globals[REG_DLL_KP]);
  endtask

  // Every command value and kind against one running, one idle and one
  // badly configured channel, then an accepted start and its STOP
  task command_round(int running, int idle, int broken, int searcher, bit back_to_back);
    glj_apb_req req;
    int unsigned invalid[10] = '{0, 3, 5, 6, 7, 8, 32'h10, 32'h104, 32'h8000_0002, 32'hFFFF_FFFF};
    bit [3:0] partial[3] = '{4'h1, 4'h7, 4'hE};

    // Refused by state or configuration
    req = command(running, CMD_START_AT);
    req = command(running, CMD_START_ACQ);
    req = command(idle, CMD_STOP);
    req = command(broken, CMD_START_AT);
    req = command(broken, CMD_START_ACQ);
    req = command(broken, CMD_STOP);
    foreach (invalid[k]) begin
      req = command(running, invalid[k]);
      req = command(idle, invalid[k]);
    end
    foreach (partial[k]) begin
      req = command(idle, CMD_START_AT, partial[k]);
      req = command(idle, CMD_START_ACQ, partial[k]);
      req = command(running, CMD_STOP, partial[k]);
    end
    req = env.post(1, bank(running, CH_CODE), (cfg[running].spacing << 8) | cfg[running].degree);
    if (!back_to_back) env.apb_drain();

    // Accepted start, STOP while it starts, then STOP in idle
    start(idle, WAIT_START_LEAD);
    req = command(idle, CMD_STOP);
    req = command(idle, CMD_STOP);
    req = command(idle, CMD_START_AT);
    if (!back_to_back) env.apb_drain();

    // Acquisition accepted in the default build and stopped in acquire
    req = env.post(1, bank(searcher, CH_ACQ_WINDOW), SEARCH_WINDOW);
    req = command(searcher, CMD_START_ACQ);
    req = command(searcher, CMD_START_ACQ);
    req = command(searcher, CMD_STOP);
    req = command(searcher, CMD_STOP);
    env.apb_drain();
  endtask

  // Accepted and refused outcomes of each command seen over the run
  function void command_counts();
    int unsigned accepted[8];
    int unsigned refused [8];
    int unsigned value;
    foreach (accepted[k]) begin
      accepted[k] = 0;
      refused[k]  = 0;
    end
    foreach (command_log[k]) begin
      if (!command_log[k].done) begin
        error($sformatf("seed %0d: command access %0d never completed", env.seed, k));
        continue;
      end
      value = (command_log[k].data < 8) ? command_log[k].data : 0;
      if (command_log[k].error) refused[value]++;
      else accepted[value]++;
    end
    $display("cmd_wait_states: START_AT %0d accepted %0d refused, START_ACQ %0d/%0d, STOP %0d/%0d",
             accepted[CMD_START_AT], refused[CMD_START_AT], accepted[CMD_START_ACQ],
             refused[CMD_START_ACQ], accepted[CMD_STOP], refused[CMD_STOP]);
    if (accepted[CMD_START_AT] == 0 || refused[CMD_START_AT] == 0 || accepted[CMD_STOP] == 0
        || refused[CMD_STOP] == 0 || refused[CMD_START_ACQ] == 0) begin
      error("cmd_wait_states: a command kind was not seen both accepted and refused");
    end
    if (model.acq_en && accepted[CMD_START_ACQ] == 0) begin
      error("cmd_wait_states: no START_ACQ accepted");
    end
    for (int k = 0; k < 8; k++) begin
      if (k != CMD_START_AT && k != CMD_START_ACQ && k != CMD_STOP && accepted[k] != 0) begin
        error($sformatf("cmd_wait_states: CH_COMMAND value %0d accepted", k));
      end
    end
  endfunction

  task cmd_wait_states();
    int running;
    int idle;
    int broken;
    int searcher;
    bit [MAX_CHANNELS-1:0] started;
    glj_channel_config settings;
    running = 3 % num_channels;
    idle = 10 % num_channels;
    broken = 17 % num_channels;
    searcher = 29 % num_channels;
    setup();
    started = '0;
    for (int ch = 0; ch < num_channels; ch++) begin
      drawn(ch);
      program_channel(ch);
      if (ch != idle && ch != broken && ch != searcher) started[ch] = 1'b1;
    end
    env.write(bank(broken, CH_CODE), (cfg[broken].spacing << 8) | BAD_DEGREE);
    env.order(ORDER_RUNS, all_channels_mask(), 1.0, 1, 64);
    env.wait_cycles(2000);
    for (int ch = 0; ch < num_channels; ch++) begin
      if (started[ch]) start(ch, WAIT_START_LEAD);
    end
    env.wait_cycles(WAIT_SETTLE);

    // Blocking and back-to-back rounds in every state the channels pass through
    for (int round = 0; round < WAIT_ROUNDS; round++) begin
      global_sweep();
      bank_sweep(running, 1);
      bank_sweep(idle, round == 0);
      bank_sweep(searcher, 0);
      if (round % 2 == 0) env.apb_drain();
      command_round(running, idle, broken, searcher, round % 2 == 1);
      env.wait_cycles($urandom_range(WAIT_GAP_HIGH * 500, 200));
    end

    // Once more with the channels in track, and the starts of the rounds run before the drain
    wait_records(started, 1, 1500000, "cmd_wait_states");
    bank_sweep(running, 0);
    command_round(running, idle, broken, searcher, 1);
    env.wait_cycles(WAIT_START_CLOCKS);
    for (int ch = 0; ch < num_channels; ch++) begin
      if (model.chan[ch].state != ST_IDLE) env.write(bank(ch, CH_COMMAND), CMD_STOP);
    end
    env.wait_cycles(1000);
    drain();
    check_dropped();
    command_counts();
    foreach (refused_reads[k]) begin
      if (!refused_reads[k].error || refused_reads[k].rdata != 0) begin
        error($sformatf(
              "cmd_wait_states: seed %0d, read of 0x%03x at clock %0d returned 0x%08x with PSLVERR %0d, expected 0 with PSLVERR 1",
              env.seed,
              refused_reads[k].addr,
              refused_reads[k].done_cycle,
              refused_reads[k].rdata,
              refused_reads[k].error
              ));
      end
    end
    if (waits_seen[0] == 0 || waits_seen[1] == 0) begin
      error($sformatf(
            "cmd_wait_states: accesses with 0 and 1 wait states %0d and %0d",
            waits_seen[0],
            waits_seen[1]
            ));
    end
    $display("cmd_wait_states: %0d accesses, %0d with no wait state, %0d with one", bus_accesses,
             waits_seen[0], waits_seen[1]);
  endtask

  // ==========================================================================
  // cmd_report_race
  // ==========================================================================

  // Sample of the run's report, counted from the start index. With a start
  // on a whole chip and the DLL gains at zero, chip j is evaluated on sample
  // 2j + 6, so segment k ends on sample 512 (k + 1) + 4. The track decision
  // is taken on segment LOCK_TRACK - 1, and the first interval ends N
  // segments after the one that follows it.
  static function int unsigned race_offset(race_e kind);
    case (kind)
      RACE_TRACK: return segment_end(RACE_TRACK_AT - 1);
      RACE_INTERVAL_END: return segment_end(RACE_TRACK_AT + RACE_INTERVAL);
      RACE_LOST: return segment_end(RACE_LOSS_AT);
      default: return 0;
    endcase
  endfunction

  static function int unsigned segment_end(int unsigned segment);
    return SEGMENT_SAMPLES * (segment + 1) + 4;
  endfunction

  static function int race_segment(race_e kind);
    case (kind)
      RACE_TRACK: return int'(RACE_TRACK_AT) - 1;
      RACE_INTERVAL_END: return int'(RACE_TRACK_AT + RACE_INTERVAL);
      RACE_LOST: return int'(RACE_LOSS_AT);
      default: return -1;
    endcase
  endfunction

  static function string race_name(race_e kind);
    case (kind)
      RACE_TRACK: return "track decision";
      RACE_INTERVAL_END: return "interval record";
      RACE_LOST: return "lost decision";
      default: return "start event";
    endcase
  endfunction

  // The STOP may win over the lost decision only while the record of that
  // decision has not left. The watch puts the model right before the
  // scoreboard sees the stopped event.
  task watch_overtake();
    logic [127:0] word;
    forever begin
      between_edges();
      if (!race_overtake || env.rec_acceptor.current != null) continue;
      if (env.rec_acceptor.vif.tvalid !== 1'b1) continue;
      word = env.rec_acceptor.vif.tdata;
      if (int'(word[127:124]) != KIND_EVENT || int'(word[123:119]) != race_ch) continue;
      if (int'(word[111:108]) != EV_STOPPED || int'(word[118:115]) != race_run_gen) continue;
      if (model.chan[race_ch].overtake_loss()) race_overtakes++;
    end
  endtask

  task race_globals(race_e kind);
    env.write(REG_DLL_KP, 0);
    env.write(REG_DLL_KI, 0);
    case (kind)
      RACE_TRACK, RACE_INTERVAL_END: begin
        env.write(REG_INTERVAL_N, RACE_INTERVAL);
        env.write(REG_LOCK_THRESHOLD, LOCK_ALWAYS);
        env.write(REG_LOCK_CFG, (RACE_PULLIN << 16) | (RACE_TRACK_AT << 8) | RACE_LOCK_MAX);
      end
      RACE_LOST: begin
        env.write(REG_INTERVAL_N, TRACK_LOCK_LIMIT);
        env.write(REG_LOCK_THRESHOLD, LOCK_NEVER);
        env.write(REG_LOCK_CFG, (RACE_LOSS_AT << 16) | (TRACK_LOCK_LIMIT << 8) | RACE_LOCK_MAX);
      end
      default: begin
        env.write(REG_INTERVAL_N, TRACK_LOCK_LIMIT);
        env.write(REG_LOCK_THRESHOLD, RST_LOCK_THRESHOLD);
        env.write(REG_LOCK_CFG, (RACE_PULLIN << 16) | (TRACK_LOCK_LIMIT << 8) | RACE_LOCK_MAX);
      end
    endcase
  endtask

  // Events and records of a run from its log position, as text
  function string run_text(int ch, int from);
    string text;
    glj_top_record rec;
    text = "";
    for (int k = from; k < env.rec_log[ch].size(); k++) begin
      rec = logged(ch, k);
      if (rec.kind == KIND_EVENT) text = {text, $sformatf(" E%0d/g%0d", rec.event_code, rec.gen)};
      else if (rec.kind == KIND_TRACK)
        text = {text, $sformatf(" T%0d/g%0d", rec.interval, rec.gen)};
      else text = {text, $sformatf(" A/g%0d", rec.gen)};
    end
    return text;
  endfunction

  static function bit starts_with(string text, string head);
    if (text.len() < head.len()) return 0;
    return text.substr(0, head.len() - 1) == head || head.len() == 0;
  endfunction

  // Expected records of the run for the report first or the STOP first
  function string race_expected(race_e kind, int gen, bit report_first, bit stopped);
    string text;
    int next_gen;
    next_gen = (gen + 1) % 16;
    text = "";
    if (kind != RACE_START || report_first) text = $sformatf(" E%0d/g%0d", EV_STARTED, gen);
    if (kind == RACE_INTERVAL_END || (kind == RACE_TRACK && report_first)) begin
      text = {text, $sformatf(" E%0d/g%0d", EV_TRACK, gen)};
    end
    if (kind == RACE_INTERVAL_END && report_first) text = {text, $sformatf(" T0/g%0d", gen)};
    if (kind == RACE_LOST && report_first) begin
      text = {text, $sformatf(" E%0d/g%0d", EV_LOCK_LOST, gen)};
      if (stopped) text = {text, $sformatf(" E%0d/g%0d", EV_STOPPED, next_gen)};
    end else if (stopped) begin
      text = {text, $sformatf(" E%0d/g%0d", EV_STOPPED, gen)};
    end
    return text;
  endfunction

  // Both channels started on one whole chip of the code at the same index,
  // then the wait until shortly before the report sample, whose clock is
  // planned from the channel's last sample
  task race_begin(race_e kind, string what, output int unsigned report_index,
                  output longint unsigned report_cycle);
    int unsigned start_index;
    int unsigned samples_ahead;
    glj_apb_req  start_req;
    start_index = env.block_index(race_ch);
    if (int'(env.block_index(race_other) - start_index) > 0)
      start_index = env.block_index(race_other);
    start_index += RACE_LEAD;
    place_phase_at(race_ch, start_index, real'(RACE_CHIP));
    place_phase_at(race_other, start_index, real'(RACE_CHIP));
    model.chan[race_other].trace = 1;
    model.chan[race_other].trace_log.delete();
    start_fields(race_ch, start_index, RACE_CHIP, 0, start_req);
    if (start_req.error)
      error($sformatf("%s: seed %0d, START_AT of ch %0d refused", what, env.seed, race_ch));
    start_fields(race_other, start_index, RACE_CHIP, 0, start_req);
    if (start_req.error)
      error($sformatf("%s: seed %0d, START_AT of ch %0d refused", what, env.seed, race_other));
    report_index = start_index + race_offset(kind);
    wait_index(race_ch, report_index - RACE_PLAN);
    between_edges();
    samples_ahead = report_index - (env.block_index(race_ch) - 1);
    report_cycle  = env.accept_cycles[race_ch][$] + 64'(RACE_CLOCKS_PER_SAMPLE * samples_ahead);
  endtask

  // State that CH_STATUS shows once the report has reached the control block
  static function int unsigned race_state(race_e kind);
    case (kind)
      RACE_TRACK: return ST_TRACK;
      RACE_LOST: return ST_LOST;
      default: return ST_PULLIN;
    endcase
  endfunction

  // The same run without a STOP, CH_STATUS read back to back from a number
  // of clocks after the report sample. Returns the first of those clocks
  // whose read shows the report, or -1.
  task race_probe(race_e kind, int first, output int shown);
    int unsigned report_index;
    longint unsigned report_cycle;
    glj_apb_req reads[$];
    string what;
    what =
        $sformatf("cmd_report_race, %s, CH_STATUS from %0d clocks after", race_name(kind), first);
    shown = -1;
    race_begin(kind, what, report_index, report_cycle);
    reads.push_back(env.post(
                    0,
                    bank(
                        race_ch, CH_STATUS
                    ),
                    0,
                    1,
                    longint'(report_cycle) + longint'(first) - longint'(APB_LEAD)
                    ));
    for (int k = 1; k < PROBE_READS; k++) reads.push_back(env.post(0, bank(race_ch, CH_STATUS)));
    env.apb_drain();
    foreach (reads[k]) begin
      if (longint'(reads[k].done_cycle) != longint'(report_cycle) + longint'(first + 2 * k)) begin
        error($sformatf(
              "%s: seed %0d, test timing, read %0d at clock %0d, planned %0d",
              what,
              env.seed,
              k,
              reads[k].done_cycle,
              longint'(report_cycle) + longint'(first + 2 * k)
              ));
      end
      if (shown < 0 && (reads[k].rdata & STATE_MASK) == race_state(kind)) shown = first + 2 * k;
    end
    env.wait_cycles(RACE_SETTLE);
    if (model.chan[race_ch].state != ST_IDLE) env.write(bank(race_ch, CH_COMMAND), CMD_STOP);
    if (model.chan[race_other].state != ST_IDLE) env.write(bank(race_other, CH_COMMAND), CMD_STOP);
    env.wait_cycles(EVENT_WAIT);
  endtask

  // One run of both channels from the same start index, the STOP of the
  // first completing the given number of clocks after the sample that
  // makes its report. Outcome 1 when the report came first, 0 when the STOP
  // did and -1 for anything else.
  task race_trial(race_e kind, int distance, output int outcome);
    int a;
    int b;
    int from_a;
    int from_b;
    int gen;
    int gen_other;
    int segment;
    int unsigned report_index;
    int unsigned value;
    int unsigned status_seen;
    int unsigned state_seen;
    int unsigned gen_seen;
    int unsigned gen_expected;
    longint unsigned report_cycle;
    glj_apb_req stop;
    string seen;
    string what;
    a = race_ch;
    b = race_other;
    outcome = -1;
    what = $sformatf("cmd_report_race, %s, STOP %0d clocks after", race_name(kind), distance);
    from_a = env.rec_log[a].size();
    from_b = env.rec_log[b].size();
    race_begin(kind, what, report_index, report_cycle);
    gen = int'(model.chan[a].gen);
    gen_other = int'(model.chan[b].gen);
    race_run_gen = gen;
    race_overtake = kind == RACE_LOST && distance >= 0;
    stop = env.post(
        1,
        bank(
            a, CH_COMMAND
        ),
        CMD_STOP,
        1,
        longint'(report_cycle) + longint'(distance) - longint'(APB_LEAD)
    );
    until_cycle(report_cycle, what);
    if (env.accept_cycles[a][$] != report_cycle || env.block_index(a) != report_index + 1) begin
      error($sformatf(
            "%s: seed %0d, test timing, ch %0d index %0d at clock %0d, planned %0d at %0d",
            what,
            env.seed,
            a,
            env.block_index(
                a
            ) - 1,
            env.accept_cycles[a][$],
            report_index,
            report_cycle
            ));
    end
    while (!stop.done) env.wait_cycles(1);
    if (stop.done_cycle != longint'(report_cycle) + longint'(distance) || stop.error) begin
      error($sformatf(
            "%s: seed %0d, STOP of ch %0d completed at clock %0d with PSLVERR %0d, planned %0d",
            what,
            env.seed,
            a,
            stop.done_cycle,
            stop.error,
            longint'(report_cycle) + longint'(distance)
            ));
    end
    env.wait_cycles(RACE_SETTLE);
    race_overtake = 0;

    // The run ends in one of the two orders. Records with the STOP alone
    // also stand for a report that reached the block ahead of the STOP and
    // was dropped by generation (sections 5.4 and 12). The lock-lost event
    // is never dropped this way.
    seen = run_text(a, from_a);
    if (seen == race_expected(kind, gen, 1, 1)) outcome = 1;
    else if (seen == race_expected(kind, gen, 0, 1)) outcome = 0;
    else begin
      error($sformatf(
            "%s: seed %0d, ch %0d STOP at clock %0d, report sample %0d at clock %0d: records%s, expected%s or%s",
            what,
            env.seed,
            a,
            stop.done_cycle,
            report_index,
            report_cycle,
            seen,
            race_expected(
                kind, gen, 1, 1
            ),
            race_expected(
                kind, gen, 0, 1
            )
            ));
    end

    // Idle with the generation of the order seen
    env.read(bank(a, CH_STATUS), value);
    status_seen = value;
    state_seen = value & 32'h7;
    gen_seen = (value >> 4) & 32'hF;
    gen_expected = 32'((gen + ((kind == RACE_LOST && outcome == 1) ? 2 : 1)) % 16);
    if (outcome >= 0 && (state_seen != ST_IDLE || gen_seen != gen_expected)) begin
      error($sformatf(
            "%s: seed %0d, ch %0d CH_STATUS 0x%08x after the STOP, expected idle, generation %0d",
            what,
            env.seed,
            a,
            value,
            gen_expected
            ));
    end

    // The other channel reported on the planned sample and was not touched
    segment = race_segment(kind);
    if (segment >= 0) begin
      value = 0;
      foreach (model.chan[b].trace_log[k]) begin
        if (int'(model.chan[b].trace_log[k].segment) == segment)
          value = model.chan[b].trace_log[k].last_index;
      end
      if (value != report_index) begin
        error($sformatf(
              "%s: seed %0d, test timing, ch %0d segment %0d ends on sample %0d, planned %0d",
              what,
              env.seed,
              b,
              segment,
              value,
              report_index
              ));
      end
    end
    seen = run_text(b, from_b);
    if (!starts_with(seen, race_expected(kind, gen_other, 1, 0))) begin
      error($sformatf(
            "%s: seed %0d, ch %0d (no STOP) records%s, expected them to begin with%s",
            what,
            env.seed,
            b,
            seen,
            race_expected(
                kind, gen_other, 1, 0
            )
            ));
    end
    race_table.push_back($sformatf(
                         "%s, distance %0d: %s, ch %0d S %0d, report sample %0d at clock %0d, STOP at %0d, records%s, CH_STATUS 0x%08x",
                         race_name(
                             kind
                         ),
                         distance,
                         (outcome == 1) ? "report first" : (outcome == 0) ? "STOP first" : "neither",
                         a,
                         report_index - race_offset(
                             kind
                         ),
                         report_index,
                         report_cycle,
                         stop.done_cycle,
                         run_text(
                             a, from_a
                         ),
                         status_seen
                         ));

    // Other channel stopped for the next trial
    if (model.chan[b].state != ST_IDLE) env.write(bank(b, CH_COMMAND), CMD_STOP);
    env.wait_cycles(EVENT_WAIT);
  endtask

  // A STOP well ahead of the report, then a start command of the same
  // channel whose wait clock lies a number of clocks from the clock of the
  // report, which now belongs to the stopped run. The report must be
  // dropped by its generation and the new run must go as the model has it.
  task race_restart(race_e kind, int unsigned command_value, int wait_offset);
    int a;
    int from;
    int gen;
    int unsigned report_index;
    int unsigned value;
    longint unsigned report_cycle;
    longint unsigned report_clock;
    glj_apb_req stop;
    glj_apb_req req;
    glj_apb_req command;
    string what;
    string head;
    a = race_ch;
    what = $sformatf(
        "cmd_report_race, %s, %s with its wait clock %0d clocks from the report of the stopped run",
        race_name(
            kind
        ),
        (command_value == CMD_START_AT) ? "START_AT" : "START_ACQ",
        wait_offset
    );
    from = env.rec_log[a].size();
    race_begin(kind, what, report_index, report_cycle);
    gen = int'(model.chan[a].gen);
    report_clock = report_cycle + 64'(race_report[kind]);
    stop = env.post(1, bank(a, CH_COMMAND), CMD_STOP, 1,
                    report_clock - 64'(RESTART_STOP_LEAD + APB_LEAD));
    req = env.post(1, bank(a, CH_START_INDEX), report_index + RACE_LEAD);
    while (!stop.done) env.wait_cycles(1);

    // This STOP lies in the distances that the sweep found won by the STOP,
    // so a loss that the model has already taken is withdrawn at once
    if (kind == RACE_LOST && !model.chan[a].overtake_loss()) begin
      error($sformatf("%s: seed %0d, ch %0d model has no loss to withdraw", what, env.seed, a));
    end
    command = env.post(
        1,
        bank(
            a, CH_COMMAND
        ),
        command_value,
        1,
        longint'(report_clock) + longint'(wait_offset) - longint'(APB_LEAD)
    );
    env.apb_drain();
    if (stop.done_cycle != report_clock - 64'(RESTART_STOP_LEAD)
        || longint'(command.done_cycle) != longint'(report_clock) + longint'(wait_offset) + 1) begin
      error($sformatf(
            "%s: seed %0d, test timing, STOP at clock %0d and the command at %0d, report at %0d",
            what,
            env.seed,
            stop.done_cycle,
            command.done_cycle,
            report_clock
            ));
    end
    if (command.error) begin
      error($sformatf("%s: seed %0d, ch %0d command refused in idle", what, env.seed, a));
    end
    env.read(bank(a, CH_STATUS), value);
    env.wait_cycles(RACE_SETTLE);
    env.read(bank(a, CH_STATUS), value);
    env.write(bank(a, CH_COMMAND), CMD_STOP);
    if (model.chan[race_other].state != ST_IDLE) env.write(bank(race_other, CH_COMMAND), CMD_STOP);
    env.wait_cycles(EVENT_WAIT);

    // The stopped run ends at its stopped event and the new one begins with
    // the generation after the STOP's
    head = $sformatf(" E%0d/g%0d E%0d/g%0d", EV_STARTED, gen, EV_STOPPED, gen);
    if (command_value == CMD_START_ACQ || int'(env.block_index(
            a
        ) - report_index) > int'(RACE_LEAD)) begin
      head = {head, $sformatf(" E%0d/g%0d", EV_STARTED, (gen + 2) % 16)};
    end
    if (!starts_with(run_text(a, from), head)) begin
      error($sformatf(
            "%s: seed %0d, ch %0d report sample %0d at clock %0d, records%s, expected them to begin with%s",
            what,
            env.seed,
            a,
            report_index,
            report_cycle,
            run_text(
                a, from
            ),
            head
            ));
    end
    race_table.push_back($sformatf("%s: records%s", what, run_text(a, from)));
  endtask

  // The STOP wins up to a last clock and the report from the next one on.
  // The switch is found by halving, then every distance around it is run.
  task race_sweep(race_e kind);
    int outcome;
    int low;
    int high;
    int middle;
    int shown;
    int shown_odd;
    int shown_even;
    race_globals(kind);
    race_trial(kind, RACE_LOW, outcome);
    if (outcome != 0) begin
      error($sformatf(
            "cmd_report_race, %s: seed %0d, STOP %0d clocks after the report sample lost",
            race_name(
                kind
            ),
            env.seed,
            RACE_LOW
            ));
      return;
    end
    high = RACE_NEAR;
    race_trial(kind, high, outcome);
    if (outcome == 0) begin
      high = RACE_FAR;
      race_trial(kind, high, outcome);
    end
    if (outcome != 1) begin
      error($sformatf(
            "cmd_report_race, %s: seed %0d, report not ahead of a STOP %0d clocks later",
            race_name(
                kind
            ),
            env.seed,
            high
            ));
      return;
    end
    low = RACE_LOW;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      race_trial(kind, middle, outcome);
      if (outcome < 0) return;
      if (outcome == 1) high = middle;
      else low = middle;
    end
    $display("cmd_report_race: %s, the report is ahead of a STOP from %0d clocks after its sample",
             race_name(kind), high);

    // Every clock around the switch
    for (int distance = high + RACE_FINE_LOW; distance <= high + RACE_FINE_HIGH; distance++) begin
      race_trial(kind, distance, outcome);
      if (outcome != ((distance >= high) ? 1 : 0)) begin
        error($sformatf(
              "cmd_report_race, %s: seed %0d, ch %0d STOP %0d clocks after the report sample gave %s, the switch is at %0d",
              race_name(
                  kind
              ),
              env.seed,
              race_ch,
              distance,
              (outcome == 1) ? "report first" : (outcome == 0) ? "STOP first" : "neither",
              high
              ));
      end
    end

    // The first clock whose read shows the report, from reads on both parities
    if (kind == RACE_INTERVAL_END) return;
    race_probe(kind, high - PROBE_BEFORE, shown_odd);
    race_probe(kind, high - PROBE_BEFORE + 1, shown_even);
    if (shown_odd < 0 && shown_even < 0) begin
      error($sformatf(
            "cmd_report_race, %s: seed %0d, no CH_STATUS read showed the report",
            race_name(
                kind
            ),
            env.seed
            ));
      return;
    end
    shown = (shown_odd < 0 || (shown_even >= 0 && shown_even < shown_odd)) ? shown_even : shown_odd;
    race_lead[kind] = high - shown;
    race_report[kind] = shown - 1;
    $display("cmd_report_race: %s, CH_STATUS shows the report from %0d clocks after its sample",
             race_name(kind), shown);
  endtask

  task race_restarts(race_e kind);
    if (!race_report.exists(kind)) return;
    for (int offset = RESTART_LOW; offset <= RESTART_HIGH; offset++) begin
      race_restart(kind, CMD_START_AT, offset);
      if (model.acq_en) race_restart(kind, CMD_START_ACQ, offset);
    end
  endtask

  // Each switch against the first CH_STATUS read that shows its report. A
  // STOP on the clock of the report wins (section 12), and a read shows the
  // state of its setup or its completing clock (section 9.2), so the STOP
  // meets the new state from that read or from one clock before it. Which
  // of the two holds is the same for every report kind.
  function void race_switch_check();
    int expected_lead;
    expected_lead = -1;

    // The lost decision is told by the generation of the stopped event
    // (sections 5.2 and 10), and its lock-lost event is always written
    // because the run it reports on ended at the loss, not at the STOP
    // (sections 5.4 and 5.5). Its switch is the state change itself.
    if (race_lead.exists(RACE_LOST)) begin
      expected_lead = race_lead[RACE_LOST];
      if (expected_lead != 0 && expected_lead != -1) begin
        error($sformatf(
              "cmd_report_race: seed %0d, ch %0d lost decision, the STOP meets lost from %0d clocks after the first CH_STATUS read that shows it, expected 0 or -1",
              env.seed,
              race_ch,
              expected_lead
              ));
      end
    end

    // The started and track events belong to the run that the STOP ends. A
    // STOP that meets the new state may still drop them by generation while
    // they are in the block (sections 5.4 and 12), so their switch by
    // records may lie later than the state change, never earlier.
    foreach (race_lead[kind]) begin
      $display("cmd_report_race: %s, switch less first read showing it %0d", race_name(kind),
               race_lead[kind]);
      if (kind == RACE_LOST) continue;
      if (race_lead[kind] < expected_lead) begin
        error($sformatf(
              "cmd_report_race: seed %0d, ch %0d %s first ahead of a STOP %0d clocks from the first CH_STATUS read that shows it, the STOP meets the new state from %0d",
              env.seed,
              race_ch,
              race_name(
                  kind
              ),
              race_lead[kind],
              expected_lead
              ));
      end else if (race_lead[kind] > expected_lead) begin
        $display(
            "cmd_report_race: %s, dropped by a STOP up to %0d clocks after the STOP meets the new state",
            race_name(kind), race_lead[kind] - expected_lead - 1);
      end
    end
  endfunction

  task cmd_report_race();
    glj_channel_config settings;
    race_ch = 6 % num_channels;
    race_other = 7 % num_channels;
    setup();
    settings = directed(race_ch, 9, 0, 0.0, 50.0);
    settings.level_dbfs = STRONG_DBFS;
    channelizer.configure(race_ch, settings);
    program_channel(race_ch);
    env.write(bank(race_ch, CH_ACQ_WINDOW), RACE_WINDOW);
    settings = directed(race_other, 9, 0, 0.0, 50.0);
    settings.level_dbfs = STRONG_DBFS;
    channelizer.configure(race_other, settings);
    program_channel(race_other);
    env.order(ORDER_ROUND_ROBIN, (32'd1 << race_ch) | (32'd1 << race_other), 1.0);
    env.wait_cycles(200);

    race_sweep(RACE_START);
    race_sweep(RACE_TRACK);
    race_restarts(RACE_TRACK);
    race_sweep(RACE_INTERVAL_END);
    race_sweep(RACE_LOST);
    race_restarts(RACE_LOST);
    foreach (race_table[k]) $display("cmd_report_race: %s", race_table[k]);

    race_switch_check();
    $display("cmd_report_race: %0d lost decisions overtaken by the STOP", race_overtakes);
    drain();
    check_dropped();
    check_generations(race_ch, "cmd_report_race");
    check_generations(race_other, "cmd_report_race");
  endtask

  // ==========================================================================
  // stop_after_started
  // ==========================================================================

  task acq_channel(int ch);
    glj_channel_config settings;
    settings = directed(ch, ACQ_PERIOD_DEGREE, ACQ_PERIOD, SEARCH_CARRIER_HZ, ACQ_ECN0_DB);
    settings.level_dbfs = SEARCH_LEVEL_DBFS;
    channelizer.configure(ch, settings);
    program_channel(ch);
    env.write(bank(ch, CH_START_CHIP), 0);
    env.write(bank(ch, CH_ACQ_WINDOW), ACQ_PERIOD);
  endtask

  // Records of a stopped acquisition: its started event at S_A, if it got
  // out, then the stopped event, and nothing more
  function void check_stopped_start(int ch, int from, int gen, int unsigned origin, bit may_start,
                                    string what);
    glj_top_record rec;
    int position;
    position = from;
    if (position < env.rec_log[ch].size()) begin
      rec = logged(ch, position);
      if (rec.kind == KIND_EVENT && rec.event_code == EV_STARTED) begin
        if (!may_start || rec.gen != gen || rec.index != origin) begin
          error($sformatf(
                "%s: seed %0d, ch %0d %s, expected no start or the start at S_A %0d gen %0d",
                what,
                env.seed,
                ch,
                rec.describe(),
                origin,
                gen
                ));
        end
        position++;
      end
    end
    if (position >= env.rec_log[ch].size()) begin
      error($sformatf("%s: seed %0d, ch %0d no stopped event", what, env.seed, ch));
      return;
    end
    rec = logged(ch, position);
    if (rec.kind != KIND_EVENT || rec.event_code != EV_STOPPED || rec.gen != gen) begin
      error($sformatf(
            "%s: seed %0d, ch %0d %s, expected the stopped event of gen %0d",
            what,
            env.seed,
            ch,
            rec.describe(),
            gen
            ));
    end
    if (position + 1 < env.rec_log[ch].size()) begin
      rec = logged(ch, position + 1);
      error($sformatf(
            "%s: seed %0d, ch %0d %s after the stopped event", what, env.seed, ch, rec.describe()));
    end
  endfunction

  // Idle, and no record at all over a capture and a search
  task check_quiet(int ch, int clocks_per_sample, string what);
    int from;
    int unsigned value;
    glj_top_record rec;
    from = env.rec_log[ch].size();
    env.read(bank(ch, CH_STATUS), value);
    if ((value & 32'h7) != ST_IDLE) begin
      error($sformatf(
            "%s: seed %0d, ch %0d CH_STATUS 0x%08x after the STOP", what, env.seed, ch, value));
    end
    env.wait_cycles(CAPTURE_LENGTH * clocks_per_sample + BATCH_CLOCKS + QUIET_CLOCKS);
    if (env.rec_log[ch].size() != from) begin
      rec = logged(ch, from);
      error($sformatf("%s: seed %0d, ch %0d %s while stopped", what, env.seed, ch, rec.describe()));
    end
  endtask

  // A fresh START_ACQ runs to its handoff, and the channel is stopped again
  task fresh_search(int ch, string what);
    int from;
    int position;
    int result;
    int handed;
    int unsigned handoff;
    glj_apb_req stop;
    from = env.rec_log[ch].size();
    acq_begin(ch, ACQ_PERIOD, what, position);
    if (position < 0) return;
    wait_logged(ch, position, KIND_ACQ, 0, FRESH_BUDGET, result);
    if (result < 0) begin
      error($sformatf("%s: seed %0d, ch %0d no acquisition record", what, env.seed, ch));
      return;
    end
    wait_logged(ch, result, KIND_EVENT, EV_STARTED, FRESH_BUDGET, handed);
    check_acq_run(ch, from, ACQ_PERIOD, what, handoff);
    $display("%s: ch %0d records%s", what, ch, run_text(ch, from));
    stop_now(ch, stop);
    env.wait_cycles(EVENT_WAIT);
  endtask

  // START_ACQ with the input held, the channel's first sample injected alone
  // and the STOP completing a number of clocks after that sample
  task started_single(int ch, bit [MAX_CHANNELS-1:0] running, int offset);
    int from;
    int gen;
    int unsigned origin;
    longint unsigned base;
    longint unsigned sample_cycle;
    glj_apb_req stop;
    string what;
    what = $sformatf("stop_after_started, STOP %0d clocks after S_A", offset);
    from = env.rec_log[ch].size();
    env.pause_input(20);
    origin = env.block_index(ch);
    env.write(bank(ch, CH_COMMAND), CMD_START_ACQ);
    gen = int'(model.chan[ch].gen);
    env.wait_cycles(LOAD_CLOCKS);

    between_edges();
    base = env.cycles;
    env.inject_channel = ch;
    env.inject_at = base + 64'(INJECT_LEAD);
    sample_cycle = base + 64'(INJECT_LEAD) + 1;
    stop = env.post(
        1,
        bank(
            ch, CH_COMMAND
        ),
        CMD_STOP,
        1,
        longint'(sample_cycle) + longint'(offset) - longint'(APB_LEAD)
    );
    while (!stop.done) env.wait_cycles(1);
    if (env.inject_cycle + 1 != sample_cycle
        || longint'(stop.done_cycle) != longint'(sample_cycle) + longint'(offset)) begin
      error($sformatf(
            "%s: seed %0d, test timing, sample at clock %0d and STOP at %0d, planned %0d and %0d",
            what,
            env.seed,
            env.inject_cycle + 1,
            stop.done_cycle,
            sample_cycle,
            longint'(sample_cycle) + longint'(offset)
            ));
    end
    env.wait_cycles(EVENT_WAIT);
    check_stopped_start(ch, from, gen, origin, offset >= 0, what);
    $display("%s: S_A %0d at clock %0d, STOP at clock %0d, records%s", what, origin, sample_cycle,
             stop.done_cycle, run_text(ch, from));
    env.order(ORDER_ROUND_ROBIN, running, 1.0);
    check_quiet(ch, $countones(running), what);
    fresh_search(ch, $sformatf("%s, fresh START_ACQ", what));
  endtask

  // Three channels whose first samples in acquire come on consecutive
  // clocks, the middle one stopped
  task started_three(int a, int b, int c, bit [MAX_CHANNELS-1:0] running, int offset);
    int from[3];
    int gen[3];
    int unsigned origin[3];
    int chans[3];
    int position;
    int result;
    int handed;
    int first;
    int last;
    int unsigned handoff;
    longint unsigned base;
    glj_apb_req req;
    glj_apb_req stop;
    glj_top_record rec;
    string what;
    chans = '{a, b, c};
    what = $sformatf("stop_after_started, three channels, STOP %0d clocks after the middle S_A",
                     offset);
    env.pause_input(20);
    foreach (chans[k]) begin
      from[k] = env.rec_log[chans[k]].size();
      origin[k] = env.block_index(chans[k]);
      req = env.post(1, bank(chans[k], CH_COMMAND), CMD_START_ACQ);
    end
    env.apb_drain();
    foreach (chans[k]) gen[k] = int'(model.chan[chans[k]].gen);
    env.wait_cycles(LOAD_CLOCKS);

    // Round robin from the lowest channel: a, b, c on the three clocks after base + 10
    between_edges();
    base = env.cycles;
    stop = env.post(
        1,
        bank(
            b, CH_COMMAND
        ),
        CMD_STOP,
        1,
        longint'(base) + longint'(INJECT_LEAD) + 2 + longint'(offset) - longint'(APB_LEAD)
    );
    until_cycle(base + 64'(INJECT_LEAD) - 1, what);
    env.order(ORDER_ROUND_ROBIN, running, 1.0);
    until_cycle(base + 64'(INJECT_LEAD) + 3, what);
    foreach (chans[k]) begin
      if (env.accept_cycles[chans[k]][$] != base + 64'(INJECT_LEAD) + 1 + 64'(k)) begin
        error($sformatf(
              "%s: seed %0d, test timing, ch %0d first sample at clock %0d, planned %0d",
              what,
              env.seed,
              chans[k],
              env.accept_cycles[chans[k]][$],
              base + 64'(INJECT_LEAD) + 1 + 64'(k)
              ));
      end
    end
    while (!stop.done) env.wait_cycles(1);
    if (stop.done_cycle != base + 64'(INJECT_LEAD) + 2 + 64'(offset)) begin
      error($sformatf(
            "%s: seed %0d, test timing, STOP at clock %0d, planned %0d",
            what,
            env.seed,
            stop.done_cycle,
            base + 64'(INJECT_LEAD) + 2 + 64'(offset)
            ));
    end
    env.wait_cycles(EVENT_WAIT);
    check_stopped_start(b, from[1], gen[1], origin[1], 1, what);
    $display("%s: S_A %0d at clock %0d, STOP at clock %0d, records%s", what, origin[1],
             base + 64'(INJECT_LEAD) + 2, stop.done_cycle, run_text(b, from[1]));

    // The outer two search in start order and hand off
    foreach (chans[k]) begin
      if (k == 1) continue;
      wait_logged(chans[k], from[k], KIND_ACQ, 0, FRESH_BUDGET, result);
      if (result < 0) begin
        error($sformatf("%s: seed %0d, ch %0d no acquisition record", what, env.seed, chans[k]));
        continue;
      end
      wait_logged(chans[k], result, KIND_EVENT, EV_STARTED, FRESH_BUDGET, handed);
      check_acq_run(chans[k], from[k], ACQ_PERIOD, what, handoff);
      position = find_logged(chans[k], from[k], KIND_EVENT, EV_STARTED);
      if (position < 0) continue;
      rec = logged(chans[k], position);
      if (rec.index != origin[k]) begin
        error($sformatf(
              "%s: seed %0d, ch %0d %s, S_A is %0d",
              what,
              env.seed,
              chans[k],
              rec.describe(),
              origin[k]
              ));
      end
    end
    check_stopped_start(b, from[1], gen[1], origin[1], 1, what);

    // Searched in the order the acquisitions started
    first = find_logged(a, from[0], KIND_ACQ);
    last  = find_logged(c, from[2], KIND_ACQ);
    if (first >= 0 && last >= 0 && env.rec_log[a][first].cycle >= env.rec_log[c][last].cycle) begin
      error($sformatf(
            "%s: seed %0d, ch %0d acquisition record at clock %0d, not before ch %0d's at %0d",
            what,
            env.seed,
            a,
            env.rec_log[a][first].cycle,
            c,
            env.rec_log[c][last].cycle
            ));
    end
    fresh_search(b, $sformatf("%s, fresh START_ACQ", what));
    stop_now(a, req);
    stop_now(c, req);
    env.wait_cycles(EVENT_WAIT);
  endtask

  task stop_after_started();
    int a;
    int b;
    int c;
    int other;
    bit [MAX_CHANNELS-1:0] single;
    bit [MAX_CHANNELS-1:0] three;
    int stop_offsets[8] = '{-1, 0, 1, 2, 3, 4, 5, 6};
    int three_offsets[4] = '{0, 4, 5, 6};
    glj_channel_config settings;
    a = 4 % num_channels;
    b = 5 % num_channels;
    c = 6 % num_channels;
    other = 9 % num_channels;
    single = (32'd1 << a) | (32'd1 << other);
    three = single | (32'd1 << b) | (32'd1 << c);
    search_setup();
    acq_channel(a);
    acq_channel(b);
    acq_channel(c);
    settings = directed(other, 9, 0, 200.0, 20.0);
    program_channel(other);
    env.order(ORDER_ROUND_ROBIN, single, 1.0);
    env.wait_cycles(300);
    start(other, 300);
    wait_records(32'd1 << other, 1, 200000, "stop_after_started");

    foreach (stop_offsets[k]) begin
      if (env.sb.errors > 0 && !keep_going) break;
      started_single(a, single, stop_offsets[k]);
    end
    foreach (three_offsets[k]) begin
      if (env.sb.errors > 0 && !keep_going) break;
      started_three(a, b, c, three, three_offsets[k]);
    end

    // The tracking channel ran on through every case
    wait_more_tracks(other, 1, 200000, "stop_after_started, other channel");
    env.write(bank(other, CH_COMMAND), CMD_STOP);
    env.wait_cycles(EVENT_WAIT);
    drain();
    check_dropped();
    check_generations(a, "stop_after_started");
    check_generations(b, "stop_after_started");
    check_generations(c, "stop_after_started");
    check_generations(other, "stop_after_started");
    $display("stop_after_started: %0d acquisition records matched", env.sb.acq_matched);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  virtual task run(string name);
    if (name != "cmd_wait_states" && name != "cmd_report_race" && name != "stop_after_started")
    begin
      super.run(name);
      return;
    end
    if (!polys.load(POLY_FILE)) begin
      error($sformatf("cannot read %s", POLY_FILE));
      return;
    end
    fork
      watch_bus();
      watch_overtake();
    join_none
    case (name)
      "cmd_wait_states": cmd_wait_states();
      "cmd_report_race": cmd_report_race();
      default: stop_after_started();
    endcase
    if (bus_errors > 0) $display("%s: %0d accesses with wrong wait states", name, bus_errors);
  endtask
endclass
