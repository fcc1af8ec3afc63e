// ============================================================================
// glj_top_scoreboard.svh
// Records and gain words of glj_top against the model
// ============================================================================

class glj_top_record;
  logic [127:0] words[$];
  int kind;
  int ch;
  int gen;
  int event_code;
  bit run_clamp;
  int unsigned index;
  int unsigned segment;
  int unsigned interval;
  int unsigned segments;
  bit sat;
  bit code_lock;
  bit freq_lock;
  int unsigned prompt_mag;
  int unsigned ref_index;
  longint freq;
  longint unsigned code_phase;
  acq_seen_t acq;
  string reserved_error;

  function new(logic [127:0] record_words[$]);
    logic [127:0] w0;
    logic [127:0] w1;
    words = record_words;
    w0 = words[0];
    kind = int'(w0[127:124]);
    ch = int'(w0[123:119]);
    gen = int'(w0[118:115]);
    reserved_error = "";
    if ($isunknown(w0)) reserved_error = "unknown bits in word 0";
    if (kind == KIND_TRACK) begin
      interval = 32'(w0[111:96]);
      segments = 32'(w0[95:88]);
      sat = w0[82];
      code_lock = w0[81];
      freq_lock = w0[80];
      prompt_mag = 32'(w0[79:64]);
      ref_index = w0[63:32];
      if (w0[114:112] != 0 || w0[87:83] != 0 || w0[31:0] != 0) begin
        reserved_error = "reserved bits of word 0 set";
      end
      if (words.size() == 2) begin
        w1 = words[1];
        freq = longint'(signed'(w1[127:88]));
        code_phase = 64'(w1[87:47]);
        if (w1[46:0] != 0) reserved_error = "reserved bits of word 1 set";
        if ($isunknown(w1)) reserved_error = "unknown bits in word 1";
      end
    end else if (kind == KIND_ACQ) begin
      acq.detected = w0[114];
      acq.aborted = w0[113];
      acq.gain_change = w0[112];
      acq.attempt = 32'(w0[111:108]);
      acq.noise_sum = 64'(w0[107:64]);
      acq.capture_index = w0[63:32];
      acq.half_chip = 32'(w0[25:0]);
      if (w0[31:26] != 0) reserved_error = "reserved bits of acquisition word 0 set";
      if (words.size() == 3) begin
        for (int k = 0; k < ACQ_PEAKS; k++) begin
          acq.energy[k]   = 64'(words[1][127-32*k-:32]);
          acq.position[k] = 32'(words[2][107-27*k-:27]);
        end
        acq.cells = 32'(words[2][127:112]);
        if (words[2][111:108] != 0) reserved_error = "reserved bits of acquisition word 2 set";
        if ($isunknown(words[1]) || $isunknown(words[2])) begin
          reserved_error = "unknown bits in acquisition words";
        end
      end
    end else if (kind == KIND_EVENT) begin
      event_code = int'(w0[111:108]);
      run_clamp = w0[96];
      index = w0[95:64];
      segment = 32'(w0[63:48]);
      if (w0[114:112] != 0 || w0[107:97] != 0 || w0[47:0] != 0) begin
        reserved_error = "reserved bits of the event word set";
      end
    end
  endfunction

  function int expected_words();
    if (kind == KIND_ACQ) return 3;
    return (kind == KIND_TRACK) ? 2 : 1;
  endfunction

  function string describe();
    if (kind == KIND_EVENT) begin
      return $sformatf("event ch %0d gen %0d code %0d index %0d seg %0d clamp %0d", ch, gen,
                       event_code, index, segment, run_clamp);
    end
    if (kind == KIND_TRACK) begin
      return $sformatf(
          "track ch %0d gen %0d interval %0d N %0d sref %0d freq %0d phase %0.5f mag %0d lock %0d%0d sat %0d",
          ch,
          gen,
          interval,
          segments,
          ref_index,
          freq,
          real'(code_phase) / PHASE_SCALE,
          prompt_mag,
          code_lock,
          freq_lock,
          sat
      );
    end
    if (kind == KIND_ACQ) begin
      return $sformatf(
          "acquisition ch %0d gen %0d attempt %0d detected %0d aborted %0d gain change %0d S0 %0d h0 %0d noise %0d cells %0d peaks %0d@%0d %0d@%0d %0d@%0d %0d@%0d",
          ch,
          gen,
          acq.attempt,
          acq.detected,
          acq.aborted,
          acq.gain_change,
          acq.capture_index,
          acq.half_chip,
          acq.noise_sum,
          acq.cells,
          acq.energy[0],
          acq.position[0],
          acq.energy[1],
          acq.position[1],
          acq.energy[2],
          acq.position[2],
          acq.energy[3],
          acq.position[3]
      );
    end
    return $sformatf("record type %0d ch %0d gen %0d, %0d words", kind, ch, gen, words.size());
  endfunction
