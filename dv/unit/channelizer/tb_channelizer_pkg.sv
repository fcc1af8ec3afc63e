// ============================================================================
// tb_channelizer_pkg.sv
// Reference pulse, code and block for the calibration test
// ============================================================================

// Classes take the names of what they model, not of the file
// verilator lint_off DECLFILENAME
package tb_channelizer_pkg;

  import glj_channelizer_base_pkg::*;
  import glj_channelizer_pkg::*;
  import glj_stim_axis_pkg::*;

  localparam int REFERENCE_STEPS = 512;
  localparam int REFERENCE_SPAN = 8;
  localparam int REFERENCE_SIZE = 2 * REFERENCE_SPAN * REFERENCE_STEPS + 1;
  localparam int SIMPSON_POINTS = 64;

  // ==========================================================================
  // Reference pulse
  // ==========================================================================

  // The RRC taken from its spectrum, the square root of the raised cosine,
  // by integrating the transition band numerically, so it shares no formula
  // with the model
  class reference_pulse;

    static real samples[REFERENCE_SIZE];
    static bit built = 1'b0;

    static function real evaluate(real t);
      real beta;
      real inner;
      real width;
      real step;
      real total;
      real frequency;
      real weight;
      real shape;
      real wave;
      beta  = RRC_ROLLOFF;
      inner = (1.0 - beta) / 2.0;
      width = beta;

      // Flat band
      if (t == 0.0) total = 1.0 - beta;
      else total = $sin(2.0 * PI * inner * t) / (PI * t);

      // Transition band, both sides, Simpson's rule
      step = width / SIMPSON_POINTS;
      for (int point = 0; point <= SIMPSON_POINTS; point++) begin
        frequency = inner + point * step;
        weight = (point == 0 || point == SIMPSON_POINTS) ? 1.0 : ((point % 2 == 1) ? 4.0 : 2.0);
        shape = $cos(PI / (2.0 * beta) * (frequency - inner));
        wave = $cos(2.0 * PI * frequency * t);
        total += 2.0 * step / 3.0 * weight * shape * wave;
      end
      return total;
    endfunction

    static function void build();
      if (built) return;
      foreach (samples[index]) begin
        samples[index] = evaluate(real'(index) / REFERENCE_STEPS - REFERENCE_SPAN);
      end
      built = 1'b1;
    endfunction

    static function real value(real t);
      real position;
      int  index;
      if (t <= -REFERENCE_SPAN || t >= REFERENCE_SPAN) return 0.0;
      position = (t + REFERENCE_SPAN) * REFERENCE_STEPS;
      index = int'($floor(position));
      if (index >= REFERENCE_SIZE - 1) index = REFERENCE_SIZE - 2;
      return samples[index] + (position - index) * (samples[index+1] - samples[index]);
    endfunction

  endclass

  // ==========================================================================
  // Reference code
  // ==========================================================================

  // One period of chips, stepped from the seed as the interface defines them
  class reference_code;

    bit     chip_i [];
    bit     chip_q [];
    longint period;

    function new(glj_channel_config settings);
      longint unsigned mask;
      longint unsigned state_i;
      longint unsigned state_q;
      period = longint'(settings.period);
      chip_i = new[int'(period)];
      chip_q = new[int'(period)];
      mask = (64'd1 << settings.degree) - 1;
      state_i = settings.seed_i;
      state_q = settings.seed_q;
      for (longint k = 0; k < period; k++) begin
        chip_i[k] = state_i[settings.degree-1];
        chip_q[k] = state_q[settings.degree-1];
        state_i   = ((state_i << 1) & mask) ^ (chip_i[k] ? settings.poly_i : 64'd0);
        state_q   = ((state_q << 1) & mask) ^ (chip_q[k] ? settings.poly_q : 64'd0);
      end
    endfunction

    function void chip(longint k, output real re, output real im);
      longint index;
      index = k % period;
      if (index < 0) index += period;
      re = chip_i[index] ? -1.0 : 1.0;
      im = chip_q[index] ? -1.0 : 1.0;
    endfunction

  endclass

  // Round half away from zero and saturate to the symmetric full scale
  function automatic int reference_quantise(real value);
    if (value >= FULL_SCALE) return FULL_SCALE;
    if (value <= -FULL_SCALE) return -FULL_SCALE;
    return int'(value);
  endfunction

  // ==========================================================================
  // Block stand-in
  // ==========================================================================

  // A word is sent once its channel has reached the trigger index. Its A is
  // the trigger plus the offset, or the index at sending plus the offset.
  typedef struct {
    int          channel;
    longint      trigger;
    int          offset;
    bit          from_trigger;
    logic [15:0] gain;
  } planned_word_t;

  typedef struct {
    int          channel;
    longint      next_index;
    logic [15:0] apply_field;
    logic [15:0] gain;
    longint      effect_index;
  } expected_word_t;

  // Plays the block's side of the sample and gain streams. It counts each
  // channel's samples as the block does and sends the planned gain words.
  // The index at which a word applies is worked out here from the interface
  // rule, on the clock on which the word is accepted.
  class block_stub;

    glj_source_vif         sample_vif;
    glj_source_vif         gain_vif;
    longint                received   [NUM_CHANNELS];
    logic           [31:0] data       [NUM_CHANNELS] [$];
    planned_word_t         plan       [           $];
    expected_word_t        accepted   [           $];
    bit                    presenting;
    expected_word_t        current;
    bit                    stop;

    function new(glj_source_vif sample_stream, glj_source_vif gain_stream);
      sample_vif = sample_stream;
      gain_vif   = gain_stream;
      foreach (received[channel]) received[channel] = 0;
      presenting = 1'b0;
      stop = 1'b0;
    endfunction

    function longint total_received();
      longint total;
      total = 0;
      foreach (received[channel]) total += received[channel];
      return total;
    endfunction

    function void pick_word();
      for (int index = 0; index < plan.size(); index++) begin
        if (received[plan[index].channel] >= plan[index].trigger) begin
          current.channel = plan[index].channel;
          current.apply_field = 16'((plan[index].from_trigger ? plan[index].trigger :
                                     received[current.channel]) + longint'(plan[index].offset));
          current.gain = plan[index].gain;
          plan.delete(index);
          presenting = 1'b1;
          return;
        end
      end
    endfunction

    task run();
      longint distance;
      while (!stop) begin
        @(sample_vif.monitor_cb);

        // Reset restarts every index and drops the word in hand
        if (!sample_vif.monitor_cb.i_rst_n) begin
          foreach (received[channel]) received[channel] = 0;
          presenting = 1'b0;
          gain_vif.source_cb.tvalid <= 1'b0;
          continue;
        end

        // Sample first, so a word on the same clock sees it counted
        if (sample_vif.monitor_cb.tvalid && sample_vif.monitor_cb.tready) begin
          data[sample_vif.monitor_cb.tuser].push_back(sample_vif.monitor_cb.tdata);
          received[sample_vif.monitor_cb.tuser]++;
        end

        if (presenting && gain_vif.monitor_cb.tready) begin
          current.next_index = received[current.channel];
          distance = (longint'(current.apply_field) - current.next_index) & 64'hFFFF;
          current.effect_index = (distance <= 256) ? current.next_index + distance :
              current.next_index;
          accepted.push_back(current);
          presenting = 1'b0;
        end

        if (!presenting) pick_word();
        gain_vif.source_cb.tvalid <= presenting;
        gain_vif.source_cb.tdata  <= {current.apply_field, current.gain};
        gain_vif.source_cb.tuser  <= CHANNEL_WIDTH'(current.channel);
        gain_vif.source_cb.tlast  <= 1'b0;
      end
    endtask

  endclass

  // Gain in dB that the accepted words put in force at each index of a
  // channel. Each word holds from its own index, so the words are taken in
  // order of that index, and in order of acceptance at the same index.
  function automatic void expected_gains(expected_word_t words[$], int channel, longint count,
                                         ref real gain_db[]);
    expected_word_t ordered  [$];
    int             position;
    foreach (words[word]) begin
      if (words[word].channel != channel) continue;
      position = ordered.size();
      while (position > 0 && ordered[position-1].effect_index > words[word].effect_index) begin
        position--;
      end
      ordered.insert(position, words[word]);
    end
    gain_db = new[int'(count)];
    foreach (gain_db[index]) gain_db[index] = 0.0;
    foreach (ordered[word]) begin
      for (longint index = ordered[word].effect_index; index < count; index++) begin
        gain_db[index] = real'($signed(ordered[word].gain)) / 64.0;
      end
    end
  endfunction

endpackage
