// ============================================================================
// glj_interp_tb_pkg.sv
// Stimulus, table agent and scoreboard for glj_interp
// ============================================================================

package glj_interp_tb_pkg;

  import glj_pkg::*;
  import glj_tb_pkg::*;
  import glj_interp_model_pkg::*;

  localparam int RESET_CYCLES = 5;
  localparam int DRAIN_CYCLES = 400;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int WRITE_DELAY_MAX = 200;
  localparam int SAMPLE_MAX = 32767;
  localparam int SAMPLE_MIN = -32768;
  localparam int RRC_PERIOD_CHIPS = 256;
  localparam int RRC_PERIOD = 2 * RRC_PERIOD_CHIPS;
  localparam int RRC_SPAN = 10;
  localparam real RRC_ROLLOFF = 0.22;
  localparam real RRC_PEAK = 20000.0;
  localparam real PI = 3.14159265358979323846;
  localparam real BIAS_LIMIT = 0.002;

  // Full gains and a full-scale discriminator clamp the DLL integrator from
  // the 1025th update. The discriminator alternates in sign after this many
  // segments, so only every other update clamps.
  localparam int CLAMP_SEGMENTS = 1100;
  localparam int CLAMP_CYCLES = 1_300_000;

  // A sample is looked up on the clock it enters and updated on the next.
  // The clamp report of its update is registered after that.
  localparam int CLAMP_REPORT_LATENCY = 2;

  // ==========================================================================
  // Stimulus settings
  // ==========================================================================

  // Run of one channel from its start to its stop
  class ChannelRun;
    rand int unsigned offset;
    rand int unsigned spacing;
    rand int unsigned start_delay;
    rand int unsigned length;
    rand int unsigned amplitude;
    rand int unsigned interval_n;
    rand bit full_scale;
    rand bit acquire;
    rand bit constant_rate;
    rand int constant_disc;
    rand int track_segment;
    rand int skip_dll_segment;
    rand int skip_fll_segment;
    rand int stale_segment;
    int unsigned min_length;
    int unsigned max_length;
    int unsigned acquire_percent;
    int track_min;
    int track_max;
    int unsigned fll_sat_percent;
    bit clamp_drive;
    bit want_track;
    bit want_errors;

    constraint c_offset {offset < (2 << TIME_FRAC_W);}
    constraint c_spacing {spacing inside {[SPACING_MIN : SPACING_MAX]};}
    constraint c_start {start_delay inside {[0 : 40]};}
    constraint c_length {length inside {[min_length : max_length]};}
    constraint c_amplitude {amplitude inside {[16 : 30000]};}
    constraint c_interval {interval_n inside {[1 : 6]};}
    constraint c_full_scale {
      full_scale dist {
        1 := 1,
        0 := 9
      };
    }
    constraint c_acquire {
      acquire dist {
        1 := acquire_percent,
        0 := 100 - acquire_percent
      };
    }
    constraint c_disc {constant_disc inside {[-20000 : 20000]};}
    constraint c_track {
      want_track -> track_segment inside {[track_min : track_max]};
      !want_track -> track_segment == -1;
    }
    constraint c_errors {
      if (want_errors) {
        skip_dll_segment inside {[0 : 4]};
        skip_fll_segment inside {[0 : 4]};
        stale_segment inside {[0 : 4]};
        skip_dll_segment != skip_fll_segment;
      } else {
        skip_dll_segment == -1;
        skip_fll_segment == -1;
        stale_segment == -1;
      }
    }
  endclass

  // Global settings of one test phase
  class PhaseSettings;
    rand int unsigned interval_n;
    rand int unsigned dll_kp;
    rand int unsigned dll_ki;
    rand int unsigned idle_percent;

    constraint c_interval {interval_n inside {[1 : 4]};}
    constraint c_gains {
      dll_kp inside {[0 : 65535]};
      dll_ki inside {[0 : 65535]};
    }
    constraint c_idle {idle_percent inside {[0 : 30]};}
  endclass

  // ==========================================================================
  // Channel as seen at the head
  // ==========================================================================

  typedef enum int {
    CH_OFF,
    CH_CONFIG,
    CH_ARMED,
    CH_RUNNING
  } channel_state_e;

  class TbChannel;
    int id;
    channel_state_e state;
    logic [INDEX_W-1:0] next_index;
    logic [GEN_W-1:0] gen;
    glj_run_e run;
    logic [INDEX_W-1:0] armed_index;
    glj_run_e armed_run;
    int unsigned samples_left;
    int unsigned off_wait;
    ChannelRun plan;
    bit use_rrc;
    bit active_plan;

    // Periodic RRC-shaped pilot and the measured timing
    logic signed [SAMPLE_W-1:0] rrc_i[RRC_PERIOD];
    logic signed [SAMPLE_W-1:0] rrc_q[RRC_PERIOD];
    int code_i[RRC_PERIOD_CHIPS];
    int code_q[RRC_PERIOD_CHIPS];
    real chip_zero;
    int unsigned rrc_offset;
    longint start_index;
    real early_i;
    real early_q;
    real late_i;
    real late_q;
    real timing_sum;
    int timing_count;

    function new(int number);
      id = number;
      state = CH_OFF;
      next_index = '0;
      gen = '0;
      run = RUN_OFF;
      off_wait = 0;
      use_rrc = 0;
      active_plan = 0;
    endfunction
  endclass

  // ==========================================================================
  // Table writes in flight
  // ==========================================================================

  typedef struct {
    longint due;
    table_e port;
    glj_disc_t disc;
    glj_table_wr_t wr;
  } pending_write_t;

  // Loop clamp report due from an applied update
  typedef struct {
    longint due;
    int ch;
    int gen;
    bit track;
  } clamp_report_t;

  // ==========================================================================
  // Environment
  // ==========================================================================

  class InterpEnv;
    virtual glj_interp_tb_if vif;
    int num_channels;
    bit fll_en;
    int latency;

    TestResult result;
    InterpModel model;
    TbChannel chan[];
    PhaseSettings phase;
    string scenario;

    longint cycle;
    interp_expect_t expected_out[$];
    longint expected_cycle[$];
    int expected_ctx_write[$];
    glj_table_wr_t expected_dll_wr[$];
    clamp_report_t expected_clamp[$];
    pending_write_t pending[$];
    glj_cfg_wr_t cfg_queue[$];
    int order_queue[$];

    int chip_checks;
    int table_errors_seen;
    int dll_writes_seen;
    int ctx_writes_seen;
    int track_chips_seen;
    int intervals_seen;
    int pullin_sat_chips;
    int carried_sat_chips;
    int track_sat_chips;
    int track_clear_chips;
    int dll_sat_writes;
    int pullin_clamp_reports;
    int track_clamp_reports;
    int unsigned fll_sat_percent;
    bit clamp_drive;
    int distance_seen[4];
    int last_channel[3];

    int chip_counter[];
    int rrc_settle_segments;
    int active_channels;
    bit trace_bias;
    bit sending;
    int pattern_weights[5];
    bit allow_acquire;
    bit run_rrc;
    int unsigned rrc_spacing;

    // ==========================================================================
    // Helpers
    // ==========================================================================

    function int random_range(int low, int high);
      return low + int'($urandom_range(32'(high - low), 0));
    endfunction

    // Root-raised-cosine pulse, t in chips
    function real rrc_pulse(real t);
      real b;
      real notch;
      real numerator;
      real denominator;
      b = RRC_ROLLOFF;
      notch = 1.0 / (4.0 * b);
      if (abs_real(t) < 1.0e-9) return 1.0 - b + 4.0 * b / PI;
      if (abs_real(abs_real(t) - notch) < 1.0e-9) begin
        numerator = (1.0 + 2.0 / PI) * $sin(PI * notch) + (1.0 - 2.0 / PI) * $cos(PI * notch);
        return b / $sqrt(2.0) * numerator;
      end
      numerator   = $sin(PI * t * (1.0 - b)) + 4.0 * b * t * $cos(PI * t * (1.0 + b));
      denominator = PI * t * (1.0 - (4.0 * b * t) ** 2);
      return numerator / denominator;
    endfunction

    // One period of the pilot with chip 0 centred at sample offset chip_zero
    function void build_rrc(TbChannel ch, real chip_zero);
      real wave_i[RRC_PERIOD];
      real wave_q[RRC_PERIOD];
      real peak;
      real scale;
      foreach (ch.code_i[k]) begin
        ch.code_i[k] = $urandom_range(1, 0) ? 1 : -1;
        ch.code_q[k] = $urandom_range(1, 0) ? 1 : -1;
      end
      peak = 0.0;
      for (int n = 0; n < RRC_PERIOD; n++) begin
        real t;
        int  centre;
        t = (real'(n) - chip_zero) / 2.0;
        centre = int'($floor(t));
        wave_i[n] = 0.0;
        wave_q[n] = 0.0;
        for (int k = centre - RRC_SPAN; k <= centre + RRC_SPAN; k++) begin
          int  code_index;
          real p;
          code_index = ((k % RRC_PERIOD_CHIPS) + RRC_PERIOD_CHIPS) % RRC_PERIOD_CHIPS;
          p = rrc_pulse(t - real'(k));
          wave_i[n] += real'(ch.code_i[code_index]) * p;
          wave_q[n] += real'(ch.code_q[code_index]) * p;
        end
        if (abs_real(wave_i[n]) > peak) peak = abs_real(wave_i[n]);
        if (abs_real(wave_q[n]) > peak) peak = abs_real(wave_q[n]);
      end
      scale = RRC_PEAK / peak;
      for (int n = 0; n < RRC_PERIOD; n++) begin
        ch.rrc_i[n] = SAMPLE_W'($rtoi(wave_i[n] * scale + ((wave_i[n] >= 0.0) ? 0.5 : -0.5)));
        ch.rrc_q[n] = SAMPLE_W'($rtoi(wave_q[n] * scale + ((wave_q[n] >= 0.0) ? 0.5 : -0.5)));
      end
      ch.chip_zero = chip_zero;
    endfunction

    function glj_sample_t make_sample(TbChannel ch);
      glj_sample_t sample;
      if (ch.use_rrc && ch.run == RUN_TRACK) begin
        int position;
        position = int'(ch.next_index % RRC_PERIOD);
        sample.i = ch.rrc_i[position];
        sample.q = ch.rrc_q[position];
      end else if (ch.active_plan && ch.plan.full_scale) begin
        sample.i = $urandom_range(1, 0) ? SAMPLE_W'(SAMPLE_MAX) : SAMPLE_W'(SAMPLE_MIN);
        sample.q = $urandom_range(1, 0) ? SAMPLE_W'(SAMPLE_MAX) : SAMPLE_W'(SAMPLE_MIN);
      end else begin
        int amplitude;
        amplitude = ch.active_plan ? int'(ch.plan.amplitude) : 1000;
        sample.i  = SAMPLE_W'(random_range(-amplitude, amplitude));
        sample.q  = SAMPLE_W'(random_range(-amplitude, amplitude));
      end
      return sample;
    endfunction

    // ==========================================================================
    // Channel life cycle
    // ==========================================================================

    function void plan_run(TbChannel ch);
      ChannelRun run_plan;
      run_plan = new();
      run_plan.min_length = track_scenario() ? 4000 : 600;
      run_plan.max_length = track_scenario() ? 9000 : 4000;
      run_plan.acquire_percent = allow_acquire ? 15 : 0;
      run_plan.track_min = 1;
      run_plan.track_max = 3;
      run_plan.fll_sat_percent = fll_sat_percent;
      run_plan.clamp_drive = clamp_drive;
      // Longer pull-in, so a pull-in mark is held over several segments
      if (scenario == "loop_sat") begin
        run_plan.min_length = clamp_drive ? 700_000 : 8000;
        run_plan.max_length = clamp_drive ? 700_000 : 16000;
        run_plan.track_min  = clamp_drive ? 1 : 4;
        run_plan.track_max  = clamp_drive ? 3 : 8;
      end
      run_plan.want_track = track_scenario() ||
          (scenario == "random" && $urandom_range(3, 0) == 0);
      run_plan.want_errors = (scenario == "tables");
      if (!run_plan.randomize()) $fatal(1, "run plan randomize failed");
      if (run_rrc) begin
        run_plan.acquire = 0;
        run_plan.full_scale = 0;
        run_plan.offset = ch.rrc_offset;
        run_plan.spacing = rrc_spacing;
        run_plan.start_delay = 0;
        run_plan.length = '1;
        run_plan.track_segment = -1;
        run_plan.constant_rate = 0;
      end
      // Every run takes the phase's INTERVAL_N, except in the interval_n
      // scenario, where each run has its own
      if (scenario != "interval_n") run_plan.interval_n = phase.interval_n;
      ch.plan = run_plan;
      ch.active_plan = 1;
      ch.samples_left = run_plan.length;
      ch.timing_sum = 0.0;
      ch.timing_count = 0;

      // Start offset and spacing go in while the channel is off
      if (!run_plan.acquire) begin
        glj_cfg_wr_t wr;
        wr.valid = 1'b1;
        wr.ch = CH_W'(ch.id);
        wr.field = CFG_START_OFFSET;
        wr.data = 32'(run_plan.offset);
        cfg_queue.push_back(wr);
        wr.field = CFG_SPACING;
        wr.data  = 32'(run_plan.spacing);
        cfg_queue.push_back(wr);
        wr.field = CFG_NCO_FREQ;
        wr.data  = $urandom();
        cfg_queue.push_back(wr);
        wr.field = CFG_INTERVAL_N;
        wr.data  = 32'(run_plan.interval_n);
        cfg_queue.push_back(wr);
      end
      ch.state = CH_CONFIG;
    endfunction

    // Arms the start once the configuration has gone out
    function void arm(TbChannel ch);
      ch.gen = ch.gen + 1'b1;
      ch.armed_index = ch.next_index + INDEX_W'(ch.plan.start_delay);
      ch.armed_run = ch.plan.acquire ? RUN_ACQ : RUN_TRACK;
      ch.state = CH_ARMED;
      if (ch.use_rrc) begin
        ch.armed_index = ch.next_index + INDEX_W'(RRC_PERIOD - (ch.next_index % RRC_PERIOD));
      end
      ch.start_index = longint'(ch.armed_index);
    endfunction

    function void stop(TbChannel ch);
      ch.run = RUN_OFF;
      ch.gen = ch.gen + 1'b1;
      ch.state = CH_OFF;
      ch.off_wait = random_range(0, 300);
      ch.active_plan = 0;
    endfunction

    // Sideband of the next sample of a channel, as the head forms it
    function glj_head_t head_sample(TbChannel ch);
      glj_head_t sample;
      sample.valid = 1'b1;
      sample.sb.ch = CH_W'(ch.id);
      sample.sb.index = ch.next_index;
      sample.sb.start = 1'b0;
      if (ch.state == CH_ARMED && ch.next_index == ch.armed_index) begin
        ch.run = ch.armed_run;
        ch.state = CH_RUNNING;
        sample.sb.start = 1'b1;
      end
      sample.sb.gen = ch.gen;
      sample.sb.active = ch.run != RUN_OFF;
      sample.sb.acq = ch.run == RUN_ACQ;
      sample.sb.agc_en = 1'(($urandom_range(1, 0)));
      sample.sample = make_sample(ch);
      ch.next_index++;
      if (ch.state == CH_RUNNING) begin
        if (ch.samples_left == 0) begin
          stop(ch);
        end else begin
          ch.samples_left--;
        end
      end
      return sample;
    endfunction

    // ==========================================================================
    // Channel order
    // ==========================================================================

    // Patterns: single, same-channel run, A B A, A B C A, A B A B
    function void refill_order();
      int pattern;
      int total;
      int pick;
      int a;
      int b;
      int c;
      total = 0;
      foreach (pattern_weights[p]) total += pattern_weights[p];
      pick = random_range(0, total - 1);
      pattern = 0;
      while (pick >= pattern_weights[pattern]) begin
        pick -= pattern_weights[pattern];
        pattern++;
      end
      a = random_range(0, active_channels - 1);
      b = random_range(0, active_channels - 1);
      c = random_range(0, active_channels - 1);
      if (active_channels > 2) begin
        while (b == a) b = random_range(0, active_channels - 1);
        while (c == a || c == b) c = random_range(0, active_channels - 1);
      end
      case (pattern)
        0: order_queue.push_back(a);
        1: repeat (random_range(2, 8)) order_queue.push_back(a);
        2: begin
          order_queue.push_back(a);
          order_queue.push_back(b);
          order_queue.push_back(a);
        end
        3: begin
          order_queue.push_back(a);
          order_queue.push_back(b);
          order_queue.push_back(c);
          order_queue.push_back(a);
        end
        default: begin
          order_queue.push_back(a);
          order_queue.push_back(b);
          order_queue.push_back(a);
          order_queue.push_back(b);
        end
      endcase
    endfunction

    // Same-channel distance of running channels, for coverage of the forwarding
    function void note_distance(glj_head_t sample);
      int ch;
      ch = int'(sample.sb.ch);
      if (sample.sb.active && !sample.sb.acq && !sample.sb.start) begin
        for (int distance = 1; distance <= 3; distance++) begin
          if (last_channel[distance-1] == ch) begin
            distance_seen[distance]++;
            break;
          end
        end
      end
      last_channel[2] = last_channel[1];
      last_channel[1] = last_channel[0];
      last_channel[0] = sample.valid ? ch : -1;
    endfunction

    // ==========================================================================
    // Table agent
    // ==========================================================================

    function void schedule(table_e port, glj_disc_t disc_word, glj_table_wr_t wr);
      pending_write_t item;
      item.due  = cycle + longint'(random_range(1, WRITE_DELAY_MAX));
      item.port = port;
      item.disc = disc_word;
      item.wr   = wr;
      pending.push_back(item);
    endfunction

    function int rrc_disc(TbChannel ch);
      real early;
      real late;
      real d;
      early = $sqrt(ch.early_i ** 2 + ch.early_q ** 2);
      late = $sqrt(ch.late_i ** 2 + ch.late_q ** 2);
      d = (early + late > 0.0) ? (late - early) / (late + early) : 0.0;
      d = d * 32768.0;
      if (d > 32767.0) d = 32767.0;
      if (d < -32768.0) d = -32768.0;
      return $rtoi(d + ((d >= 0.0) ? 0.5 : -0.5));
    endfunction

    // Reacts to each segment end the way the segment path does
    function void segment_end(glj_interp_out_t out);
      TbChannel ch;
      glj_disc_t disc_word;
      glj_table_wr_t wr;
      int segment;
      ch = chan[out.sb.ch];
      if (ch.state != CH_RUNNING || out.sb.gen != ch.gen || !ch.active_plan) return;
      segment = int'(out.chip.seg_unit);

      disc_word.valid = 1'b1;
      disc_word.ch = out.sb.ch;
      disc_word.gen = out.sb.gen;
      disc_word.seg_unit = out.chip.seg_unit;
      if (ch.use_rrc) begin
        disc_word.disc = DISC_W'(rrc_disc(ch));
      end else if (ch.plan.clamp_drive) begin
        disc_word.disc = (segment < CLAMP_SEGMENTS || segment % 2 == 0) ?
            DISC_W'(32767) : DISC_W'(-32768);
      end else if (ch.plan.constant_rate) begin
        disc_word.disc = DISC_W'(ch.plan.constant_disc);
      end else begin
        disc_word.disc = DISC_W'(random_range(-3000, 3000));
      end
      if (segment != ch.plan.skip_dll_segment) schedule(TABLE_DLL, disc_word, '0);

      wr.valid = 1'b1;
      wr.ch = out.sb.ch;
      wr.entry.gen = out.sb.gen;
      wr.entry.sat = (ch.plan.fll_sat_percent != 0) &&
          ($urandom_range(99, 0) < ch.plan.fll_sat_percent);
      wr.entry.value = ch.use_rrc ? '0 : $urandom();
      if (out.chip.loop_mode == LOOP_PULLIN) begin
        if (segment == ch.plan.track_segment) begin
          glj_table_wr_t mode_entry;
          mode_entry = wr;
          mode_entry.entry.kind = UNIT_SEGMENT;
          mode_entry.entry.unit = out.chip.seg_unit;
          mode_entry.entry.sat = 1'b0;
          mode_entry.entry.value = TABLE_VALUE_W'(LOOP_TRACK);
          schedule(TABLE_MODE, '0, mode_entry);
        end
        if (fll_en && !(ch.plan.track_segment >= 0 && segment == ch.plan.track_segment + 1) &&
            segment != ch.plan.skip_fll_segment) begin
          wr.entry.kind = UNIT_SEGMENT;
          wr.entry.unit = out.chip.seg_unit;
          if (segment == ch.plan.stale_segment) wr.entry.gen = out.sb.gen + 1'b1;
          schedule(TABLE_FLL, '0, wr);
        end
      end else if (out.chip.interval_last && fll_en) begin
        wr.entry.kind = UNIT_INTERVAL;
        wr.entry.unit = out.chip.interval_unit;
        schedule(TABLE_FLL, '0, wr);
      end

      // A written mode entry for another unit must be ignored
      if (scenario == "tables" && segment == ch.plan.stale_segment) begin
        glj_table_wr_t junk;
        junk = wr;
        junk.entry.kind = UNIT_SEGMENT;
        junk.entry.unit = out.chip.seg_unit + 16'd7;
        junk.entry.value = TABLE_VALUE_W'(LOOP_TRACK);
        schedule(TABLE_MODE, '0, junk);
      end
    endfunction

    // Drives the due writes of this clock, at most one per port
    function void drive_writes(output glj_disc_t disc_word, output glj_table_wr_t fll_word,
                               output glj_table_wr_t mode_word);
      bit used[3];
      disc_word = '0;
      fll_word = '0;
      mode_word = '0;
      used = '{default: 0};
      for (int item = 0; item < pending.size(); item++) begin
        if (pending[item].due <= cycle && !used[pending[item].port]) begin
          used[pending[item].port] = 1;
          case (pending[item].port)
            TABLE_DLL: disc_word = pending[item].disc;
            TABLE_FLL: fll_word = pending[item].wr;
            default:   mode_word = pending[item].wr;
          endcase
          pending.delete(item);
          item--;
        end
      end
    endfunction

    // ==========================================================================
    // Scoreboard
    // ==========================================================================

    real worst_error;
    real worst_ratio;

    function bit close(logic signed [IQ_W-1:0] seen, real expected, real tol);
      real error;
      error = abs_real(real'(seen) - expected);
      if (error > worst_error) worst_error = error;
      if (error / tol > worst_ratio) worst_ratio = error / tol;
      return error <= tol;
    endfunction

    function void check_field(string where, string name, longint seen, longint expected);
      result.check(seen == expected, $sformatf(
                   "%s: %s %0d, expected %0d", where, name, seen, expected));
    endfunction

    function void check_point(string where, string name, glj_iq_t seen, real want_i, real want_q,
                              real tol);
      string message;
      message = $sformatf(
          "%s: %s (%0d,%0d), expected (%.2f,%.2f) tol %.2f",
          where,
          name,
          seen.i,
          seen.q,
          want_i,
          want_q,
          tol
      );
      result.check(close(seen.i, want_i, tol) && close(seen.q, want_q, tol), message);
    endfunction

    function void check_output(glj_interp_out_t out, logic error_pulse);
      interp_expect_t want;
      string where;
      if (expected_out.size() == 0) begin
        result.fail($sformatf("cycle %0d: output with nothing expected", cycle));
        return;
      end
      want = expected_out.pop_front();
      check_field($sformatf("cycle %0d", cycle), "latency", cycle - expected_cycle.pop_front(),
                  longint'(latency));
      where = $sformatf("ch %0d index %0d", want.sb.ch, want.sb.index);
      result.check(out.sb == want.sb, $sformatf("%s: sideband differs", where));
      result.check(out.sample == want.sample, $sformatf("%s: sample differs", where));
      check_field(where, "fll_corr", longint'(out.fll_corr), want.fll_corr);
      check_field(where, "table error", longint'(error_pulse), longint'(want.table_error));
      if (error_pulse) table_errors_seen++;
      check_field(where, "chip valid", longint'(out.chip.valid), longint'(want.chip));
      if (!(out.chip.valid && want.chip)) return;

      chip_checks++;
      if (want.track) track_chips_seen++;
      if (want.interval_last && want.seg_last) intervals_seen++;
      check_field(where, "seg_first", longint'(out.chip.seg_first), longint'(want.seg_first));
      check_field(where, "seg_mid", longint'(out.chip.seg_mid), longint'(want.seg_mid));
      check_field(where, "seg_last", longint'(out.chip.seg_last), longint'(want.seg_last));
      check_field(where, "track", longint'(out.chip.loop_mode == LOOP_TRACK), longint'(want.track));
      check_field(where, "seg_unit", longint'(out.chip.seg_unit), want.seg_unit);
      check_field(where, "interval_unit", longint'(out.chip.interval_unit), want.interval_unit);
      check_field(where, "seg_in_interval", longint'(out.chip.seg_in_interval),
                  want.seg_in_interval);
      check_field(where, "interval_last", longint'(out.chip.interval_last),
                  longint'(want.interval_last));
      if (want.seg_last) begin
        check_field(where, "seg_time", longint'(out.chip.seg_time), want.seg_time);
      end
      check_field(where, "sat", longint'(out.chip.sat), longint'(want.loop_sat));
      if (!want.track && want.loop_sat) pullin_sat_chips++;
      if (want.track && want.carried_sat) carried_sat_chips++;
      if (want.track && want.loop_sat && !want.carried_sat) track_sat_chips++;
      if (want.track && !want.loop_sat) track_clear_chips++;
      check_point(where, "early", out.chip.early, want.value_i[EARLY], want.value_q[EARLY],
                  want.tol[EARLY]);
      check_point(where, "prompt", out.chip.prompt, want.value_i[PROMPT], want.value_q[PROMPT],
                  want.tol[PROMPT]);
      check_point(where, "late", out.chip.late, want.value_i[LATE], want.value_q[LATE],
                  want.tol[LATE]);
    endfunction

    // Correlation of RRC channels and the timing error at each segment middle
    function void rrc_chip(glj_interp_out_t out);
      TbChannel ch;
      longint chip_number;
      int code_index;
      ch = chan[out.sb.ch];
      if (!ch.use_rrc || out.sb.gen != ch.gen) return;
      if (out.chip.seg_first) begin
        ch.early_i = 0.0;
        ch.early_q = 0.0;
        ch.late_i  = 0.0;
        ch.late_q  = 0.0;
      end
      // Chip c of the run correlates with code chip c, conj(c) = a_I - j a_Q
      chip_number = longint'(out.chip.seg_unit) * 256;
      code_index  = int'((chip_number + longint'(count_in_segment(out))) % RRC_PERIOD_CHIPS);
      ch.early_i += real'(out.chip.early.i) * ch.code_i[code_index] +
          real'(out.chip.early.q) * ch.code_q[code_index];
      ch.early_q += real'(out.chip.early.q) * ch.code_i[code_index] -
          real'(out.chip.early.i) * ch.code_q[code_index];
      ch.late_i += real'(out.chip.late.i) * ch.code_i[code_index] +
          real'(out.chip.late.q) * ch.code_q[code_index];
      ch.late_q += real'(out.chip.late.q) * ch.code_i[code_index] -
          real'(out.chip.late.i) * ch.code_q[code_index];
      if (out.chip.seg_last) begin
        real measured;
        real truth;
        measured = real'(out.chip.seg_time) / 65536.0;
        truth = real'(ch.start_index) + ch.chip_zero + 2.0 * real'(chip_number + 128);
        if (trace_bias) begin
          $display("trace ch %0d segment %0d timing error %.5f chip", out.sb.ch, out.chip.seg_unit,
                   (measured - truth) / 2.0);
        end
        if (int'(out.chip.seg_unit) >= rrc_settle_segments) begin
          ch.timing_sum += (measured - truth) / 2.0;
          ch.timing_count++;
        end
      end
    endfunction

    function int count_in_segment(glj_interp_out_t out);
      if (out.chip.seg_first) chip_counter[out.sb.ch] = 0;
      else chip_counter[out.sb.ch]++;
      return chip_counter[out.sb.ch];
    endfunction

    // ==========================================================================
    // One clock
    // ==========================================================================

    // Context writes must come from tracked samples, in order, to their own channel
    function void check_context_write();
      int expected_ch;
      if (!vif.ctx_wr_en) return;
      ctx_writes_seen++;
      if (expected_ctx_write.size() == 0) begin
        result.fail("context written without a tracked sample");
        return;
      end
      expected_ch = expected_ctx_write.pop_front();
      check_field("context write", "channel", longint'(vif.ctx_wr_ch), longint'(expected_ch));
    endfunction

    function void check_dll_write();
      glj_table_wr_t want;
      string where;
      if (!vif.dll_wr.valid) return;
      dll_writes_seen++;
      if (expected_dll_wr.size() == 0) begin
        result.fail("DLL table write not expected");
        return;
      end
      want  = expected_dll_wr.pop_front();
      where = $sformatf("DLL write ch %0d unit %0d", want.ch, want.entry.unit);
      check_field(where, "channel", longint'(vif.dll_wr.ch), longint'(want.ch));
      check_field(where, "unit", longint'(vif.dll_wr.entry.unit), longint'(want.entry.unit));
      check_field(where, "rate", longint'($signed(vif.dll_wr.entry.value)), longint'($signed(
                  want.entry.value)));
      check_field(where, "sat", longint'(vif.dll_wr.entry.sat), longint'(want.entry.sat));
      if (want.entry.sat) dll_sat_writes++;
      result.check(vif.dll_wr == want, $sformatf("%s: entry differs", where));
    endfunction

    // One report for every last chip that applies a clamped entry, none on
    // other clocks
    function void check_loop_clamp();
      clamp_report_t want;
      string where;
      bit due;
      due = expected_clamp.size() != 0 && expected_clamp[0].due == cycle;
      if (!due) begin
        if (vif.loop_clamp.valid) begin
          result.fail($sformatf("cycle %0d: loop clamp report of channel %0d generation %0d",
                                cycle, vif.loop_clamp.ch, vif.loop_clamp.gen));
        end
        return;
      end
      want  = expected_clamp.pop_front();
      where = $sformatf("cycle %0d: loop clamp report of channel %0d", cycle, want.ch);
      if (!vif.loop_clamp.valid) begin
        result.fail($sformatf("%s missing", where));
        return;
      end
      check_field(where, "channel", longint'(vif.loop_clamp.ch), longint'(want.ch));
      check_field(where, "generation", longint'(vif.loop_clamp.gen), longint'(want.gen));
      if (want.track) track_clamp_reports++;
      else pullin_clamp_reports++;
    endfunction

    function void check_outputs();
      glj_interp_out_t out;
      out = vif.interp_out;
      if (out.valid) begin
        check_output(out, vif.table_error);
        if (out.chip.valid) rrc_chip(out);
        if (out.chip.valid && out.chip.seg_last) segment_end(out);
      end else begin
        result.check(!vif.table_error, "table error without an output");
        result.check(!(expected_cycle.size() != 0 && cycle - expected_cycle[0] >= latency),
                     $sformatf("cycle %0d: expected output missing", cycle));
      end
      check_context_write();
      check_dll_write();
      check_loop_clamp();
    endfunction

    // Starts, configuration and the sample of this clock
    function glj_head_t next_sample(glj_cfg_wr_t cfg_word);
      glj_head_t sample;
      sample = '0;
      if (!sending) return sample;
      for (int ch = 0; ch < active_channels; ch++) begin
        if (chan[ch].state == CH_OFF && chan[ch].off_wait > 0) chan[ch].off_wait--;
        else if (chan[ch].state == CH_OFF) plan_run(chan[ch]);
        else if (chan[ch].state == CH_CONFIG && !config_pending(ch, cfg_word)) arm(chan[ch]);
      end
      if ($urandom_range(99, 0) >= phase.idle_percent) begin
        if (order_queue.size() == 0) refill_order();
        sample = head_sample(chan[order_queue.pop_front()]);
      end
      return sample;
    endfunction

    task step();
      glj_head_t next_head;
      glj_disc_t next_disc;
      glj_table_wr_t next_fll;
      glj_table_wr_t next_mode;
      glj_cfg_wr_t next_cfg;

      @(negedge vif.clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        result.fail("watchdog expired");
        result.finish(0);
      end

      check_outputs();

      // The model sees this clock's sample before this clock's table writes
      next_cfg = '0;
      if (cfg_queue.size() != 0) next_cfg = cfg_queue.pop_front();
      next_head = next_sample(next_cfg);
      note_distance(next_head);
      if (next_head.valid) begin
        interp_expect_t want;
        want = model.predict(next_head);
        expected_out.push_back(want);
        expected_cycle.push_back(cycle);
        if (want.loop_clamp) begin
          expected_clamp.push_back('{cycle + CLAMP_REPORT_LATENCY, int'(want.sb.ch),
                                     int'(want.sb.gen), want.track});
        end
        if (next_head.sb.active && !next_head.sb.acq) begin
          expected_ctx_write.push_back(int'(next_head.sb.ch));
        end
      end

      drive_writes(next_disc, next_fll, next_mode);
      if (next_disc.valid) expected_dll_wr.push_back(model.dll_update(next_disc));
      if (next_fll.valid) model.table_write(TABLE_FLL, next_fll);
      if (next_mode.valid) model.table_write(TABLE_MODE, next_mode);
      if (next_cfg.valid) model.cfg_write(next_cfg);

      vif.head <= next_head;
      vif.cfg_wr <= next_cfg;
      vif.disc <= next_disc;
      vif.fll_wr <= next_fll;
      vif.mode_wr <= next_mode;
    endtask

    function bit config_pending(int ch, glj_cfg_wr_t driving);
      if (driving.valid && int'(driving.ch) == ch) return 1;
      foreach (cfg_queue[item]) if (int'(cfg_queue[item].ch) == ch) return 1;
      return 0;
    endfunction

    // ==========================================================================
    // Phases
    // ==========================================================================

    task apply_phase();
      vif.loop_cfg = '0;
      vif.loop_cfg.interval_n = INTERVAL_W'(phase.interval_n);
      vif.loop_cfg.dll_kp = 16'(phase.dll_kp);
      vif.loop_cfg.dll_ki = 16'(phase.dll_ki);
      vif.loop_cfg.fll_kp_pullin = 16'($urandom());
      vif.loop_cfg.disc_gain = 16'($urandom());
      model.dll_kp = int'(phase.dll_kp);
      model.dll_ki = int'(phase.dll_ki);
    endtask

    // Lets every channel finish its run, then waits for the pipeline to empty
    task drain();
      sending = 0;
      foreach (chan[ch]) begin
        if (chan[ch].run != RUN_OFF || chan[ch].state != CH_OFF) begin
          chan[ch].state = CH_OFF;
          chan[ch].run = RUN_OFF;
          chan[ch].gen = chan[ch].gen + 1'b1;
          chan[ch].active_plan = 0;
        end
      end
      order_queue.delete();
      repeat (DRAIN_CYCLES) step();
      pending.delete();
    endtask

    function bit track_scenario();
      return scenario inside {"track", "interval_n", "loop_sat"};
    endfunction

    task run_cycles(longint cycles);
      sending = 1;
      repeat (cycles) step();
    endtask

    task do_reset();
      vif.rst_n = 1'b0;
      vif.head <= '0;
      vif.cfg_wr <= '0;
      vif.disc <= '0;
      vif.fll_wr <= '0;
      vif.mode_wr <= '0;
      repeat (RESET_CYCLES) @(negedge vif.clk);
      expected_out.delete();
      expected_cycle.delete();
      expected_ctx_write.delete();
      expected_dll_wr.delete();
      expected_clamp.delete();
      pending.delete();
      cfg_queue.delete();
      model.reset();
      foreach (chan[ch]) begin
        chan[ch].state = CH_OFF;
        chan[ch].run = RUN_OFF;
        chan[ch].active_plan = 0;
        chan[ch].off_wait = random_range(0, 50);
      end
      vif.rst_n = 1'b1;
    endtask

    // ==========================================================================
    // Scenarios
    // ==========================================================================

    task scenario_random(int phases, longint cycles_per_phase, bit reset_between);
      for (int index = 0; index < phases; index++) begin
        if (!phase.randomize()) $fatal(1, "phase randomize failed");
        // A plain proportional DLL makes a constant discriminator a constant rate
        if (index == 1) begin
          phase.dll_kp = 4096;
          phase.dll_ki = 0;
        end
        apply_phase();
        run_cycles(cycles_per_phase);
        if (reset_between && index == 0) begin
          do_reset();
        end else begin
          drain();
        end
      end
    endtask

    // Runs of their own INTERVAL_N while the register is rewritten under
    // them, 0 and values beyond the range included. The interval boundaries
    // of every run must follow the value loaded at its start.
    task scenario_interval_n();
      int unsigned register_values[$] = '{0, 150, 1, 255, 7, 0, 2, 151, 3, 0};
      allow_acquire   = 0;
      active_channels = (num_channels < 4) ? num_channels : 4;
      if (!phase.randomize()) $fatal(1, "phase randomize failed");
      apply_phase();
      foreach (register_values[index]) begin
        run_cycles(16000);
        vif.loop_cfg.interval_n = INTERVAL_W'(register_values[index]);
      end
      run_cycles(16000);
      drain();
      result.check(intervals_seen > 50, $sformatf(
                   "only %0d intervals ended", intervals_seen));
    endtask

    // Noise-free pilot, DLL closed through the testbench discriminator. The
    // proportional gain puts about 0.3 of the timing error right per segment.
    task scenario_bias(int spacings[$], int gains[$]);
      real worst;
      worst = 0.0;
      run_rrc = 1;
      allow_acquire = 0;
      rrc_settle_segments = 30;
      active_channels = (num_channels < 4) ? num_channels : 4;
      pattern_weights = '{4, 1, 1, 1, 1};
      foreach (spacings[index]) begin
        rrc_spacing = spacings[index];
        phase.interval_n = 1;
        phase.dll_kp = gains[index];
        phase.dll_ki = 0;
        phase.idle_percent = 0;
        apply_phase();
        for (int ch = 0; ch < active_channels; ch++) begin
          real zero;
          real initial_error;
          zero = 0.5 + 0.25 * real'(ch) + 0.0625 * real'(index);
          initial_error = (ch % 2 == 0) ? 0.3 : -0.25;
          build_rrc(chan[ch], zero);
          chan[ch].use_rrc = 1;
          chan[ch].rrc_offset = 32'($rtoi((zero + initial_error) * 16777216.0));
          chan[ch].next_index = 32'(1000 * ch);
          chan[ch].off_wait = 0;
        end
        run_cycles(longint'(active_channels) * RRC_PERIOD * (rrc_settle_segments + 14));
        for (int ch = 0; ch < active_channels; ch++) begin
          real bias;
          if (chan[ch].timing_count == 0) begin
            result.fail($sformatf("bias: channel %0d measured nothing", ch));
            continue;
          end
          bias = chan[ch].timing_sum / real'(chan[ch].timing_count);
          $display("bias spacing %0d/64 channel %0d chip zero %.4f: %.5f chip over %0d segments",
                   spacings[index], ch, chan[ch].chip_zero, bias, chan[ch].timing_count);
          result.check(abs_real(bias) < BIAS_LIMIT, $sformatf(
                       "bias %.5f chip at spacing %0d/64 channel %0d", bias, spacings[index], ch));
          if (abs_real(bias) > worst) worst = abs_real(bias);
        end
        drain();
      end
      $display("worst E/L bias %.5f chip", worst);
    endtask

    function void clear_sat_counts();
      pullin_sat_chips     = 0;
      carried_sat_chips    = 0;
      track_sat_chips      = 0;
      track_clear_chips    = 0;
      dll_sat_writes       = 0;
      pullin_clamp_reports = 0;
      track_clamp_reports  = 0;
    endfunction

    function void report_sat_counts(string part);
      $display("%s: marked chips %0d pull-in, %0d held into track, %0d track, %0d track unmarked",
               part, pullin_sat_chips, carried_sat_chips, track_sat_chips, track_clear_chips);
      $display("%s: %0d clamped DLL updates", part, dll_sat_writes);
      $display("%s: %0d clamp reports in pull-in, %0d in track", part, pullin_clamp_reports,
               track_clamp_reports);
    endfunction

    // Loop clamp marks on the chips. FLL entries are flagged at random while
    // the DLL stays far from its clamp, then the DLL is driven into it.
    task scenario_loop_sat();
      allow_acquire   = 0;
      active_channels = (num_channels < 4) ? num_channels : 4;
      fll_sat_percent = 25;
      if (!phase.randomize() with {
            interval_n == 2;
            dll_kp < 4096;
            dll_ki < 4096;
          })
        $fatal(1, "phase randomize failed");
      apply_phase();
      clear_sat_counts();
      run_cycles(150_000);
      drain();
      report_sat_counts("FLL entries");
      if (fll_en) begin
        result.check(pullin_sat_chips > 1000 && carried_sat_chips > 200 && track_sat_chips > 1000,
                     "FLL entry marks not all seen");
        result.check(pullin_clamp_reports > 10 && track_clamp_reports > 5,
                     "FLL clamp reports not seen in pull-in and track");
      end
      result.check(track_clear_chips > 1000, "too few unmarked track chips");

      fll_sat_percent = 0;
      clamp_drive = 1;
      active_channels = (num_channels < 2) ? num_channels : 2;
      phase.interval_n = 3;
      phase.dll_kp = 65535;
      phase.dll_ki = 65535;
      phase.idle_percent = 0;
      apply_phase();
      clear_sat_counts();
      run_cycles(CLAMP_CYCLES);
      drain();
      clamp_drive = 0;
      report_sat_counts("DLL clamp");
      result.check(dll_sat_writes > 500, $sformatf("only %0d clamped DLL updates", dll_sat_writes));
      result.check(track_clamp_reports > 500, $sformatf(
                   "only %0d DLL clamp reports", track_clamp_reports));
      result.check(track_sat_chips > 100_000 && track_clear_chips > 100_000,
                   "DLL clamp marks not all seen");
    endtask

    // ==========================================================================
    // Setup
    // ==========================================================================

    function new(virtual glj_interp_tb_if vif, string name, int channels, bit fll_enable,
                 int pipeline_latency);
      this.vif = vif;
      num_channels = channels;
      fll_en = fll_enable;
      latency = pipeline_latency;
      result = new(name);
      model = new(channels, fll_enable);
      phase = new();
      chan = new[channels];
      chip_counter = new[channels];
      foreach (chan[ch]) begin
        chan[ch] = new(ch);
        chan[ch].next_index = $urandom();
        chip_counter[ch] = 0;
      end
      // One channel starts just before its index wraps
      chan[0].next_index = 32'hFFFF_FC00;
      cycle = 0;
      worst_error = 0.0;
      worst_ratio = 0.0;
      sending = 0;
      allow_acquire = 1;
      run_rrc = 0;
      trace_bias = 0;
      chip_checks = 0;
      table_errors_seen = 0;
      dll_writes_seen = 0;
      ctx_writes_seen = 0;
      track_chips_seen = 0;
      intervals_seen = 0;
      clear_sat_counts();
      fll_sat_percent = 0;
      clamp_drive = 0;
      distance_seen = '{default: 0};
      last_channel = '{default: -1};
      pattern_weights = '{6, 2, 1, 1, 1};
      active_channels = channels;
    endfunction

    // ==========================================================================
    // Run
    // ==========================================================================

    task run(string test_scenario);
      scenario = test_scenario;
      if (scenario inside {"random", "runs", "tables"}) fll_sat_percent = 10;
      vif.loop_cfg = '0;
      vif.loop_cfg.interval_n = 1;
      do_reset();

      case (scenario)
        "random": begin
          scenario_random(3, 60000, 1'b1);
        end
        "runs": begin
          pattern_weights = '{1, 4, 3, 3, 2};
          allow_acquire   = 0;
          scenario_random(2, 60000, 1'b0);
          result.check(
              distance_seen[1] > 1000 && distance_seen[2] > 1000 && distance_seen[3] > 1000,
              $sformatf(
              "same-channel distances 1/2/3 seen %0d/%0d/%0d times",
              distance_seen[1],
              distance_seen[2],
              distance_seen[3]
              ));
        end
        "tables": begin
          allow_acquire   = 0;
          active_channels = (num_channels < 8) ? num_channels : 8;
          scenario_random(2, 60000, 1'b0);
          result.check(table_errors_seen > 20, $sformatf(
                       "only %0d table errors provoked", table_errors_seen));
        end
        "track": begin
          allow_acquire   = 0;
          active_channels = (num_channels < 4) ? num_channels : 4;
          for (int n = 1; n <= 4; n++) begin
            if (!phase.randomize() with {interval_n == n;}) $fatal(1, "phase randomize failed");
            apply_phase();
            run_cycles(50000);
            drain();
          end
          result.check(track_chips_seen > 20000, $sformatf(
                       "only %0d track chips checked", track_chips_seen));
        end
        "interval_n": begin
          scenario_interval_n();
        end
        "loop_sat": begin
          scenario_loop_sat();
        end
        "bias": begin
          scenario_bias({8, 16, 32}, {10000, 4800, 2000});
        end
        "bias_narrow": begin
          scenario_bias({2, 4}, {44000, 20000});
        end
        default: result.fail($sformatf("unknown scenario %s", scenario));
      endcase

      drain();
      result.check(expected_out.size() == 0, "outputs still expected at the end");
      result.check(expected_ctx_write.size() == 0, "context writes still expected at the end");
      result.check(expected_dll_wr.size() == 0, "DLL writes still expected at the end");
      result.check(expected_clamp.size() == 0, "loop clamp reports still expected at the end");
      $display("%0d chips checked, %0d context writes, %0d DLL writes, %0d table errors",
               chip_checks, ctx_writes_seen, dll_writes_seen, table_errors_seen);
      $display("%0d track intervals ended", intervals_seen);
      $display("largest E/P/L error %.3f LSB, largest error to tolerance %.3f", worst_error,
               worst_ratio);
      result.check(chip_checks > 2000, $sformatf("only %0d chips checked", chip_checks));
      result.check(dll_writes_seen > 20, $sformatf("only %0d DLL writes", dll_writes_seen));
      result.finish(1000);
    endtask
  endclass

endpackage