endclass

// ============================================================================
// Scoreboard
// ============================================================================

class glj_top_scoreboard;
  localparam int unsigned HALF_INDEX = 32'h8000_0000;
  localparam int unsigned LATE_AMBIGUITY = 64;

  // Record latency bounds of the interface specification, section 10
  localparam longint unsigned TRACK_LATENCY = 600;
  localparam longint unsigned LOCK_LATENCY = 410;
  localparam longint unsigned COMMAND_LATENCY = 140;
  localparam int SAMPLE_HISTORY = 16384;
  localparam int LATENCY_KINDS = 5;
  localparam int unsigned INDEX_LAG = 8;

  glj_model model;
  int unsigned seed;

  int unsigned errors;
  int unsigned print_limit;
  string first_error;
  int unsigned track_matched;
  int unsigned track_per_ch[MAX_CHANNELS];
  int unsigned sat_per_ch[MAX_CHANNELS];
  int unsigned events_matched;
  int unsigned clamp_per_ch[MAX_CHANNELS];
  int unsigned clamp_open;
  int unsigned acq_matched;
  int unsigned acq_per_ch[MAX_CHANNELS];
  int unsigned stale_dropped;
  int unsigned arms_resolved;
  bit allow_drops;
  int unsigned dropped;
  int unsigned gain_matched;
  int unsigned gain_late;
  int unsigned gain_replaced;
  int unsigned apply_checked;

  // FLL lock flag compared exactly, set, and with |F_N| one below or at
  // the threshold
  int unsigned lock_flag_checked;
  int unsigned lock_flag_set;
  int unsigned lock_flag_below;
  int unsigned lock_flag_at;

  // Record frequency against the regression rounding band while C is zero
  localparam real BAND_SLACK = 1.0e-3;
  int unsigned band_checked;
  real band_low;
  real band_high;

  // Generation of a run that saw an FLL gain or FREQ_LOCK_THRESHOLD
  // change while it ran, -1 for none
  int loop_write_gen[MAX_CHANNELS];
  real worst_freq;
  real worst_phase;
  real worst_mag;
  real worst_gain;

  // Closer code phase bound of a test of the coherent residual, zero when
  // only the record tolerance applies
  real tight_phase;

  // Set while records are tried against several expectations
  bit probing;

  // Record latency: the clock of every recent sample and STOP, and per kind
  // the records measured, skipped for TREADY low and the worst latency
  longint unsigned sample_clock[MAX_CHANNELS][SAMPLE_HISTORY];
  int unsigned sample_number[MAX_CHANNELS][SAMPLE_HISTORY];
  int unsigned stop_index[MAX_CHANNELS][$];
  longint unsigned stop_clock[MAX_CHANNELS][$];
  longint unsigned shown_clock;
  longint unsigned ready_low_clock;
  int unsigned latency_checked[LATENCY_KINDS];
  int unsigned latency_skipped[LATENCY_KINDS];
  longint unsigned latency_worst[LATENCY_KINDS];

  // Gain word state per channel
  int next_block[MAX_CHANNELS];
  int anchor_block[MAX_CHANNELS];
  real anchor_gain[MAX_CHANNELS];
  real anchor_integrator[MAX_CHANNELS];
  int last_gain[MAX_CHANNELS];
  int unsigned late_count[MAX_CHANNELS];
  int unsigned replaced_count[MAX_CHANNELS];

  // Blocks whose words arrived, in order, and the last word's classification
  int unsigned word_blocks[MAX_CHANNELS][$];
  bit word_lates[MAX_CHANNELS][$];
  bit word_matched;
  bit word_late;

  // Channel's next index when the word now arriving was first presented
  int unsigned shown_low;
  int unsigned shown_high;

  // Order of the words across channels against the model's round robin,
  // checked by the tests that keep TREADY changes clear of block ends or
  // with +gain_order
  bit gain_order;
  int unsigned gain_order_count;

  function new(glj_model reference_model, int unsigned run_seed);
    model  = reference_model;
    seed   = run_seed;
    errors = 0;
    if (!$value$plusargs("print_limit=%d", print_limit)) print_limit = 20;
    first_error = "";
    allow_drops = 0;
    probing = 0;
    dropped = 0;
    arms_resolved = 0;
    word_matched = 0;
    word_late = 0;
    tight_phase = 0.0;
    gain_order = $test$plusargs("gain_order");
    foreach (track_per_ch[ch]) track_per_ch[ch] = 0;
    foreach (sat_per_ch[ch]) sat_per_ch[ch] = 0;
    foreach (clamp_per_ch[ch]) clamp_per_ch[ch] = 0;
    clamp_open = 0;
    foreach (acq_per_ch[ch]) acq_per_ch[ch] = 0;
    acq_matched = 0;
    lock_flag_checked = 0;
    lock_flag_set = 0;
    lock_flag_below = 0;
    lock_flag_at = 0;
    band_checked = 0;
    band_low = 0.0;
    band_high = 0.0;
    foreach (latency_checked[k]) begin
      latency_checked[k] = 0;
      latency_skipped[k] = 0;
      latency_worst[k]   = 0;
    end
    foreach (sample_number[ch, k]) sample_number[ch][k] = 32'hFFFF_FFFF;
    flush();
  endfunction

  function void fail(string text);
    errors++;
    if (errors == 1) first_error = $sformatf("seed %0d, %s", seed, text);
    if (errors <= print_limit) $display("scoreboard: %s", text);
  endfunction

  // Everything in flight is lost in a reset
  function void flush();
    gain_order_count = 0;
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      next_block[ch] = 0;
      anchor_block[ch] = -1;
      anchor_gain[ch] = 0.0;
      anchor_integrator[ch] = 0.0;
      last_gain[ch] = 0;
      late_count[ch] = 0;
      replaced_count[ch] = 0;
      word_blocks[ch].delete();
      word_lates[ch].delete();
      stop_index[ch].delete();
      stop_clock[ch].delete();
      loop_write_gen[ch] = -1;
    end
  endfunction

  // Restart of the gain word bookkeeping when the AGC of a channel is enabled
  function void agc_enabled(int ch);
    next_block[ch] = 0;
    anchor_block[ch] = -1;
    anchor_gain[ch] = 0.0;
    anchor_integrator[ch] = 0.0;
    late_count[ch] = 0;
    replaced_count[ch] = 0;
    word_blocks[ch].delete();
    word_lates[ch].delete();
  endfunction

  // ==========================================================================
  // Records
  // ==========================================================================

  function string compare_track(glj_exp_record exp, glj_top_record got);
    string diff;
    real freq_tol;
    real phase_exp;
    real phase_got;
    real distance;
    real mag_tol;
    int unsigned ref_exp;
    diff = "";
    if (got.interval != exp.interval) diff = {diff, " interval"};
    if (got.segments != exp.segments) diff = {diff, " N"};
    if (exp.sat_care && got.sat != exp.sat) diff = {diff, " saturation"};
    if (got.code_lock != exp.code_lock) diff = {diff, " code lock"};
    if (exp.freq_lock_care && got.freq_lock != exp.freq_lock) diff = {diff, " frequency lock"};

    // Magnitude
    mag_tol = mag_tolerance(exp.prompt_mag);
    if (!probing && abs_real(real'(got.prompt_mag) - exp.prompt_mag) > worst_mag) begin
      worst_mag = abs_real(real'(got.prompt_mag) - exp.prompt_mag);
    end
    if (abs_real(real'(got.prompt_mag) - clamp(exp.prompt_mag, 0.0, MAG_MAX)) > mag_tol) begin
      diff = {diff, " magnitude"};
    end

    // Frequency
    freq_tol = freq_tolerance(int'(exp.segments)) * REC_FREQ_SCALE;
    if (!probing && abs_real(real'(got.freq) - exp.freq) > worst_freq) begin
      worst_freq = abs_real(real'(got.freq) - exp.freq);
    end
    if (abs_real(real'(got.freq) - exp.freq) > freq_tol) diff = {diff, " frequency"};
    if (correction_known_zero(got.ch, got.gen) && !in_band(exp, got)) begin
      diff = {diff, " frequency rounding"};
    end

    // Reference index, one sample either way when the middle chip sits on a sample
    phase_exp = exp.code_phase;
    ref_exp   = exp.ref_index;
    if (got.ref_index != ref_exp) begin
      // The code phase advances half a chip per sample
      if (got.ref_index == ref_exp + 1 && exp.ref_time > 1.0 - TIME_MARGIN) begin
        phase_exp = mod_real(phase_exp + 0.5, real'(exp.period));
      end else if (got.ref_index == ref_exp - 1 && exp.ref_time < TIME_MARGIN) begin
        phase_exp = mod_real(phase_exp - 0.5, real'(exp.period));
      end else begin
        diff = {diff, " reference_model index"};
      end
    end

    // Code phase on the circle of the period
    phase_got = real'(got.code_phase) / PHASE_SCALE;
    distance  = circular_distance(phase_got, phase_exp, real'(exp.period));
    if (!probing && distance > worst_phase) worst_phase = distance;
    if (distance > PHASE_TOLERANCE) diff = {diff, " code phase"};
    if (tight_phase > 0.0 && distance > tight_phase) diff = {diff, " code phase (tight)"};
    return diff;
  endfunction

  function string compare_event(glj_exp_record exp, glj_top_record got);
    string diff;
    diff = "";
    if (got.event_code != int'(exp.event_code)) diff = {diff, " event"};
    if (exp.index_care && got.index != exp.index) begin
      if (!((got.index == exp.index + 1 && exp.index_time > 1.0 - TIME_MARGIN)
          || (got.index == exp.index - 1 && exp.index_time < TIME_MARGIN))) begin
        diff = {diff, " index"};
      end
    end
    if (exp.segment_care && got.segment != exp.segment) diff = {diff, " segment"};
    if (exp.run_clamp_care && got.run_clamp != exp.run_clamp) diff = {diff, " run clamp"};
    return diff;
  endfunction

  function string compare_acq(glj_exp_record exp, glj_top_record got);
    string diff;
    diff = "";
    if (got.acq.attempt != exp.attempt) diff = {diff, " attempt"};
    if (got.acq.aborted != exp.acq_aborted) diff = {diff, " aborted"};
    if (exp.gain_change_care && got.acq.gain_change != exp.gain_change) begin
      diff = {diff, " gain change"};
    end
    if (got.acq.capture_index != exp.capture_index) diff = {diff, " S0"};
    if (got.acq.half_chip != exp.half_chip) diff = {diff, " h0"};
    if (exp.acq_aborted) begin
      if (got.acq.detected || got.acq.noise_sum != 0 || got.acq.cells != 0)
        diff = {diff, " result"};
      for (int k = 0; k < ACQ_PEAKS; k++) begin
        if (got.acq.energy[k] != 0 || got.acq.position[k] != 0) diff = {diff, " peaks"};
      end
      return diff;
    end
    if (exp.search == null) return {diff, " capture"};
    return {diff, exp.search.compare(got.acq)};
  endfunction

  function string compare(glj_exp_record exp, glj_top_record got);
    string diff;
    diff = "";
    if (got.kind != int'(exp.kind)) return " type";
    if (got.gen != exp.gen) diff = {diff, " generation"};
    if (got.kind == KIND_ACQ) return {diff, compare_acq(exp, got)};
    if (got.kind == KIND_TRACK) return {diff, compare_track(exp, got)};
    return {diff, compare_event(exp, got)};
  endfunction

  // ==========================================================================
  // FLL lock flag
  // ==========================================================================

  // F_N of a record whose correction C is zero, from the frequency field
  // and CH_NCO_FREQ
  static function longint nco_error(longint freq, int nco_freq);
    logic [39:0] residual;
    residual = 40'(freq - longint'(nco_freq) * 256);
    return (longint'(signed'(residual)) + 128) >>> 8;
  endfunction

  // A running channel reads these registers at segments and intervals of
  // its own choosing, so a run that saw one of them change is left out
  function void loop_write(int unsigned addr, int unsigned data);
    bit changed;
    for (int ch = 0; ch < model.num_channels; ch++) begin
      if (model.chan[ch].state == ST_IDLE || model.chan[ch].state == ST_LOST) continue;
      case (addr)
        REG_FLL_KP_PULLIN, REG_FLL_KI_PULLIN, REG_FLL_KP_TRACK, REG_FLL_KI_TRACK:
        changed = model.fll_en && (data & MASK_HALF) != 0;
        REG_FREQ_LOCK_THRESHOLD: changed = data != model.chan[ch].loop.freq_lock_threshold;
        default: changed = 0;
      endcase
      if (changed) loop_write_gen[ch] = int'(model.chan[ch].gen);
    end
  endfunction

  // Without the FLL, or with all four gains zero from the start of the run,
  // C stays zero
  function bit correction_zero(int ch);
    loop_cfg_t loop;
    loop = model.chan[ch].loop;
    if (!model.fll_en) return 1;
    return loop.fll_kp_pullin == 0 && loop.fll_ki_pullin == 0 && loop.fll_kp_track == 0
        && loop.fll_ki_track == 0;
  endfunction

  // A record of the model's current run, with C zero throughout. Records
  // of an ended run are left out, because the run's settings are no longer
  // held.
  function bit correction_known_zero(int ch, int gen);
    if (gen != int'(model.chan[ch].gen)) return 0;
    if (loop_write_gen[ch] >= 0 && loop_write_gen[ch] != int'(model.chan[ch].gen)) begin
      loop_write_gen[ch] = -1;
    end
    return loop_write_gen[ch] != gen && correction_zero(ch);
  endfunction

  // With C zero the model's phases are the design's, so F_rec must lie in
  // (-1 - e, 1/2 + e] of the model's F · 2^8, e = 2^-32 |F · 2^8|. The
  // slack covers the double rounding of a 40-bit field.
  function bit in_band(glj_exp_record exp, glj_top_record got);
    real residual;
    real offset;
    real spread;
    residual = wrap_freq(exp.freq - real'(model.chan[got.ch].cfg.nco_freq) * REC_FREQ_SCALE);
    offset = wrap_freq(real'(got.freq) - exp.freq);
    spread = abs_real(residual) / 4294967296.0 + BAND_SLACK;
    if (!probing) begin
      if (band_checked == 0 || offset < band_low) band_low = offset;
      if (band_checked == 0 || offset > band_high) band_high = offset;
      band_checked++;
    end
    return offset > -1.0 - spread && offset <= 0.5 + spread;
  endfunction

  static function real wrap_freq(real value);
    return value - REC_FREQ_WRAP * $floor(value / REC_FREQ_WRAP + 0.5);
  endfunction

  // Flag against |F_N| < FREQ_LOCK_THRESHOLD
  function void check_lock_flag(glj_top_record got);
    int ch;
    longint error_nco;
    longint magnitude;
    longint threshold;
    bit expected;
    ch = got.ch;
    if (!correction_known_zero(ch, got.gen)) return;

    error_nco = nco_error(got.freq, model.chan[ch].cfg.nco_freq);
    magnitude = (error_nco < 0) ? -error_nco : error_nco;
    threshold = longint'(model.chan[ch].loop.freq_lock_threshold);
    expected = magnitude < threshold;
    lock_flag_checked++;
    if (expected) lock_flag_set++;
    if (magnitude == threshold - 1) lock_flag_below++;
    if (magnitude == threshold) lock_flag_at++;
    if (got.freq_lock != expected) begin
      fail($sformatf(
           "ch %0d interval %0d: FLL lock flag expected %0d, seen %0d, F_N %0d with CH_NCO_FREQ %0d and FREQ_LOCK_THRESHOLD %0d in %s",
           ch,
           got.interval,
           expected,
           got.freq_lock,
           error_nco,
           model.chan[ch].cfg.nco_freq,
           threshold,
           got.describe()
           ));
    end
  endfunction

  function void lock_flag_report(string name);
    $display("%s: FLL lock flag compared exactly in %0d track records, %0d set, |F_N| one below the threshold in %0d and at it in %0d",
             name, lock_flag_checked, lock_flag_set, lock_flag_below, lock_flag_at);
    if (band_checked > 0) begin
      $display("%s: frequency within the rounding band in %0d track records, F_rec - F 2^8 from %0.4f to %0.4f",
               name, band_checked, band_low, band_high);
    end
  endfunction

  // ==========================================================================
  // Record latency
  // ==========================================================================

  static function string latency_name(int slot);
    case (slot)
      0: return "track record";
      1: return "started event";
      2: return "track event";
      3: return "lock-lost event";
      default: return "stopped event";
    endcase
  endfunction

  static function longint unsigned latency_bound(int slot);
    case (slot)
      0: return TRACK_LATENCY;
      2, 3: return LOCK_LATENCY;
      default: return COMMAND_LATENCY;
    endcase
  endfunction

  function void sample_seen(int ch, int unsigned index, longint unsigned clock);
    sample_clock[ch][index%SAMPLE_HISTORY]  = clock;
    sample_number[ch][index%SAMPLE_HISTORY] = index;
  endfunction

  // Accepted STOP and the channel's next index after that clock
  function void stop_seen(int ch, int unsigned index, longint unsigned clock);
    stop_index[ch].push_back(index);
    stop_clock[ch].push_back(clock);
  endfunction

  // A record is timed when its first word is first presented, while the
  // samples it is tied to are still in the history
  function void presented(longint unsigned clock, longint unsigned ready_low, logic [127:0] word);
    glj_top_record got;
    logic [127:0] first[$];
    int found;
    shown_clock = clock;
    ready_low_clock = ready_low;
    first.push_back(word);
    got = new(first);
    if (got.ch >= model.num_channels || got.reserved_error != "") return;
    if (got.kind == KIND_EVENT) event_latency(got);
    if (got.kind != KIND_TRACK) return;
    found = -1;
    foreach (model.chan[got.ch].records[k]) begin
      if (model.chan[got.ch].records[k].kind == KIND_TRACK
          && model.chan[got.ch].records[k].interval == got.interval
          && model.chan[got.ch].records[k].gen == got.gen) begin
        found = k;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("ch %0d: no model record to time %s", got.ch, got.describe()));
      return;
    end
    latency(0, got.ch, model.chan[got.ch].records[found].made_at - 1, 0, got.describe());
  endfunction

  // Clocks from the completing sample (or the STOP) to the first word. A
  // record that saw TREADY low or a reset in between is counted as skipped.
  function void latency(int slot, int ch, int unsigned index, bit from_stop, string what);
    longint unsigned done;
    longint unsigned clocks;
    longint unsigned bound;
    if (from_stop) begin
      // The event carries CH_SAMPLE_INDEX, which may lag the accepted samples
      while (stop_index[ch].size() > 0 && stop_index[ch][0] - index > INDEX_LAG) begin
        void'(stop_index[ch].pop_front());
        void'(stop_clock[ch].pop_front());
      end
      if (stop_index[ch].size() == 0) begin
        fail($sformatf("ch %0d: %s with no STOP seen", ch, what));
        return;
      end
      void'(stop_index[ch].pop_front());
      done = stop_clock[ch].pop_front();
    end else begin
      // A sample that has left the history is older than a later sample of
      // its channel, so a TREADY low after that later one covers it too
      if (sample_number[ch][index%SAMPLE_HISTORY] != index) begin
        if (index - sample_number[ch][index%SAMPLE_HISTORY] > HALF_INDEX
            && ready_low_clock >= sample_clock[ch][index%SAMPLE_HISTORY]) begin
          latency_skipped[slot]++;
          return;
        end
        fail($sformatf(
             "ch %0d: %s tied to sample %0d, not among the recent samples", ch, what, index));
        return;
      end
      done = sample_clock[ch][index%SAMPLE_HISTORY];
    end
    if (ready_low_clock >= done) begin
      latency_skipped[slot]++;
      return;
    end
    if (shown_clock < done) begin
      fail($sformatf(
           "ch %0d: %s presented at %0d, before its completing clock %0d",
           ch,
           what,
           shown_clock,
           done
           ));
      return;
    end
    clocks = shown_clock - done;
    bound  = latency_bound(slot);
    latency_checked[slot]++;
    if (clocks > latency_worst[slot]) latency_worst[slot] = clocks;
    if (clocks > bound) begin
      fail($sformatf(
           "ch %0d: %s presented %0d clocks after its completing clock %0d, bound %0d",
           ch,
           what,
           clocks,
           done,
           bound
           ));
    end
  endfunction

  function void event_latency(glj_top_record got);
    case (got.event_code)
      EV_STARTED: latency(1, got.ch, got.index, 0, got.describe());
      EV_TRACK: latency(2, got.ch, got.index, 0, got.describe());
      EV_LOCK_LOST: latency(3, got.ch, got.index, 0, got.describe());
      EV_STOPPED: latency(4, got.ch, got.index, 1, got.describe());
      default: ;
    endcase
  endfunction

  function void latency_report(string name);
    for (int slot = 0; slot < LATENCY_KINDS; slot++) begin
      $display(
          "%s: %s latency worst %0d clocks (bound %0d) over %0d records, %0d skipped for TREADY low",
          name, latency_name(slot), latency_worst[slot], latency_bound(slot),
          latency_checked[slot], latency_skipped[slot]);
    end
  endfunction

  // A stopped run may lose the records it had not written yet
  function int unsigned stop_window(int ch);
    return (model.chan[ch].loop.interval_n + 2) * SEGMENT_CHIPS * 2;
  endfunction

  function void record(logic [127:0] words[$], int unsigned index_now);
    glj_top_record got;
    glj_exp_record exp;
    glj_exp_record acq_exp;
    string diff;
    string problem;
    int ch;
    int stop_pos;
    int unsigned stop_made;

    got = new(words);
    ch  = got.ch;
    if (got.reserved_error != "")
      fail($sformatf("ch %0d: %s in %s", ch, got.reserved_error, got.describe()));
    if (words.size() != got.expected_words()) begin
      fail($sformatf("ch %0d: %0d words in %s", ch, words.size(), got.describe()));
      return;
    end
    if (ch >= model.num_channels) begin
      fail($sformatf("record of channel %0d beyond the build", ch));
      return;
    end
    if (got.kind == KIND_TRACK) check_lock_flag(got);

    // A start that the model could not decide is settled by the design's event
    if (got.kind == KIND_EVENT && (got.event_code == EV_STARTED
        || got.event_code == EV_START_REFUSED) && model.chan[ch].arm_pending
        && got.gen == int'(model.chan[ch].gen)) begin
      model.chan[ch].resolve_arm(got.event_code == EV_STARTED);
      arms_resolved++;
    end

    // Start index of an acquisition, from its started event
    if (got.kind == KIND_EVENT && got.event_code == EV_STARTED
        && model.chan[ch].state == ST_ACQUIRE && !model.chan[ch].acq_origin_known
        && got.gen == int'(model.chan[ch].gen)) begin
      problem = model.chan[ch].set_origin(got.index);
      if (problem != "") fail($sformatf("ch %0d: %s", ch, problem));
    end

    // Acquisition result: the model searches the capture that the design took
    acq_exp = null;
    if (got.kind == KIND_ACQ) begin
      acq_exp = model.acq_record(ch, got.gen, got.acq, problem);
      if (problem != "") fail($sformatf("ch %0d: %s in %s", ch, problem, got.describe()));
    end

    // Stopped event: the stopped run's unwritten records are dropped
    if (got.kind == KIND_EVENT && got.event_code == EV_STOPPED) begin
      stop_pos = -1;
      foreach (model.chan[ch].records[k]) begin
        if (model.chan[ch].records[k].kind == KIND_EVENT
            && model.chan[ch].records[k].event_code == EV_STOPPED) begin
          stop_pos = k;
          break;
        end
      end
      if (stop_pos < 0) begin
        fail($sformatf("ch %0d: unexpected %s at index %0d", ch, got.describe(), index_now));
        return;
      end
      stop_made = model.chan[ch].records[stop_pos].made_at;
      for (int k = 0; k < stop_pos; k++) begin
        exp = model.chan[ch].records.pop_front();
        if (exp.made_at + stop_window(ch) < stop_made) begin
          fail($sformatf("ch %0d: missing %s before the stop", ch, exp.describe()));
        end
        stale_dropped++;
      end
    end

    // Records dropped whole by a full record FIFO
    probing = 1;
    if (allow_drops) begin
      foreach (model.chan[ch].records[k]) begin
        if (compare(model.chan[ch].records[k], got) == "") begin
          repeat (k) begin
            void'(model.chan[ch].records.pop_front());
            dropped++;
          end
          break;
        end
      end
    end
    probing = 0;

    if (model.chan[ch].records.size() == 0) begin
      fail($sformatf("ch %0d: unexpected %s at index %0d", ch, got.describe(), index_now));
      return;
    end
    exp  = model.chan[ch].records.pop_front();
    diff = compare(exp, got);
    if (acq_exp != null) begin
      model.acq_outcome(ch, got.acq);
      if (diff == "") begin
        acq_matched++;
        acq_per_ch[ch]++;
      end
    end
    if (diff != "") begin
      fail($sformatf(
           "ch %0d at index %0d:%s differ, expected %s, seen %s",
           ch,
           index_now,
           diff,
           exp.describe(),
           got.describe()
           ));
      return;
    end
    if (got.kind == KIND_TRACK) begin
      track_matched++;
      track_per_ch[ch]++;
      if (exp.sat_care && exp.sat) sat_per_ch[ch]++;
    end else begin
      events_matched++;
      if (exp.run_clamp_care && exp.run_clamp) clamp_per_ch[ch]++;
      if (!exp.run_clamp_care) begin
        clamp_open++;
        $display("scoreboard: ch %0d run clamp of %s not compared, model %0d with a clamp near its limit or applied within %0d clocks of the STOP",
                 ch, got.describe(), exp.run_clamp, glj_model_channel::STOP_CLAMP_WINDOW);
      end
    end
  endfunction

  // Records left over once the block has drained
  function void drained();
    for (int ch = 0; ch < model.num_channels; ch++) begin
      if (model.chan[ch].arm_pending) begin
        fail($sformatf(
             "ch %0d: start at %0d neither reported started nor refused",
             ch,
             model.chan[ch].cfg.start_index
             ));
      end
      foreach (model.chan[ch].records[k]) begin
        fail($sformatf("ch %0d: missing %s", ch, model.chan[ch].records[k].describe()));
      end
    end
  endfunction

  // ==========================================================================
  // Gain words
  // ==========================================================================

  // Level error of 1/64 dB per block, rounding of the gain word and of the integrator estimate
  static function real gain_tolerance(int steps, glj_agc_block block);
    real per_step;
    per_step = 1.0 + real'(block.kp) / 256.0 + real'(block.ki) / 65536.0 * real'(steps);
    return 2.0 + per_step * real'(steps);
  endfunction

  function real predict(int ch, int block_number, output real integrator, output bit care);
    real gain;
    glj_agc_block block;
    gain = anchor_gain[ch];
    integrator = anchor_integrator[ch];
    care = 1;
    for (int b = anchor_block[ch] + 1; b <= block_number; b++) begin
      block = model.chan[ch].agc.blocks[b];
      if (!block.attack && !block.level_care) care = 0;
      gain = glj_model_agc::loop_step(gain, integrator, block);
    end
    return gain;
  endfunction

  function void gain(int ch, int gain_word, int unsigned word_index, int unsigned next_index);
    glj_agc_block blocks[$];
    int found;
    int best;
    int newest;
    real best_error;
    real predicted;
    real integrator;
    real tolerance;
    bit care;
    int unsigned arrived;

    blocks = model.chan[ch].agc.blocks;
    word_matched = 0;
    if (next_block[ch] >= blocks.size()) begin
      fail($sformatf(
           "ch %0d: gain word %0d for index %0d with no block ended", ch, gain_word, word_index));
      return;
    end

    // On time: the index names a block end
    found = -1;
    for (int b = next_block[ch]; b < blocks.size(); b++) begin
      if (blocks[b].apply_index == word_index) found = b;
    end

    // Late: re-stamped to the head index plus the lead. The pending word is
    // the newest block's, or the one before when the newest ended just
    // before the word was presented.
    if (found < 0) begin
      best = -1;
      best_error = 1.0e30;
      newest = -1;
      for (int b = next_block[ch]; b < blocks.size(); b++) begin
        if (shown_high - blocks[b].last_index - 1 < HALF_INDEX) newest = b;
      end
      for (int b = next_block[ch]; b < blocks.size(); b++) begin
        if (b != newest && !(b == newest - 1
            && shown_low - blocks[newest].last_index - 1 < LATE_AMBIGUITY))
          continue;
        arrived = (word_index - GAIN_LEAD - blocks[b].last_index) & (INDEX_FIELD - 1);
        if (arrived < GAIN_LEAD || arrived > ((next_index - blocks[b].last_index) & (INDEX_FIELD - 1)))
          continue;
        predicted = predict(ch, b, integrator, care);
        if (abs_real(predicted - real'(gain_word)) < best_error) begin
          best_error = abs_real(predicted - real'(gain_word));
          best = b;
        end
      end
      if (best < 0) begin
        fail($sformatf(
             "ch %0d: gain word %0d with index %0d matches no block (next block %0d)",
             ch,
             gain_word,
             word_index,
             next_block[ch]
             ));
        return;
      end
      found = best;
      late_count[ch]++;
      gain_late++;
    end
    word_matched = 1;
    word_late = (blocks[found].apply_index != word_index);
    word_blocks[ch].push_back(32'(found));
    word_lates[ch].push_back(word_late);

    replaced_count[ch] += found - next_block[ch];
    gain_replaced += found - next_block[ch];
    predicted = predict(ch, found, integrator, care);
    tolerance = gain_tolerance(found - anchor_block[ch], blocks[found]);
    if (care && abs_real(predicted - real'(gain_word)) > worst_gain) begin
      worst_gain = abs_real(predicted - real'(gain_word));
    end
    if (care && abs_real(predicted - real'(gain_word)) > tolerance) begin
      fail($sformatf(
           "ch %0d block %0d (last index %0d): gain expected %0.2f, seen %0d",
           ch,
           found,
           blocks[found].last_index,
           predicted,
           gain_word
           ));
    end
    // The integrator is taken from two consecutive words when it can be. With AGC_KI zero it
    // stays zero, so every word shows the block's level error to within its rounding.
    if (blocks[found].ki != 0 && found == anchor_block[ch] + 1 && anchor_block[ch] >= 0
        && !blocks[found].attack && !blocks[found].step
        && gain_word > blocks[found].gain_min && gain_word < blocks[found].gain_max) begin
      integrator = real'(gain_word) - anchor_gain[ch]
          - real'(blocks[found].kp) * blocks[found].error / 256.0;
    end
    anchor_block[ch] = found;
    anchor_gain[ch] = real'(gain_word);
    anchor_integrator[ch] = integrator;
    next_block[ch] = found + 1;
    last_gain[ch] = gain_word;
    gain_matched++;
  endfunction

  // Next index of the channel when the word was first presented, known to
  // within the clocks of index lag
  function void gain_shown(int unsigned index_low, int unsigned index_high);
    shown_low  = index_low;
    shown_high = index_high;
  endfunction

  // Re-stamping against that index
  function void gain_presented(int ch, int unsigned word_index);
    int unsigned span;
    int unsigned index_low;
    if (!word_matched) return;
    index_low = shown_low;
    span = shown_high - shown_low;
    if (word_late && ((word_index - GAIN_LEAD - index_low) & (INDEX_FIELD - 1)) > span) begin
      fail($sformatf(
           "ch %0d: late word re-stamped to %0d, next index %0d to %0d when presented",
           ch,
           word_index,
           shown_low,
           shown_high
           ));
    end
    if (!word_late && ((index_low - word_index) & (INDEX_FIELD - 1)) < INDEX_FIELD / 2) begin
      fail($sformatf(
           "ch %0d: word for %0d presented at next index %0d without re-stamping",
           ch,
           word_index,
           index_low
           ));
    end
  endfunction

  // Channel of the next word in the model's order of presentation
  function void gain_ordered(int ch, int unsigned word_index);
    glj_model_gain stream;
    int unsigned   position;
    stream   = model.gain_stream;
    position = gain_order_count++;
    if (!gain_order) return;
    if (position >= stream.shown.size()) begin
      fail($sformatf(
           "gain word %0d (ch %0d, index %0d) accepted, the model has presented %0d",
           position,
           ch,
           word_index,
           stream.shown.size()
           ));
    end else if (stream.shown[position].ch != ch) begin
      fail($sformatf(
           "gain word %0d from ch %0d (index %0d), the model's round robin presents ch %0d (index %0d)",
           position,
           ch,
           word_index,
           stream.shown[position].ch,
           stream.shown[position].index
           ));
    end
  endfunction

  // The channelizer's apply index against the rule
  function void applied(int ch, int unsigned word_index, int unsigned next_index,
                        int unsigned apply);
    apply_checked++;
    if (apply != glj_model_agc::apply_index(word_index, next_index)) begin
      fail($sformatf(
           "ch %0d: word for %0d accepted at %0d applied at %0d", ch, word_index, next_index, apply
           ));
    end
  endfunction
endclass
