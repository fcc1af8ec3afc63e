// ============================================================================
// glj_interp_model_pkg.sv
// Double-precision model of chip timing and interpolation
// ============================================================================

package glj_interp_model_pkg;

  import glj_pkg::*;

  // ==========================================================================
  // Constants of the specification
  // ==========================================================================

  localparam real HALF_BAND[4] = '{
      39739.0 / 65536.0,
      -8869.0 / 65536.0,
      2222.0 / 65536.0,
      -324.0 / 65536.0
  };
  localparam real TIME_UNIT = 1.0 / 16777216.0;
  localparam longint CHIPS_PER_SEGMENT = 256;
  localparam longint MIDDLE_CHIP = 128;
  localparam int EVAL_DELAY = 6;
  localparam longint UNIT_MOD = 65536;
  localparam longint TIME48_MOD = 64'h1_0000_0000_0000;
  localparam longint RATE_LIMIT = 64'd1 << 21;
  localparam int HISTORY_KEPT = 16;

  // Interpolation error budget of the fixed-point datapath: rounding of the
  // result and of the grid, and the 16-bit fraction and 20-bit mu/6.
  localparam real TOL_BASE = 1.0;
  localparam real MU_STEP = 1.0 / 65536.0;
  localparam real MU6_ERROR = 1.0e-6;

  localparam int EARLY = 0;
  localparam int PROMPT = 1;
  localparam int LATE = 2;

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  typedef enum int {
    TABLE_DLL,
    TABLE_FLL,
    TABLE_MODE
  } table_e;

  typedef struct {
    bit valid;
    int gen;
    glj_unit_kind_e kind;
    longint unit;
    bit sat;
    longint value;
  } model_entry_t;

  typedef struct {
    glj_head_sb_t sb;
    glj_sample_t sample;
    longint fll_corr;
    bit chip;
    bit seg_first;
    bit seg_mid;
    bit seg_last;
    bit interval_last;
    bit track;
    longint seg_unit;
    longint interval_unit;
    longint seg_in_interval;
    longint seg_time;
    real value_i[3];
    real value_q[3];
    real tol[3];
    bit loop_sat;
    bit carried_sat;
    bit loop_clamp;
    bit table_error;
  } interp_expect_t;

  // ==========================================================================
  // One channel
  // ==========================================================================

  class InterpChannel;
    bit running;
    int gen;
    longint start_index;

    // Samples since the start, the oldest kept at index history_base
    real history_i[$];
    real history_q[$];
    longint history_base;

    real chip_time;
    longint chips;
    longint rate;
    longint fll;
    bit track;
    longint intervals;
    longint seg_in_interval;
    longint mid_time;

    // Loop clamp mark of the current segment, and whether it was only held
    // over from pull-in
    bit loop_sat;
    bit carried_sat;

    model_entry_t entries[3];

    // DLL filter state
    longint integrator;
    bit dll_seen;
    int dll_gen;
    longint dll_unit;
    bit integrator_clamped;
    bit rate_clamped;

    function new();
      running  = 0;
      dll_seen = 0;
      foreach (entries[kind]) entries[kind].valid = 0;
    endfunction

    function void restart(int new_gen, longint index, longint offset);
      running = 1;
      gen = new_gen;
      start_index = index;
      history_i.delete();
      history_q.delete();
      history_base = 0;
      chip_time = real'(offset) * TIME_UNIT;
      chips = 0;
      rate = 0;
      fll = 0;
      track = 0;
      intervals = 0;
      seg_in_interval = 0;
      mid_time = 0;
      loop_sat = 0;
      carried_sat = 0;
    endfunction

    function void push_sample(glj_sample_t sample);
      history_i.push_back(real'(sample.i));
      history_q.push_back(real'(sample.q));
      if (history_i.size() > HISTORY_KEPT) begin
        void'(history_i.pop_front());
        void'(history_q.pop_front());
        history_base++;
      end
    endfunction

    // x[m] relative to the start, zero before it
    function real x_at(longint m, bit quadrature);
      if (m < 0) return 0.0;
      if (m < history_base || m >= history_base + history_i.size()) begin
        $fatal(1, "model: sample %0d outside the kept history", m);
      end
      return quadrature ? history_q[m-history_base] : history_i[m-history_base];
    endfunction

    // u[m] on the four-per-chip grid
    function real u_at(longint m, bit quadrature);
      longint n;
      real sum;
      if (m % 2 == 0) return x_at(m / 2, quadrature);
      n   = (m - 1) / 2;
      sum = 0.0;
      for (int k = 0; k < 4; k++) begin
        sum += HALF_BAND[k] * (x_at(n - k, quadrature) + x_at(n + 1 + k, quadrature));
      end
      return sum;
    endfunction

    // Cubic Lagrange value at time t (samples since the start)
    function real lagrange(real t, bit quadrature, output real coef_size);
      real p;
      real mu;
      longint m0;
      real y[4];
      real c3;
      real c2;
      real c1;
      p  = 2.0 * t;
      m0 = longint'($floor(p));
      mu = p - real'(m0);
      for (int j = 0; j < 4; j++) y[j] = u_at(m0 - 1 + j, quadrature);
      c3 = (y[3] - y[0]) / 6.0 + (y[1] - y[2]) / 2.0;
      c2 = (y[0] + y[2]) / 2.0 - y[1];
      c1 = y[2] - y[3] / 6.0 - y[1] / 2.0 - y[0] / 3.0;
      coef_size = 6.0 * (abs_real(c3) + abs_real(c2) + abs_real(c1));
      return ((c3 * mu + c2) * mu + c1) * mu + y[1];
    endfunction

    function void evaluate(real t, output real value_i, output real value_q, output real tol);
      real size_i;
      real size_q;
      real step_i;
      real step_q;
      real unused_size;
      value_i = lagrange(t, 1'b0, size_i);
      value_q = lagrange(t, 1'b1, size_q);
      step_i = abs_real(value_i - lagrange(t - MU_STEP / 2.0, 1'b0, unused_size));
      step_q = abs_real(value_q - lagrange(t - MU_STEP / 2.0, 1'b1, unused_size));
      tol = TOL_BASE + ((step_i > step_q) ? step_i : step_q) +
          MU6_ERROR * ((size_i > size_q) ? size_i : size_q);
    endfunction
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================

  class InterpModel;
    int num_channels;
    bit fll_en;
    InterpChannel channel[];
    longint start_offset[];
    int spacing[];
    int interval_n[];
    int dll_kp;
    int dll_ki;

    function new(int channels, bit fll_enable);
      num_channels = channels;
      fll_en = fll_enable;
      channel = new[channels];
      start_offset = new[num_channels];
      spacing = new[num_channels];
      interval_n = new[num_channels];
      foreach (channel[ch]) begin
        channel[ch] = new();
        start_offset[ch] = 0;
        spacing[ch] = SPACING_DEFAULT;
        interval_n[ch] = 0;
      end
      dll_kp = 0;
      dll_ki = 0;
    endfunction

    // Everything the block holds is lost in reset
    function void reset();
      foreach (channel[ch]) begin
        channel[ch] = new();
        start_offset[ch] = 0;
        spacing[ch] = SPACING_DEFAULT;
        interval_n[ch] = 0;
      end
    endfunction

    function void cfg_write(glj_cfg_wr_t wr);
      case (wr.field)
        CFG_START_OFFSET: start_offset[wr.ch] = longint'(wr.data[TIME_FRAC_W:0]);
        CFG_SPACING: spacing[wr.ch] = int'(wr.data[SPACING_W-1:0]);
        CFG_INTERVAL_N: interval_n[wr.ch] = int'(wr.data[INTERVAL_W-1:0]);
        default: ;
      endcase
    endfunction

    function void table_write(table_e table_kind, glj_table_wr_t wr);
      InterpChannel chan = channel[wr.ch];
      chan.entries[table_kind].valid = 1;
      chan.entries[table_kind].gen   = wr.entry.gen;
      chan.entries[table_kind].kind  = wr.entry.kind;
      chan.entries[table_kind].unit  = wr.entry.unit;
      chan.entries[table_kind].sat   = wr.entry.sat;
      chan.entries[table_kind].value = longint'($signed(wr.entry.value));
    endfunction

    // DLL filter in the documented fixed point, returns the table write
    function glj_table_wr_t dll_update(glj_disc_t disc);
      InterpChannel chan = channel[disc.ch];
      glj_table_wr_t wr;
      longint d;
      longint fine;
      longint r;
      bit same_run;
      bit continues;
      d = longint'(disc.disc);
      same_run = chan.dll_seen && chan.dll_gen == disc.gen;
      continues = same_run && longint'(disc.seg_unit) == (chan.dll_unit + 1) % UNIT_MOD;
      if (!same_run || (disc.seg_unit == 0 && !continues)) chan.integrator = 0;
      // Integrator kept to 2^-44 sample per chip, floored when the rate is formed
      fine = chan.integrator + longint'(dll_ki) * d;
      chan.integrator = clamp_fine(fine);
      r = (chan.integrator >>> 20) + ((longint'(dll_kp) * d) >>> 12);
      chan.integrator_clamped = chan.integrator != fine;
      chan.rate_clamped = clamp(r) != r;
      r = clamp(r);
      chan.dll_seen = 1;
      chan.dll_gen = disc.gen;
      chan.dll_unit = disc.seg_unit;
      wr.valid = 1'b1;
      wr.ch = disc.ch;
      wr.entry.gen = disc.gen;
      wr.entry.kind = UNIT_SEGMENT;
      wr.entry.unit = disc.seg_unit;
      wr.entry.sat = chan.integrator_clamped || chan.rate_clamped;
      wr.entry.value = TABLE_VALUE_W'(r);
      table_write(TABLE_DLL, wr);
      return wr;
    endfunction

    static function longint clamp(longint value);
      if (value > RATE_LIMIT) return RATE_LIMIT;
      if (value < -RATE_LIMIT) return -RATE_LIMIT;
      return value;
    endfunction

    static function longint clamp_fine(longint value);
      if (value > (RATE_LIMIT <<< 20)) return RATE_LIMIT <<< 20;
      if (value < -(RATE_LIMIT <<< 20)) return -(RATE_LIMIT <<< 20);
      return value;
    endfunction

    function bit entry_matches(InterpChannel chan, table_e table_kind, glj_unit_kind_e kind,
                               longint unit);
      model_entry_t entry = chan.entries[table_kind];
      return entry.valid && entry.gen == chan.gen && entry.kind == kind &&
          entry.unit == unit % UNIT_MOD;
    endfunction

    // Expected output for one accepted sample
    function interp_expect_t predict(glj_head_t head);
      interp_expect_t want;
      InterpChannel chan;
      logic [INDEX_W-1:0] since_start;
      longint n;
      longint segment;
      longint chip_in_segment;
      real half_spacing;
      longint rate_next;

      want = '{default: 0};
      want.sb = head.sb;
      want.sample = head.sample;
      chan = channel[head.sb.ch];

      if (!head.sb.active || head.sb.acq) begin
        chan.running = 0;
        return want;
      end

      if (head.sb.start) begin
        chan.restart(head.sb.gen, longint'(head.sb.index), start_offset[head.sb.ch]);
      end else begin
        if (!chan.running) $fatal(1, "model: channel %0d runs without a start", head.sb.ch);
        want.fll_corr = chan.fll;
      end

      since_start = head.sb.index - INDEX_W'(chan.start_index);
      n = longint'(since_start);
      chan.push_sample(head.sample);

      if (longint'($floor(chan.chip_time)) + EVAL_DELAY != n) return want;

      // Chip evaluated on this sample
      segment = chan.chips / CHIPS_PER_SEGMENT;
      chip_in_segment = chan.chips % CHIPS_PER_SEGMENT;
      want.chip = 1;
      want.seg_first = chip_in_segment == 0;
      want.seg_mid = chip_in_segment == MIDDLE_CHIP;
      want.seg_last = chip_in_segment == CHIPS_PER_SEGMENT - 1;
      want.track = chan.track;
      want.seg_unit = segment % UNIT_MOD;
      want.interval_unit = chan.track ? chan.intervals % UNIT_MOD : 0;
      want.seg_in_interval = chan.track ? chan.seg_in_interval : 0;
      want.interval_last = chan.track && chan.seg_in_interval == interval_n[head.sb.ch] - 1;

      half_spacing = real'(spacing[head.sb.ch]) / 32.0;
      chan.evaluate(chan.chip_time - half_spacing, want.value_i[EARLY], want.value_q[EARLY],
                    want.tol[EARLY]);
      chan.evaluate(chan.chip_time, want.value_i[PROMPT], want.value_q[PROMPT], want.tol[PROMPT]);
      chan.evaluate(chan.chip_time + half_spacing, want.value_i[LATE], want.value_q[LATE],
                    want.tol[LATE]);

      if (want.seg_mid) begin
        chan.mid_time = ((chan.start_index << 16) + longint'($floor(chan.chip_time * 65536.0))) %
            TIME48_MOD;
      end
      want.seg_time = chan.mid_time;
      want.loop_sat = chan.loop_sat;
      want.carried_sat = chan.carried_sat;

      rate_next = chan.rate;
      if (want.seg_last) begin
        bit to_track;
        bit clamped;
        to_track = 0;
        clamped = 0;
        if (segment >= 1) begin
          if (entry_matches(chan, TABLE_DLL, UNIT_SEGMENT, segment - 1)) begin
            rate_next = chan.entries[TABLE_DLL].value;
            clamped |= chan.entries[TABLE_DLL].sat;
          end else begin
            want.table_error = 1;
          end
          if (entry_matches(chan, TABLE_MODE, UNIT_SEGMENT, segment - 1)) begin
            to_track = chan.entries[TABLE_MODE].value[0];
          end
          if (fll_en && !chan.track) begin
            if (entry_matches(chan, TABLE_FLL, UNIT_SEGMENT, segment - 1)) begin
              chan.fll = chan.entries[TABLE_FLL].value;
              clamped |= chan.entries[TABLE_FLL].sat;
            end else begin
              want.table_error = 1;
            end
          end
        end
        if (chan.track) begin
          if (chan.seg_in_interval == interval_n[head.sb.ch] - 1) begin
            if (fll_en && chan.intervals >= 1) begin
              if (entry_matches(chan, TABLE_FLL, UNIT_INTERVAL, chan.intervals - 1)) begin
                chan.fll = chan.entries[TABLE_FLL].value;
                clamped |= chan.entries[TABLE_FLL].sat;
              end else begin
                want.table_error = 1;
              end
            end
            chan.intervals++;
            chan.seg_in_interval = 0;
          end else begin
            chan.seg_in_interval++;
          end
        end else if (to_track) begin
          chan.track = 1;
          chan.intervals = 0;
          chan.seg_in_interval = 0;
        end

        // A clamped update marks the segment it takes effect from. A mark on
        // a pull-in segment is held on every later pull-in segment and on the
        // first track segment.
        chan.carried_sat = !clamped && chan.loop_sat && !want.track;
        chan.loop_sat = clamped || chan.carried_sat;
        want.loop_clamp = clamped;
      end

      chan.rate = rate_next;
      chan.chip_time += 2.0 + real'(rate_next) * TIME_UNIT;
      chan.chips++;
      return want;
    endfunction
  endclass

endpackage
