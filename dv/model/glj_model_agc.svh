// ============================================================================
// glj_model_agc.svh
// Block power, level and gain updates of one channel
// ============================================================================

// ============================================================================
// AGC constants
// ============================================================================

localparam int unsigned AGC_BLOCK_LOG2_MIN = 7;
localparam int unsigned AGC_BLOCK_LOG2_MAX = 10;
localparam int AGC_STEP_THRESHOLD = 128;
localparam int AGC_CLIP_WEIGHT = 192;
localparam real AGC_LEVEL_SCALE = 640.0;
localparam real AGC_KP_SCALE = 256.0;
localparam real AGC_KI_SCALE = 65536.0;
localparam real AGC_INTEGRATOR_LIMIT = 131072.0;

// Distance of the level from a rounding boundary, in 1/64 dB, within which
// the table-based level may round the other way
localparam real AGC_LEVEL_MARGIN = 0.0625;

class glj_model_agc;
  int ch;
  bit enabled;
  int unsigned block_length;
  int unsigned count;
  real power_sum;
  int unsigned full_scale;
  int unsigned block_number;
  real gain;
  real integrator;
  bit integrator_sat;
  bit irq_saturation;
  bit realign;
  int unsigned realign_index;
  int unsigned skipped;
  int unsigned close_calls;
  string close_call_log[$];
  glj_agc_block blocks[$];

  function new(int channel);
    ch = channel;
    enabled = 0;
    realign = 0;
    irq_saturation = 0;
    close_calls = 0;
  endfunction

  static function int unsigned clamp_log2(int unsigned block_log2);
    if (block_log2 < AGC_BLOCK_LOG2_MIN) return AGC_BLOCK_LOG2_MIN;
    if (block_log2 > AGC_BLOCK_LOG2_MAX) return AGC_BLOCK_LOG2_MAX;
    return block_log2;
  endfunction

  function void enable(agc_cfg_t cfg);
    enabled = 1;
    block_length = 32'd1 << clamp_log2(cfg.block_log2);
    count = 0;
    power_sum = 0.0;
    full_scale = 0;
    block_number = 0;
    gain = 0.0;
    integrator = 0.0;
    integrator_sat = 0;
    realign = 0;
    skipped = 0;
    blocks.delete();
  endfunction

  function void disable_loop();
    enabled = 0;
  endfunction

  // Level in 1/64 dB of the block mean power, a zero sum taken as one
  static function real level_of(real sum, int unsigned length);
    if (sum < 1.0) sum = 1.0;
    return AGC_LEVEL_SCALE * $log10(sum / real'(length));
  endfunction

  static function int round_half_up(real value);
    return int'($floor(value + 0.5));
  endfunction

  // Apply index of a word accepted when the channel's next index is next_index
  static function int unsigned apply_index(int unsigned word_index, int unsigned next_index);
    int unsigned distance;
    distance = (word_index - next_index) & (INDEX_FIELD - 1);
    if (distance <= GAIN_LEAD) return next_index + distance;
    return next_index;
  endfunction

  // Gain change of an attack block
  static function int attack_change(glj_agc_block block);
    int clip;
    int change;
    clip   = int'((longint'(AGC_CLIP_WEIGHT) * block.full_scale) >> $clog2(block.length));
    change = int'(block.error) - clip;
    if (change > -block.attack_step) change = -block.attack_step;
    return change;
  endfunction

  // Loop block whose integrator leaves its 18 integer bits
  static function bit integrator_clamps(real integrator_in, glj_agc_block block);
    real next;
    if (block.attack || block.step) return 0;
    next = integrator_in + real'(block.ki) * block.error / AGC_KI_SCALE;
    return next < -AGC_INTEGRATOR_LIMIT || next > AGC_INTEGRATOR_LIMIT - 1.0 / AGC_KI_SCALE;
  endfunction

  // One update: attack, step or the PI loop, then the gain limits
  static function real loop_step(real gain_in, inout real integrator_io, glj_agc_block block);
    real result;
    if (block.attack) begin
      result = gain_in + real'(attack_change(block));
    end else if (block.step) begin
      result = gain_in + block.error;
    end else begin
      integrator_io = integrator_io + real'(block.ki) * block.error / AGC_KI_SCALE;
      integrator_io =
          clamp(integrator_io, -AGC_INTEGRATOR_LIMIT, AGC_INTEGRATOR_LIMIT - 1.0 / AGC_KI_SCALE);
      result = gain_in + $floor(real'(block.kp) * block.error / AGC_KP_SCALE) +
          $floor(integrator_io);
    end
    return clamp(result, real'(block.gain_min), real'(block.gain_max));
  endfunction

  function void note_close_call(string text);
    close_calls++;
    close_call_log.push_back($sformatf("ch %0d agc: %s", ch, text));
  endfunction

  // Step test against the level rounded the other way
  function void check_boundary(glj_agc_block block, real level);
    int  other_error;
    real fraction;
    fraction = level - $floor(level);
    if (abs_real(fraction - 0.5) >= AGC_LEVEL_MARGIN) return;
    other_error = (fraction < 0.5) ? int'(block.error) - 1 : int'(block.error) + 1;
    if (block.attack) return;
    if ((other_error > AGC_STEP_THRESHOLD || other_error < -AGC_STEP_THRESHOLD) == block.step)
      return;
    block.level_care = 0;
    note_close_call($sformatf(
                    "block %0d (last index %0d) level %0.4f, step test on error %0d or %0d",
                    block.number,
                    block.last_index,
                    level,
                    int'(block.error),
                    other_error
                    ));
  endfunction

  function void sample (int unsigned index, int i, int q, agc_cfg_t cfg);
    glj_agc_block block;
    int error;
    if (!enabled) return;

    // Realignment after an attack or step block
    if (realign) begin
      if (((index - realign_index) & (INDEX_FIELD - 1)) >= INDEX_FIELD / 2) begin
        skipped++;
        return;
      end
      realign = 0;
    end

    // Power and full-scale count
    power_sum += real'(i) * real'(i) + real'(q) * real'(q);
    if (i == FULL_SCALE_POS || i == FULL_SCALE_NEG) full_scale++;
    if (q == FULL_SCALE_POS || q == FULL_SCALE_NEG) full_scale++;
    count++;
    if (count < block_length) return;

    // Block end
    block = new();
    block.ch = ch;
    block.number = block_number;
    block.last_index = index;
    block.apply_index = (index + GAIN_LEAD) & (INDEX_FIELD - 1);
    block.length = block_length;
    block.power = power_sum / real'(block_length);
    block.level_care = block.power >= 1.0;
    block.level = level_of(power_sum, block_length);
    error = cfg.setpoint - round_half_up(block.level);
    block.error = real'(error);
    block.full_scale = full_scale;
    block.attack = full_scale > cfg.sat_limit;
    block.step = !block.attack && (error > AGC_STEP_THRESHOLD || error < -AGC_STEP_THRESHOLD);
    block.kp = cfg.kp;
    block.ki = cfg.ki;
    block.attack_step = cfg.attack_step;
    block.gain_min = cfg.gain_min;
    block.gain_max = cfg.gain_max;
    check_boundary(block, block.level);
    block.integrator_clamped = integrator_clamps(integrator, block);
    if (block.integrator_clamped) integrator_sat = 1;
    if (block.attack || block.integrator_clamped) irq_saturation = 1;
    gain = loop_step(gain, integrator, block);
    block.gain = gain;
    block.integrator = integrator;
    blocks.push_back(block);

    // Next block, realigned to the word's apply index after an attack or step
    if (block.attack || block.step) begin
      realign = 1;
      realign_index = block.apply_index;
    end
    block_number++;
    block_length = 32'd1 << clamp_log2(cfg.block_log2);
    count = 0;
    power_sum = 0.0;
    full_scale = 0;
  endfunction
endclass
