// ============================================================================
// glj_channelizer_pkg.sv
// Double-precision channelizer model feeding the sample stream
// ============================================================================

// Classes take the names of what they model, not of the file
// verilator lint_off DECLFILENAME
package glj_channelizer_pkg;

  import glj_channelizer_base_pkg::*;

  // ==========================================================================
  // Types
  // ==========================================================================

  // One output sample. Signal and noise are after the level and before the
  // gain, so tests can measure each part on its own.
  typedef struct {
    longint index;
    int     i;
    int     q;
    real    signal_re;
    real    signal_im;
    real    noise_re;
    real    noise_im;
    real    gain_db;
    bit     clipped_i;
    bit     clipped_q;
  } glj_chan_sample_t;

  // One accepted gain word and where it took effect, in block indices
  typedef struct {
    longint                      next_index;
    logic [GAIN_INDEX_WIDTH-1:0] apply_field;
    logic [GAIN_WIDTH-1:0]       gain;
    int                          distance;
    longint                      effect_index;
  } glj_gain_event_t;

  typedef glj_gain_event_t glj_gain_event_q[$];

  typedef struct {
    longint index;
    real    level_dbfs;
  } glj_level_step_t;

  typedef struct {
    longint index;
    real    gain_db;
  } glj_gain_change_t;

  // ==========================================================================
  // Channel settings
  // ==========================================================================

  class glj_channel_config;

    // Codes, one degree for both
    int              degree                = 10;
    longint unsigned poly_i                = 64'h009;
    longint unsigned seed_i                = 64'h001;
    longint unsigned poly_q                = 64'h01b;
    longint unsigned seed_q                = 64'h001;
    longint unsigned period                = 1023;

    // Code phase phi(n) = code_phase + n/2 (1 + code_doppler) - delay
    real             code_phase_chips      = 0.0;
    real             delay_chips           = 0.0;
    real             code_doppler          = 0.0;

    // Carrier
    real             carrier_hz            = 0.0;
    real             carrier_phase_rad     = 0.0;

    // Second ray, relative to the first
    bit              second_ray            = 1'b0;
    real             ray_delay_chips       = 0.75;
    real             ray_gain_re           = 0.5;
    real             ray_gain_im           = 0.0;

    // Ec/N0 is the first ray's power over the noise power in one sample,
    // both shaped by the RRC. The level is the mean power of signal and
    // noise in dB against a full-scale complex tone (magnitude 32767), and
    // each step sets a new level from a sample index on, counted from the
    // channel's first sample.
    real             ecn0_db               = -17.0;
    real             level_dbfs            = -15.0;
    glj_level_step_t level_steps      [$];
    bit              signal_enable         = 1'b1;
    bit              noise_enable          = 1'b1;
    longint unsigned noise_seed            = 1;

    function glj_channel_config copy();
      glj_channel_config twin;
      twin = new();
      twin.degree = degree;
      twin.poly_i = poly_i;
      twin.seed_i = seed_i;
      twin.poly_q = poly_q;
      twin.seed_q = seed_q;
      twin.period = period;
      twin.code_phase_chips = code_phase_chips;
      twin.delay_chips = delay_chips;
      twin.code_doppler = code_doppler;
      twin.carrier_hz = carrier_hz;
      twin.carrier_phase_rad = carrier_phase_rad;
      twin.second_ray = second_ray;
      twin.ray_delay_chips = ray_delay_chips;
      twin.ray_gain_re = ray_gain_re;
      twin.ray_gain_im = ray_gain_im;
      twin.ecn0_db = ecn0_db;
      twin.level_dbfs = level_dbfs;
      twin.level_steps = level_steps;
      twin.signal_enable = signal_enable;
      twin.noise_enable = noise_enable;
      twin.noise_seed = noise_seed;
      return twin;
    endfunction

    function glj_code make_code();
      glj_code made;
      made = new(degree, poly_i, seed_i, poly_q, seed_q, period);
      return made;
    endfunction

    function string describe();
      string text;
      text = $sformatf("deg %0d poly %h/%h seed %h/%h P %0d", degree, poly_i, poly_q, seed_i,
                       seed_q, period);
      text = {
        text,
        $sformatf(
            " phase %.4f delay %.4f doppler %.2e f %.3f Hz",
            code_phase_chips,
            delay_chips,
            code_doppler,
            carrier_hz
        )
      };
      text = {text, $sformatf(" Ec/N0 %.2f dB level %.2f dBFS", ecn0_db, level_dbfs)};
      if (second_ray) begin
        text = {
          text, $sformatf(" ray %.3f chip (%.3f, %.3f)", ray_delay_chips, ray_gain_re, ray_gain_im)
        };
      end
      if (level_steps.size() != 0) text = {text, $sformatf(" steps %0d", level_steps.size())};
      return text;
    endfunction

  endclass

  // ==========================================================================
  // One channel
  // ==========================================================================

  class glj_channel;

    int                channel;
    glj_channel_config settings;
    glj_code           code;

    // Scale
    real               signal_amplitude;
    real               noise_deviation;

    // Indices: model index counts every generated sample, the block index
    // restarts at zero on block_reset()
    longint            next_model_index;
    longint            block_base;

    // Noise
    longint unsigned   noise_key;
    real               noise_cache_re   [NOISE_CACHE_SIZE];
    real               noise_cache_im   [NOISE_CACHE_SIZE];
    longint            noise_cache_tag  [NOISE_CACHE_SIZE];

    // Gain
    real               gain_db;
    glj_gain_change_t  pending_gains    [               $];
    glj_gain_change_t  applied_gains    [               $];
    glj_gain_event_t   gain_events      [               $];

    // Counts
    int unsigned       clipped_count;
    int unsigned       full_scale_count;

    function new(int channel_number, glj_channel_config initial_settings);
      channel = channel_number;
      next_model_index = 0;
      block_base = 0;
      gain_db = 0.0;
      clipped_count = 0;
      full_scale_count = 0;
      glj_rrc_pulse::build();
      configure(initial_settings);
    endfunction

    // --------------------------------------------------------------------------
    // Setup
    // --------------------------------------------------------------------------

    // The simulator scrambles longer queues in sort() with a key, so the
    // steps are put in index order by insertion, which also keeps ties in order.
    static function void sort_level_steps(ref glj_level_step_t steps[$]);
      for (int next = 1; next < steps.size(); next++) begin
        glj_level_step_t item;
        int place;
        item  = steps[next];
        place = next;
        while (place > 0 && steps[place-1].index > item.index) begin
          steps[place] = steps[place-1];
          place--;
        end
        steps[place] = item;
      end
    endfunction

    // Replace the channel's signal. Indices, gain and counts carry on.
    function void configure(glj_channel_config new_settings);
      real total_power;
      real ray_power;
      real ecn0;
      real first_ray_power;

      settings = new_settings.copy();
      sort_level_steps(settings.level_steps);
      code = settings.make_code();

      // Total power sets the first ray, Ec/N0 sets the noise against it
      total_power = FULL_SCALE_POWER * 10.0 ** (settings.level_dbfs / 10.0);
      ecn0 = 10.0 ** (settings.ecn0_db / 10.0);
      ray_power = 1.0;
      if (settings.second_ray) begin
        ray_power += settings.ray_gain_re * settings.ray_gain_re +
            settings.ray_gain_im * settings.ray_gain_im +
            2.0 * settings.ray_gain_re * glj_rrc_pulse::raised_cosine(settings.ray_delay_chips);
      end
      first_ray_power = total_power / (ray_power + (settings.noise_enable ? 1.0 / ecn0 : 0.0));
      signal_amplitude = settings.signal_enable ? $sqrt(first_ray_power / 2.0) : 0.0;
      noise_deviation = settings.noise_enable ? $sqrt(first_ray_power / ecn0) : 0.0;

      noise_key =
          glj_counter_random::mix(settings.noise_seed ^ glj_counter_random::mix(64'(channel + 1)));
      foreach (noise_cache_tag[slot]) noise_cache_tag[slot] = NO_TAG;
    endfunction

    // Restart the block index at the next sample and drop words not yet in
    // effect. The gain in force stays, as it would in a real channelizer.
    function void block_reset();
      block_base = next_model_index;
      pending_gains.delete();
    endfunction

    function void clear_counts();
      clipped_count = 0;
      full_scale_count = 0;
    endfunction

    // Back to the channel's first sample with no gain applied, so a second
    // run sees exactly the samples of the first
    function void rewind();
      next_model_index = 0;
      block_base = 0;
      gain_db = 0.0;
      pending_gains.delete();
      applied_gains.delete();
      gain_events.delete();
      clear_counts();
      configure(settings);
    endfunction

    // --------------------------------------------------------------------------
    // Signal
    // --------------------------------------------------------------------------

    function real code_phase_at(longint model_index);
      return settings.code_phase_chips +
          real'(model_index) / SAMPLES_PER_CHIP * (1.0 + settings.code_doppler) -
          settings.delay_chips;
    endfunction

    // Sum of the chips around one code phase, each weighted by its pulse
    function void ray_sum(real phase, output real re, output real im);
      longint base;
      real    chip_re;
      real    chip_im;
      real    weight;
      base = longint'($floor(phase));
      re   = 0.0;
      im   = 0.0;
      for (longint k = base - SPAN + 1; k <= base + SPAN; k++) begin
        code.chip(k, chip_re, chip_im);
        weight = glj_rrc_pulse::value(phase - real'(k));
        re += chip_re * weight;
        im += chip_im * weight;
      end
    endfunction

    function void signal_at(longint model_index, output real re, output real im);
      real phase;
      real ray_phase;
      real low_phase;
      real high_phase;
      real echo_re;
      real echo_im;
      real cycles;
      real angle;
      real rotated_re;
      real rotated_im;

      if (!settings.signal_enable) begin
        re = 0.0;
        im = 0.0;
        return;
      end

      // Chips
      phase = code_phase_at(model_index);
      ray_phase = phase - settings.ray_delay_chips;
      low_phase = phase;
      high_phase = phase;
      if (settings.second_ray && ray_phase < low_phase) low_phase = ray_phase;
      if (settings.second_ray && ray_phase > high_phase) high_phase = ray_phase;
      code.span(longint'($floor(low_phase)) - SPAN + 1, longint'($floor(high_phase)) + SPAN);
      ray_sum(phase, re, im);
      if (settings.second_ray) begin
        ray_sum(ray_phase, echo_re, echo_im);
        re += settings.ray_gain_re * echo_re - settings.ray_gain_im * echo_im;
        im += settings.ray_gain_re * echo_im + settings.ray_gain_im * echo_re;
      end

      // Carrier, phase kept in cycles to hold precision over long runs
      cycles = settings.carrier_hz * real'(model_index) / SAMPLE_RATE_HZ;
      cycles -= $floor(cycles);
      angle = 2.0 * PI * cycles + settings.carrier_phase_rad;
      rotated_re = re * $cos(angle) - im * $sin(angle);
      rotated_im = re * $sin(angle) + im * $cos(angle);
      re = signal_amplitude * rotated_re;
      im = signal_amplitude * rotated_im;
    endfunction

    // --------------------------------------------------------------------------
    // Noise
    // --------------------------------------------------------------------------

    function void white_at(longint model_index, output real re, output real im);
      logic [NOISE_CACHE_BITS-1:0] slot;
      slot = model_index[NOISE_CACHE_BITS-1:0];
      if (noise_cache_tag[slot] != model_index) begin
        glj_counter_random::complex_normal(noise_key, model_index, noise_cache_re[slot],
                                           noise_cache_im[slot]);
        noise_cache_tag[slot] = model_index;
      end
      re = noise_cache_re[slot];
      im = noise_cache_im[slot];
    endfunction

    // White noise through the RRC at two samples per chip
    function void noise_at(longint model_index, output real re, output real im);
      real white_re;
      real white_im;
      re = 0.0;
      im = 0.0;
      if (!settings.noise_enable) return;
      for (int tap = 0; tap < NOISE_TAPS; tap++) begin
        white_at(model_index - longint'(tap) + longint'(NOISE_HALF_TAPS), white_re, white_im);
        re += glj_rrc_pulse::noise_taps[tap] * white_re;
        im += glj_rrc_pulse::noise_taps[tap] * white_im;
      end
      re *= noise_deviation;
      im *= noise_deviation;
    endfunction

    // --------------------------------------------------------------------------
    // Level, gain and quantisation
    // --------------------------------------------------------------------------

    function real level_scale_at(longint model_index);
      real level;
      level = settings.level_dbfs;
      foreach (settings.level_steps[step]) begin
        if (settings.level_steps[step].index <= model_index) begin
          level = settings.level_steps[step].level_dbfs;
        end
      end
      return 10.0 ** ((level - settings.level_dbfs) / 20.0);
    endfunction

    // Gain in force at a sample: from the words still pending for the next
    // sample on, from the history before it
    function real gain_db_at(longint model_index);
      real gain;
      if (model_index >= next_model_index) begin
        gain = gain_db;
        foreach (pending_gains[change]) begin
          if (pending_gains[change].index <= model_index) gain = pending_gains[change].gain_db;
        end
        return gain;
      end
      for (int change = applied_gains.size() - 1; change >= 0; change--) begin
        if (applied_gains[change].index <= model_index) return applied_gains[change].gain_db;
      end
      return 0.0;
    endfunction

    static function int quantise(real value, output bit clipped);
      real rounded;
      rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(0.5 - value);
      clipped = 1'b0;
      if (rounded > FULL_SCALE) begin
        rounded = FULL_SCALE;
        clipped = 1'b1;
      end else if (rounded < -FULL_SCALE) begin
        rounded = -FULL_SCALE;
        clipped = 1'b1;
      end
      return int'(rounded);
    endfunction

    // --------------------------------------------------------------------------
    // Samples
    // --------------------------------------------------------------------------

    function glj_chan_sample_t compute(longint model_index);
      glj_chan_sample_t sample;
      real              level_scale;
      real              linear_gain;
      level_scale = level_scale_at(model_index);
      signal_at(model_index, sample.signal_re, sample.signal_im);
      noise_at(model_index, sample.noise_re, sample.noise_im);
      sample.signal_re *= level_scale;
      sample.signal_im *= level_scale;
      sample.noise_re *= level_scale;
      sample.noise_im *= level_scale;
      sample.index = model_index - block_base;
      sample.gain_db = gain_db_at(model_index);
      linear_gain = 10.0 ** (sample.gain_db / 20.0);
      sample.i = quantise((sample.signal_re + sample.noise_re) * linear_gain, sample.clipped_i);
      sample.q = quantise((sample.signal_im + sample.noise_im) * linear_gain, sample.clipped_q);
      return sample;
    endfunction

    // The sample the channel would send next. Peeking does not advance the
    // channel, so a sample presented during reset can be drawn again.
    function glj_chan_sample_t peek_next();
      return compute(next_model_index);
    endfunction

    // Account for a sample as sent
    function void commit(glj_chan_sample_t sample);
      next_model_index++;
      while (pending_gains.size() != 0 && pending_gains[0].index < next_model_index) begin
        gain_db = pending_gains[0].gain_db;
        applied_gains.push_back(pending_gains.pop_front());
      end
      if (sample.clipped_i) clipped_count++;
      if (sample.clipped_q) clipped_count++;
      if (sample.i == FULL_SCALE || sample.i == -FULL_SCALE) full_scale_count++;
      if (sample.q == FULL_SCALE || sample.q == -FULL_SCALE) full_scale_count++;
    endfunction

    function glj_chan_sample_t next_sample();
      glj_chan_sample_t sample;
      sample = peek_next();
      commit(sample);
      return sample;
    endfunction

    // Any block index, past or future, without changing the channel
    function glj_chan_sample_t sample_at(longint index);
      return compute(index + block_base);
    endfunction

    // --------------------------------------------------------------------------
    // Gain words
    // --------------------------------------------------------------------------

    function longint accept_gain(logic [GAIN_INDEX_WIDTH-1:0] apply_field,
                                 logic [GAIN_WIDTH-1:0] gain);
      glj_gain_event_t  event_record;
      glj_gain_change_t change;
      longint           next_index;
      longint           distance;
      int               position;

      next_index = next_model_index - block_base;
      distance = (longint'(apply_field) - next_index) & GAIN_INDEX_MASK;
      event_record.next_index = next_index;
      event_record.apply_field = apply_field;
      event_record.gain = gain;
      event_record.distance = int'(distance);
      event_record.effect_index = (distance <= longint'(GAIN_WINDOW)) ? next_index + distance :
          next_index;
      gain_events.push_back(event_record);

      // Later words take over from earlier ones at the same index
      change.index = event_record.effect_index + block_base;
      change.gain_db = real'($signed(gain)) / GAIN_UNITS_PER_DB;
      position = pending_gains.size();
      while (position > 0 && pending_gains[position-1].index > change.index) position--;
      pending_gains.insert(position, change);
      return event_record.effect_index;
    endfunction

  endclass

  // ==========================================================================
  // Channelizer
  // ==========================================================================

  class glj_channelizer;

    glj_channel channels[$];

    function new();
      glj_channel_config settings;
      glj_channel        channel_model;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        settings = new();
        settings.seed_i = 64'(channel + 1);
        settings.seed_q = 64'(channel + 2);
        settings.noise_seed = 64'(channel + 1);
        channel_model = new(channel, settings);
        channels.push_back(channel_model);
      end
    endfunction

    function void configure(int channel, glj_channel_config settings);
      channels[channel].configure(settings);
    endfunction

    function glj_channel_config settings(int channel);
      return channels[channel].settings.copy();
    endfunction

    function glj_chan_sample_t next_sample(int channel);
      return channels[channel].next_sample();
    endfunction

    function glj_chan_sample_t peek_next(int channel);
      return channels[channel].peek_next();
    endfunction

    function void commit(int channel, glj_chan_sample_t sample);
      channels[channel].commit(sample);
    endfunction

    function glj_chan_sample_t sample_at(int channel, longint index);
      return channels[channel].sample_at(index);
    endfunction

    // Block index of the channel's next sample
    function longint next_index(int channel);
      return channels[channel].next_model_index - channels[channel].block_base;
    endfunction

    function longint accept_gain(int channel, logic [GAIN_INDEX_WIDTH-1:0] apply_field,
                                 logic [GAIN_WIDTH-1:0] gain);
      return channels[channel].accept_gain(apply_field, gain);
    endfunction

    function glj_gain_event_q gain_events(int channel);
      return channels[channel].gain_events;
    endfunction

    function real gain_db(int channel);
      return channels[channel].gain_db;
    endfunction

    function void block_reset();
      foreach (channels[channel]) channels[channel].block_reset();
    endfunction

    function void rewind();
      foreach (channels[channel]) channels[channel].rewind();
    endfunction

    function int unsigned clipped_count(int channel);
      return channels[channel].clipped_count;
    endfunction

    function int unsigned full_scale_count(int channel);
      return channels[channel].full_scale_count;
    endfunction

    // True code phase of the first ray at a block index, in [0, P)
    function real code_phase(int channel, longint index);
      real phase;
      real period;
      phase  = channels[channel].code_phase_at(index + channels[channel].block_base);
      period = real'(channels[channel].settings.period);
      return phase - period * $floor(phase / period);
    endfunction

  endclass

  // ==========================================================================
  // Theory figures
  // ==========================================================================

  // Reads the name-value lines that the theory script writes
  class glj_theory;

    real   values[string];
    string path;

    function bit load(string file_name);
      int    file;
      int    fields;
      string line;
      string name;
      real   value;
      path = file_name;
      file = $fopen(path, "r");
      if (file == 0) return 1'b0;
      forever begin
        if ($fgets(line, file) == 0) break;
        if (line.len() == 0 || line[0] == "#") continue;
        fields = $sscanf(line, "%s %f", name, value);
        if (fields == 2) values[name] = value;
      end
      $fclose(file);
      return values.num() != 0;
    endfunction

    function bit lookup(string name, output real value);
      value = 0.0;
      if (!values.exists(name)) return 1'b0;
      value = values[name];
      return 1'b1;
    endfunction

  endclass

endpackage
