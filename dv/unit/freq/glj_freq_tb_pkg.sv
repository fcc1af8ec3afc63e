// ============================================================================
// glj_freq_tb_pkg.sv
// Segment stimulus for the glj_freq testbench
// ============================================================================

package glj_freq_tb_pkg;

  import glj_pkg::*;
  import glj_freq_model_pkg::*;

  localparam real GRID_RADIUS = 67108864.0;
  localparam real ACC_LIMIT = 134217727.0;
  localparam real TIME_UNIT = 65536.0;
  localparam real SEGMENT_SAMPLES = 512.0;

  // Scenario knobs shared by every channel
  class Scenario;
    string name;
    int channels;
    int intervals;
    int seg_period;
    bit aligned;
    bit exact_angles;
    bit stale_drops;
    bit reset_mid;
    bit unit_wrap;
    bit limits;
    int lock_track;

    function new(string name);
      this.name = name;
      channels = 8;
      intervals = 2;
      seg_period = 600;
      aligned = 1'b0;
      exact_angles = 1'b0;
      stale_drops = 1'b0;
      reset_mid = 1'b0;
      unit_wrap = 1'b0;
      limits = 1'b0;
      lock_track = 32;
    endfunction
  endclass

  // ==========================================================================
  // One channel's segment sums
  // ==========================================================================

  class ChannelSource;
    int ch;
    int gen;
    bit exact_angles;

    // Drawn once per run
    rand int unsigned amplitude_log2_milli;
    rand int slope_milli_lsb;
    rand int curvature_micro;
    rand int unsigned noise_milli;
    rand int unsigned early_milli;
    rand int unsigned late_milli;
    rand int unsigned start_index;
    rand int drift_milli;
    rand int unsigned start_chip;
    rand int unsigned period_kind;
    rand int unsigned period_random;
    rand int nco_freq;
    rand bit fade;
    rand bit fast_slope;

    constraint c_amplitude {amplitude_log2_milli inside {[19000 : 22000]};}
    constraint c_slope {slope_milli_lsb inside {[-20_000_000 : 20_000_000]};}
    constraint c_curvature {curvature_micro inside {[-2000 : 2000]};}
    constraint c_noise {noise_milli inside {[10 : 250]};}
    constraint c_early {early_milli inside {[400 : 900]};}
    constraint c_late {late_milli inside {[400 : 900]};}
    constraint c_drift {drift_milli inside {[-2000 : 2000]};}
    constraint c_period_kind {period_kind < 8;}
    constraint c_period_random {period_random inside {[2 : 33554431]};}
    constraint c_fade {
      fade dist {
        1'b1 := 1,
        1'b0 := 3
      };
    }
    constraint c_fast {
      fast_slope dist {
        1'b1 := 1,
        1'b0 := 4
      };
    }

    real theta0;
    real amplitude;
    real period;
    longint time0;
    real drift;

    // Segments sent since the channel was set up, for phase and time
    int step;
    // Start track with both unit counts just below their wrap
    bit unit_wrap;
    bit in_track;
    // Prompt radius against early and late, and segments flagged saturated
    real prompt_scale;
    int sat_percent;

    // Run progress
    int seg_unit;
    int track_unit;
    bit decided;
    int interval_unit;
    int seg_in_interval;
    int intervals_done;
    int interval_n;

    function new(int ch, bit exact_angles, int interval_n);
      this.ch = ch;
      this.exact_angles = exact_angles;
      this.interval_n = interval_n;
      gen = 0;
      step = 0;
      unit_wrap = 1'b0;
      prompt_scale = 1.0;
      sat_percent = 3;
      seed_normal = int'($urandom());
    endfunction

    // Channels that reach the interval limits of 7.4 and 7.5: a frequency
    // ramp through one turn per segment either way, a prompt small against
    // L - E either way, and a plain channel
    function void limit_role(int role);
      fast_slope = 1'b0;
      sat_percent = 0;
      case (role)
        0, 1: begin
          slope_milli_lsb = (role == 0) ? 6_553_600 : -6_553_600;
          curvature_micro = (role == 0) ? 655_360_000 : -655_360_000;
        end
        2, 3: begin
          prompt_scale = 1.0 / 64.0;
          early_milli = (role == 2) ? 400 : 900;
          late_milli = (role == 2) ? 900 : 400;
          slope_milli_lsb = 1_000_000;
          curvature_micro = 0;
        end
        default: begin
          early_milli = 600;
          late_milli = 700;
          curvature_micro = 0;
        end
      endcase
    endfunction

    function void post_randomize();
      real periods[8];
      // Channel 0 always runs at nearly half a turn per segment
      if (ch == 0) begin
        fast_slope = 1'b1;
      end
      periods = '{2.0, 3.0, 7.0, 127.0, 1023.0, 32767.0, 33554431.0, real'(period_random)};
      period = periods[period_kind];
      amplitude = $pow(2.0, real'(amplitude_log2_milli) / 1000.0);
      theta0 = real'($urandom()) / 4294967296.0;
      drift = real'(drift_milli) / 1000.0;
      // Segment times start anywhere, one channel close to the index wrap
      time0 = (ch == 1) ? (longint'(64'hFFFF_FFFF - 30_000) <<< 16) :
          (longint'(start_index) <<< 16);
      time0 += longint'($urandom_range(0, 65535));
      restart_run();
    endfunction

    function void restart_run();
      seg_unit = 0;
      track_unit = -1;
      decided = 1'b0;
      in_track = 1'b0;
      interval_unit = 0;
      seg_in_interval = 0;
      intervals_done = 0;
    endfunction

    function void restart(int new_gen);
      gen = new_gen;
      restart_run();
    endfunction

    // Track decision from segment unit: interval 0 starts two segments later
    function void decide(int unit);
      decided = 1'b1;
      track_unit = unit + 2;
    endfunction

    function bit done(int intervals);
      return intervals_done >= intervals;
    endfunction

    function real slope_turns();
      // Nearly half a turn per segment, a little less where there is noise
      if (fast_slope) begin
        return (exact_angles ? 0.49 : 0.46) * ((slope_milli_lsb < 0) ? -1.0 : 1.0);
      end
      return real'(slope_milli_lsb) / 1000.0 / 65536.0;
    endfunction

    function real phase_turns(int unit);
      real j;
      j = real'(unit);
      return theta0 + slope_turns() * j + 0.5 * real'(curvature_micro) * 1.0e-6 / 65536.0 * j * j;
    endfunction

    function logic signed [ACC_W-1:0] to_acc(real value);
      if (value > ACC_LIMIT) value = ACC_LIMIT;
      if (value < -ACC_LIMIT - 1.0) value = -ACC_LIMIT - 1.0;
      return ACC_W'(longint'($floor(value + 0.5)));
    endfunction

    // Per-sample noise stream of this channel
    int seed_normal;

    function real gauss(real sigma);
      return real'($dist_normal(seed_normal, 0, 1_000_000)) / 1.0e6 * sigma;
    endfunction

    function glj_acc_t vector(real radius, real turns, real sigma);
      glj_acc_t value;
      value.i = to_acc(radius * $cos(TWO_PI * turns) + gauss(sigma));
      value.q = to_acc(radius * $sin(TWO_PI * turns) + gauss(sigma));
      return value;
    endfunction

    function glj_seg_result_t next();
      glj_seg_result_t seg;
      real turns;
      real radius;
      real sigma;
      real mid;
      longint mid_time;
      bit track;

      if (decided && !in_track && seg_unit == track_unit) begin
        in_track = 1'b1;
        if (unit_wrap) begin
          interval_unit = 65534;
          seg_unit = 65530;
        end
      end
      track = in_track;
      turns = phase_turns(step);
      if (exact_angles) begin
        turns  = $floor(turns * 65536.0 + 0.5) / 65536.0;
        radius = GRID_RADIUS;
        sigma  = 0.0;
      end else begin
        radius = amplitude;
        sigma  = amplitude * real'(noise_milli) / 1000.0;
        if (fade && track && (seg_in_interval >= 20) && (seg_in_interval < 30)) begin
          radius = amplitude / 64.0;
          sigma  = sigma / 64.0;
        end
      end

      seg = '0;
      seg.ch = CH_W'(ch);
      seg.gen = GEN_W'(gen);
      seg.loop_mode = track ? LOOP_TRACK : LOOP_PULLIN;
      seg.seg_unit = UNIT_W'(seg_unit);
      if (track) begin
        seg.interval_unit   = UNIT_W'(interval_unit);
        seg.seg_in_interval = INTERVAL_W'(seg_in_interval);
        seg.interval_last   = (seg_in_interval == interval_n - 1);
      end
      mid = real'(step) * (SEGMENT_SAMPLES + drift) + real'($urandom_range(0, 65535)) / 65536.0;
      mid_time = time0 + longint'($floor(mid * TIME_UNIT));
      seg.mid_time = SEG_TIME_W'(mid_time);
      seg.last_index = seg.mid_time[SEG_TIME_W-1:SEG_TIME_FRAC_W] + 32'd256;
      seg.mid_chip = CHIP_W'(longint'((real'(start_chip % 33554431) + 128.0 + 256.0 *
                                       real'(step)) - period * $floor(
          (real'(start_chip % 33554431) + 128.0 + 256.0 * real'(step)) / period)));
      seg.sat = ($urandom_range(0, 99) < sat_percent);
      seg.prompt = vector(radius * prompt_scale, turns, sigma * prompt_scale);
      seg.early = vector(radius * real'(early_milli) / 1000.0, turns, sigma);
      seg.late = vector(radius * real'(late_milli) / 1000.0, turns, sigma);

      if (track) begin
        if (seg_in_interval == interval_n - 1) begin
          seg_in_interval = 0;
          interval_unit   = (interval_unit + 1) % 65536;
          intervals_done++;
        end else begin
          seg_in_interval++;
        end
      end
      seg_unit = (seg_unit + 1) % 65536;
      step++;
      return seg;
    endfunction
  endclass

endpackage
