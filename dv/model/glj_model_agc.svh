// ============================================================================
// glj_model_agc.svh
// Block power, level and gain loop of one channel
// ============================================================================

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
  glj_agc_block blocks[$];

  function new(int channel);
    ch = channel;
    enabled = 0;
  endfunction

  function void enable(agc_cfg_t cfg);
    enabled = 1;
    block_length = 32'd1 << cfg.block_log2;
    count = 0;
    power_sum = 0.0;
    full_scale = 0;
    block_number = 0;
    gain = 0.0;
    integrator = 0.0;
    blocks.delete();
  endfunction

  function void disable_loop();
    enabled = 0;
  endfunction

  // Level in 1/64 dB of the block mean power
  static function real level_of(real power);
    return 640.0 * $log10(power);
  endfunction

  // Apply index of a word accepted when the channel's next index is next_index
  static function int unsigned apply_index(int unsigned word_index, int unsigned next_index);
    int unsigned distance;
    distance = (word_index - next_index) & (INDEX_FIELD - 1);
    if (distance <= GAIN_LEAD) return next_index + distance;
    return next_index;
  endfunction

  static function real loop_step(real gain_in, inout real integrator_io, glj_agc_block block);
    real result;
    if (block.attack) begin
      result = gain_in - real'(block.attack_step);
    end else begin
      integrator_io = integrator_io + real'(block.ki) * block.error / 65536.0;
      result = gain_in + real'(block.kp) * block.error / 256.0 + integrator_io;
    end
    return clamp(result, real'(block.gain_min), real'(block.gain_max));
  endfunction

  function void sample (int unsigned index, int i, int q, agc_cfg_t cfg);
    glj_agc_block block;
    if (!enabled) return;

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
    block.power = power_sum / real'(block_length);
    block.level_care = block.power >= 1.0;
    block.level = block.level_care ? level_of(block.power) : 0.0;
    block.error = real'(cfg.setpoint) - block.level;
    block.full_scale = full_scale;
    block.attack = full_scale > cfg.sat_limit;
    block.kp = cfg.kp;
    block.ki = cfg.ki;
    block.attack_step = cfg.attack_step;
    block.gain_min = cfg.gain_min;
    block.gain_max = cfg.gain_max;
    gain = loop_step(gain, integrator, block);
    block.gain = gain;
    block.integrator = integrator;
    blocks.push_back(block);

    block_number++;
    block_length = 32'd1 << cfg.block_log2;
    count = 0;
    power_sum = 0.0;
    full_scale = 0;
  endfunction
endclass
