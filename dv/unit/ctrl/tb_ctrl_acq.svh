// ============================================================================
// tb_ctrl_acq.svh
// Acquisition model and acquisition phases of the ctrl test
// ============================================================================

// ==========================================================================
// Acquisition engine model
// ==========================================================================

typedef struct {
  int              delay;
  bit              detected;
  bit              aborted;
  bit              gain_change;
  int unsigned     s0_delta;
  int unsigned     position[4];
  int unsigned     energy[4];
  longint unsigned noise_sum;
  int unsigned     cells;
} acq_plan_t;

// Answers each command after the planned number of clocks with the planned
// result. A STOP of the channel under way ends it without a result.
class AcqModel;
  acq_plan_t       plans         [NUM_CHANNELS] [$];
  glj_acq_cmd_t    log           [           $];
  glj_acq_result_t sent          [           $];
  glj_acq_result_t inject        [           $];
  int              aborted       [           $];
  int              ready_percent;

  bit              busy;
  glj_acq_cmd_t    current;
  acq_plan_t       plan;
  int              countdown;

  function new();
    ready_percent = 100;
    reset();
  endfunction

  function void reset();
    busy = 1'b0;
    inject.delete();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      plans[ch].delete();
    end
  endfunction

  function acq_plan_t default_plan();
    acq_plan_t value;
    value.delay       = $urandom_range(80, 20);
    value.detected    = 1'b0;
    value.aborted     = 1'b0;
    value.gain_change = $urandom_range(1);
    value.s0_delta    = $urandom_range(5000);
    for (int peak = 0; peak < 4; peak++) begin
      value.position[peak] = $urandom_range(1000);
      value.energy[peak]   = $urandom();
    end
    value.noise_sum = {$urandom(), $urandom()} & 64'h0FFF_FFFF_FFFF;
    value.cells     = $urandom_range(16'hFFFF);
    return value;
  endfunction

  // s0 from the plan, h0 = (s0 - start index) mod 2P
  function glj_acq_result_t make_result(glj_acq_cmd_t cmd, acq_plan_t value);
    glj_acq_result_t result_out;
    result_out             = '0;
    result_out.ch          = cmd.ch;
    result_out.gen         = cmd.gen;
    result_out.detected    = value.detected;
    result_out.aborted     = value.aborted;
    result_out.gain_change = value.gain_change;
    result_out.s0          = cmd.start_index + value.s0_delta;
    result_out.h0          = (CHIP_W + 1)'(longint'(value.s0_delta) % (2 * longint'(cmd.period)));
    result_out.noise_sum   = ACQ_NOISE_W'(value.noise_sum);
    result_out.cells       = 16'(value.cells);
    for (int peak = 0; peak < 4; peak++) begin
      result_out.peaks[peak].position =
          ACQ_POS_W'(longint'(value.position[peak]) % (4 * longint'(cmd.period)));
      result_out.peaks[peak].energy = value.energy[peak];
    end
    return result_out;
  endfunction

  // One clock: the ready returned applies to the coming edge, so a command
  // seen with it is taken there.
  function void clock(bit cmd_valid, glj_acq_cmd_t cmd, glj_stop_t stop_in, output bit ready,
                      output bit result_valid, output glj_acq_result_t result_out);
    result_valid = 1'b0;
    result_out   = '0;

    if (busy && stop_in.valid && (stop_in.ch == current.ch)) begin
      busy = 1'b0;
      aborted.push_back(int'(current.ch));
    end

    if (busy) begin
      countdown--;
      if (countdown <= 0) begin
        result_valid = 1'b1;
        result_out   = make_result(current, plan);
        sent.push_back(result_out);
        busy = 1'b0;
      end
    end
    if (!result_valid && inject.size() != 0) begin
      result_valid = 1'b1;
      result_out   = inject.pop_front();
    end

    ready = !busy && ($urandom_range(99) < ready_percent);
    if (ready && cmd_valid) begin
      log.push_back(cmd);
      current = cmd;
      plan = (plans[cmd.ch].size() != 0) ? plans[cmd.ch].pop_front() : default_plan();
      countdown = plan.delay;
      busy = 1'b1;
    end
  endfunction
endclass

AcqModel acq_model;

initial begin
  acq_model        = new();
  acq_cmd_ready    = 1'b0;
  acq_result_valid = 1'b0;
  acq_result       = '0;
  forever begin
    @(negedge clk);
    #0.3;
    if (!rst_n) begin
      acq_model.reset();
      acq_cmd_ready    = 1'b0;
      acq_result_valid = 1'b0;
    end else begin
      bit              ready;
      bit              valid;
      glj_acq_result_t value;
      acq_model.clock(acq_cmd_valid, acq_cmd, stop, ready, valid, value);
      acq_cmd_ready    = ready;
      acq_result_valid = valid;
      acq_result       = value;
    end
  end
end

// ==========================================================================
// Acquisition helpers
// ==========================================================================

int acq_setpoint;
int unsigned acq_threshold;
int unsigned acq_timeout;

function automatic acq_outcome_t outcome_of(glj_acq_result_t value, int attempt);
  acq_outcome_t outcome;
  outcome.ch          = value.ch;
  outcome.gen         = value.gen;
  outcome.detected    = value.detected;
  outcome.aborted     = value.aborted;
  outcome.gain_change = value.gain_change;
  outcome.attempt     = attempt;
  outcome.noise_sum   = value.noise_sum;
  outcome.s0          = value.s0;
  outcome.h0          = value.h0;
  outcome.cells       = value.cells;
  for (int peak = 0; peak < 4; peak++) begin
    outcome.position[peak] = value.peaks[peak].position;
    outcome.energy[peak]   = value.peaks[peak].energy;
  end
  return outcome;
endfunction

function automatic acq_plan_t make_plan(bit detected, bit aborted, int delay);
  acq_plan_t value;
  value          = acq_model.default_plan();
  value.detected = detected;
  value.aborted  = aborted;
  value.delay    = delay;
  return value;
endfunction

task automatic wait_clocks_until_arm(int ch, int arms_before, output bit armed);
  int waited;
  waited = 0;
  armed  = 1'b0;
  while (!armed && waited < ARM_TIMEOUT) begin
    @(negedge clk);
    #0.5;
    waited++;
    for (int slot = arms_before; slot < arm_log.size(); slot++) begin
      if (arm_log[slot].ch == CH_W'(ch)) begin
        armed = 1'b1;
      end
    end
  end
endtask

function automatic glj_arm_t last_arm(int ch);
  glj_arm_t found;
  found = '0;
  foreach (arm_log[slot]) begin
    if (arm_log[slot].ch == CH_W'(ch)) begin
      found = arm_log[slot];
    end
  end
  return found;
endfunction

function automatic int commands_of(int ch, int from);
  int count;
  count = 0;
  for (int slot = from; slot < acq_model.log.size(); slot++) begin
    if (acq_model.log[slot].ch == CH_W'(ch)) begin
      count++;
    end
  end
  return count;
endfunction

// START_ACQ, or a re-acquisition the DUT started itself, up to the start
// event at s_start. The arm starts the next sample in acquire with the
// pipeline copy at code phase 0.
task automatic acq_start(int ch, ChannelConfig cfg, int unsigned s_start,
                         int automatic_arms_before = -1);
  int arms_before;
  int jumps_before;
  bit automatic_start;
  bit armed;
  glj_arm_t armed_with;

  automatic_start = (automatic_arms_before >= 0);
  arms_before = automatic_start ? automatic_arms_before : arm_log.size();
  jumps_before = jump_log.size();
  if (!automatic_start) begin
    pipe_written[ch] = 0;
    command(ch, CMD_START_ACQ);
    model_gen[ch]++;
    model_state[ch] = ST_ACQUIRE;
  end else begin
    run_interval_n[ch] = reg_interval_n;
  end
  wait_clocks_until_arm(ch, arms_before, armed);
  result.check(armed, $sformatf("channel %0d: acquisition never armed", ch));
  if (!armed) begin
    return;
  end
  armed_with = last_arm(ch);
  result.check(
      armed_with.gen == GEN_W'(model_gen[ch]) && armed_with.run == RUN_ACQ &&
                 armed_with.next_sample,
      $sformatf("channel %0d: acquisition arm %p", ch, armed_with));
  result.check(jump_log.size() == jumps_before, $sformatf(
               "channel %0d: acquisition start asked for a jump", ch));
  result.check(
      pipe_cfg[ch][CFG_POLY_I] == cfg.poly_i && pipe_cfg[ch][CFG_POLY_Q] == cfg.poly_q &&
                 pipe_cfg[ch][CFG_SEED_I] == cfg.seed_i && pipe_cfg[ch][CFG_SEED_Q] == cfg.seed_q &&
                 pipe_cfg[ch][CFG_DEGREE] == cfg.degree && pipe_cfg[ch][CFG_SPACING] == cfg.spacing &&
                 pipe_cfg[ch][CFG_PERIOD] == cfg.period && pipe_cfg[ch][CFG_NCO_FREQ] == cfg.nco_freq,
      $sformatf("channel %0d: acquisition pipeline configuration differs", ch));
  result.check(
      pipe_cfg[ch][CFG_START_CHIP] == 0 && pipe_cfg[ch][CFG_START_OFFSET] == 0 &&
                 pipe_cfg[ch][CFG_START_LFSR_I] == cfg.seed_i &&
                 pipe_cfg[ch][CFG_START_LFSR_Q] == cfg.seed_q,
      $sformatf("channel %0d: acquisition does not start at code phase 0", ch));
  check_run_interval_n(ch, automatic_start ? "re-acquisition" : "START_ACQ");
  check_status(ch, "acquisition armed");
  send_start_event(ch, model_gen[ch], 1'b0, s_start);
  expected.push_back(event_record(ch, model_gen[ch], EV_STARTED, s_start, 0));
endtask

// Waits for the next command of the channel from log slot from on and
// checks it against the configuration and the global registers.
task automatic expect_command(int ch, ChannelConfig cfg, int unsigned s_start, inout int from,
                              input int timeout = 4000);
  int waited;
  int slot;
  glj_acq_cmd_t cmd;
  waited = 0;
  slot   = -1;
  while (slot < 0 && waited < timeout) begin
    for (int index = from; index < acq_model.log.size(); index++) begin
      if (slot < 0 && acq_model.log[index].ch == CH_W'(ch)) begin
        slot = index;
      end
    end
    if (slot < 0) begin
      @(negedge clk);
      #0.5;
      waited++;
    end
  end
  result.check(slot >= 0, $sformatf("channel %0d: no acquisition command", ch));
  if (slot < 0) begin
    return;
  end
  from = slot + 1;
  cmd  = acq_model.log[slot];
  result.check(
      cmd.gen == GEN_W'(model_gen[ch]) && cmd.start_index == s_start &&
                 cmd.window == ACQ_WINDOW_W'(cfg.acq_window) &&
                 cmd.offset == CHIP_W'(cfg.start_chip) && cmd.period == CHIP_W'(cfg.period) &&
                 cmd.degree == DEGREE_W'(cfg.degree) && cmd.poly_i == LFSR_W'(cfg.poly_i) &&
                 cmd.poly_q == LFSR_W'(cfg.poly_q) && cmd.seed_i == LFSR_W'(cfg.seed_i) &&
                 cmd.seed_q == LFSR_W'(cfg.seed_q),
      $sformatf("channel %0d: command %p", ch, cmd));
  result.check(
      cmd.shift == ACQ_SHIFT_W'(capture_shift(acq_setpoint)), $sformatf(
      "setpoint %0d: shift %0d, expected %0d", acq_setpoint, cmd.shift, capture_shift(acq_setpoint)
      ));
  result.check(
      cmd.threshold == ACQ_THRESHOLD_W'(acq_threshold) &&
                 cmd.timeout == ACQ_TIMEOUT_W'(acq_timeout),
      $sformatf("channel %0d: threshold %h timeout %h", ch, cmd.threshold, cmd.timeout));
endtask

// Waits for the model to send a result of the channel.
task automatic wait_result(int ch, int sent_before, output glj_acq_result_t value,
                           output bit found);
  int waited;
  waited = 0;
  found  = 1'b0;
  while (!found && waited < 20000) begin
    for (int slot = sent_before; slot < acq_model.sent.size(); slot++) begin
      if (!found && acq_model.sent[slot].ch == CH_W'(ch)) begin
        value = acq_model.sent[slot];
        found = 1'b1;
      end
    end
    if (!found) begin
      @(negedge clk);
      #0.5;
      waited++;
    end
  end
  result.check(found, $sformatf("channel %0d: no acquisition result", ch));
  repeat (2) @(negedge clk);
endtask

// Handoff from an independent calculation: S = s0 + L_H(W) and
// phi_S = (position + 2 L_H(W)) mod 4P quarter-chips
task automatic expect_handoff(int ch, ChannelConfig cfg, glj_acq_result_t value, int arms_before,
                              int jumps_before, output int unsigned start_index);
  longint unsigned distance;
  longint unsigned quarter;
  int unsigned chip;
  int unsigned frac;
  int unsigned first;
  int unsigned offset;
  longint unsigned state_i;
  longint unsigned state_q;
  bit armed;
  glj_arm_t armed_with;
  glj_jump_req_t request;

  distance    = handoff_distance(cfg.acq_window);
  start_index = value.s0 + 32'(distance);
  quarter     = (longint'(value.peaks[0].position) + 2 * distance) % (4 * longint'(cfg.period));
  chip        = int'(quarter / 4);
  frac        = int'(quarter % 4) * 16384;
  first       = chip + ((frac != 0) ? 1 : 0);
  if (first == cfg.period) begin
    first = 0;
  end
  offset  = (frac == 0) ? 0 : int'(((64'd65536 - frac) * 2 * (64'd1 << 24)) >> 16);
  state_i = chip_state(cfg.seed_i, cfg.poly_i, cfg.degree, first);
  state_q = chip_state(cfg.seed_q, cfg.poly_q, cfg.degree, first);

  wait_clocks_until_arm(ch, arms_before, armed);
  result.check(armed, $sformatf("channel %0d: handoff never armed", ch));
  if (!armed) begin
    return;
  end
  result.check(jump_log.size() == jumps_before + 1, $sformatf(
               "channel %0d: %0d handoff jumps", ch, jump_log.size() - jumps_before));
  if (jump_log.size() > jumps_before) begin
    request = jump_log[jump_log.size()-1];
    result.check(
        request.ch == CH_W'(ch) && request.gen == GEN_W'(model_gen[ch]) &&
                   request.chip == CHIP_W'(first) && request.degree == DEGREE_W'(cfg.degree) &&
                   request.seed_i == LFSR_W'(cfg.seed_i) && request.seed_q == LFSR_W'(cfg.seed_q),
        $sformatf("channel %0d: handoff jump %p, expected chip %0d", ch, request, first));
  end
  result.check(pipe_cfg[ch][CFG_START_CHIP] == first && pipe_cfg[ch][CFG_START_OFFSET] == offset,
               $sformatf(
               "channel %0d: handoff chip %0d offset %h, expected %0d %h (P %0d W %0d pos %0d)",
               ch,
               pipe_cfg[ch][CFG_START_CHIP],
               pipe_cfg[ch][CFG_START_OFFSET],
               first,
               offset,
               cfg.period,
               cfg.acq_window,
               value.peaks[0].position
               ));
  result.check(
      pipe_cfg[ch][CFG_START_LFSR_I] == 32'(state_i) &&
                 pipe_cfg[ch][CFG_START_LFSR_Q] == 32'(state_q),
      $sformatf("channel %0d: handoff LFSR states", ch));
  check_run_interval_n(ch, "handoff");
  armed_with = last_arm(ch);
  result.check(
      armed_with.gen == GEN_W'(model_gen[ch]) && armed_with.run == RUN_TRACK &&
                 !armed_with.next_sample && armed_with.index == start_index,
      $sformatf("channel %0d: handoff arm %p, expected index %h", ch, armed_with, start_index));
  check_status(ch, "handoff armed");
endtask

// One acquisition that detects and hands off, up to pull-in
task automatic acq_detect(int ch, ChannelConfig cfg, int unsigned s_start, int unsigned s0_delta,
                          int unsigned position);
  acq_plan_t plan;
  glj_acq_result_t value;
  bit found;
  int from;
  int sent_before;
  int arms_before;
  int jumps_before;
  int unsigned start_index;
  int unsigned saved_interval_n;

  plan = make_plan(1'b1, 1'b0, $urandom_range(300, 10));
  plan.s0_delta = s0_delta;
  plan.position[0] = position;
  acq_model.plans[ch].push_back(plan);
  from = acq_model.log.size();
  sent_before = acq_model.sent.size();
  acq_start(ch, cfg, s_start);

  // The handoff loads the run's INTERVAL_N again, not the register's
  saved_interval_n = reg_interval_n;
  pipe_cfg[ch][CFG_INTERVAL_N] = '1;
  write_reg(INTERVAL_N, 0);
  expect_command(ch, cfg, s_start, from);
  arms_before  = arm_log.size();
  jumps_before = jump_log.size();
  wait_result(ch, sent_before, value, found);
  if (!found) begin
    write_reg(INTERVAL_N, saved_interval_n);
    return;
  end
  expected.push_back(acq_record(outcome_of(value, 0)));
  model_state[ch] = ST_STARTING;
  expect_handoff(ch, cfg, value, arms_before, jumps_before, start_index);
  write_reg(INTERVAL_N, saved_interval_n);
  send_start_event(ch, model_gen[ch], 1'b0, start_index);
  expected.push_back(event_record(ch, model_gen[ch], EV_STARTED, start_index, 0));
  model_state[ch] = ST_PULLIN;
  check_status(ch, "pull-in after handoff");
endtask

task automatic program_acq_globals(int setpoint, int unsigned threshold, int unsigned timeout,
                                   int retries, bit automatic_reacquire);
  acq_setpoint  = setpoint;
  acq_threshold = threshold;
  acq_timeout   = timeout;
  write_reg(AGC_SETPOINT, 32'(setpoint) & 32'hFFFF);
  write_reg(ACQ_THRESHOLD, threshold);
  write_reg(ACQ_TIMEOUT, timeout);
  write_reg(ACQ_CFG, retries | (int'(automatic_reacquire) << 8));
endtask

function automatic ChannelConfig code_config(int code_degree, int period, int window,
                                             int start_chip);
  ChannelConfig cfg;
  cfg = new();
  void'(cfg.randomize() with {degree == code_degree;});
  cfg.period     = period;
  cfg.acq_window = window;
  cfg.start_chip = start_chip;
  return cfg;
endfunction

// ==========================================================================
// Acquisition phases
// ==========================================================================

// Handoff arithmetic over short codes, the window wrap, the largest L_H,
// the index wrap and the capture shift at its setpoint boundaries
task automatic phase_acq_handoff();
  int setpoints[] = '{4818, 963, 964, 4816, 4817, 6357, 6358, 32767, -100, 577, 578, 0};
  int unsigned data;

  write_reg(IRQ_STATUS, 32'hFF);
  for (int trial = 0; trial < 12; trial++) begin
    ChannelConfig cfg;
    int ch;
    int unsigned s_start;
    int unsigned s0_delta;
    int unsigned position;
    ch       = trial % NUM_CHANNELS;
    s_start  = $urandom();
    s0_delta = $urandom_range(20000);
    case (trial)
      0: begin
        cfg      = code_config(7, 127, 127, 100);
        position = 4 * 127 - 1;
      end
      1: begin
        cfg      = code_config(7, 127, 1, 126);
        position = 0;
      end
      2: begin
        cfg      = code_config(25, 32'h01FF_FFFF, 4096, 32'h01FF_FF00);
        position = $urandom_range(4 * 32'h01FF_FFFF - 1);
      end
      3: begin
        cfg      = code_config(9, 300, 300, 299);
        s_start  = 32'hFFFF_F000;
        s0_delta = 32'h0000_0FF0;
        position = 1199;
      end
      4: begin
        cfg      = code_config(8, 256, 256, 0);
        position = 4 * 256 - 2;
      end
      5: begin
        cfg      = code_config(3, 2, 2, 1);
        position = 7;
      end
      6: begin
        cfg      = code_config(12, 4095, 4095, 4000);
        position = 4 * 4095 - 3;
      end
      default: begin
        cfg = new();
        void'(cfg.randomize());
        position = $urandom_range(4 * cfg.period - 1);
      end
    endcase
    program_acq_globals(setpoints[trial], $urandom_range(16'hFFFF), $urandom_range(16'hFFFF), 2,
                        1'b0);
    program_channel(ch, cfg);

    // Clamp reports of the run in acquire and while the handoff starts are
    // dropped, although the run keeps its generation into pull-in
    fork
      acq_detect(ch, cfg, s_start, s0_delta, position);
      begin
        wait (model_state[ch] == ST_ACQUIRE);
        send_clamp(ch, model_gen[ch]);
        wait (model_state[ch] == ST_STARTING);
        repeat (4) @(negedge clk);
        send_clamp(ch, model_gen[ch]);
      end
    join
    if (trial == 0) begin
      read_reg(IRQ_RAW, data);
      result.check(data[IRQ_BIT_ACQ_DONE], "acquisition-done cause not raised");
    end
    if (trial % 2 == 1) begin
      send_clamp(ch, model_gen[ch]);
    end
    stop_channel(ch);
    drain_records($sformatf("handoff trial %0d", trial));
  end
  program_acq_globals(4818, 32'h2940, 32'hFFFF, 2, 1'b0);
endtask

// Misses and aborts retry with the same start index and then lose the
// channel. With AUTO_REACQUIRE a loss starts a new acquisition.
task automatic phase_acq_retry();
  ChannelConfig cfg;
  int ch;
  int from;
  int sent_before;
  int stops_before;
  int unsigned s_start;
  int unsigned data;
  int arms_before;
  glj_acq_result_t value;
  bit found;

  ch  = (NUM_CHANNELS > 3) ? 3 : 0;
  cfg = new();
  void'(cfg.randomize());
  program_channel(ch, cfg);
  program_acq_globals(4818, 32'h2940, 32'h0100, 2, 1'b0);
  write_reg(IRQ_STATUS, 32'hFF);

  acq_model.plans[ch].push_back(make_plan(1'b0, 1'b0, 40));
  acq_model.plans[ch].push_back(make_plan(1'b0, 1'b1, 60));
  acq_model.plans[ch].push_back(make_plan(1'b0, 1'b0, 30));
  s_start = $urandom();
  from = acq_model.log.size();
  acq_start(ch, cfg, s_start);
  for (int attempt = 0; attempt < 3; attempt++) begin
    sent_before  = acq_model.sent.size();
    stops_before = stop_log.size();
    expect_command(ch, cfg, s_start, from);
    wait_result(ch, sent_before, value, found);
    if (!found) begin
      return;
    end
    expected.push_back(acq_record(outcome_of(value, attempt)));
    if (attempt == 1) begin
      read_reg(IRQ_RAW, data);
      result.check(data[IRQ_BIT_ABORTED] && !data[IRQ_BIT_ACQ_FAILED],
                   "capture-aborted cause not raised alone");
    end
    if (attempt < 2) begin
      check_status(ch, $sformatf("retry %0d", attempt));
    end
  end
  model_gen[ch]++;
  model_state[ch] = ST_LOST;
  repeat (NUM_CHANNELS + 4) @(negedge clk);
  check_status(ch, "lost after retries");
  read_reg(IRQ_RAW, data);
  result.check(data[IRQ_BIT_ACQ_FAILED], "acquisition-failed cause not raised");
  result.check(
      stop_log.size() > stops_before && stop_log[stop_log.size()-1].ch == CH_W'(ch) &&
                 stop_log[stop_log.size()-1].gen == GEN_W'(model_gen[ch]),
      $sformatf("channel %0d: no stop on acquisition failure", ch));
  repeat (200) @(negedge clk);
  result.check(commands_of(ch, from) == 0, $sformatf("channel %0d: command after loss", ch));
  drain_records("retries");

  // Automatic re-acquisition after a failed acquisition and after a lock
  // loss in pull-in
  program_acq_globals(4818, 32'h2940, 32'h0100, 0, 1'b1);
  acq_model.plans[ch].push_back(make_plan(1'b0, 1'b0, 40));
  s_start = $urandom();
  sent_before = acq_model.sent.size();
  from = acq_model.log.size();
  acq_start(ch, cfg, s_start);
  expect_command(ch, cfg, s_start, from);
  arms_before = arm_log.size();
  wait_result(ch, sent_before, value, found);
  expected.push_back(acq_record(outcome_of(value, 0)));
  model_gen[ch] += 2;
  model_state[ch] = ST_ACQUIRE;
  s_start = $urandom();
  acq_start(ch, cfg, s_start, arms_before);
  write_reg(ACQ_CFG, 0);
  expect_command(ch, cfg, s_start, from);
  wait_result(ch, acq_model.sent.size(), value, found);
  expected.push_back(acq_record(outcome_of(value, 0)));
  model_gen[ch]++;
  model_state[ch] = ST_LOST;
  repeat (NUM_CHANNELS + 4) @(negedge clk);
  check_status(ch, "lost with automatic re-acquisition off");
  drain_records("automatic re-acquisition");

  write_reg(ACQ_CFG, 32'h100);
  acq_detect(ch, cfg, $urandom(), $urandom_range(9000), $urandom_range(4 * cfg.period - 1));
  write_reg(LOCK_CFG, 32'h0002_FF40);
  for (int segment = 0; segment < 2; segment++) begin
    send_lock(ch, model_gen[ch], segment, 3);
  end
  send_clamp(ch, model_gen[ch]);
  arms_before = arm_log.size();
  acq_model.plans[ch].push_back(make_plan(1'b0, 1'b0, 400));
  send_lock(ch, model_gen[ch], 2, 3);
  expected.push_back(lost_record(ch, model_gen[ch], 2));
  model_gen[ch] += 2;
  model_state[ch] = ST_ACQUIRE;
  s_start = $urandom();
  from = acq_model.log.size();
  acq_start(ch, cfg, s_start, arms_before);
  write_reg(LOCK_CFG, 32'h0400_2040);

  // A configuration that is no longer valid leaves the next loss in lost
  write_reg(INTERVAL_N, 0);
  expect_command(ch, cfg, s_start, from);
  arms_before = arm_log.size();
  wait_result(ch, acq_model.sent.size(), value, found);
  expected.push_back(acq_record(outcome_of(value, 0)));
  model_gen[ch]++;
  model_state[ch] = ST_LOST;
  repeat (NUM_CHANNELS + 20) @(negedge clk);
  result.check(arm_log.size() == arms_before, "re-acquisition with an invalid configuration");
  check_status(ch, "lost with an invalid configuration");
  write_reg(INTERVAL_N, 150);
  write_reg(ACQ_CFG, 2);
  repeat (20) @(negedge clk);
  check_status(ch, "lost after the configuration is repaired");
  stop_channel(ch);
  drain_records("re-acquisition after lock loss");
endtask

// Channels are served in the order their acquisitions start, and a retry
// joins the tail.
task automatic phase_acq_queue();
  ChannelConfig cfg[NUM_CHANNELS];
  int order[$];
  int count;
  int from;
  int sent_before;
  int unsigned s_start[NUM_CHANNELS];

  count = (NUM_CHANNELS < 6) ? NUM_CHANNELS : 6;
  program_acq_globals(4818, 32'h2940, 32'h0100, 1, 1'b0);
  for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
    order.push_back(ch);
  end
  order.shuffle();
  order = order[0:count-1];
  foreach (order[slot]) begin
    int ch;
    ch = order[slot];
    cfg[ch] = new();
    void'(cfg[ch].randomize());
    program_channel(ch, cfg[ch]);
    acq_model.plans[ch].push_back(make_plan(1'b0, 1'b0, 1500));
    acq_model.plans[ch].push_back(make_plan(1'b0, 1'b0, 100));
  end
  from = acq_model.log.size();
  sent_before = acq_model.sent.size();
  acq_model.ready_percent = 60;
  foreach (order[slot]) begin
    s_start[order[slot]] = $urandom();
    acq_start(order[slot], cfg[order[slot]], s_start[order[slot]]);
  end
  for (int round = 0; round < 2; round++) begin
    foreach (order[slot]) begin
      int ch;
      int expected_slot;
      ch = order[slot];
      expected_slot = from + round * count + slot;
      expect_command(ch, cfg[ch], s_start[ch], expected_slot, 20000);
      result.check(expected_slot == from + round * count + slot + 1, $sformatf(
                   "queue: round %0d command of channel %0d at %0d, expected %0d",
                   round,
                   ch,
                   expected_slot - 1,
                   from + round * count + slot
                   ));
    end
  end
  repeat (400) @(negedge clk);
  for (int slot = sent_before; slot < acq_model.sent.size(); slot++) begin
    int attempt;
    attempt = (slot - sent_before) / count;
    expected.push_back(acq_record(outcome_of(acq_model.sent[slot], attempt)));
  end
  result.check(acq_model.sent.size() == sent_before + 2 * count, $sformatf(
               "queue: %0d results for %0d channels", acq_model.sent.size() - sent_before, count));
  foreach (order[slot]) begin
    model_gen[order[slot]]++;
    model_state[order[slot]] = ST_LOST;
    check_status(order[slot], "lost after the queue");
  end
  acq_model.ready_percent = 100;
  drain_records("acquisition queue");
  program_acq_globals(4818, 32'h2940, 32'hFFFF, 2, 1'b0);
endtask

// STOP of a queued channel, of a channel under capture and of one whose
// result is on its way, and STOP during the handoff arithmetic
task automatic phase_acq_stop();
  ChannelConfig cfg_a;
  ChannelConfig cfg_b;
  int ch_a;
  int ch_b;
  int from;
  int sent_before;
  int aborted_before;
  int arms_before;
  int unsigned s_a;
  int unsigned s_b;
  int unsigned data;
  glj_acq_result_t stale;

  ch_a  = 1 % NUM_CHANNELS;
  ch_b  = 2 % NUM_CHANNELS;
  cfg_a = new();
  cfg_b = new();
  void'(cfg_a.randomize());
  void'(cfg_b.randomize());
  program_channel(ch_a, cfg_a);
  program_channel(ch_b, cfg_b);
  program_acq_globals(4818, 32'h2940, 32'h0100, 0, 1'b0);
  write_reg(IRQ_STATUS, 32'hFF);

  // Queued behind a search: the command never leaves
  acq_model.plans[ch_a].push_back(make_plan(1'b0, 1'b0, 600));
  from = acq_model.log.size();
  sent_before = acq_model.sent.size();
  s_a = $urandom();
  s_b = $urandom();
  acq_start(ch_a, cfg_a, s_a);
  expect_command(ch_a, cfg_a, s_a, from);
  acq_start(ch_b, cfg_b, s_b);
  stop_channel(ch_b);
  begin
    glj_acq_result_t value;
    bit found;
    wait_result(ch_a, sent_before, value, found);
    expected.push_back(acq_record(outcome_of(value, 0)));
  end
  model_gen[ch_a]++;
  model_state[ch_a] = ST_LOST;
  repeat (300) @(negedge clk);
  result.check(commands_of(ch_b, from) == 0, "stop while queued: command still sent");
  drain_records("stop while queued");

  // Under capture: the model sees the STOP and aborts, and the next
  // queued channel is served
  acq_model.plans[ch_a].push_back(make_plan(1'b0, 1'b0, 3000));
  acq_model.plans[ch_b].push_back(make_plan(1'b0, 1'b0, 50));
  from = acq_model.log.size();
  sent_before = acq_model.sent.size();
  aborted_before = acq_model.aborted.size();
  acq_start(ch_a, cfg_a, s_a);
  expect_command(ch_a, cfg_a, s_a, from);
  acq_start(ch_b, cfg_b, s_b);
  stop_channel(ch_a);
  result.check(
      acq_model.aborted.size() == aborted_before + 1 &&
                 acq_model.aborted[acq_model.aborted.size()-1] == ch_a,
      "stop under capture did not reach the acquisition engine");
  expect_command(ch_b, cfg_b, s_b, from);
  begin
    glj_acq_result_t value;
    bit found;
    wait_result(ch_b, sent_before, value, found);
    expected.push_back(acq_record(outcome_of(value, 0)));
  end
  model_gen[ch_b]++;
  model_state[ch_b] = ST_LOST;
  drain_records("stop under capture");

  // In search: a result that crosses the STOP is dropped
  acq_model.plans[ch_a].push_back(make_plan(1'b1, 1'b0, 100000));
  from = acq_model.log.size();
  acq_start(ch_a, cfg_a, s_a);
  expect_command(ch_a, cfg_a, s_a, from);
  stale = acq_model.make_result(acq_model.current, acq_model.plan);
  stop_channel(ch_a);
  arms_before = arm_log.size();
  acq_model.inject.push_back(stale);
  repeat (200) @(negedge clk);
  check_status(ch_a, "stale result after stop");
  result.check(arm_log.size() == arms_before, "stale result armed a handoff");
  read_reg(IRQ_RAW, data);
  result.check(!data[IRQ_BIT_ACQ_DONE], "stale result raised acquisition done");
  drain_records("stop in search");

  // STOP while the handoff is being computed or offered
  for (int wait_clocks = 0; wait_clocks < 40; wait_clocks += 13) begin
    acq_model.plans[ch_a].push_back(make_plan(1'b1, 1'b0, 30));
    from = acq_model.log.size();
    sent_before = acq_model.sent.size();
    acq_start(ch_a, cfg_a, s_a);
    expect_command(ch_a, cfg_a, s_a, from);
    begin
      int waited;
      waited = 0;
      while (acq_model.sent.size() == sent_before && waited < 1000) begin
        @(negedge clk);
        waited++;
      end
    end
    expected.push_back(acq_record(outcome_of(acq_model.sent[acq_model.sent.size()-1], 0)));
    repeat (wait_clocks) @(negedge clk);
    arms_before = arm_log.size();
    model_state[ch_a] = ST_STARTING;
    stop_channel(ch_a);
    repeat (300) @(negedge clk);
    foreach (arm_log[slot]) begin
      if (slot >= arms_before) begin
        result.check(arm_log[slot].ch != CH_W'(ch_a), $sformatf(
                     "handoff armed %0d clocks into a stopped handoff", wait_clocks));
      end
    end
    drain_records($sformatf("stop %0d clocks into the handoff", wait_clocks));
  end
  program_acq_globals(4818, 32'h2940, 32'hFFFF, 2, 1'b0);
endtask

// STOP completing one, two and three clocks after the started event of a
// START_ACQ. The started record may still be in the block when the STOP
// arrives and then be dropped by its generation (interface section 5.4), so
// it is optional, but nothing of the run follows the stopped record. The
// channel is idle, and any search it was given ends with the STOP. A later
// START_ACQ of the channel is searched as usual.
task automatic phase_acq_stop_after_start();
  ChannelConfig cfg;
  int ch;
  int from;
  int sent_before;
  int aborted_before;
  int aborted_now;
  int commands;
  int arms_before;
  int started_seen;
  bit armed;
  int unsigned s_start;
  int unsigned data;
  record_t started;

  ch = 3 % NUM_CHANNELS;
  started_seen = 0;
  cfg = new();
  void'(cfg.randomize());
  program_channel(ch, cfg);
  program_acq_globals(4818, 32'h2940, 32'hFFFF, 0, 1'b0);
  write_reg(IRQ_STATUS, 32'hFF);

  for (int distance = 1; distance <= 3; distance++) begin
    acq_model.plans[ch].push_back(make_plan(1'b1, 1'b0, 40));
    from = acq_model.log.size();
    sent_before = acq_model.sent.size();
    aborted_before = acq_model.aborted.size();
    arms_before = arm_log.size();
    s_start = $urandom();
    pipe_written[ch] = 0;
    command(ch, CMD_START_ACQ);
    model_gen[ch]++;
    model_state[ch] = ST_ACQUIRE;
    wait_clocks_until_arm(ch, arms_before, armed);
    result.check(armed, $sformatf("stop %0d after start: never armed", distance));
    started = event_record(ch, model_gen[ch], EV_STARTED, s_start, 0);

    // The event is sampled on the first edge after the fork, and a STOP
    // whose setup is on that edge completes on the next.
    fork
      send_start_event(ch, model_gen[ch], 1'b0, s_start);
      begin
        repeat (distance - 1) @(negedge clk);
        stop_channel(ch);
      end
    join

    repeat (200) @(negedge clk);
    aborted_now = 0;
    for (int slot = aborted_before; slot < acq_model.aborted.size(); slot++) begin
      if (acq_model.aborted[slot] == ch) begin
        aborted_now++;
      end
    end
    commands = commands_of(ch, from);
    result.check(
        commands == aborted_now, $sformatf(
        "stop %0d after start: %0d commands, %0d ended by the STOP", distance, commands, aborted_now
        ));
    result.check(acq_model.sent.size() == sent_before, $sformatf(
                 "stop %0d after start: search result of a stopped channel", distance));
    result.check(arm_log.size() == arms_before + 1, $sformatf(
                 "stop %0d after start: handoff armed", distance));
    check_status(ch, $sformatf("stop %0d after start", distance));
    if (received.size() != 0 && received[0].ch == ch && received[0].words == 1 &&
        received[0].word[0] == started.word[0]) begin
      void'(received.pop_front());
      started_seen++;
    end
    drain_records($sformatf("stop %0d after start", distance));
    acq_model.plans[ch].delete();

    // The channel starts again and reaches the engine
    acq_model.plans[ch].push_back(make_plan(1'b0, 1'b0, 100000));
    from = acq_model.log.size();
    s_start = $urandom();
    acq_start(ch, cfg, s_start);
    expect_command(ch, cfg, s_start, from);
    stop_channel(ch);
    drain_records($sformatf("restart after stop %0d after start", distance));
  end
  read_reg(IRQ_RAW, data);
  result.check(data[7:5] == 0, $sformatf("stops after start raised causes %h", data));
  $display("stops after a started event: %0d of 3 started records kept", started_seen);
  program_acq_globals(4818, 32'h2940, 32'hFFFF, 2, 1'b0);
endtask

// Sixteen quick restarts wrap the generation, and no stale result of an
// earlier run passes, whatever its generation. Another channel holds the
// engine, so each run waits in the queue, and a stale result that carries
// the current generation must still be dropped.
task automatic phase_acq_restarts();
  ChannelConfig cfg;
  ChannelConfig holder_cfg;
  int ch;
  int holder;
  int from;
  int unsigned data;
  int arms_before;
  int unsigned s_start;
  glj_acq_result_t stale;

  ch = NUM_CHANNELS - 1;
  holder = 0;
  cfg = new();
  holder_cfg = new();
  void'(cfg.randomize());
  void'(holder_cfg.randomize());
  program_channel(ch, cfg);
  program_channel(holder, holder_cfg);
  program_acq_globals(4818, 32'h2940, 32'hFFFF, 0, 1'b0);
  write_reg(IRQ_STATUS, 32'hFF);

  acq_model.plans[holder].push_back(make_plan(1'b1, 1'b0, 1000000));
  from = acq_model.log.size();
  s_start = $urandom();
  acq_start(holder, holder_cfg, s_start);
  expect_command(holder, holder_cfg, s_start, from);
  stale = acq_model.make_result(acq_model.current, acq_model.plan);
  stale.ch = CH_W'(ch);
  stale.detected = 1'b1;

  for (int restart = 0; restart < 16; restart++) begin
    acq_start(ch, cfg, $urandom());
    arms_before = arm_log.size();
    stale.gen   = GEN_W'(model_gen[ch]);
    acq_model.inject.push_back(stale);
    repeat (20) @(negedge clk);
    check_status(ch, $sformatf("restart %0d, queued", restart));
    stop_channel(ch);
    acq_model.inject.push_back(stale);
    stale.gen = GEN_W'(model_gen[ch] + 1);
    acq_model.inject.push_back(stale);
    repeat (20) @(negedge clk);
    result.check(arm_log.size() == arms_before, $sformatf(
                 "restart %0d: stale result armed a handoff", restart));
    check_status(ch, $sformatf("restart %0d, stopped", restart));
  end
  result.check(commands_of(ch, from) == 0, "restarts: command while the engine was held");
  read_reg(IRQ_RAW, data);
  result.check(data[7:5] == 0, $sformatf("stale results raised causes %h", data));
  stop_channel(holder);
  drain_records("sixteen restarts");

  acq_detect(ch, cfg, $urandom(), $urandom_range(9000), $urandom_range(4 * cfg.period - 1));
  stop_channel(ch);
  drain_records("acquisition after restarts");
  program_acq_globals(4818, 32'h2940, 32'hFFFF, 2, 1'b0);
endtask

// A refused handoff returns the channel to idle and stops it at the head.
task automatic phase_acq_refused_handoff();
  ChannelConfig cfg;
  acq_plan_t plan;
  glj_acq_result_t value;
  bit found;
  int ch;
  int from;
  int sent_before;
  int arms_before;
  int jumps_before;
  int stops_before;
  int unsigned s_start;
  int unsigned start_index;

  ch  = 0;
  cfg = new();
  void'(cfg.randomize());
  program_channel(ch, cfg);
  plan = make_plan(1'b1, 1'b0, 50);
  plan.position[0] = $urandom_range(4 * cfg.period - 1);
  acq_model.plans[ch].push_back(plan);
  from = acq_model.log.size();
  sent_before = acq_model.sent.size();
  s_start = $urandom();
  acq_start(ch, cfg, s_start);
  expect_command(ch, cfg, s_start, from);
  arms_before  = arm_log.size();
  jumps_before = jump_log.size();
  wait_result(ch, sent_before, value, found);
  expected.push_back(acq_record(outcome_of(value, 0)));
  model_state[ch] = ST_STARTING;
  expect_handoff(ch, cfg, value, arms_before, jumps_before, start_index);
  stops_before = stop_log.size();
  send_start_event(ch, model_gen[ch], 1'b1, start_index);
  expected.push_back(event_record(ch, model_gen[ch], EV_REFUSED, start_index, 0));
  model_state[ch] = ST_IDLE;
  repeat (NUM_CHANNELS + 4) @(negedge clk);
  check_status(ch, "refused handoff");
  result.check(
      stop_log.size() == stops_before + 1 && stop_log[stop_log.size()-1].ch == CH_W'(ch) &&
                 stop_log[stop_log.size()-1].gen == GEN_W'(model_gen[ch]),
      "refused handoff: channel not stopped at the head");
  drain_records("refused handoff");
endtask
