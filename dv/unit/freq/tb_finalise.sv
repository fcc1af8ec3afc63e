// ============================================================================
// tb_finalise.sv
// Finaliser FLL error, limit and lock flag
// ============================================================================

module tb_finalise #(
    parameter int NUM_CHANNELS = 32,
    parameter bit FLL_EN = 1'b1
);

  import glj_pkg::*;
  import glj_tb_pkg::*;
  import glj_freq_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int SNAPSHOT_GAP_MIN = 3;
  localparam int SNAPSHOT_GAP_MAX = 14;
  localparam int CHANNEL_GAP = 480;
  localparam int RANDOM_SNAPSHOTS = 400;
  localparam int DRAIN_LIMIT = 2_000;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  // Sweep half width in F_rec LSB, beyond the worst rounding of the slope
  localparam longint SWEEP_LSB = 3;
  localparam int SWEEP_N_MIN = 74;

  // F_rec per unit of 2 sum j phi - (N - 1) sum phi is SLOPE_SCALE / (N (N^2 - 1))
  localparam longint SLOPE_SCALE = 196_608;
  localparam longint ERR_LIMIT = (64'sd1 <<< (FLL_ERR_W - 1)) - 1;
  localparam longint LIMIT_EDGE = ERR_LIMIT * 256 + 128;
  localparam int unsigned RANDOM_THRESHOLD_MAX = 1 << 24;

  localparam int PHASES = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                  [ GEN_W-1:0] gen              [NUM_CHANNELS];
  glj_cfg_wr_t                        cfg_wr;
  glj_loop_cfg_t                      loop_cfg;
  logic                               snapshot_valid;
  glj_freq_snapshot_t                 snapshot;
  logic                               snapshot_full;
  logic                               correction_read;
  logic                  [  CH_W-1:0] correction_ch;
  logic                  [FREQ_W-1:0] correction;
  logic                  [FREQ_W-1:0] correction_prev;
  logic                               fll_valid;
  logic                               fll_ready;
  glj_freq_fll_request_t              fll_request;
  logic                               lock_valid;
  logic                  [  CH_W-1:0] lock_ch;
  logic                               lock_flag;
  logic                               interval_valid;
  glj_interval_result_t               interval;

  glj_finalise #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FLL_EN      (FLL_EN)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_gen            (gen),
      .i_cfg_wr         (cfg_wr),
      .i_loop_cfg       (loop_cfg),
      .i_snapshot_valid (snapshot_valid),
      .i_snapshot       (snapshot),
      .o_snapshot_full  (snapshot_full),
      .o_correction_read(correction_read),
      .o_correction_ch  (correction_ch),
      .i_correction     (correction),
      .i_correction_prev(correction_prev),
      .o_fll_valid      (fll_valid),
      .i_fll_ready      (fll_ready),
      .o_fll_request    (fll_request),
      .o_freq_lock_valid(lock_valid),
      .o_freq_lock_ch   (lock_ch),
      .o_freq_lock      (lock_flag),
      .o_interval_valid (interval_valid),
      .o_interval       (interval)
  );

  // ==========================================================================
  // Correction table
  // ==========================================================================

  logic [FREQ_W-1:0] table_correction[NUM_CHANNELS];
  logic [FREQ_W-1:0] table_prev      [NUM_CHANNELS];
  logic [FREQ_W-1:0] nco_freq        [NUM_CHANNELS];

  // Registered read, as the FLL table gives it
  always @(posedge clk) begin
    if (correction_read) begin
      correction      <= table_correction[correction_ch];
      correction_prev <= table_prev[correction_ch];
    end
  end

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  class Interval;
    int          ch;
    int          gen;
    int          unit;
    int          segments;
    bit          code_lock;
    longint      numerator;
    logic [31:0] base;
    int          phase;
    bit          flag_seen;
    bit          flag;
    bit          err_seen;
    longint      err;
  endclass

  TestResult   result;
  int unsigned seed;
  Interval     lock_queue     [$];
  Interval     fll_queue      [$];
  Interval     record_queue   [$];
  int          unit_next      [NUM_CHANNELS];
  int          last_issue     [NUM_CHANNELS];
  int          last_snapshot;

  int unsigned thresholds     [PHASES];
  longint      targets        [PHASES] [$];
  int          target_hits    [PHASES] [longint];
  int          checked;
  int          flag_set;
  int          flag_clear;
  int          limited;
  int          edge_flips;
  int          edges_reached;
  int          edges_wanted;

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic longint denominator(int segments);
    return longint'(segments) * (longint'(segments) * longint'(segments) - 1);
  endfunction

  function automatic longint abs_long(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // Band of 7.5 around the exact F * 2^8 = numerator * SLOPE_SCALE / D
  function automatic void check_band(Interval item, longint fine);
    longint scale;
    longint distance;
    real    wide;
    if (item.segments == 1) begin
      result.check(fine == 0, $sformatf(
                   "interval ch %0d unit %0d: F_rec %0d with one segment, expected 0",
                   item.ch, item.unit, fine));
      return;
    end
    scale    = denominator(item.segments);
    distance = fine * scale - item.numerator * SLOPE_SCALE;
    wide     = real'(abs_long(item.numerator * SLOPE_SCALE)) / 4294967296.0;
    result.check((real'(distance) > -real'(scale) - wide) &&
                 (real'(distance) <= real'(scale) / 2.0 + wide), $sformatf(
                 "interval ch %0d unit %0d: F_rec %0d for numerator %0d over N %0d, off by %.3f LSB",
                 item.ch, item.unit, fine, item.numerator, item.segments,
                 real'(distance) / real'(scale)));
  endfunction

  function automatic void check_record(Interval item);
    logic [REC_FREQ_W-1:0] fine_word;
    longint                fine;
    longint                err_full;
    longint                err_limited;
    bit                    flag;
    bit                    beyond;

    result.check(interval.ch == CH_W'(item.ch) && interval.gen == GEN_W'(item.gen) &&
                 interval.interval_unit == UNIT_W'(item.unit) &&
                 interval.segments == INTERVAL_W'(item.segments), $sformatf(
                 "interval ch %0d gen %0d unit %0d, expected ch %0d gen %0d unit %0d",
                 interval.ch, interval.gen, interval.interval_unit, item.ch, item.gen, item.unit));
    result.check(item.flag_seen && (item.err_seen || !FLL_EN), $sformatf(
                 "interval ch %0d unit %0d: record ahead of its lock flag or FLL request",
                 item.ch, item.unit));

    // F_rec from the record, less the NCO base and the correction in force
    fine_word = REC_FREQ_W'(interval.freq) - {item.base, 8'h00};
    fine      = longint'($signed(fine_word));
    check_band(item, fine);

    // F_N rounded half up, then limited for the error only
    err_full    = (fine + 128) >>> 8;
    err_limited = (err_full > ERR_LIMIT) ? ERR_LIMIT :
        (err_full < -ERR_LIMIT) ? -ERR_LIMIT : err_full;
    beyond      = (abs_long(err_full) > ERR_LIMIT);
    flag        = (abs_long(err_full) < longint'(thresholds[item.phase]));

    if (FLL_EN) begin
      result.check(item.err == err_limited, $sformatf(
                   "interval ch %0d unit %0d F_rec %0d: FLL error %0d, expected %0d",
                   item.ch, item.unit, fine, item.err, err_limited));
    end
    result.check(item.flag == flag, $sformatf(
                 "interval ch %0d unit %0d F_rec %0d threshold %0d: lock flag %0b, expected %0b",
                 item.ch, item.unit, fine, thresholds[item.phase], item.flag, flag));
    result.check(interval.freq_lock == flag, $sformatf(
                 "interval ch %0d unit %0d F_rec %0d threshold %0d: record lock flag %0b, expected %0b",
                 item.ch, item.unit, fine, thresholds[item.phase], interval.freq_lock, flag));
    result.check(interval.sat == beyond, $sformatf(
                 "interval ch %0d unit %0d F_rec %0d: saturation %0b, expected %0b",
                 item.ch, item.unit, fine, interval.sat, beyond));
    result.check(interval.code_lock == item.code_lock, $sformatf(
                 "interval ch %0d unit %0d: code lock %0b, expected %0b",
                 item.ch, item.unit, interval.code_lock, item.code_lock));

    checked++;
    if (flag) flag_set++;
    else flag_clear++;
    if (beyond) limited++;
    if (target_hits[item.phase].exists(fine)) target_hits[item.phase][fine]++;
  endfunction

  always @(posedge clk) begin
    result.at(0, cycle);
    if (rst_n) begin

      // Lock flag to the segment state
      if (lock_valid) begin
        if (lock_queue.size() == 0) begin
          result.fail($sformatf("lock flag of channel %0d without a snapshot", lock_ch));
        end else begin
          Interval item;
          item = lock_queue.pop_front();
          result.check(lock_ch == CH_W'(item.ch), $sformatf(
                       "lock flag of channel %0d, expected channel %0d", lock_ch, item.ch));
          item.flag_seen = 1'b1;
          item.flag      = lock_flag;
        end
      end

      // Track FLL request
      if (fll_valid && fll_ready) begin
        if (!FLL_EN || fll_queue.size() == 0) begin
          result.fail($sformatf("FLL request of channel %0d without a snapshot", fll_request.ch));
        end else begin
          Interval item;
          item = fll_queue.pop_front();
          result.check(fll_request.ch == CH_W'(item.ch) && fll_request.gen == GEN_W'(item.gen) &&
                       fll_request.kind == UNIT_INTERVAL &&
                       fll_request.unit == UNIT_W'(item.unit) && !fll_request.clear, $sformatf(
                       "FLL request ch %0d gen %0d kind %0d unit %0d clear %0b, expected ch %0d gen %0d unit %0d",
                       fll_request.ch, fll_request.gen, fll_request.kind, fll_request.unit,
                       fll_request.clear, item.ch, item.gen, item.unit));
          item.err_seen = 1'b1;
          item.err      = longint'($signed(fll_request.err));
        end
      end

      // Interval result
      if (interval_valid) begin
        if (record_queue.size() == 0) begin
          result.fail($sformatf("interval result of channel %0d without a snapshot", interval.ch));
        end else begin
          check_record(record_queue.pop_front());
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  typedef struct {
    int     segments;
    longint numerator;
  } stimulus_t;

  stimulus_t pending[$];

  // Numerator of F_rec near target, even when N is odd
  function automatic longint numerator_near(int segments, longint target);
    longint value;
    value = (target * denominator(segments)) / SLOPE_SCALE;
    if (segments % 2 == 1) value = value - (value % 2);
    return value;
  endfunction

  // Every reachable numerator around the target, so F_rec passes each
  // value within SWEEP_LSB of it
  function automatic void add_sweep(longint target);
    int     segments;
    longint step;
    longint width;
    longint center;
    segments = $urandom_range(SWEEP_N_MIN, MAX_INTERVAL);
    step     = (segments % 2 == 1) ? 2 : 1;
    width    = (SWEEP_LSB * denominator(segments)) / SLOPE_SCALE + 2;
    center   = numerator_near(segments, target);
    for (longint value = center - width - (width % 2); value <= center + width;
         value += step) begin
      pending.push_back('{segments: segments, numerator: value});
    end
  endfunction

  function automatic void add_random();
    int     segments;
    longint target;
    longint value;
    segments = $urandom_range(1, MAX_INTERVAL);
    case ($urandom_range(0, 3))
      0: target = longint'($urandom_range(0, 2047)) - 1024;
      1: target = longint'($signed($urandom())) >>> 10;
      2: target = (($urandom_range(0, 1) == 0) ? LIMIT_EDGE : -LIMIT_EDGE) +
                  longint'($urandom_range(0, 4095)) - 2048;
      default: target = longint'($signed($urandom())) <<< 4;
    endcase
    value = numerator_near(segments, target) + 2 * (longint'($urandom_range(0, 6)) - 3);
    pending.push_back('{segments: segments, numerator: value});
  endfunction

  function automatic void shuffle_pending();
    for (int index = pending.size() - 1; index > 0; index--) begin
      int        other;
      stimulus_t held;
      other          = $urandom_range(0, index);
      held           = pending[index];
      pending[index] = pending[other];
      pending[other] = held;
    end
  endfunction

  // Sums with the given numerator 2 sum_jphi - (N - 1) sum_phi
  function automatic glj_freq_snapshot_t make_snapshot(int ch, stimulus_t stimulus, bit first,
                                                       bit code_lock);
    glj_freq_snapshot_t next;
    longint             sum_phi;
    sum_phi = longint'($urandom_range(0, 1 << 21)) - (1 << 20);
    if ((stimulus.segments % 2 == 0) && ((sum_phi - stimulus.numerator) % 2 != 0)) begin
      sum_phi = sum_phi + 1;
    end
    next                = '0;
    next.ch             = CH_W'(ch);
    next.gen            = gen[ch];
    next.interval_unit  = UNIT_W'(unit_next[ch]);
    next.segments       = INTERVAL_W'(stimulus.segments);
    next.sum_phi        = SUM_W'(sum_phi);
    next.sum_jphi       = SUM_W'((stimulus.numerator + longint'(stimulus.segments) * sum_phi - sum_phi) / 2);
    next.code_lock      = code_lock;
    next.first_interval = first;
    return next;
  endfunction

  // The snapshot, with the correction table row changed ahead of its read
  task automatic issue(int ch, stimulus_t stimulus, int phase);
    Interval item;
    bit      first;
    first = ($urandom_range(0, 3) == 0);
    table_correction[ch] = $urandom();
    table_prev[ch]       = $urandom();

    item           = new();
    item.ch        = ch;
    item.gen       = int'(gen[ch]);
    item.unit      = unit_next[ch];
    item.segments  = stimulus.segments;
    item.code_lock = 1'($urandom_range(0, 1));
    item.numerator = stimulus.numerator;
    item.phase     = phase;
    item.flag_seen = 1'b0;
    item.err_seen  = 1'b0;
    item.base      = nco_freq[ch];
    if (FLL_EN) item.base += first ? table_correction[ch] : table_prev[ch];

    snapshot_valid <= 1'b1;
    snapshot       <= make_snapshot(ch, stimulus, first, item.code_lock);
    lock_queue.push_back(item);
    if (FLL_EN) fll_queue.push_back(item);
    record_queue.push_back(item);
    unit_next[ch]  = (unit_next[ch] + 1) % 65536;
    last_issue[ch] = cycle;
    last_snapshot  = cycle;
    @(posedge clk);
    snapshot_valid <= 1'b0;
  endtask

  // Oldest channel whose last snapshot is a segment back, or -1
  function automatic int free_channel();
    int chosen;
    chosen = -1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if ((cycle - last_issue[ch] >= CHANNEL_GAP) &&
          (chosen < 0 || last_issue[ch] < last_issue[chosen])) begin
        chosen = ch;
      end
    end
    return chosen;
  endfunction

  task automatic drain();
    int waited;
    waited = 0;
    while ((lock_queue.size() != 0 || fll_queue.size() != 0 || record_queue.size() != 0) &&
           waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    result.check(lock_queue.size() == 0 && fll_queue.size() == 0 && record_queue.size() == 0,
                 $sformatf("left in flight: lock flags %0d, FLL requests %0d, results %0d",
                           lock_queue.size(), fll_queue.size(), record_queue.size()));
    repeat (4) @(posedge clk);
  endtask

  // Period and NCO frequency of every channel, written while idle
  task automatic configure();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      nco_freq[ch] = $urandom();
      cfg_wr <= '{valid: 1'b1, ch: CH_W'(ch), field: CFG_PERIOD,
                  data: 32'($urandom_range(2, 1 << 20))};
      @(posedge clk);
      cfg_wr <= '{valid: 1'b1, ch: CH_W'(ch), field: CFG_NCO_FREQ, data: nco_freq[ch]};
      @(posedge clk);
    end
    cfg_wr <= '0;
    @(posedge clk);
  endtask

  // Edges of F_N at 0 to 1, 1 to 2 and at the error limit on both signs,
  // and the flag edges of the phase threshold
  function automatic void add_targets(int phase);
    longint edge_rec;
    longint values[$];
    values = '{127, 128, -128, -129, 383, 384, -384, -385,
               LIMIT_EDGE - 1, LIMIT_EDGE, -LIMIT_EDGE, -LIMIT_EDGE - 1};
    edge_rec = longint'(thresholds[phase]) * 256 - 128;
    values.push_back(edge_rec - 1);
    values.push_back(edge_rec);
    values.push_back(-edge_rec);
    values.push_back(-edge_rec - 1);
    foreach (values[index]) begin
      if (!target_hits[phase].exists(values[index])) begin
        targets[phase].push_back(values[index]);
        target_hits[phase][values[index]] = 0;
        add_sweep(values[index]);
      end
    end
  endfunction

  task automatic run_phase(int phase);
    loop_cfg.freq_lock_threshold = FREQ_W'(thresholds[phase]);
    configure();
    pending.delete();
    add_targets(phase);
    repeat (RANDOM_SNAPSHOTS) add_random();
    pending.push_back('{segments: 1, numerator: 12_346});
    shuffle_pending();
    while (pending.size() != 0) begin
      int ch;
      ch = free_channel();
      if (ch >= 0 && cycle - last_snapshot >= $urandom_range(SNAPSHOT_GAP_MIN, SNAPSHOT_GAP_MAX)) begin
        issue(ch, pending.pop_front(), phase);
      end else begin
        @(posedge clk);
      end
    end
    drain();
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    seed   = seed_random();
    result = new(test_name("freq_finalise"));

    thresholds[0] = 1;
    thresholds[1] = 2;
    thresholds[2] = $urandom_range(3, RANDOM_THRESHOLD_MAX);

    checked    = 0;
    flag_set   = 0;
    flag_clear = 0;
    limited    = 0;
    last_snapshot = -100;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      gen[ch]              = GEN_W'($urandom());
      unit_next[ch]        = $urandom_range(0, 65535);
      last_issue[ch]       = -CHANNEL_GAP;
      table_correction[ch] = '0;
      table_prev[ch]       = '0;
      nco_freq[ch]         = '0;
    end

    loop_cfg           = '0;
    loop_cfg.disc_gain = 16'd4096;
    cfg_wr             = '0;
    snapshot_valid     = 1'b0;
    snapshot           = '0;
    fll_ready          = 1'b1;
    correction         = '0;
    correction_prev    = '0;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int phase = 0; phase < PHASES; phase++) begin
      run_phase(phase);
    end

    // Every edge reached exactly, with the flag on both sides
    edge_flips    = 0;
    edges_reached = 0;
    edges_wanted  = 0;
    for (int phase = 0; phase < PHASES; phase++) begin
      for (int index = 0; index < targets[phase].size(); index++) begin
        longint value;
        longint below;
        longint above;
        value = targets[phase][index];
        below = (value - 1 + 128) >>> 8;
        above = (value + 128) >>> 8;
        edges_wanted++;
        if (target_hits[phase][value] > 0) edges_reached++;
        result.check(target_hits[phase][value] > 0, $sformatf(
                     "threshold %0d: F_rec %0d never reached", thresholds[phase], value));
        if (target_hits[phase].exists(value - 1) && target_hits[phase][value] > 0 &&
            target_hits[phase][value-1] > 0 &&
            ((abs_long(below) < longint'(thresholds[phase])) !=
             (abs_long(above) < longint'(thresholds[phase])))) begin
          edge_flips++;
        end
      end
    end
    result.check(edge_flips == 2 * PHASES, $sformatf(
                 "lock flag edges reached on both sides %0d times, expected %0d", edge_flips,
                 2 * PHASES));
    result.check(flag_set > 0 && flag_clear > 0 && limited > 0, $sformatf(
                 "lock flag set %0d, clear %0d, F_N limited %0d", flag_set, flag_clear, limited));

    $display(
        "%s: seed %0d, %0d channels, FLL_EN %0b, %0d intervals, thresholds %0d %0d %0d, F_rec edges reached %0d of %0d, flag set %0d clear %0d, F_N limited %0d",
        result.name, seed, NUM_CHANNELS, FLL_EN, checked, thresholds[0], thresholds[1],
        thresholds[2], edges_reached, edges_wanted, flag_set, flag_clear, limited);
    result.finish(1000);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    result.fail("watchdog");
    result.finish(0);
  end

endmodule
