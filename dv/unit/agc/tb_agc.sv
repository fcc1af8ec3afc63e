// ============================================================================
// tb_agc.sv
// Power, loop and gain-word test of glj_agc
// ============================================================================

module tb_agc;

  import glj_pkg::*;
  import glj_tb_pkg::*;

  localparam int NUM_CHANNELS = 32;
  localparam int INTEGRATOR_W = 18;
  localparam int SAMPLE_MAX = 32767;
  localparam int SAMPLE_MIN = -32768;
  localparam int GAIN_INDEX_MOD = 1 << GAIN_INDEX_W;
  localparam int GAIN_INDEX_HALF = GAIN_INDEX_MOD / 2;
  localparam int RESET_CYCLES = 3;
  localparam int DRAIN_CYCLES = 400;
  localparam int MAX_TRIAL_CYCLES = 200000;

  // Clocks from a block's last sample at i_head to its word (or, for the
  // first sample of a run, its clear) at the pending-word stage
  localparam int EVENT_LATENCY = 13;

  localparam real DB_PER_LOG2 = 192.65919722494796;

  // Blocks whose exact level lies this close to a rounding boundary get
  // their last sample nudged, so one rounded level is expected.
  localparam real ROUNDING_MARGIN = 0.05;

  // Settling after a 30 dB step: 500 us at 7.68 Msps, 0.25 dB
  localparam int SETTLE_SAMPLES = 3840;
  localparam int SETTLE_TOLERANCE = 16;
  localparam real STEP_DB = 30.0;
  localparam int STEP_BLOCKS = 12;
  localparam int STEP_MIN_SAMPLES = 4096;
  localparam int SETTLED_BLOCKS = 16;
  localparam int MIN_SETTLED_BLOCKS = 3;

  // Errors beyond this take a full correction and restart the block
  localparam int STEP_LIMIT = 128;

  // An attack adds 192 S / L for S full-scale components in the block
  localparam longint CLIP_SCALE = 192;

  // Loop trials: block length, KP, KI and how settling is judged. The fixed
  // settings are the recommended gains of their block lengths, and random
  // settings are checked word by word alone.
  typedef enum int {
    SETTLE_IN_TIME,
    SETTLE_BY_END,
    SETTLE_NOT_CHECKED
  } settle_rule_e;

  localparam int LOOP_SETTINGS = 3;
  localparam int LOOP_BLOCK_LOG2[LOOP_SETTINGS] = '{8, 10, 9};
  localparam int LOOP_KP[LOOP_SETTINGS] = '{96, 256, 192};
  localparam int LOOP_KI[LOOP_SETTINGS] = '{0, 0, 0};
  localparam settle_rule_e LOOP_RULE[LOOP_SETTINGS] = '{
      SETTLE_IN_TIME,
      SETTLE_IN_TIME,
      SETTLE_IN_TIME
  };

  typedef enum int {
    MODE_RANDOM,
    MODE_BACKPRESSURE,
    MODE_LOOP,
    MODE_SAME_CHANNEL,
    MODE_ORDER,
    MODE_INTEGRATOR
  } mode_e;

  logic                          clk;
  logic                          rst_n;
  glj_head_t                     head;
  glj_agc_cfg_t                  agc_cfg;
  logic            [INDEX_W-1:0] index_next    [NUM_CHANNELS];
  logic                          gain_tvalid;
  logic                          gain_tready;
  logic            [       31:0] gain_tdata;
  logic            [   CH_W-1:0] gain_tuser;
  glj_gain_wr_t                  gain_wr;
  logic            [COUNT_W-1:0] late_count    [NUM_CHANNELS];
  logic            [COUNT_W-1:0] replaced_count[NUM_CHANNELS];
  logic                          late_event;
  logic                          sat_event;
  glj_gain_taken_t               gain_taken;
  logic signed     [ GAIN_W-1:0] gain          [NUM_CHANNELS];

  // Loop gain as a reader of the block-end writes sees it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        gain[ch] <= '0;
      end
    end else if (gain_wr.valid) begin
      gain[gain_wr.ch] <= gain_wr.gain;
    end
  end

  glj_agc #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_head            (head),
      .i_agc_cfg         (agc_cfg),
      .i_index           (index_next),
      .m_axis_gain_tvalid(gain_tvalid),
      .m_axis_gain_tready(gain_tready),
      .m_axis_gain_tdata (gain_tdata),
      .m_axis_gain_tuser (gain_tuser),
      .o_gain_wr         (gain_wr),
      .o_late_count      (late_count),
      .o_replaced_count  (replaced_count),
      .o_late_event      (late_event),
      .o_sat_event       (sat_event),
      .o_gain_taken      (gain_taken)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Gain stream protocol
  // ==========================================================================

  int unsigned axi_violations;

  a_gain_tdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gain_tvalid && !gain_tready) |=> (gain_tvalid && $stable(
      gain_tdata
  ) && $stable(
      gain_tuser
  )))
  else axi_violations++;

  // ==========================================================================
  // Trial settings
  // ==========================================================================

  class AgcTrial;
    int               mode;
    rand int unsigned block_log2;
    rand int unsigned kp;
    rand int unsigned ki;
    rand int          setpoint;
    rand int unsigned sat_limit;
    rand int          attack_step;
    rand int          gain_min;
    rand int          gain_max;
    rand int unsigned channel_span;
    rand int unsigned idle_percent;
    rand int unsigned run_percent;
    rand int unsigned toggle_per_mille;
    rand int unsigned ready_percent;
    rand int unsigned stall_per_mille;
    rand int unsigned stall_cycles;
    rand int unsigned sat_per_mille;
    rand int unsigned blocks_per_channel;
    rand bit          reset_at_end;

    // Every field takes its range from exactly one branch, because the
    // solver does not retry a dist choice that another constraint rules out.
    constraint c_loop_settings {
      if (mode == MODE_LOOP) {
        block_log2 inside {[8 : 10]};
        kp inside {[64 : 256]};
        ki inside {[0 : 1024]};
        setpoint == 4818;
        sat_limit == 16;
        attack_step == 192;
        gain_min == -32768;
        gain_max == 32767;
      } else {
        if (mode == MODE_BACKPRESSURE) {
          block_log2 inside {[8 : 10]};
        } else {
          block_log2 dist {
            [ 7 : 10] :/ 90,
            [ 0 :  6] :/ 5,
            [11 : 15] :/ 5
          };
        }
        kp dist {
          256 := 4,
          [1 : 512] :/ 4,
          [0 : 65535] :/ 2
        };
        ki dist {
          0 := 4,
          [1 : 4096] :/ 4,
          [0 : 65535] :/ 2
        };
        setpoint dist {
          4818 := 3,
          [-2000 : 7000] :/ 7
        };
        sat_limit dist {
          16 := 3,
          [0 : 300] :/ 7
        };
        attack_step dist {
          192 := 3,
          [0 : 1000] :/ 6,
          [-100 : -1] :/ 1
        };
        gain_min dist {
          -32768 := 1,
          [-32768 : 0] :/ 1
        };
        gain_max dist {
          32767 := 1,
          [0 : 32767] :/ 1
        };
      }
    }

    constraint c_traffic {
      if (mode != MODE_SAME_CHANNEL) {blocks_per_channel inside {[6 : 16]};}
      if (mode == MODE_BACKPRESSURE) {
        channel_span inside {[1 : 8]};
        idle_percent inside {[0 : 30]};
        run_percent inside {[0 : 95]};
        toggle_per_mille == 0;
        ready_percent inside {[5 : 60]};
        stall_per_mille inside {[1 : 3]};
        stall_cycles inside {[500 : 12000]};
        sat_per_mille inside {[0 : 20]};
        reset_at_end == 1'b0;
      } else
      if (mode == MODE_LOOP) {
        channel_span inside {[2 : 6]};
        idle_percent inside {[0 : 10]};
        run_percent inside {[0 : 50]};
        toggle_per_mille == 0;
        ready_percent inside {[70 : 100]};
        stall_per_mille == 0;
        stall_cycles == 0;
        sat_per_mille == 0;
        reset_at_end == 1'b0;
      } else
      if (mode == MODE_SAME_CHANNEL) {
        blocks_per_channel inside {[40 : 80]};
        channel_span dist {
          1 := 1,
          [2 : 3] :/ 1
        };
        idle_percent == 0;
        run_percent dist {
          100 := 1,
          [90 : 99] :/ 1
        };
        toggle_per_mille == 0;
        ready_percent inside {[50 : 100]};
        stall_per_mille inside {[0 : 2]};
        stall_cycles inside {[100 : 3000]};
        sat_per_mille inside {[0 : 20]};
        reset_at_end == 1'b0;
      } else {
        channel_span inside {[1 : NUM_CHANNELS]};
        idle_percent inside {[0 : 30]};
        run_percent inside {[0 : 95]};
        toggle_per_mille inside {[0 : 3]};
        ready_percent inside {[5 : 100]};
        stall_per_mille inside {[0 : 3]};
        stall_cycles inside {[100 : 8000]};
        sat_per_mille inside {[0 : 20]};
        reset_at_end dist {
          1'b0 := 4,
          1'b1 := 1
        };
      }
    }
  endclass

  // ==========================================================================
  // Channel sources and the channelizer
  // ==========================================================================

  typedef struct {
    logic [INDEX_W-1:0] index;
    int                 gain;
  } gain_change_t;

  real                        source_rms     [NUM_CHANNELS];
  bit                         source_constant[NUM_CHANNELS];
  longint                     step_index     [NUM_CHANNELS];
  bit                         step_pending   [NUM_CHANNELS];
  bit                         step_done      [NUM_CHANNELS];
  bit                         step_up        [NUM_CHANNELS];
  int                         applied_gain   [NUM_CHANNELS];
  gain_change_t               gain_changes   [NUM_CHANNELS] [$];
  logic         [INDEX_W-1:0] sample_index   [NUM_CHANNELS];
  bit                         enable         [NUM_CHANNELS];

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int saturate_sample(real value);
    if (value >= real'(SAMPLE_MAX)) return SAMPLE_MAX;
    if (value <= real'(SAMPLE_MIN)) return SAMPLE_MIN;
    return int'($floor(value + 0.5));
  endfunction

  // The channelizer applies a word from index A when A is at most 256 ahead
  // of the channel, otherwise at once.
  function automatic void accept_word(int ch, logic [GAIN_INDEX_W-1:0] apply_index, int gain_value);
    gain_change_t change;
    logic [GAIN_INDEX_W-1:0] ahead;
    ahead = apply_index - GAIN_INDEX_W'(sample_index[ch]);
    change.gain = gain_value;
    change.index = sample_index[ch];
    if (int'(ahead) <= GAIN_LEAD) begin
      change.index = sample_index[ch] + INDEX_W'(ahead);
    end
    gain_changes[ch].push_back(change);
  endfunction

  function automatic void apply_gain_changes(int ch);
    logic [INDEX_W-1:0] distance;
    for (int item = 0; item < gain_changes[ch].size(); item++) begin
      distance = sample_index[ch] - gain_changes[ch][item].index;
      if (!distance[INDEX_W-1]) begin
        applied_gain[ch] = gain_changes[ch][item].gain;
        gain_changes[ch].delete(item);
        item--;
      end
    end
  endfunction

  function automatic glj_sample_t make_sample(int ch);
    glj_sample_t sample;
    real amplitude;
    apply_gain_changes(ch);
    if (step_pending[ch] && (longint'(sample_index[ch]) >= step_index[ch])) begin
      step_pending[ch] = 1'b0;
      step_done[ch] = 1'b1;
      source_rms[ch] = source_rms[ch] * $pow(10.0, (step_up[ch] ? STEP_DB : -STEP_DB) / 20.0);
    end
    amplitude = source_rms[ch] * $pow(10.0, real'(applied_gain[ch]) / 1280.0);
    if (source_constant[ch]) begin
      sample.i = SAMPLE_W'(saturate_sample((($urandom_range(1) == 0) ? 1.0 : -1.0) * amplitude));
      sample.q = SAMPLE_W'(saturate_sample((($urandom_range(1) == 0) ? 1.0 : -1.0) * amplitude));
    end else begin
      sample.i = SAMPLE_W'(saturate_sample(amplitude * gaussian()));
      sample.q = SAMPLE_W'(saturate_sample(amplitude * gaussian()));
    end
    if ($urandom_range(999) < trial.sat_per_mille) begin
      sample.i = ($urandom_range(1) == 0) ? SAMPLE_W'(SAMPLE_MAX) : SAMPLE_W'(SAMPLE_MIN);
    end
    return sample;
  endfunction

  // New block, new level, in open-loop modes
  function automatic void new_block_level(int ch);
    if ((trial.mode == MODE_LOOP) || (trial.mode == MODE_ORDER) ||
        (trial.mode == MODE_INTEGRATOR)) begin
      return;
    end
    source_constant[ch] = ($urandom_range(3) == 0);
    source_rms[ch] = $pow(2.0, real'($urandom_range(1700)) / 100.0) - 1.0;
  endfunction

  // ==========================================================================
  // AGC model
  // ==========================================================================

  typedef struct {
    int              gain;
    int              apply_index;
    longint unsigned formed;
    bit              delivered;
    bit              replaced;
  } word_t;

  typedef struct {
    longint start_index;
    real    level;
    bit     after_step;
    longint since_step;
  } block_t;

  // Gain write of a block end or of a run start, on its clock
  typedef struct {
    longint unsigned cycle;
    int              ch;
    int              gain;
    bit              integrator_sat;
  } gain_write_t;

  bit              model_running   [NUM_CHANNELS];
  int              model_count     [NUM_CHANNELS];
  longint unsigned model_sum       [NUM_CHANNELS];
  int              model_sat       [NUM_CHANNELS];
  longint          model_integrator[NUM_CHANNELS];
  longint          model_gain      [NUM_CHANNELS];
  bit              model_j_sat     [NUM_CHANNELS];
  longint          block_start     [NUM_CHANNELS];
  bit              restart_pending [NUM_CHANNELS];
  int              restart_index   [NUM_CHANNELS];
  longint unsigned last_clear      [NUM_CHANNELS];
  word_t           words           [NUM_CHANNELS] [$];
  int              last_delivered  [NUM_CHANNELS];
  block_t          blocks          [NUM_CHANNELS] [$];
  longint unsigned late_loads      [NUM_CHANNELS] [$];
  int              served_last;
  int              presented_order [           $];
  bit              load_expected;
  longint unsigned sat_expected    [           $];
  gain_write_t     writes_expected [           $];

  int unsigned     block_count;
  int unsigned     attack_count;
  int unsigned     clamp_count;
  int unsigned     j_sat_writes;
  int unsigned     nudged_count;
  int unsigned     late_total;
  int unsigned     replaced_total;
  int unsigned     word_total;
  int              worst_settle;
  int unsigned     settle_steps;

  function automatic int block_log2_used();
    if (trial.block_log2 < BLOCK_LOG2_MIN) return BLOCK_LOG2_MIN;
    if (trial.block_log2 > BLOCK_LOG2_MAX) return BLOCK_LOG2_MAX;
    return int'(trial.block_log2);
  endfunction

  function automatic real exact_level(longint unsigned sum);
    real power;
    power = (sum == 0) ? 1.0 : real'(sum);
    return 640.0 * $log10(power) - DB_PER_LOG2 * real'(block_log2_used());
  endfunction

  function automatic bit near_rounding(longint unsigned sum);
    real level;
    real fraction;
    level = exact_level(sum);
    fraction = level - $floor(level);
    return (fraction > 0.5 - ROUNDING_MARGIN) && (fraction < 0.5 + ROUNDING_MARGIN);
  endfunction

  function automatic int full_scale(logic signed [SAMPLE_W-1:0] value);
    return ((int'(value) == SAMPLE_MAX) || (int'(value) == SAMPLE_MIN)) ? 1 : 0;
  endfunction

  function automatic longint unsigned sample_power(glj_sample_t sample);
    return longint'(int'(sample.i) * int'(sample.i)) + longint'(int'(sample.q) * int'(sample.q));
  endfunction

  // Moves the last sample of a block away from a level rounding boundary
  function automatic glj_sample_t nudge(int ch, glj_sample_t sample);
    glj_sample_t candidate;
    int step;
    int value;
    if (!near_rounding(model_sum[ch] + sample_power(sample))) begin
      return sample;
    end
    nudged_count++;
    for (int size = 0; size <= 14; size++) begin
      for (int sign = 0; sign < 4; sign++) begin
        step = ((sign % 2 == 0) ? 1 : -1) << size;
        candidate = sample;
        if (sign < 2) begin
          value = int'(sample.i) + step;
          if ((value > SAMPLE_MAX) || (value < SAMPLE_MIN)) continue;
          candidate.i = SAMPLE_W'(value);
        end else begin
          value = int'(sample.q) + step;
          if ((value > SAMPLE_MAX) || (value < SAMPLE_MIN)) continue;
          candidate.q = SAMPLE_W'(value);
        end
        if (!near_rounding(model_sum[ch] + sample_power(candidate))) begin
          return candidate;
        end
      end
    end
    result.fail($sformatf(
                "ch %0d: no sample moves the block level off a rounding boundary (sum %0d, sample %0d %0d)",
                ch,
                model_sum[ch],
                sample.i,
                sample.q
                ));
    return sample;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic void model_sample(int ch, glj_sample_t sample, bit enabled,
                                       longint unsigned cycle_now);
    word_t                     word;
    block_t                    block;
    int                        level;
    longint                    error;
    bit                        attack;
    bit                        full_step;
    longint                    attack_error;
    longint                    integrator_sum;
    logic   [GAIN_INDEX_W-1:0] distance;

    if (!enabled) begin
      model_running[ch] = 1'b0;
      return;
    end
    if (!model_running[ch]) begin
      model_running[ch] = 1'b1;
      model_count[ch] = 0;
      model_sum[ch] = 0;
      model_sat[ch] = 0;
      model_gain[ch] = 0;
      model_integrator[ch] = 0;
      model_j_sat[ch] = 1'b0;
      block_start[ch] = longint'(sample_index[ch]);
      last_clear[ch] = cycle_now + EVENT_LATENCY;
      writes_expected.push_back('{cycle_now + EVENT_LATENCY + 1, ch, 0, 1'b0});
      restart_pending[ch] = 1'b0;
      new_block_level(ch);
    end

    // Samples before the apply index of a step are dropped
    if (restart_pending[ch]) begin
      distance = GAIN_INDEX_W'(sample_index[ch]) - GAIN_INDEX_W'(restart_index[ch]);
      if (distance[GAIN_INDEX_W-1]) begin
        return;
      end
      restart_pending[ch] = 1'b0;
      model_count[ch] = 0;
      model_sum[ch] = 0;
      model_sat[ch] = 0;
      block_start[ch] = longint'(sample_index[ch]);
    end

    model_sum[ch] += sample_power(sample);
    model_sat[ch] += full_scale(sample.i) + full_scale(sample.q);
    model_count[ch]++;
    if (model_count[ch] < (1 << block_log2_used())) begin
      return;
    end

    // Block end
    block.level = exact_level(model_sum[ch]);
    block.start_index = block_start[ch];
    block.after_step = step_done[ch];
    block.since_step = block_start[ch] - step_index[ch];
    blocks[ch].push_back(block);
    block_count++;

    level = int'($floor(block.level + 0.5));
    error = longint'(trial.setpoint) - longint'(level);
    attack = model_sat[ch] > int'(trial.sat_limit);
    full_step = (error > STEP_LIMIT) || (error < -STEP_LIMIT);
    if (attack) begin
      attack_error = error - ((longint'(model_sat[ch]) * CLIP_SCALE) >>> block_log2_used());
      model_gain[ch] = clamp(
          model_gain[ch] + ((attack_error < -longint'(trial.attack_step)) ? attack_error :
                            -longint'(trial.attack_step)),
          trial.gain_min,
          trial.gain_max
      );
      sat_expected.push_back(cycle_now + EVENT_LATENCY + 1);
      attack_count++;
    end else if (full_step) begin
      model_gain[ch] = clamp(model_gain[ch] + error, trial.gain_min, trial.gain_max);
    end else begin
      // The integrator keeps 16 fraction bits, and a clamp of it sets the
      // sticky flag and raises the saturation cause
      integrator_sum = model_integrator[ch] + longint'(trial.ki) * error;
      model_integrator[ch] = clamp(
          integrator_sum,
          -(longint'(1) << (INTEGRATOR_W + 15)),
          (longint'(1) << (INTEGRATOR_W + 15)) - 1
      );
      if (model_integrator[ch] != integrator_sum) begin
        model_j_sat[ch] = 1'b1;
        sat_expected.push_back(cycle_now + EVENT_LATENCY + 1);
        clamp_count++;
      end
      model_gain[ch] = clamp(
          model_gain[ch] + ((longint'(trial.kp) * error) >>> 8) + (model_integrator[ch] >>> 16),
          trial.gain_min,
          trial.gain_max
      );
    end

    word.gain = int'(model_gain[ch]);
    writes_expected.push_back('{cycle_now + EVENT_LATENCY + 1, ch, word.gain, model_j_sat[ch]});
    word.apply_index = int'((sample_index[ch] + GAIN_LEAD) % GAIN_INDEX_MOD);
    if (attack || full_step) begin
      restart_pending[ch] = 1'b1;
      restart_index[ch]   = word.apply_index;
    end
    word.formed = cycle_now + EVENT_LATENCY;
    word.delivered = 1'b0;
    word.replaced = 1'b0;
    words[ch].push_back(word);
    word_total++;

    model_count[ch] = 0;
    model_sum[ch]   = 0;
    model_sat[ch]   = 0;
    block_start[ch] = longint'(sample_index[ch]) + 1;
    new_block_level(ch);
  endfunction

  // ==========================================================================
  // Gain word monitor
  // ==========================================================================

  logic [     INDEX_W-1:0] index_history        [2][NUM_CHANNELS];
  bit                      previous_valid;
  bit                      previous_ready;
  bit                      previous_taken;
  logic [        CH_W-1:0] previous_taken_ch;
  logic [GAIN_INDEX_W-1:0] previous_taken_index;

  function automatic void check_presented(int ch, logic [31:0] data, bit late_seen,
                                          longint unsigned load_cycle);
    int pick;
    int expected_ch;
    int expected_index;
    int apply_index;
    int gain_value;
    logic [GAIN_INDEX_W-1:0] next_index;
    logic [GAIN_INDEX_W-1:0] ahead;
    bit late;

    expected_ch = round_robin_choice(load_cycle);
    result.check(ch == expected_ch, $sformatf(
                 "round robin served ch %0d, expected ch %0d", ch, expected_ch));
    presented_order.push_back(ch);

    // The word shown is the newest one pending on the load clock
    pick = -1;
    for (int item = last_delivered[ch] + 1; item < words[ch].size(); item++) begin
      if (words[ch][item].formed + 1 <= load_cycle) begin
        pick = item;
      end
    end
    if (pick < 0) begin
      result.fail($sformatf("ch %0d: word %08h presented with none pending", ch, data));
      return;
    end
    for (int item = last_delivered[ch] + 1; item < pick; item++) begin
      words[ch][item].replaced = 1'b1;
      replaced_total++;
    end
    words[ch][pick].delivered = 1'b1;
    last_delivered[ch] = pick;

    next_index = GAIN_INDEX_W'(index_history[1][ch]);
    ahead = next_index - GAIN_INDEX_W'(words[ch][pick].apply_index);
    late = int'(ahead) < GAIN_INDEX_HALF;
    expected_index = late ? int'(GAIN_INDEX_W'(next_index + GAIN_LEAD)) :
        words[ch][pick].apply_index;
    if (late) begin
      late_loads[ch].push_back(load_cycle);
      late_total++;
    end

    gain_value  = int'($signed(data[GAIN_W-1:0]));
    apply_index = int'(data[31:GAIN_W]);
    result.check((gain_value == words[ch][pick].gain) && (apply_index == expected_index), $sformatf(
                 "ch %0d word %0d: gain %0d index %0d, expected %0d and %0d",
                 ch,
                 pick,
                 gain_value,
                 apply_index,
                 words[ch][pick].gain,
                 expected_index
                 ));
    result.check(late_seen == late, $sformatf(
                 "ch %0d: late event %0b, expected %0b", ch, late_seen, late));

    served_last = ch;
  endfunction

  // A word formed on clock f is pending from clock f + 1 until its load
  function automatic bit pending_on(int ch, longint unsigned load_cycle);
    return word_waiting(ch) && (words[ch][last_delivered[ch]+1].formed + 1 <= load_cycle);
  endfunction

  // Round robin: on the clock on which the output is free or accepted, the
  // first channel after the one served last with a word pending on that clock
  function automatic int round_robin_choice(longint unsigned load_cycle);
    int next;
    for (int offset = 1; offset <= NUM_CHANNELS; offset++) begin
      next = (served_last + offset) % NUM_CHANNELS;
      if (pending_on(next, load_cycle)) begin
        return next;
      end
    end
    return -1;
  endfunction

  function automatic bit any_pending_on(longint unsigned load_cycle);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (pending_on(ch, load_cycle)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Outputs of the clock before this edge
  function automatic void monitor(longint unsigned cycle_now);
    bit new_word;
    longint unsigned previous_cycle;
    previous_cycle = cycle_now - 1;

    if (!rst_n) begin
      result.check(!gain_tvalid, "gain word offered during reset");
      previous_valid = 1'b0;
      previous_ready = 1'b0;
      previous_taken = 1'b0;
      load_expected  = 1'b0;
      return;
    end

    new_word = gain_tvalid && !(previous_valid && !previous_ready);
    result.check(new_word == load_expected, $sformatf(
                 "new word %0b on cycle %0d, expected %0b", new_word, previous_cycle, load_expected
                 ));
    if (new_word) begin
      check_presented(int'(gain_tuser), gain_tdata, late_event, previous_cycle - 1);
    end else begin
      result.check(!late_event, "late event without a new word");
    end

    // A pending word is loaded on every clock on which the output is free or accepted
    load_expected = (!gain_tvalid || gain_tready) && any_pending_on(previous_cycle);
    if (gain_tvalid && gain_tready && (trial.mode == MODE_LOOP)) begin
      accept_word(int'(gain_tuser), gain_tdata[31:GAIN_W], int'($signed(gain_tdata[GAIN_W-1:0])));
    end

    // Gain writes, one per block end and one per run start
    if (gain_wr.valid) begin
      if ((writes_expected.size() == 0) || (writes_expected[0].cycle != previous_cycle)) begin
        result.fail($sformatf("unexpected gain write of ch %0d on cycle %0d", gain_wr.ch,
                              previous_cycle));
      end else begin
        result.check((int'(gain_wr.ch) == writes_expected[0].ch) &&
                         (int'(gain_wr.gain) == writes_expected[0].gain) &&
                         (gain_wr.integrator_sat === writes_expected[0].integrator_sat),
                     $sformatf(
                     "gain write ch %0d gain %0d J saturated %b, expected ch %0d %0d %b",
                     gain_wr.ch,
                     gain_wr.gain,
                     gain_wr.integrator_sat,
                     writes_expected[0].ch,
                     writes_expected[0].gain,
                     writes_expected[0].integrator_sat
                     ));
        void'(writes_expected.pop_front());
      end
      if (gain_wr.integrator_sat === 1'b1) j_sat_writes++;
    end else if ((writes_expected.size() != 0) &&
                 (writes_expected[0].cycle == previous_cycle)) begin
      result.fail($sformatf("gain write of ch %0d missing on cycle %0d", writes_expected[0].ch,
                            previous_cycle));
      void'(writes_expected.pop_front());
    end

    if (sat_event) begin
      result.check((sat_expected.size() != 0) && (sat_expected[0] == previous_cycle), $sformatf(
                   "unexpected saturation event on cycle %0d", previous_cycle));
      if (sat_expected.size() != 0) void'(sat_expected.pop_front());
    end else if ((sat_expected.size() != 0) && (sat_expected[0] == previous_cycle)) begin
      result.fail($sformatf("saturation event missing on cycle %0d", previous_cycle));
      void'(sat_expected.pop_front());
    end

    // Taken report, one clock after the handshake
    result.check(
        (gain_taken.valid == previous_taken) && (!previous_taken ||
                 ((gain_taken.ch == previous_taken_ch) && (gain_taken.index == previous_taken_index))),
        $sformatf(
        "taken report %0b ch %0d index %0d", gain_taken.valid, gain_taken.ch, gain_taken.index));
    previous_taken = gain_tvalid && gain_tready;
    previous_taken_ch = gain_tuser;
    previous_taken_index = gain_tdata[31:GAIN_W];

    previous_valid = gain_tvalid;
    previous_ready = gain_tready;
  endfunction

  // ==========================================================================
  // End-of-trial checks
  // ==========================================================================

  function automatic int count_after(longint unsigned times[$], longint unsigned after);
    int count;
    count = 0;
    foreach (times[item]) begin
      if (times[item] > after) count++;
    end
    return count;
  endfunction

  function automatic void check_trial_end();
    longint unsigned replacements[$];
    int expected_late;
    int expected_replaced;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      replacements.delete();
      for (int item = 0; item < words[ch].size(); item++) begin
        if (words[ch][item].replaced) begin
          replacements.push_back(words[ch][item+1].formed);
        end
      end
      result.check(
          last_delivered[ch] == words[ch].size() - 1, $sformatf(
          "ch %0d: %0d words formed, last delivered %0d", ch, words[ch].size(), last_delivered[ch]
          ));
      expected_late = count_after(late_loads[ch], last_clear[ch]);
      expected_replaced = count_after(replacements, last_clear[ch]);
      result.check(
          (int'(late_count[ch]) == expected_late) &&
                   (int'(replaced_count[ch]) == expected_replaced),
          $sformatf(
          "ch %0d: late %0d replaced %0d, expected %0d and %0d",
          ch,
          late_count[ch],
          replaced_count[ch],
          expected_late,
          expected_replaced
          ));
      result.check(longint'(gain[ch]) == model_gain[ch], $sformatf(
                   "ch %0d: gain %0d, expected %0d", ch, gain[ch], model_gain[ch]));
    end
    result.check(sat_expected.size() == 0, $sformatf(
                 "%0d saturation events missing", sat_expected.size()));
    result.check(writes_expected.size() == 0, $sformatf(
                 "%0d gain writes missing", writes_expected.size()));
  endfunction

  // Blocks that start SETTLE_SAMPLES after a step are within the tolerance
  function automatic void check_settling();
    int  settle;
    int  settled_blocks;
    real deviation;
    for (int ch = 0; ch < int'(trial.channel_span); ch++) begin
      result.check(step_done[ch], $sformatf("ch %0d: the step was never reached", ch));
      if (!step_done[ch]) continue;
      settle = -1;
      settled_blocks = 0;
      for (int item = blocks[ch].size() - 1; item >= 0; item--) begin
        if (!blocks[ch][item].after_step || (blocks[ch][item].since_step < 0)) break;
        deviation = blocks[ch][item].level - real'(trial.setpoint);
        if ((deviation > real'(SETTLE_TOLERANCE)) || (deviation < -real'(SETTLE_TOLERANCE))) break;
        settle = int'(blocks[ch][item].since_step);
        settled_blocks++;
      end
      $display("ch %0d: %s step settled %0d samples after it", ch, step_up[ch] ? "up" : "down",
               settle);
      if (settle_rule == SETTLE_NOT_CHECKED) continue;
      result.check(
          (settled_blocks >= MIN_SETTLED_BLOCKS) &&
                   ((settle <= SETTLE_SAMPLES) || (settle_rule == SETTLE_BY_END)),
          $sformatf(
          "ch %0d: %0d blocks within %0d of the setpoint, from %0d samples after the step",
          ch,
          settled_blocks,
          SETTLE_TOLERANCE,
          settle
          ));
      if ((settle_rule == SETTLE_IN_TIME) && (settle > worst_settle)) worst_settle = settle;
      settle_steps++;
    end
  endfunction

  // ==========================================================================
  // Trial
  // ==========================================================================

  TestResult result;
  AgcTrial trial;
  mode_e mode;
  longint unsigned cycle;

  function automatic void model_reset();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      model_running[ch] = 1'b0;
      restart_pending[ch] = 1'b0;
      model_gain[ch] = 0;
      model_integrator[ch] = 0;
      model_j_sat[ch] = 1'b0;
      last_clear[ch] = 0;
      words[ch].delete();
      blocks[ch].delete();
      late_loads[ch].delete();
      gain_changes[ch].delete();
      last_delivered[ch] = -1;
      applied_gain[ch] = 0;
      step_pending[ch] = 1'b0;
      step_done[ch] = 1'b0;
      step_index[ch] = 0;
      sample_index[ch] = $urandom();
      enable[ch] = ($urandom_range(7) != 0) || (trial.mode == MODE_LOOP);
      source_constant[ch] = 1'b0;
      source_rms[ch] = 4096.0;
    end
    sat_expected.delete();
    writes_expected.delete();
    stall_left  = 0;
    plan_active = 1'b0;
    served_last = NUM_CHANNELS - 1;
    presented_order.delete();
  endfunction

  function automatic void configure();
    agc_cfg.setpoint <= GAIN_W'(trial.setpoint);
    agc_cfg.block_log2 <= 4'(trial.block_log2);
    agc_cfg.kp <= 16'(trial.kp);
    agc_cfg.ki <= 16'(trial.ki);
    agc_cfg.sat_limit <= 16'(trial.sat_limit);
    agc_cfg.attack_step <= GAIN_W'(trial.attack_step);
    agc_cfg.gain_min <= GAIN_W'(trial.gain_min);
    agc_cfg.gain_max <= GAIN_W'(trial.gain_max);
  endfunction

  function automatic int step_offset();
    int offset;
    offset = STEP_BLOCKS * (1 << block_log2_used());
    return (offset < STEP_MIN_SAMPLES) ? STEP_MIN_SAMPLES : offset;
  endfunction

  // Loop trials start each channel away from the setpoint and step it later
  function automatic void prepare_loop();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      source_constant[ch] = 1'b1;
      source_rms[ch] = 4096.0 * $pow(10.0, real'($urandom_range(400)) / 20.0 / 10.0 - 1.0);
      step_pending[ch] = 1'b1;
      step_up[ch] = (ch % 2 == 0);
      step_index[ch] = longint'(sample_index[ch]) + longint'(step_offset()) +
          longint'($urandom_range(1 << block_log2_used()));
    end
  endfunction

  int unsigned last_channel;
  int unsigned stall_left;

  // In same-channel trials TREADY is sometimes held low after a block end and
  // raised on one chosen clock: when the next word arrives (13 clocks) or
  // when the channel index reaches the word's apply index (255 clocks).
  localparam int PLAN_OFFSETS = 4;
  localparam int PLAN_OFFSET[PLAN_OFFSETS] = '{EVENT_LATENCY, 254, 255, 256};

  // During a stall, a block end of a channel whose last word still waits
  // behind another channel's raises TREADY one clock before the new word
  // arrives. The other word is loaded, and the channel is chosen on the
  // clock on which its new word is written.
  localparam int CHOICE_PLAN_OFFSET = EVENT_LATENCY - 1;

  function automatic bit word_waiting(int ch);
    return last_delivered[ch] + 1 < words[ch].size();
  endfunction

  function automatic bit other_word_waiting(int ch);
    for (int other = 0; other < NUM_CHANNELS; other++) begin
      if ((other != ch) && word_waiting(other)) return 1'b1;
    end
    return 1'b0;
  endfunction

  bit              plan_active;
  longint unsigned plan_cycle;

  task automatic drive_cycle(bit traffic);
    glj_head_t in;
    glj_sample_t sample;
    int ch;
    bit ready;
    bit plan_candidate;
    bit have_sample;

    in = '0;
    if ((mode == MODE_ORDER) || (mode == MODE_INTEGRATOR)) begin
      ch = order_channel;
      have_sample = traffic && (ch >= 0);
    end else begin
      have_sample = traffic && ($urandom_range(99) >= trial.idle_percent);
      if (have_sample) begin
        ch = ($urandom_range(99) < trial.run_percent) ? int'(last_channel) :
            int'($urandom_range(trial.channel_span - 1));
        last_channel = ch;
        if ($urandom_range(999) < trial.toggle_per_mille) begin
          enable[ch] = !enable[ch];
        end
      end
    end

    if (have_sample) begin
      sample = make_sample(ch);
      if (enable[ch] && model_running[ch] &&
          (model_count[ch] == (1 << block_log2_used()) - 1)) begin
        sample = nudge(ch, sample);
      end
      plan_candidate = (mode == MODE_SAME_CHANNEL) && !plan_active && enable[ch] &&
          model_running[ch] && (model_count[ch] == (1 << block_log2_used()) - 1);
      if (plan_candidate && (stall_left != 0) && word_waiting(ch) && other_word_waiting(ch)) begin
        plan_active = 1'b1;
        plan_cycle  = cycle + longint'(CHOICE_PLAN_OFFSET);
      end else if (plan_candidate && ($urandom_range(1) == 0)) begin
        plan_active = 1'b1;
        plan_cycle  = cycle + longint'(PLAN_OFFSET[$urandom_range(PLAN_OFFSETS-1)]);
      end
      model_sample(ch, sample, enable[ch], cycle);
      in = head_sample(ch, sample);
    end

    // Gain stream backpressure: directed, planned, random, with long stalls
    if ((mode == MODE_ORDER) || (mode == MODE_INTEGRATOR)) begin
      ready = traffic ? order_ready : 1'b1;
    end else if (plan_active) begin
      ready = (cycle == plan_cycle);
      plan_active = (cycle < plan_cycle);
    end else if (stall_left != 0) begin
      stall_left--;
      ready = 1'b0;
    end else if (traffic && ($urandom_range(999) < trial.stall_per_mille)) begin
      stall_left = trial.stall_cycles;
      ready = 1'b0;
    end else begin
      ready = traffic ? ($urandom_range(99) < trial.ready_percent) : 1'b1;
    end

    drive_inputs(in, ready);
  endtask

  // Head word of a sample, which advances the channel's index
  function automatic glj_head_t head_sample(int ch, glj_sample_t sample);
    glj_head_t in;
    in = '0;
    in.valid = 1'b1;
    in.sb.ch = CH_W'(ch);
    in.sb.index = sample_index[ch];
    in.sb.gen = GEN_W'($urandom());
    in.sb.active = 1'($urandom());
    in.sb.acq = 1'($urandom());
    in.sb.agc_en = enable[ch];
    in.sample = sample;
    sample_index[ch]++;
    return in;
  endfunction

  task automatic drive_inputs(glj_head_t in, bit ready);
    head <= in;
    gain_tready <= ready;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      index_next[channel] <= sample_index[channel];
    end
    index_history[1] = index_history[0];
    index_history[0] = sample_index;
  endtask

  // One clock: outputs of the last clock are checked, inputs of this one driven
  task automatic step(bit traffic, bit in_reset);
    @(posedge clk);
    cycle++;
    monitor(cycle);
    rst_n <= !in_reset;
    drive_cycle(traffic);
  endtask

  // ==========================================================================
  // Directed round-robin cases
  // ==========================================================================

  // Clocks from a block's last sample to its word being shown, with margin
  localparam int ORDER_GAP = 40;

  typedef struct {
    string name;
    int    ends[$];
    int    expected[$];
  } order_case_t;

  // Sample channel (none for -1) and TREADY of the directed clock
  int order_channel;
  bit order_ready;

  // Block ends listed in ends[] happen in that order with TREADY low, the
  // first word is shown and held, and TREADY is then raised. Every channel
  // of the case is first brought one sample short of a block end, and a
  // channel listed again ends its next block with 128 samples of its own.
  // The clocks are planned first and driven from one loop, which keeps the
  // timed tasks to one call site each.
  task automatic run_order_case(order_case_t order);
    bit in_case     [NUM_CHANNELS];
    bit ended       [NUM_CHANNELS];
    int plan_channel[           $];
    bit plan_ready  [           $];
    int shown_check;

    trial.mode = int'(MODE_ORDER);
    trial.block_log2 = 7;
    trial.kp = 64;
    trial.ki = 0;
    trial.setpoint = 4818;
    trial.sat_limit = 16;
    trial.attack_step = 192;
    trial.gain_min = -32768;
    trial.gain_max = 32767;
    trial.sat_per_mille = 0;
    settle_rule = SETTLE_NOT_CHECKED;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      in_case[ch] = 1'b0;
      ended[ch]   = 1'b0;
    end
    foreach (order.ends[item]) begin
      in_case[order.ends[item]] = 1'b1;
    end

    // Plan, after the reset clocks
    repeat (RESET_CYCLES) begin
      plan_channel.push_back(-2);
      plan_ready.push_back(1'b1);
    end
    for (int count = 0; count < (1 << block_log2_used()) - 1; count++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (in_case[ch]) begin
          plan_channel.push_back(ch);
          plan_ready.push_back(1'b0);
        end
      end
    end
    shown_check = -1;
    foreach (order.ends[item]) begin
      repeat (ended[order.ends[item]] ? (1 << block_log2_used()) : 1) begin
        plan_channel.push_back(order.ends[item]);
        plan_ready.push_back(1'b0);
      end
      ended[order.ends[item]] = 1'b1;
      repeat (ORDER_GAP) begin
        plan_channel.push_back(-1);
        plan_ready.push_back(1'b0);
      end
      if (item == 0) shown_check = plan_channel.size();
    end
    repeat (ORDER_GAP) begin
      plan_channel.push_back(-1);
      plan_ready.push_back(1'b1);
    end

    // Drive
    foreach (plan_channel[slot]) begin
      if (slot == shown_check) begin
        result.check((presented_order.size() == 1) && gain_tvalid, $sformatf(
                     "%s: first word of ch %0d not shown", order.name, order.ends[0]));
      end
      order_channel = plan_channel[slot];
      order_ready   = plan_ready[slot];
      step(order_channel != -2, order_channel == -2);
      // Constant envelope near the setpoint, so no block takes a step and
      // realigns
      if (slot == 0) begin
        model_reset();
        configure();
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          enable[ch] = in_case[ch];
          source_constant[ch] = in_case[ch];
        end
      end
    end

    result.check(
        presented_order == order.expected, $sformatf(
        "%s: words shown for channels %p, expected %p", order.name, presented_order, order.expected
        ));
    check_trial_end();
    $display("%s: channels %p", order.name, presented_order);
  endtask

  task automatic run_order_cases();
    order_case_t cases[4];
    cases[0].name = "later word ahead in turn";
    cases[0].ends = '{9, 11, 10};
    cases[0].expected = '{9, 10, 11};
    cases[1].name = "second word behind another channel";
    cases[1].ends = '{9, 9, 10};
    cases[1].expected = '{9, 10, 9};
    cases[2].name = "other channel first";
    cases[2].ends = '{9, 10, 9};
    cases[2].expected = '{9, 10, 9};
    cases[3].name = "wrap past the last channel";
    cases[3].ends = '{12, 3, 14};
    cases[3].expected = '{12, 14, 3};
    foreach (cases[item]) begin
      run_order_case(cases[item]);
    end
  endtask

  // ==========================================================================
  // Directed integrator clamp
  // ==========================================================================

  // Channel 0 takes three samples in four of noise 1 dB below the setpoint,
  // with the gain held at its upper limit, so every block has an error near
  // +64, J rises by about 64 per block and is clamped near block 2048.
  // Channel 1 takes the rest and stays clear of the clamp. Channel 0 is then
  // disabled for one sample and runs on, which must clear the flag.
  localparam int CLAMP_BLOCKS = 2120;
  localparam int AFTER_BLOCKS = 12;
  localparam int CLAMP_OFFSET = 64;

  task automatic run_integrator_case();
    int  total;
    int  restart_at;
    int  clamp_writes;
    real rms;

    trial.mode = int'(MODE_INTEGRATOR);
    trial.block_log2 = 7;
    trial.kp = 16;
    trial.ki = 65535;
    trial.setpoint = 4818;
    trial.sat_limit = 16;
    trial.attack_step = 192;
    trial.gain_min = -2000;
    trial.gain_max = 0;
    trial.sat_per_mille = 0;
    settle_rule = SETTLE_NOT_CHECKED;
    order_ready = 1'b1;
    order_channel = -1;

    step(1'b0, 1'b1);
    model_reset();
    configure();
    rms = $sqrt($pow(10.0, real'(trial.setpoint - CLAMP_OFFSET) / 640.0) / 2.0);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      enable[ch] = (ch < 2);
      source_rms[ch] = rms;
    end
    for (int count = 1; count < RESET_CYCLES; count++) begin
      step(1'b0, 1'b1);
    end

    total = CLAMP_BLOCKS * (1 << block_log2_used()) * 4 / 3;
    restart_at = total;
    total += AFTER_BLOCKS * (1 << block_log2_used()) * 4 / 3;
    for (int count = 0; count < total; count++) begin
      order_channel = (count % 4 == 3) ? 1 : 0;
      if (count == restart_at) begin
        result.check(clamp_count > 0, "J of ch 0 was never clamped");
        result.check(model_j_sat[0] && !model_j_sat[1], $sformatf(
                     "J saturated %b %b before the restart, expected 1 0", model_j_sat[0],
                     model_j_sat[1]));
        enable[0] = 1'b0;
      end else if (count == restart_at + 4) begin
        enable[0] = 1'b1;
      end else if (count == restart_at + 4 + 2 * EVENT_LATENCY) begin
        // The clear write of the new run has landed
        clamp_writes = int'(j_sat_writes);
      end
      step(1'b1, 1'b0);
    end
    order_channel = -1;
    for (int count = 0; count < DRAIN_CYCLES; count++) begin
      step(1'b0, 1'b0);
    end

    result.check(clamp_writes > 0, "no gain write carried J saturated");
    result.check(int'(j_sat_writes) == clamp_writes, $sformatf(
                 "%0d writes with J saturated after the restart",
                 int'(j_sat_writes) - clamp_writes));
    result.check(!model_j_sat[0], "J saturated kept over the restart");
    check_trial_end();
    $display("J clamped on %0d blocks, %0d writes with J saturated", clamp_count, clamp_writes);
  endtask

  task automatic run_trial(int trial_index);
    int unsigned cycles;
    trial.mode = int'(mode);
    if (trial.randomize() == 0) begin
      result.fail("trial randomize failed");
    end
    settle_rule = SETTLE_NOT_CHECKED;
    if ((mode == MODE_LOOP) && (trial_index < LOOP_SETTINGS)) begin
      trial.block_log2 = LOOP_BLOCK_LOG2[trial_index];
      trial.kp = LOOP_KP[trial_index];
      trial.ki = LOOP_KI[trial_index];
      settle_rule = LOOP_RULE[trial_index];
    end

    // Reset, in the middle of whatever the last trial left running. The
    // first clock after it carries a sample.
    step(1'b0, 1'b1);
    model_reset();
    configure();
    cycles = trial.channel_span * trial.blocks_per_channel * (1 << block_log2_used()) * 100 /
        (100 - trial.idle_percent);
    if (cycles > MAX_TRIAL_CYCLES) begin
      cycles = MAX_TRIAL_CYCLES;
    end
    if (mode == MODE_LOOP) begin
      prepare_loop();
      cycles = trial.channel_span * (step_offset() + SETTLE_SAMPLES +
                                     SETTLED_BLOCKS * (1 << block_log2_used())) *
          (100 + trial.run_percent) / (100 - trial.idle_percent);
    end
    for (int count = 1; count < RESET_CYCLES; count++) begin
      step(1'b0, 1'b1);
    end
    $display("trial %0d: L 2^%0d kp %0d ki %0d channels %0d ready %0d%% stalls %0d/1000 of %0d",
             trial_index, block_log2_used(), trial.kp, trial.ki, trial.channel_span,
             trial.ready_percent, trial.stall_per_mille, trial.stall_cycles);

    for (int count = 0; count < int'(cycles); count++) begin
      step(1'b1, 1'b0);
    end
    if (trial.reset_at_end) begin
      return;
    end

    stall_left = 0;
    for (int count = 0; count < DRAIN_CYCLES; count++) begin
      step(1'b0, 1'b0);
    end
    check_trial_end();
    if (mode == MODE_LOOP) begin
      check_settling();
    end
  endtask

  settle_rule_e settle_rule;

  initial begin
    int unsigned seed;
    string mode_name;
    int trials;

    result = new(test_name("agc"));
    seed   = seed_random();
    trial  = new();
    void'(trial.srandom(seed));
    if (!$value$plusargs("mode=%s", mode_name)) begin
      mode_name = "random";
    end
    case (mode_name)
      "backpressure": mode = MODE_BACKPRESSURE;
      "loop": mode = MODE_LOOP;
      "same_channel": mode = MODE_SAME_CHANNEL;
      "order": mode = MODE_ORDER;
      "integrator": mode = MODE_INTEGRATOR;
      default: mode = MODE_RANDOM;
    endcase
    if (!$value$plusargs("trials=%d", trials)) begin
      trials = 8;
    end

    cycle = 0;
    axi_violations = 0;
    block_count = 0;
    attack_count = 0;
    clamp_count = 0;
    j_sat_writes = 0;
    nudged_count = 0;
    late_total = 0;
    replaced_total = 0;
    word_total = 0;
    worst_settle = 0;
    settle_steps = 0;
    last_channel = 0;
    head = '0;
    agc_cfg = '0;
    gain_tready = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      index_next[ch] = '0;
    end
    rst_n = 1'b0;

    if (mode == MODE_ORDER) begin
      run_order_cases();
    end else if (mode == MODE_INTEGRATOR) begin
      run_integrator_case();
    end else begin
      for (int trial_index = 0; trial_index < trials; trial_index++) begin
        run_trial(trial_index);
      end
    end

    result.check(axi_violations == 0, $sformatf(
                 "%0d gain stream stability violations", axi_violations));
    $display("mode %s: %0d blocks, %0d words, %0d replaced, %0d late, %0d fast attacks,",
             mode_name, block_count, word_total, replaced_total, late_total, attack_count,
             " %0d J clamps, %0d nudged", clamp_count, nudged_count);
    if (mode == MODE_LOOP) begin
      $display("%0d steps of %.0f dB checked, worst settling %0d samples with the tuned setting",
               settle_steps, STEP_DB, worst_settle);
      result.check(settle_steps > 0, "no step was measured");
    end
    if (mode == MODE_BACKPRESSURE) begin
      result.check((late_total > 0) && (replaced_total > 0),
                   "backpressure made no late or replaced word");
    end
    result.finish(block_count);
  end

  initial begin
    longint unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) begin
      limit = 5000000;
    end
    repeat (limit) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", result.name, limit);
    $finish;
  end

endmodule
