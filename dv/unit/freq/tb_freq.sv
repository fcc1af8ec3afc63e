// ============================================================================
// tb_freq.sv
// glj_freq against the interval model, per scenario
// ============================================================================

module tb_freq #(
    parameter int NUM_CHANNELS = 32,
    parameter bit FLL_EN = 1'b1
);

  import glj_pkg::*;
  import glj_tb_pkg::*;
  import glj_freq_model_pkg::*;
  import glj_freq_tb_pkg::*;

  // Budgets from the FIFO input, leaving room for glj_track: every table
  // entry within 256 clocks of glj_interp and every interval result within
  // 448, and 32 results that end together at most eight clocks apart
  localparam int SEG_BUDGET = 256 - 32;
  localparam int INTERVAL_BUDGET = 448 - 32;
  localparam int RESULT_SPACING = 8;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int DRAIN_CYCLES = 20_000;
  localparam real CODE_PHASE_TOL = 1.0 / 1024.0;
  localparam real MAG_TOL = 2.0;
  localparam real FREQ_MODULUS = 1099511627776.0;
  localparam real UPHASE_MODULUS = 65536.0;

  localparam int RESET_CYCLES = 4;

  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;
  int     reset_hold = RESET_CYCLES;
  bit     reset_request = 1'b0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Reset at the start and once more in mid-traffic when a scenario asks
  always @(posedge clk) begin
    if (reset_hold != 0) begin
      reset_hold <= reset_hold - 1;
    end else if (reset_request) begin
      reset_request <= 1'b0;
      reset_hold    <= RESET_CYCLES;
    end
  end

  assign rst_n = (reset_hold == 0) && !reset_request;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  glj_cfg_wr_t                      cfg_wr;
  glj_loop_cfg_t                    loop_cfg;
  logic                 [GEN_W-1:0] gen            [NUM_CHANNELS];
  logic                             seg_valid;
  glj_seg_result_t                  seg;
  glj_track_note_t                  track_note;
  glj_disc_t                        disc;
  glj_table_wr_t                    fll_wr;
  glj_lock_t                        lock;
  logic                             interval_valid;
  glj_interval_result_t             interval;
  logic                             fifo_overflow;

  glj_freq #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FLL_EN      (FLL_EN)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg_wr        (cfg_wr),
      .i_loop_cfg      (loop_cfg),
      .i_gen           (gen),
      .i_seg_valid     (seg_valid),
      .i_seg           (seg),
      .i_track_note    (track_note),
      .o_disc          (disc),
      .o_fll_wr        (fll_wr),
      .o_lock          (lock),
      .o_interval_valid(interval_valid),
      .o_interval      (interval),
      .o_fifo_overflow (fifo_overflow)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  class Pending;
    SegmentExpect segment;
    logic [INDEX_W-1:0] last_index;
    longint push_time;
  endclass

  class FllPending;
    glj_unit_kind_e kind;
    int gen;
    int unit;
    real value;
    real tol;
    bit sat;
    bit sat_known;
    longint push_time;
    int budget;
  endclass

  class IntervalPending;
    IntervalExpect interval;
    longint push_time;
  endclass

  TestResult       result;
  Scenario         scenario;
  LoopConfig       loop;
  ChannelSource    sources              [NUM_CHANNELS];
  ChannelModel     models               [NUM_CHANNELS];
  Pending          disc_queue           [NUM_CHANNELS] [$];
  Pending          lock_queue           [NUM_CHANNELS] [$];
  Pending          phi_queue            [NUM_CHANNELS] [$];
  FllPending       fll_queue            [NUM_CHANNELS] [$];
  IntervalPending  interval_queue       [NUM_CHANNELS] [$];
  longint          next_time            [NUM_CHANNELS];
  real             pullin_correction    [NUM_CHANNELS];
  real             track_correction     [NUM_CHANNELS] [int];
  int              intervals_seen       [NUM_CHANNELS];
  bit              in_use               [NUM_CHANNELS];
  glj_track_note_t notes                [           $];
  int              restarts_pending     [           $];

  int              disc_exact_checked;
  int              max_disc_latency;
  int              max_fll_latency;
  int              max_track_fll_latency;
  int              max_interval_latency;
  longint          result_times         [           $];
  int              intervals_checked;
  int              fll_checked;
  int              fll_sat_checked;
  int              sat_checked;
  int              err_limited_seen;
  int              ratio_limited_seen;
  int              unlimited_seen;
  int              stale_runs;
  real             worst_freq_error;
  real             worst_residual_error;
  real             worst_phase_error;
  real             worst_result_spacing;
  bit              stale_fifo_done;
  bit              stale_final_done;
  bit              reset_done;
  bit              was_in_reset;

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic real wrap_modulus(real value, real modulus);
    return value - modulus * $floor(value / modulus + 0.5);
  endfunction

  function automatic void check_latency(string what, int ch, longint pushed, int budget,
                                        ref int worst);
    int latency;
    latency = int'(cycle - pushed);
    if (latency > worst) worst = latency;
    result.check(latency <= budget, $sformatf(
                 "%s of channel %0d after %0d clocks, budget %0d", what, ch, latency, budget));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      result.check(!fifo_overflow, "segment FIFO overflow");

      // Discriminator
      if (disc.valid) begin
        if (disc_queue[disc.ch].size() == 0) begin
          result.fail($sformatf(
                      "unexpected disc ch %0d gen %0d unit %0d", disc.ch, disc.gen, disc.seg_unit));
        end else begin
          Pending item;
          int value;
          item  = disc_queue[disc.ch].pop_front();
          value = int'($signed(disc.disc));
          result.check(
              disc.gen == GEN_W'(item.segment.gen) &&
                           disc.seg_unit == UNIT_W'(item.segment.seg_unit),
              $sformatf(
              "disc ch %0d gen %0d unit %0d, expected gen %0d unit %0d",
              disc.ch,
              disc.gen,
              disc.seg_unit,
              item.segment.gen,
              item.segment.seg_unit
              ));
          result.check(value >= item.segment.disc_low && value <= item.segment.disc_high, $sformatf(
                       "disc ch %0d unit %0d: %0d outside [%0d, %0d]",
                       disc.ch,
                       disc.seg_unit,
                       value,
                       item.segment.disc_low,
                       item.segment.disc_high
                       ));
          check_latency("disc", disc.ch, item.push_time, SEG_BUDGET, max_disc_latency);
          check_disc_exact(disc);
        end
      end

      // Lock report and track decision
      if (lock.valid) begin
        if (lock_queue[lock.ch].size() == 0) begin
          result.fail($sformatf("unexpected lock report ch %0d unit %0d", lock.ch, lock.seg_unit));
        end else begin
          Pending item;
          item = lock_queue[lock.ch].pop_front();
          result.check(
              lock.gen == GEN_W'(item.segment.gen) &&
                           lock.seg_unit == UNIT_W'(item.segment.seg_unit) &&
                           lock.loop_mode == item.segment.loop_mode,
              $sformatf("lock ch %0d unit %0d out of order", lock.ch, lock.seg_unit));
          result.check(lock.last_index == item.last_index, $sformatf(
                       "lock ch %0d unit %0d last index %0d, expected %0d",
                       lock.ch,
                       lock.seg_unit,
                       lock.last_index,
                       item.last_index
                       ));
          result.check(
              int'(lock.lock_count) == item.segment.lock_count &&
                           lock.code_lock == (item.segment.lock_count > 0),
              $sformatf(
              "lock count ch %0d unit %0d: %0d, expected %0d",
              lock.ch,
              lock.seg_unit,
              lock.lock_count,
              item.segment.lock_count
              ));
          if (item.segment.freq_lock_known) begin
            result.check(
                lock.freq_lock == item.segment.freq_lock, $sformatf(
                "FLL lock flag ch %0d unit %0d: %0b", lock.ch, lock.seg_unit, lock.freq_lock));
          end
          if (lock.loop_mode == LOOP_PULLIN && !sources[lock.ch].decided &&
              int'(lock.lock_count) >= scenario.lock_track) begin
            glj_track_note_t note;
            note.valid = 1'b1;
            note.ch = lock.ch;
            note.gen = lock.gen;
            note.seg_unit = lock.seg_unit;
            notes.push_back(note);
            sources[lock.ch].decide(int'(lock.seg_unit));
            models[lock.ch].track_note();
          end
        end
      end

      // FLL table entries
      if (fll_wr.valid) begin
        if (fll_queue[fll_wr.ch].size() == 0) begin
          result.fail($sformatf(
                      "unexpected FLL entry ch %0d kind %0d unit %0d",
                      fll_wr.ch,
                      fll_wr.entry.kind,
                      fll_wr.entry.unit
                      ));
        end else begin
          FllPending item;
          real error;
          item = fll_queue[fll_wr.ch].pop_front();
          fll_checked++;
          result.check(
              fll_wr.entry.kind == item.kind && fll_wr.entry.gen == GEN_W'(item.gen) &&
                           fll_wr.entry.unit == UNIT_W'(item.unit),
              $sformatf(
              "FLL entry ch %0d kind %0d unit %0d, expected kind %0d unit %0d",
              fll_wr.ch,
              fll_wr.entry.kind,
              fll_wr.entry.unit,
              item.kind,
              item.unit
              ));
          if (item.sat_known) begin
            fll_sat_checked++;
            result.check(fll_wr.entry.sat == item.sat, $sformatf(
                         "FLL ch %0d unit %0d saturation %0b, expected %0b",
                         fll_wr.ch,
                         fll_wr.entry.unit,
                         fll_wr.entry.sat,
                         item.sat
                         ));
          end
          if (fll_wr.entry.kind == UNIT_SEGMENT) begin
            pullin_correction[fll_wr.ch] = real'($signed(fll_wr.entry.value));
          end else begin
            track_correction[fll_wr.ch][int'(fll_wr.entry.unit)] =
                real'($signed(fll_wr.entry.value));
          end
          error = real'($signed(fll_wr.entry.value)) - item.value;
          result.check(abs_real(error) <= item.tol, $sformatf(
                       "FLL ch %0d unit %0d: %0d, expected %.1f within %.1f",
                       fll_wr.ch,
                       fll_wr.entry.unit,
                       $signed(
                           fll_wr.entry.value
                       ),
                       item.value,
                       item.tol
                       ));
          if (item.kind == UNIT_SEGMENT) begin
            check_latency("FLL entry", fll_wr.ch, item.push_time, item.budget, max_fll_latency);
          end else begin
            check_latency("track FLL entry", fll_wr.ch, item.push_time, item.budget,
                          max_track_fll_latency);
          end
        end
      end

      // Interval results
      if (interval_valid) begin
        if (interval_queue[interval.ch].size() == 0) begin
          result.fail($sformatf(
                      "unexpected interval ch %0d gen %0d unit %0d",
                      interval.ch,
                      interval.gen,
                      interval.interval_unit
                      ));
        end else begin
          IntervalPending item;
          IntervalExpect expect_interval;
          real freq_error;
          real phase_error;
          item = interval_queue[interval.ch].pop_front();
          expect_interval = item.interval;
          intervals_checked++;
          result.check(
              interval.gen == GEN_W'(expect_interval.gen) &&
                           interval.interval_unit == UNIT_W'(expect_interval.interval_unit) &&
                           interval.segments == INTERVAL_W'(expect_interval.segments),
              $sformatf(
              "interval ch %0d gen %0d unit %0d, expected gen %0d unit %0d",
              interval.ch,
              interval.gen,
              interval.interval_unit,
              expect_interval.gen,
              expect_interval.interval_unit
              ));
          freq_error =
              wrap_modulus(real'($signed(interval.freq)) - expect_interval.freq, FREQ_MODULUS);
          if (abs_real(freq_error) > worst_freq_error) worst_freq_error = abs_real(freq_error);
          result.check(abs_real(freq_error) <= expect_interval.freq_tol, $sformatf(
                       "interval ch %0d unit %0d frequency %0d, expected %.1f within %.1f",
                       interval.ch,
                       interval.interval_unit,
                       longint'($signed(
                           interval.freq
                       )),
                       expect_interval.freq,
                       expect_interval.freq_tol
                       ));

          // Residual alone, against the correction the table really held
          begin
            real correction_force;
            real residual_error;
            int  unit;
            unit = int'(interval.interval_unit);
            correction_force = 0.0;
            if (FLL_EN && intervals_seen[interval.ch] < 2) begin
              correction_force = pullin_correction[interval.ch];
            end else if (FLL_EN && track_correction[interval.ch].exists(
                    (unit + 65534) % 65536
                )) begin
              correction_force = track_correction[interval.ch][(unit+65534)%65536];
            end else if (FLL_EN) begin
              result.fail($sformatf(
                          "interval ch %0d unit %0d without its FLL entry", interval.ch, unit));
            end
            residual_error = wrap_modulus(
              real'($signed(
                  interval.freq
              )) - (models[interval.ch].nco_freq + correction_force) * FINE_PER_NCO -
                  expect_interval.residual * FINE_PER_NCO,
              FREQ_MODULUS
            );
            if (abs_real(residual_error) > worst_residual_error) begin
              worst_residual_error = abs_real(residual_error);
            end
            result.check(abs_real(residual_error
                         ) <= expect_interval.residual_tol * FINE_PER_NCO + 2.0, $sformatf(
                         "interval ch %0d unit %0d residual off by %.1f LSB, allowed %.1f",
                         interval.ch,
                         unit,
                         residual_error,
                         expect_interval.residual_tol * FINE_PER_NCO + 2.0
                         ));
          end

          intervals_seen[interval.ch]++;
          phase_error = wrap_modulus(
            real'(interval.code_phase) / 65536.0 - expect_interval.code_phase,
            expect_interval.period
          );
          if (abs_real(phase_error) > worst_phase_error) begin
            worst_phase_error = abs_real(phase_error);
          end
          result.check(abs_real(phase_error) <= CODE_PHASE_TOL, $sformatf(
                       "interval ch %0d unit %0d code phase %.6f, expected %.6f (P %.0f)",
                       interval.ch,
                       interval.interval_unit,
                       real'(interval.code_phase) / 65536.0,
                       expect_interval.code_phase,
                       expect_interval.period
                       ));
          result.check(longint'(interval.ref_index) == expect_interval.ref_index, $sformatf(
                       "interval ch %0d reference index %0d, expected %0d",
                       interval.ch,
                       interval.ref_index,
                       expect_interval.ref_index
                       ));
          result.check(abs_real(real'(interval.prompt_mag) - expect_interval.prompt_mag) <= MAG_TOL,
                       $sformatf(
                       "interval ch %0d magnitude %0d, expected %.2f",
                       interval.ch,
                       interval.prompt_mag,
                       expect_interval.prompt_mag
                       ));
          result.check(interval.code_lock == expect_interval.code_lock, $sformatf(
                       "interval ch %0d code lock %0b", interval.ch, interval.code_lock));
          if (expect_interval.sat_known) begin
            sat_checked++;
            result.check(interval.sat == expect_interval.sat, $sformatf(
                         "interval ch %0d unit %0d saturation %0b, expected %0b (F_N limited %0b, quotient limited %0b)",
                         interval.ch,
                         interval.interval_unit,
                         interval.sat,
                         expect_interval.sat,
                         expect_interval.err_limited,
                         expect_interval.ratio_limited
                         ));
            if (expect_interval.err_limited) err_limited_seen++;
            if (expect_interval.ratio_limited) ratio_limited_seen++;
            if (!expect_interval.sat) unlimited_seen++;
          end
          if (expect_interval.freq_lock_known) begin
            result.check(interval.freq_lock == expect_interval.freq_lock, $sformatf(
                         "interval ch %0d FLL lock flag %0b", interval.ch, interval.freq_lock));
          end
          check_latency("interval", interval.ch, item.push_time, INTERVAL_BUDGET,
                        max_interval_latency);
          result_times.push_back(cycle);

          // Restart the channel now being finalised and those queued behind it
          if (scenario.stale_drops && !stale_final_done && interval.ch == 16) begin
            stale_final_done = 1'b1;
            for (int ch = 17; ch < 32; ch++) restarts_pending.push_back(ch);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Discriminator from the 16-bit magnitudes
  // ==========================================================================

  // The DLL discriminator must follow from the 16-bit magnitudes the CORDIC
  // gave, rounded to nearest, so it is checked exactly against them
  typedef struct {
    int early;
    int late;
  } mag_pair_t;

  mag_pair_t measured_mags[longint];

  function automatic longint segment_key(int ch, int gen, int unit);
    return (longint'(ch) << 24) | (longint'(gen) << 16) | longint'(unit);
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.measured_valid) begin
      mag_pair_t pair;
      pair.early = int'(u_dut.measured.mag_early);
      pair.late = int'(u_dut.measured.mag_late);
      measured_mags[segment_key(
        int'(u_dut.measured.meta.ch),
        int'(u_dut.measured.meta.gen),
        int'(u_dut.measured.meta.seg_unit)
      )] = pair;
    end
  end

  function automatic int disc_from_mags(int early, int late);
    longint difference;
    longint sum;
    longint value;
    sum = longint'(late) + longint'(early);
    if (sum == 0) return 0;
    difference = longint'(late) - longint'(early);
    value = ((((difference < 0) ? -difference : difference) <<< 16) / sum + 1) >>> 1;
    if (difference < 0) return -int'(value);
    return (value > 32767) ? 32767 : int'(value);
  endfunction

  function automatic void check_disc_exact(glj_disc_t value);
    longint key;
    int expected;
    key = segment_key(int'(value.ch), int'(value.gen), int'(value.seg_unit));
    if (!measured_mags.exists(key)) begin
      result.fail($sformatf("disc ch %0d unit %0d without its magnitudes", value.ch, value.seg_unit
                  ));
      return;
    end
    expected = disc_from_mags(measured_mags[key].early, measured_mags[key].late);
    disc_exact_checked++;
    result.check(int'($signed(value.disc)) == expected, $sformatf(
                 "disc ch %0d unit %0d: %0d from magnitudes E %0d L %0d, expected %0d",
                 value.ch,
                 value.seg_unit,
                 $signed(
                     value.disc
                 ),
                 measured_mags[key].early,
                 measured_mags[key].late,
                 expected
                 ));
    measured_mags.delete(key);
  endfunction

  // Unwrapped phase, taken from the segment pipeline
  always @(posedge clk) begin
    if (rst_n && u_dut.u_segment.s4_valid_r) begin
      int ch;
      ch = int'(u_dut.u_segment.s4_tag_r.ch);
      if (phi_queue[ch].size() == 0) begin
        result.fail($sformatf("unexpected unwrap of channel %0d", ch));
      end else begin
        Pending item;
        real error;
        item = phi_queue[ch].pop_front();
        error = wrap_modulus(real'(u_dut.u_segment.s4_phi_r) / 65536.0 - item.segment.phi,
                             UPHASE_MODULUS);
        result.check(abs_real(error) <= item.segment.phi_tol, $sformatf(
                     "unwrap ch %0d unit %0d: %.5f turns, expected %.5f",
                     ch,
                     item.segment.seg_unit,
                     real'(u_dut.u_segment.s4_phi_r) / 65536.0,
                     item.segment.phi
                     ));
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic void restart_channel(int ch);
    gen[ch] <= gen[ch] + 1'b1;
    sources[ch].restart(int'(gen[ch] + 1'b1));
    models[ch].restart();
    disc_queue[ch].delete();
    track_correction[ch].delete();
    intervals_seen[ch] = 0;
    lock_queue[ch].delete();
    phi_queue[ch].delete();
    fll_queue[ch].delete();
    interval_queue[ch].delete();
    stale_runs++;
  endfunction

  function automatic void push_segment(int ch);
    glj_seg_result_t next_seg;
    SegmentExpect expect_seg;
    IntervalExpect expect_interval;
    Pending item;

    next_seg   = sources[ch].next();
    expect_seg = models[ch].segment(next_seg, expect_interval);
    seg_valid <= 1'b1;
    seg <= next_seg;

    item = new();
    item.segment = expect_seg;
    item.last_index = next_seg.last_index;
    item.push_time = cycle;
    disc_queue[ch].push_back(item);
    lock_queue[ch].push_back(item);
    phi_queue[ch].push_back(item);
    if (expect_seg.fll_valid) begin
      FllPending fll_item;
      fll_item = new();
      fll_item.kind = UNIT_SEGMENT;
      fll_item.gen = expect_seg.gen;
      fll_item.unit = expect_seg.seg_unit;
      fll_item.value = expect_seg.fll_value;
      fll_item.tol = expect_seg.fll_tol;
      fll_item.sat = expect_seg.fll_sat;
      fll_item.sat_known = expect_seg.fll_sat_known;
      fll_item.push_time = cycle;
      fll_item.budget = SEG_BUDGET;
      fll_queue[ch].push_back(fll_item);
    end
    if (expect_interval != null) begin
      IntervalPending interval_item;
      interval_item = new();
      interval_item.interval = expect_interval;
      interval_item.push_time = cycle;
      interval_queue[ch].push_back(interval_item);
      if (expect_interval.fll_valid) begin
        FllPending fll_item;
        fll_item = new();
        fll_item.kind = UNIT_INTERVAL;
        fll_item.gen = expect_interval.gen;
        fll_item.unit = expect_interval.interval_unit;
        fll_item.value = expect_interval.fll_value;
        fll_item.tol = expect_interval.fll_tol;
        fll_item.sat = expect_interval.fll_sat;
        fll_item.sat_known = expect_interval.fll_sat_known;
        fll_item.push_time = cycle;
        fll_item.budget = SEG_BUDGET;
        fll_queue[ch].push_back(fll_item);
      end
    end

    if (scenario.reset_mid && !reset_done && ch == 0 && next_seg.seg_unit == UNIT_W'(40)) begin
      reset_done = 1'b1;
      reset_request = 1'b1;
    end

    // Restart half the channels right after a full burst, so their segments
    // are dropped from the FIFO
    if (scenario.stale_drops && !stale_fifo_done && ch == scenario.channels - 1 &&
        next_seg.seg_unit == UNIT_W'(10)) begin
      stale_fifo_done = 1'b1;
      for (int other = 16; other < 32; other++) restarts_pending.push_back(other);
    end
  endfunction

  // One segment and one track note per clock, in schedule order
  always @(posedge clk) begin
    int chosen;
    seg_valid  <= 1'b0;
    track_note <= '0;

    // A reset flushes everything in flight. Every channel starts again at
    // generation zero, with a burst on the first clock out of reset
    if (!rst_n && scenario != null && reset_done && !was_in_reset) begin
      was_in_reset = 1'b1;
      notes.delete();
      restarts_pending.delete();
      for (int ch = 0; ch < scenario.channels; ch++) begin
        restart_channel(ch);
        gen[ch] <= '0;
        sources[ch].restart(0);
      end
    end
    if (!rst_n && was_in_reset) begin
      for (int ch = 0; ch < scenario.channels; ch++) begin
        next_time[ch] = cycle;
      end
    end

    // The clock before reset ends already drives, so the first clock out of
    // reset carries a segment
    if ((rst_n || (reset_hold == 1 && !reset_request)) && scenario != null) begin
      while (restarts_pending.size() != 0) begin
        restart_channel(restarts_pending.pop_front());
      end
      if (notes.size() != 0) begin
        track_note <= notes.pop_front();
      end
      chosen = -1;
      for (int ch = 0; ch < scenario.channels; ch++) begin
        if (in_use[ch] && next_time[ch] <= cycle && !sources[ch].done(
                scenario.intervals
            ) && (chosen < 0 || next_time[ch] < next_time[chosen])) begin
          chosen = ch;
        end
      end
      if (chosen >= 0) begin
        push_segment(chosen);
        next_time[chosen] += longint'(scenario.seg_period);
      end
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  function automatic Scenario pick_scenario(string name);
    Scenario pick;
    pick = new(name);
    case (name)
      "freq_exact": begin
        pick.channels = 8;
        pick.intervals = 4;
        pick.exact_angles = 1'b1;
      end
      "freq_noise": begin
        pick.channels  = 32;
        pick.intervals = 2;
        pick.aligned   = 1'b1;
      end
      "freq_short": begin
        pick.channels = 4;
        pick.intervals = 40;
        pick.seg_period = 2400;
        pick.exact_angles = 1'b1;
      end
      "freq_stale": begin
        pick.channels = 32;
        pick.intervals = 2;
        pick.seg_period = 700;
        pick.aligned = 1'b1;
        pick.exact_angles = 1'b1;
        pick.stale_drops = 1'b1;
      end
      "freq_reset": begin
        pick.channels = 8;
        pick.intervals = 3;
        pick.aligned = 1'b1;
        pick.exact_angles = 1'b1;
        pick.reset_mid = 1'b1;
      end
      "freq_wrap": begin
        pick.channels = 2;
        pick.intervals = 6;
        pick.exact_angles = 1'b1;
        pick.unit_wrap = 1'b1;
      end
      "freq_fll_off": begin
        pick.channels   = 8;
        pick.intervals  = 6;
        pick.seg_period = 1200;
      end
      "freq_limits": begin
        pick.channels = 8;
        pick.intervals = 16;
        pick.exact_angles = 1'b1;
        pick.limits = 1'b1;
      end
      default: pick = null;
    endcase
    return pick;
  endfunction

  // The INTERVAL_N register is rewritten under the running channels, 0 and
  // values beyond the range included. Every run keeps the value its start
  // loaded.
  initial begin
    int unsigned register_values[6] = '{0, 150, 1, 255, 3, 0};
    int unsigned write_count;
    write_count = 0;
    forever begin
      repeat (3000) @(negedge clk);
      if (scenario != null) begin
        loop_cfg.interval_n = INTERVAL_W'(register_values[write_count%6]);
        write_count++;
      end
    end
  end

  function automatic int interval_length(string name);
    case (name)
      "freq_exact": return 7;
      "freq_reset": return 7;
      "freq_wrap": return 4;
      "freq_short": return 1;
      "freq_stale": return 10;
      "freq_fll_off": return 2;
      "freq_limits": return 7;
      default: return 150;
    endcase
  endfunction

  initial begin
    string name;
    int unsigned seed;
    longint start;

    name   = test_name("freq_exact");
    result = new(name);
    if (!$value$plusargs("scenario=%s", name)) begin
      name = result.name;
    end
    seed = seed_random();
    seg_valid = 1'b0;
    seg = '0;
    track_note = '0;
    cfg_wr = '0;
    disc_exact_checked = 0;
    max_disc_latency = 0;
    max_fll_latency = 0;
    max_track_fll_latency = 0;
    max_interval_latency = 0;
    intervals_checked = 0;
    fll_checked = 0;
    fll_sat_checked = 0;
    sat_checked = 0;
    err_limited_seen = 0;
    ratio_limited_seen = 0;
    unlimited_seen = 0;
    stale_runs = 0;
    worst_freq_error = 0.0;
    worst_residual_error = 0.0;
    worst_phase_error = 0.0;
    stale_fifo_done = 1'b0;
    stale_final_done = 1'b0;
    reset_done = 1'b0;
    was_in_reset = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      gen[ch] = GEN_W'(ch % 16);
      in_use[ch] = 1'b0;
    end

    scenario = null;
    loop = new();
    loop.interval_n = interval_length(name);
    loop.fll_en = FLL_EN;

    begin
      Scenario picked;
      picked = pick_scenario(name);
      if (picked == null || picked.channels > NUM_CHANNELS) begin
        $display("FAIL %s: no scenario %s for %0d channels", result.name, name, NUM_CHANNELS);
        $finish;
      end
      loop.exact_angles = picked.exact_angles;
      loop_cfg = loop.to_port();

      for (int ch = 0; ch < picked.channels; ch++) begin
        sources[ch] = new(ch, picked.exact_angles, loop.interval_n);
        if (!sources[ch].randomize()) begin
          $display("FAIL %s: randomize failed", result.name);
          $finish;
        end
        sources[ch].gen = int'(gen[ch]);
        sources[ch].unit_wrap = picked.unit_wrap;
        if (picked.limits) sources[ch].limit_role(ch % 5);
        intervals_seen[ch] = 0;
        models[ch] = new(loop, ch);
        models[ch].period = sources[ch].period;
        models[ch].nco_freq = real'(sources[ch].nco_freq);
        in_use[ch] = 1'b1;
      end

      while (!rst_n) @(negedge clk);

      // Pipeline copy of the period and NCO frequency, driven between edges
      for (int ch = 0; ch < picked.channels; ch++) begin
        cfg_wr = '{
            valid: 1'b1,
            ch: CH_W'(ch),
            field: CFG_PERIOD,
            data: 32'(longint'(sources[ch].period))
        };
        @(negedge clk);
        cfg_wr = '{valid: 1'b1, ch: CH_W'(ch), field: CFG_NCO_FREQ, data: sources[ch].nco_freq};
        @(negedge clk);
        cfg_wr = '{
            valid: 1'b1,
            ch: CH_W'(ch),
            field: CFG_INTERVAL_N,
            data: 32'(loop.interval_n)
        };
        @(negedge clk);
      end
      cfg_wr = '0;

      start  = cycle + 16;
      for (int ch = 0; ch < picked.channels; ch++) begin
        next_time[ch] = picked.aligned ? start :
            start + longint'(ch * picked.seg_period / picked.channels);
      end
      scenario = picked;
    end

    // Run until every channel has its intervals, then drain
    begin
      bit busy;
      busy = 1'b1;
      while (busy) begin
        @(posedge clk);
        busy = 1'b0;
        for (int ch = 0; ch < scenario.channels; ch++) begin
          if (!sources[ch].done(scenario.intervals)) busy = 1'b1;
        end
      end
    end
    repeat (DRAIN_CYCLES) @(posedge clk);

    for (int ch = 0; ch < scenario.channels; ch++) begin
      result.check(
          disc_queue[ch].size() == 0 && lock_queue[ch].size() == 0 &&
                       fll_queue[ch].size() == 0 && interval_queue[ch].size() == 0,
          $sformatf(
          "channel %0d left disc %0d lock %0d FLL %0d interval %0d",
          ch,
          disc_queue[ch].size(),
          lock_queue[ch].size(),
          fll_queue[ch].size(),
          interval_queue[ch].size()
          ));
    end
    result.check(intervals_checked >= scenario.channels * scenario.intervals, $sformatf(
                 "only %0d intervals checked", intervals_checked));
    if (FLL_EN) begin
      result.check(fll_checked > 0, "no FLL entries checked");
    end
    result.check(disc_exact_checked > 0, "no discriminator checked against its magnitudes");
    result.check(sat_checked > 0, "no saturation bit checked");
    if (FLL_EN) begin
      result.check(fll_sat_checked > 0, "no FLL saturation flag checked");
    end
    if (scenario.limits) begin
      result.check(err_limited_seen >= 4 && ratio_limited_seen >= 4 && unlimited_seen >= 4,
                   $sformatf("limits: F_N limited %0d, quotient limited %0d, neither %0d",
                             err_limited_seen, ratio_limited_seen, unlimited_seen));
    end
    if (scenario.reset_mid) begin
      result.check(was_in_reset, "reset in mid-traffic not exercised");
    end
    if (scenario.stale_drops) begin
      result.check(stale_fifo_done && stale_final_done && stale_runs == 31, $sformatf(
                   "stale drops not exercised (%0d restarts)", stale_runs));
    end
    // Results of intervals that end together come in one burst, and the
    // widest spacing inside a burst of them is the finaliser's throughput
    begin
      longint burst_first;
      int     burst_count;
      real    spacing;
      worst_result_spacing = 0.0;
      burst_first = 0;
      burst_count = 0;
      for (int index = 0; scenario.aligned && index <= result_times.size(); index++) begin
        if (index == result_times.size() ||
            (index != 0 && result_times[index] - result_times[index-1] > longint'(INTERVAL_BUDGET))) begin
          if (burst_count >= 2) begin
            spacing = real'(result_times[index-1] - burst_first) / real'(burst_count - 1);
            if (spacing > worst_result_spacing && burst_count >= scenario.channels) begin
              worst_result_spacing = spacing;
            end
          end
          burst_count = 0;
        end
        if (index < result_times.size()) begin
          if (burst_count == 0) burst_first = result_times[index];
          burst_count++;
        end
      end
      if (scenario.aligned) begin
        result.check(worst_result_spacing <= real'(RESULT_SPACING), $sformatf(
                     "results of intervals ending together %.1f clocks apart, budget %0d",
                     worst_result_spacing, RESULT_SPACING));
      end
    end
    $display(
        "%s: seed %0d, %0d intervals (saturation bit %0d, F_N limited %0d, quotient limited %0d), %0d FLL entries, latency disc %0d segment FLL %0d track FLL %0d interval %0d, result spacing %.2f, worst freq %.2f LSB, worst residual %.2f LSB, worst code phase %.6f chip",
        name, seed, intervals_checked, sat_checked, err_limited_seen, ratio_limited_seen,
        fll_checked, max_disc_latency, max_fll_latency,
        max_track_fll_latency, max_interval_latency, worst_result_spacing, worst_freq_error,
        worst_residual_error, worst_phase_error);
    result.finish(100);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    result.fail("watchdog");
    result.finish(0);
  end

endmodule
