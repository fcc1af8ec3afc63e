// ============================================================================
// tb_freq_lock.sv
// Finaliser lock flags around segment row writes
// ============================================================================

module tb_freq_lock;

  import glj_pkg::*;
  import glj_tb_pkg::*;
  import glj_freq_pkg::*;

  parameter int NUM_CHANNELS = 4;

  localparam int RESET_CYCLES = 4;
  localparam int INTERVAL_N = 4;
  localparam int PULLIN_SEGMENTS = 6;
  localparam int SEG_GAP = 3;
  localparam int CHANNEL_GAP = 8;
  localparam int FLAG_GAP = 4;
  localparam int MAX_DISTANCE = 3;
  localparam int DIRECTED_REPEATS = 4;
  localparam int RANDOM_TRIALS = 4_000;
  localparam int DRAIN_CYCLES = 40;
  localparam int LOCK_STEP_LIMIT = 100;
  localparam int MAX_STEP = 2_000;

  localparam logic [FREQ_W-1:0] FREQ_LOCK_THRESHOLD = FREQ_W'(LOCK_STEP_LIMIT << PULLIN_ERR_SHIFT);

  // What a finaliser flag met: a read of its own channel or of another
  // channel, 0 to MAX_DISTANCE clocks before it
  localparam int CLASS_SAME = 0;
  localparam int CLASS_OTHER = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                  [GEN_W-1:0] gen            [NUM_CHANNELS];
  glj_cfg_wr_t                       cfg_wr;
  glj_loop_cfg_t                     loop_cfg;
  logic                              measured_valid;
  glj_freq_measured_t                measured;
  glj_track_note_t                   track_note;
  logic                              lock_valid;
  logic                  [ CH_W-1:0] lock_ch;
  logic                              lock_flag;
  glj_disc_t                         disc;
  glj_lock_t                         lock;
  logic                              fll_valid;
  glj_freq_fll_request_t             fll_request;
  logic                              snapshot_valid;
  glj_freq_snapshot_t                snapshot;

  glj_freq_segment #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FLL_EN      (1'b1)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_gen            (gen),
      .i_cfg_wr         (cfg_wr),
      .i_loop_cfg       (loop_cfg),
      .i_measured_valid (measured_valid),
      .i_measured       (measured),
      .i_track_note     (track_note),
      .i_freq_lock_valid(lock_valid),
      .i_freq_lock_ch   (lock_ch),
      .i_freq_lock      (lock_flag),
      .o_disc           (disc),
      .o_lock           (lock),
      .o_fll_valid      (fll_valid),
      .o_fll_request    (fll_request),
      .o_snapshot_valid (snapshot_valid),
      .o_snapshot       (snapshot)
  );

  // ==========================================================================
  // Segment source
  // ==========================================================================

  typedef struct {
    int unsigned        unit;
    logic [ANGLE_W-1:0] angle;
    bit                 track;
    int unsigned        track_start;
    bit                 flag;
    int                 last_read;
  } channel_t;

  channel_t channels    [NUM_CHANNELS];
  int       drive_cycle;

  function automatic logic signed [ANGLE_W-1:0] random_step();
    int magnitude;
    if ($urandom_range(0, 1) == 0) begin
      magnitude = $urandom_range(0, LOCK_STEP_LIMIT - 1);
    end else begin
      magnitude = $urandom_range(LOCK_STEP_LIMIT, MAX_STEP);
    end
    return ($urandom_range(0, 1) == 0) ? ANGLE_W'(magnitude) : -ANGLE_W'(magnitude);
  endfunction

  // The pull-in flag of the interface specification: the error
  // wrap(theta_j - theta_j-1) * 2^32 / 512 against FREQ_LOCK_THRESHOLD
  function automatic bit pullin_flag(logic signed [ANGLE_W-1:0] step);
    longint error;
    error = longint'(step) * (longint'(1) << PULLIN_ERR_SHIFT);
    if (error < 0) error = -error;
    return error < longint'(FREQ_LOCK_THRESHOLD);
  endfunction

  function automatic glj_freq_measured_t next_segment(int ch);
    glj_freq_measured_t               segment;
    logic signed        [ANGLE_W-1:0] step;
    int unsigned                      in_track;

    segment = '0;
    segment.meta.ch = CH_W'(ch);
    segment.meta.gen = gen[ch];
    segment.meta.seg_unit = UNIT_W'(channels[ch].unit);
    segment.meta.mid_time = SEG_TIME_W'(channels[ch].unit) << 24;
    segment.meta.mid_chip = CHIP_W'(channels[ch].unit * 256 + 128);
    segment.meta.prompt_i = RHO_OP_W'($urandom_range(0, 4000));
    segment.meta.prompt_q = RHO_OP_W'($urandom_range(0, 4000));
    segment.mag_prompt = MAG_W'($urandom_range(1000, 3000));
    segment.mag_early = MAG_W'($urandom_range(100, 900));
    segment.mag_late = MAG_W'($urandom_range(100, 900));

    if (channels[ch].unit == 0) begin
      step = '0;
      channels[ch].angle = ANGLE_W'($urandom());
    end else begin
      step = random_step();
      channels[ch].angle = channels[ch].angle + ANGLE_W'(step);
    end
    segment.angle = channels[ch].angle;

    if (channels[ch].track) begin
      in_track = channels[ch].unit - channels[ch].track_start;
      segment.meta.loop_mode = LOOP_TRACK;
      segment.meta.interval_unit = UNIT_W'(in_track / INTERVAL_N);
      segment.meta.seg_in_interval = INTERVAL_W'(in_track % INTERVAL_N);
      segment.meta.interval_last = ((in_track % INTERVAL_N) == INTERVAL_N - 1);
    end else begin
      segment.meta.loop_mode = LOOP_PULLIN;
      channels[ch].flag = pullin_flag(step);
    end

    channels[ch].last_read = drive_cycle;

    channels[ch].unit++;
    return segment;
  endfunction

  // ==========================================================================
  // Reference
  // ==========================================================================

  // Every update of a channel's FLL lock flag in input order: a pull-in
  // segment's own error, or a lock flag from the finaliser
  typedef struct {
    int cycle;
    bit flag;
    bit previous;
    bit finaliser;
    int distance[2];
  } update_t;

  typedef struct {
    int cycle;
    bit pullin;
    bit flag;
  } read_t;

  update_t                 updates       [NUM_CHANNELS] [             $];
  read_t                   reads         [NUM_CHANNELS] [             $];
  int                      last_read     [NUM_CHANNELS];
  logic      [ANGLE_W-1:0] last_angle    [NUM_CHANNELS];

  // Checked reads whose flag came from a finaliser flag that changed the
  // value, per class and distance
  int                      sensitive     [           2] [MAX_DISTANCE+1];

  int                      pullin_checks;
  int                      track_checks;
  int                      skipped;
  TestResult               result;
  int                      cycle;

  function automatic bit current_flag(int ch);
    if (updates[ch].size() == 0) return 1'b0;
    return updates[ch][$].flag;
  endfunction

  // The flag of a track segment is that of the last update before its read.
  // A flag that arrives while the segment is in flight may or may not be in
  // its own report, so that report is not checked.
  task automatic check_report();
    read_t read;
    int    ch;
    int    found;
    bit    ambiguous;

    ch = int'(lock.ch);
    if (reads[ch].size() == 0) begin
      result.fail($sformatf("cycle %0d: lock report for channel %0d without a segment", cycle, ch));
      return;
    end
    read = reads[ch].pop_front();

    if (read.pullin) begin
      result.compare($sformatf("pull-in flag of channel %0d", ch),
                     glj_tb_pkg::word_t'(lock.freq_lock), glj_tb_pkg::word_t'(read.flag));
      pullin_checks++;
      return;
    end

    found = -1;
    ambiguous = 1'b0;
    foreach (updates[ch][index]) begin
      if (updates[ch][index].cycle < read.cycle) begin
        found = index;
      end else if (updates[ch][index].cycle <= read.cycle + MAX_DISTANCE) begin
        ambiguous = 1'b1;
      end
    end

    if (ambiguous) begin
      skipped++;
      return;
    end
    if (found < 0) begin
      result.fail($sformatf("cycle %0d: channel %0d has no pull-in flag", cycle, ch));
      return;
    end

    result.compare($sformatf("track flag of channel %0d read on cycle %0d", ch, read.cycle),
                   glj_tb_pkg::word_t'(lock.freq_lock),
                   glj_tb_pkg::word_t'(updates[ch][found].flag));
    track_checks++;
    if (updates[ch][found].finaliser && (updates[ch][found].flag != updates[ch][found].previous)) begin
      for (int kind = CLASS_SAME; kind <= CLASS_OTHER; kind++) begin
        if (updates[ch][found].distance[kind] >= 0) begin
          sensitive[kind][updates[ch][found].distance[kind]]++;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    result.at(0, cycle);

    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        updates[ch].delete();
        reads[ch].delete();
        last_read[ch] = -100;
      end
    end else begin

      // Segment read
      if (measured_valid) begin
        read_t                     read;
        int                        ch;
        logic signed [ANGLE_W-1:0] step;
        ch = int'(measured.meta.ch);
        step = (measured.meta.seg_unit == '0) ? '0 : measured.angle - last_angle[ch];
        last_angle[ch] = measured.angle;
        read.cycle = cycle;
        read.pullin = (measured.meta.loop_mode == LOOP_PULLIN);
        read.flag = pullin_flag(step);
        reads[ch].push_back(read);
        if (read.pullin) begin
          update_t update;
          update.cycle = cycle;
          update.flag = read.flag;
          update.previous = current_flag(ch);
          update.finaliser = 1'b0;
          update.distance = '{-1, -1};
          updates[ch].push_back(update);
        end
        last_read[ch] = cycle;
      end

      // Finaliser flag, classed by the reads up to it
      if (lock_valid) begin
        update_t update;
        int      ch;
        ch = int'(lock_ch);
        update.cycle = cycle;
        update.flag = lock_flag;
        update.previous = current_flag(ch);
        update.finaliser = 1'b1;
        update.distance = '{-1, -1};
        foreach (last_read[read_ch]) begin
          int kind;
          kind = (read_ch == ch) ? CLASS_SAME : CLASS_OTHER;
          if ((cycle - last_read[read_ch] <= MAX_DISTANCE) &&
              ((update.distance[kind] < 0) || (cycle - last_read[read_ch] < update.distance[kind]))) begin
            update.distance[kind] = cycle - last_read[read_ch];
          end
        end
        updates[ch].push_back(update);
      end

      if (lock.valid) begin
        check_report();
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int last_drive_read;
  int last_drive_read_ch;
  int last_drive_flag;

  // One clock of input: a segment of seg_ch and a flag for flag_ch, each
  // left out when negative
  task automatic drive(int seg_ch, int flag_ch, bit flag);
    drive_cycle++;
    measured_valid <= 1'b0;
    lock_valid     <= 1'b0;
    if (seg_ch >= 0) begin
      measured_valid <= 1'b1;
      measured       <= next_segment(seg_ch);
      last_drive_read    = drive_cycle;
      last_drive_read_ch = seg_ch;
    end
    if (flag_ch >= 0) begin
      lock_valid <= 1'b1;
      lock_ch    <= CH_W'(flag_ch);
      lock_flag  <= flag;
      channels[flag_ch].flag = flag;
      last_drive_flag        = drive_cycle;
    end
    @(posedge clk);
  endtask

  task automatic idle(int clocks);
    repeat (clocks) drive(-1, -1, 1'b0);
  endtask

  // A flag that differs from the channel's current one, so a lost write
  // shows in the next report
  function automatic bit toggled(int ch);
    return !channels[ch].flag;
  endfunction

  // Pull-in, then track on every channel
  task automatic start_channels();
    for (int segment = 0; segment < PULLIN_SEGMENTS; segment++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        drive(ch, -1, 1'b0);
        idle(SEG_GAP - 1 + $urandom_range(0, 2));
      end
      idle(CHANNEL_GAP);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      channels[ch].track       = 1'b1;
      channels[ch].track_start = channels[ch].unit;
    end
  endtask

  // One segment of each channel, spaced, so every flag is read back
  task automatic probe_channels();
    idle(CHANNEL_GAP);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      drive(ch, -1, 1'b0);
      idle(SEG_GAP - 1);
    end
    idle(CHANNEL_GAP);
  endtask

  // A segment of channel first, then the flag for it distance clocks later,
  // with a segment of channel other on the third clock when other is set
  task automatic directed(int first, int other, int distance);
    int seg_at_other;
    int flag_at;
    seg_at_other = (other >= 0) ? SEG_GAP : -1;
    flag_at = (other >= 0) ? SEG_GAP + distance : distance;
    for (int clock = 0; clock <= flag_at + SEG_GAP; clock++) begin
      int seg_ch;
      int flag_ch;
      seg_ch  = -1;
      flag_ch = -1;
      if (clock == 0) seg_ch = first;
      if (clock == seg_at_other) seg_ch = other;
      if (clock == flag_at) flag_ch = first;
      drive(seg_ch, flag_ch, toggled(first));
    end
    probe_channels();
  endtask

  // Segments at least SEG_GAP apart and CHANNEL_GAP per channel, flags at
  // least FLAG_GAP apart, on random channels and clocks
  task automatic random_trial();
    int clocks;
    clocks = $urandom_range(8, 24);
    for (int clock = 0; clock < clocks; clock++) begin
      int seg_ch;
      int flag_ch;
      int ch;
      int next;
      seg_ch  = -1;
      flag_ch = -1;
      ch      = $urandom_range(0, NUM_CHANNELS - 1);
      next    = drive_cycle + 1;
      if ((next - last_drive_read >= SEG_GAP) && (next - channels[ch].last_read >= CHANNEL_GAP) &&
          ($urandom_range(
              0, 2
          ) == 0)) begin
        seg_ch = ch;
      end
      if ((next - last_drive_flag >= FLAG_GAP) && ($urandom_range(0, 2) == 0)) begin
        flag_ch = (last_drive_read_ch >= 0 && $urandom_range(0, 1) == 0) ? last_drive_read_ch :
            $urandom_range(0, NUM_CHANNELS - 1);
      end
      drive(seg_ch, flag_ch, (flag_ch >= 0) ? toggled(flag_ch) : 1'b0);
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int unsigned seed;
    seed   = seed_random();
    result = new(test_name("freq_lock"));
    cycle  = 0;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      gen[ch] = GEN_W'($urandom());
      channels[ch] = '{
          unit: 0,
          angle: '0,
          track: 1'b0,
          track_start: 0,
          flag: 1'b0,
          last_read: -100
      };
    end
    drive_cycle                  = 0;
    last_drive_read              = -100;
    last_drive_read_ch           = -1;
    last_drive_flag              = -100;

    loop_cfg                     = '0;
    loop_cfg.interval_n          = '0;
    loop_cfg.fll_kp_pullin       = 16'd1000;
    loop_cfg.fll_ki_pullin       = 16'd100;
    loop_cfg.disc_gain           = 16'd4096;
    loop_cfg.lock_threshold      = MAG_W'(1500);
    loop_cfg.lock_max            = 8'd20;
    loop_cfg.freq_lock_threshold = FREQ_LOCK_THRESHOLD;

    measured_valid               = 1'b0;
    measured                     = '0;
    track_note                   = '0;
    lock_valid                   = 1'b0;
    lock_ch                      = '0;
    lock_flag                    = 1'b0;

    cfg_wr                       = '0;

    // The run's INTERVAL_N, as the start loads it
    repeat (RESET_CYCLES) @(posedge clk);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cfg_wr <= '{valid: 1'b1, ch: CH_W'(ch), field: CFG_INTERVAL_N, data: 32'(INTERVAL_N)};
      @(posedge clk);
    end
    cfg_wr <= '0;
    rst_n  <= 1'b1;
    @(posedge clk);
    drive_cycle = RESET_CYCLES + 1;

    start_channels();

    // Same channel, then another channel's segment in between
    for (int repeat_index = 0; repeat_index < DIRECTED_REPEATS; repeat_index++) begin
      for (int distance = 0; distance <= MAX_DISTANCE; distance++) begin
        int first;
        int other;
        first = $urandom_range(0, NUM_CHANNELS - 1);
        other = (first + 1 + $urandom_range(0, NUM_CHANNELS - 2)) % NUM_CHANNELS;
        directed(first, -1, distance);
        directed(first, other, distance);
      end
    end

    for (int trial = 0; trial < RANDOM_TRIALS; trial++) begin
      random_trial();
    end
    probe_channels();
    idle(DRAIN_CYCLES);

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      result.check(reads[ch].size() == 0, $sformatf(
                   "channel %0d: %0d segments without a report", ch, reads[ch].size()));
    end

    $display(
        "freq_lock: seed %0d, %0d channels, %0d pull-in and %0d track flags checked, %0d skipped",
        seed, NUM_CHANNELS, pullin_checks, track_checks, skipped);
    for (int distance = 0; distance <= MAX_DISTANCE; distance++) begin
      $display(
          "freq_lock: flag %0d clocks after a read, changed flags read back: same channel %0d, other channel %0d",
          distance, sensitive[CLASS_SAME][distance], sensitive[CLASS_OTHER][distance]);
      result.check(sensitive[CLASS_SAME][distance] > 0, $sformatf(
                   "no flag read back that came %0d clocks after its channel's read", distance));
      result.check(sensitive[CLASS_OTHER][distance] > 0, $sformatf(
                   "no flag read back that came %0d clocks after another channel's read", distance
                   ));
    end
    result.finish(1000);
  end

endmodule
