// ============================================================================
// glj_stim_pkg.sv
// Random channel draws, channel order and ready patterns
// ============================================================================

// Classes take the names of what they model, not of the file
// verilator lint_off DECLFILENAME
package glj_stim_pkg;

  import glj_channelizer_base_pkg::*;
  import glj_channelizer_pkg::*;

  localparam longint PERIOD_MIN = 2;
  localparam real PPM = 1.0e-6;

  // ==========================================================================
  // Primitive polynomials
  // ==========================================================================

  class glj_poly_table;

    longint unsigned polys[int][$];

    function bit load(string path);
      int              file;
      int              degree;
      longint unsigned poly;
      string           line;
      file = $fopen(path, "r");
      if (file == 0) return 1'b0;
      forever begin
        if ($fgets(line, file) == 0) break;
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%d %h", degree, poly) == 2) polys[degree].push_back(poly);
      end
      $fclose(file);
      return polys.num() != 0;
    endfunction

    function int count(int degree);
      return polys.exists(degree) ? polys[degree].size() : 0;
    endfunction

    function longint unsigned pick(int degree, int unsigned selector);
      if (count(degree) == 0) $fatal(1, "glj_poly_table: no polynomial of degree %0d", degree);
      return polys[degree][selector%count(degree)];
    endfunction

  endclass

  // ==========================================================================
  // Channel draw
  // ==========================================================================

  // One channel of one trial. Tests set the ranges, call randomize() once
  // per trial and channel, and turn the draw into channel settings.
  //
  // randomize() draws only the trial seed, and post_randomize() maps a stream
  // from it onto the ranges. Constraints are not handed to the solver because
  // in Verilator 5.052 it returns clustered values and takes about 0.2 s a
  // call.
  class glj_channel_draw;

    // Ranges
    int                     degree_low                = MIN_DEGREE;
    int                     degree_high               = MAX_DEGREE;
    real                    truncated_probability     = 0.5;
    longint                 period_low                = PERIOD_MIN;
    real                    delay_low_chips           = 0.0;
    real                    delay_high_chips          = 1023.0;
    real                    doppler_max_ppm           = 10.0;
    real                    carrier_max_hz            = 20.0e3;
    real                    ecn0_low_db               = -20.0;
    real                    ecn0_high_db              = 0.0;
    real                    two_ray_probability       = 0.2;
    real                    ray_delay_low_chips       = 0.5;
    real                    ray_delay_high_chips      = 2.0;
    real                    ray_power_low_db          = -10.0;
    real                    ray_power_high_db         = -3.0;
    real                    level_low_dbfs            = -30.0;
    real                    level_high_dbfs           = -10.0;
    int                     steps_max                 = 0;
    longint                 step_index_low            = 0;
    longint                 step_index_high           = 76800;
    real                    step_max_db               = 30.0;

    rand bit         [63:0] trial_seed;

    // Draw
    int                     degree;
    bit                     truncated;
    longint                 period;
    longint unsigned        seed_i;
    longint unsigned        seed_q;
    int unsigned            poly_select_i;
    int unsigned            poly_select_q;
    real                    delay_chips;
    real                    code_doppler;
    real                    carrier_hz;
    real                    carrier_phase_rad;
    real                    ecn0_db;
    bit                     second_ray;
    real                    ray_delay_chips;
    real                    ray_power_db;
    real                    ray_phase_rad;
    real                    level_dbfs;
    longint unsigned        noise_seed;
    glj_level_step_t        steps                [$];

    static function real between(glj_random_stream stream, real low, real high);
      return low + (high - low) * stream.uniform();
    endfunction

    function void post_randomize();
      glj_random_stream stream;
      longint           full_period;
      longint           shortest;
      real              log_period;
      stream = new(trial_seed);

      // Codes
      degree = stream.range(degree_low, degree_high);
      full_period = (64'd1 << degree) - 1;
      seed_i = 1 + stream.next() % longint'(full_period);
      seed_q = 1 + stream.next() % longint'(full_period);
      poly_select_i = int'(stream.next() >> 32);
      poly_select_q = int'(stream.next() >> 32);

      // Truncated periods are log-uniform, so short codes that wrap inside a
      // run are common
      shortest = (period_low > PERIOD_MIN) ? period_low : PERIOD_MIN;
      truncated = stream.chance(truncated_probability) && shortest < full_period;
      period = full_period;
      if (truncated) begin
        log_period = between(stream, $ln(real'(shortest)), $ln(real'(full_period - 1)));
        period = longint'($floor($exp(log_period) + 0.5));
        if (period < shortest) period = shortest;
        if (period >= full_period) period = full_period - 1;
      end

      // Channel
      delay_chips = between(stream, delay_low_chips, delay_high_chips);
      code_doppler = between(stream, -doppler_max_ppm, doppler_max_ppm) * PPM;
      carrier_hz = between(stream, -carrier_max_hz, carrier_max_hz);
      carrier_phase_rad = between(stream, 0.0, 2.0 * PI);
      ecn0_db = between(stream, ecn0_low_db, ecn0_high_db);
      level_dbfs = between(stream, level_low_dbfs, level_high_dbfs);
      noise_seed = stream.next();

      // Second ray
      second_ray = stream.chance(two_ray_probability);
      ray_delay_chips = between(stream, ray_delay_low_chips, ray_delay_high_chips);
      ray_power_db = between(stream, ray_power_low_db, ray_power_high_db);
      ray_phase_rad = between(stream, 0.0, 2.0 * PI);

      // Power steps at increasing indices
      steps.delete();
      if (steps_max > 0) begin
        glj_level_step_t step;
        int              count;
        longint          spacing;
        count = stream.range(0, steps_max);
        spacing = (step_index_high - step_index_low) / (longint'(steps_max) + 1);
        step.index = step_index_low;
        step.level_dbfs = level_dbfs;
        for (int number = 0; number < count; number++) begin
          step.index += 1 + stream.next() % longint'(spacing);
          step.level_dbfs += between(stream, -step_max_db, step_max_db);
          steps.push_back(step);
        end
      end
    endfunction

    function glj_channel_config make_config(glj_poly_table polys);
      glj_channel_config settings;
      real               ray_amplitude;
      settings = new();
      settings.degree = degree;
      settings.poly_i = polys.pick(degree, poly_select_i);
      settings.poly_q = polys.pick(degree, poly_select_q);
      settings.seed_i = seed_i;
      settings.seed_q = seed_q;
      settings.period = period;
      settings.delay_chips = delay_chips;
      settings.code_doppler = code_doppler;
      settings.carrier_hz = carrier_hz;
      settings.carrier_phase_rad = carrier_phase_rad;
      settings.second_ray = second_ray;
      settings.ray_delay_chips = ray_delay_chips;
      ray_amplitude = 10.0 ** (ray_power_db / 20.0);
      settings.ray_gain_re = ray_amplitude * $cos(ray_phase_rad);
      settings.ray_gain_im = ray_amplitude * $sin(ray_phase_rad);
      settings.ecn0_db = ecn0_db;
      settings.level_dbfs = level_dbfs;
      settings.level_steps = steps;
      settings.noise_seed = noise_seed;
      return settings;
    endfunction

  endclass

  // ==========================================================================
  // Channel order
  // ==========================================================================

  typedef enum int {
    ORDER_ROUND_ROBIN,
    ORDER_RANDOM,
    ORDER_RUNS,
    ORDER_BURSTS
  } glj_order_e;

  // Decides, clock by clock, whether a sample is sent and of which channel.
  // Every order holds the average rate over a long run.
  class glj_interleaver;

    glj_order_e       order;
    real              rate;
    int               channels  [$];
    int               run_low        = 64;
    int               run_high       = 4096;
    int               burst_low      = 8;
    int               burst_high     = 256;

    glj_random_stream stream;
    real              credit;
    int               position;
    int               current;
    int               remaining;
    int               gap;

    function new(glj_order_e channel_order, real average_rate, longint unsigned seed,
                 bit [NUM_CHANNELS-1:0] channel_mask = '1);
      order  = channel_order;
      rate   = average_rate;
      stream = new(seed);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (channel_mask[channel]) channels.push_back(channel);
      end
      credit = 0.0;
      position = 0;
      current = channels[0];
      remaining = 0;
      gap = 0;
    endfunction

    function int any_channel();
      return channels[stream.range(0, channels.size()-1)];
    endfunction

    // Idle clocks that bring a stretch of busy clocks down to the rate
    function int gap_after(int busy);
      return int'(real'(busy) * (1.0 / rate - 1.0));
    endfunction

    function bit next(output int channel);
      channel = current;
      case (order)
        ORDER_ROUND_ROBIN: begin
          credit += rate;
          if (credit < 1.0) return 1'b0;
          credit -= 1.0;
          channel  = channels[position];
          position = (position + 1 == channels.size()) ? 0 : position + 1;
          return 1'b1;
        end

        ORDER_RANDOM: begin
          if (!stream.chance(rate)) return 1'b0;
          channel = any_channel();
          return 1'b1;
        end

        // Long runs of one channel at one sample per clock
        ORDER_RUNS: begin
          if (gap > 0) begin
            gap--;
            return 1'b0;
          end
          if (remaining == 0) begin
            current = any_channel();
            remaining = stream.range(run_low, run_high);
            gap = gap_after(remaining);
          end
          remaining--;
          channel = current;
          return 1'b1;
        end

        // Bursts of random channels at one sample per clock, then a gap
        default: begin
          if (remaining == 0 && gap > 0) begin
            gap--;
            return 1'b0;
          end
          if (remaining == 0) begin
            remaining = stream.range(burst_low, burst_high);
            gap = gap_after(remaining);
          end
          remaining--;
          channel = any_channel();
          return 1'b1;
        end
      endcase
    endfunction

  endclass

  // ==========================================================================
  // Ready patterns
  // ==========================================================================

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALLS,
    READY_NEVER
  } glj_ready_e;

  // TREADY of a testbench receiver, one value per clock
  class glj_ready_pattern;

    glj_ready_e       mode;
    real              probability = 0.5;
    int               open_low    = 1;
    int               open_high   = 64;
    int               stall_low   = 1;
    int               stall_high  = 2000;

    glj_random_stream stream;
    bit               ready;
    int               remaining;

    function new(glj_ready_e ready_mode, longint unsigned seed);
      mode = ready_mode;
      stream = new(seed);
      ready = 1'b1;
      remaining = 0;
    endfunction

    function bit next();
      case (mode)
        READY_ALWAYS: return 1'b1;
        READY_NEVER:  return 1'b0;
        READY_RANDOM: return stream.chance(probability);
        default: begin
          if (remaining == 0) begin
            ready = !ready;
            remaining = ready ? stream.range(open_low, open_high) :
                stream.range(stall_low, stall_high);
          end
          remaining--;
          return ready;
        end
      endcase
    endfunction

  endclass

endpackage
