// ============================================================================
// tb_fll.sv
// FLL filter tables and correction reads against the model
// ============================================================================

module tb_fll;

  import glj_pkg::*;
  import glj_tb_pkg::*;
  import glj_freq_pkg::*;
  import glj_freq_model_pkg::*;

  parameter int NUM_CHANNELS = 4;

  localparam int CYCLES = 40_000;
  localparam int RESET_AT = 15_000;
  localparam int DIRECTED_STEPS = 66_000;
  localparam int DIRECTED_TAIL = 20;
  localparam int ERR_MAX = (1 << (FLL_ERR_W - 1)) - 1;
  localparam int CHANNEL_SPACING = 6;
  localparam int WRITE_DELAY = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                  [ GEN_W-1:0] gen              [NUM_CHANNELS];
  glj_loop_cfg_t                      loop_cfg;
  logic                               seg_valid;
  glj_freq_fll_request_t              seg_request;
  logic                               interval_valid;
  logic                               interval_ready;
  glj_freq_fll_request_t              interval_request;
  logic                               read_en;
  logic                  [  CH_W-1:0] read_ch;
  logic                  [FREQ_W-1:0] correction;
  logic                  [FREQ_W-1:0] correction_prev;
  glj_table_wr_t                      fll_wr;

  glj_fll #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_gen             (gen),
      .i_loop_cfg        (loop_cfg),
      .i_seg_valid       (seg_valid),
      .i_seg_request     (seg_request),
      .i_interval_valid  (interval_valid),
      .o_interval_ready  (interval_ready),
      .i_interval_request(interval_request),
      .i_read_en         (read_en),
      .i_read_ch         (read_ch),
      .o_correction      (correction),
      .o_correction_prev (correction_prev),
      .o_fll_wr          (fll_wr)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  // Filter step of the interface specification (section 7.4), applied on the
  // clock of the table write, five clocks after the request
  typedef struct {
    int  cycle;
    int  ch;
    real err;
    bit  clear;
    bit  track;
    int  gen;
    int  unit;
  } update_t;

  // Table entry expected from an update
  typedef struct {
    int  ch;
    int  gen;
    bit  track;
    int  unit;
    real value;
    bit  sat;
  } entry_t;

  real     drift       [NUM_CHANNELS];
  real     corr        [NUM_CHANNELS];
  real     corr_prev   [NUM_CHANNELS];
  bit      written     [NUM_CHANNELS];
  int      last_request[NUM_CHANNELS];
  bit      started     [NUM_CHANNELS];
  update_t updates     [           $];
  entry_t  entries     [           $];

  function automatic real gain(logic [FLL_GAIN_W-1:0] value);
    return real'(value);
  endfunction

  function automatic void apply(update_t update);
    real kp;
    real ki;
    real drift_sum;
    real corr_sum;
    entry_t entry;
    kp = update.track ? gain(loop_cfg.fll_kp_track) : gain(loop_cfg.fll_kp_pullin);
    ki = update.track ? gain(loop_cfg.fll_ki_track) : gain(loop_cfg.fll_ki_pullin);
    if (update.clear) begin
      drift[update.ch] = 0.0;
      corr[update.ch]  = 0.0;
    end
    corr_prev[update.ch] = corr[update.ch];
    drift_sum = drift[update.ch] + floor_div(ki * update.err, 16777216.0);
    drift[update.ch] = saturate_correction(drift_sum);
    corr_sum = corr[update.ch] + floor_div(kp * update.err, 65536.0) + drift[update.ch];
    corr[update.ch] = saturate_correction(corr_sum);
    written[update.ch] = 1'b1;

    entry.ch    = update.ch;
    entry.gen   = update.gen;
    entry.track = update.track;
    entry.unit  = update.unit;
    entry.value = corr[update.ch];
    entry.sat   = (drift[update.ch] != drift_sum) || (corr[update.ch] != corr_sum);
    entries.push_back(entry);
    if (directed) begin
      drift_sat_count += (drift[update.ch] != drift_sum);
      corr_sat_count  += (drift[update.ch] == drift_sum) && (corr[update.ch] != corr_sum);
      clear_entries   += !entry.sat;
    end
  endfunction

  function automatic logic [FREQ_W-1:0] to_word(real value);
    longint whole;
    whole = longint'(value);
    return FREQ_W'(whole);
  endfunction

  // ==========================================================================
  // Stimulus and check
  // ==========================================================================

  TestResult              result;
  int                     cycle;
  bit                     expect_valid;
  logic      [FREQ_W-1:0] expect_corr;
  logic      [FREQ_W-1:0] expect_prev;
  int                     forwarded;
  int                     distance_one;
  int                     updates_done;
  int                     entries_checked;
  int                     drift_sat_count;
  int                     corr_sat_count;
  int                     sat_entries;
  int                     clear_entries;

  // Directed phase: every channel is cleared, then driven with the largest
  // error of its sign until the drift saturates, and cleared again
  bit                     directed;
  bit                     directed_go;
  int                     directed_step[NUM_CHANNELS];

  function automatic glj_freq_fll_request_t random_request(int ch, bit track);
    glj_freq_fll_request_t request;
    request.ch    = CH_W'(ch);
    request.gen   = ($urandom_range(0, 9) == 0) ? gen[ch] + 1'b1 : gen[ch];
    request.kind  = track ? UNIT_INTERVAL : UNIT_SEGMENT;
    request.unit  = UNIT_W'($urandom());
    request.err   = FLL_ERR_W'($urandom());
    request.clear = !track && ($urandom_range(0, 7) == 0);
    return request;
  endfunction

  function automatic glj_freq_fll_request_t directed_request(int ch);
    glj_freq_fll_request_t request;
    int step;
    step          = directed_step[ch];
    request.ch    = CH_W'(ch);
    request.gen   = gen[ch];
    request.kind  = step[0] ? UNIT_INTERVAL : UNIT_SEGMENT;
    request.unit  = UNIT_W'(step);
    request.clear = (step == 0) || (step == DIRECTED_STEPS);
    if (step >= DIRECTED_STEPS) begin
      request.err = FLL_ERR_W'(step[3:0]) - FLL_ERR_W'(8);
    end else begin
      request.err = ch[0] ? FLL_ERR_W'(-ERR_MAX - 1) : FLL_ERR_W'(ERR_MAX);
    end
    return request;
  endfunction

  // Request on the interval or the segment port
  task automatic send(glj_freq_fll_request_t request, bit interval);
    if (interval) begin
      interval_valid   <= 1'b1;
      interval_request <= request;
    end else begin
      seg_valid   <= 1'b1;
      seg_request <= request;
    end
  endtask

  task automatic drive_directed();
    int ch;
    seg_valid      <= 1'b0;
    interval_valid <= 1'b0;
    read_en        <= 1'b0;
    ch = $urandom_range(0, NUM_CHANNELS - 1);
    if (rst_n && directed_go && (cycle - last_request[ch]) >= CHANNEL_SPACING &&
        directed_step[ch] < DIRECTED_STEPS + DIRECTED_TAIL) begin
      glj_freq_fll_request_t request;
      request = directed_request(ch);
      // A clear is only taken from a segment request, as a run start
      if (request.clear) request.kind = UNIT_SEGMENT;
      send(request, request.kind == UNIT_INTERVAL);
      directed_step[ch]++;
      last_request[ch] = cycle + 1;
    end
  endtask

  task automatic drive_next();
    int ch;
    bit free;
    int recent;

    if (directed) begin
      drive_directed();
      return;
    end
    seg_valid      <= 1'b0;
    interval_valid <= 1'b0;
    ch   = $urandom_range(0, NUM_CHANNELS - 1);
    free = (cycle - last_request[ch]) >= CHANNEL_SPACING;
    if (rst_n && free && ($urandom_range(0, 2) != 0)) begin
      glj_freq_fll_request_t request;
      bit track;
      // The first request of a channel clears the filter, as a run start does
      track   = started[ch] && ($urandom_range(0, 1) == 0);
      request = random_request(ch, track);
      if (!started[ch]) begin
        request.gen   = gen[ch];
        request.clear = 1'b1;
        started[ch]   = 1'b1;
      end
      send(request, track);
      last_request[ch] = cycle + 1;
    end

    // Reads favour the channel whose write lands on the read clock
    recent = $urandom_range(0, NUM_CHANNELS - 1);
    foreach (updates[index]) begin
      if (updates[index].cycle == cycle + 1 && ($urandom_range(0, 1) == 0)) begin
        recent = updates[index].ch;
      end
    end
    read_en <= rst_n && ($urandom_range(0, 1) == 0);
    read_ch <= CH_W'(recent);
  endtask

  always @(posedge clk) begin
    cycle++;
    result.at(0, cycle);

    if (expect_valid) begin
      result.compare("correction", correction, expect_corr);
      result.compare("previous correction", correction_prev, expect_prev);
    end

    if (!rst_n) begin
      updates.delete();
      entries.delete();
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        written[ch]      = 1'b0;
        last_request[ch] = -CHANNEL_SPACING;
      end
      expect_valid <= 1'b0;
    end else begin
      bit hit_now;
      bit hit_before;

      // Requests of this clock
      if (seg_valid || interval_valid) begin
        glj_freq_fll_request_t request;
        request = seg_valid ? seg_request : interval_request;
        if (request.gen == gen[request.ch]) begin
          update_t update;
          update.cycle = cycle + WRITE_DELAY;
          update.ch    = request.ch;
          update.err   = real'(request.err);
          update.clear = request.clear;
          update.track = !seg_valid;
          update.gen   = int'(request.gen);
          update.unit  = int'(request.unit);
          updates.push_back(update);
        end
      end

      // Writes of this clock
      hit_now    = 1'b0;
      hit_before = 1'b0;
      while (updates.size() != 0 && updates[0].cycle <= cycle) begin
        if (read_en && updates[0].ch == read_ch) hit_now = 1'b1;
        apply(updates.pop_front());
        updates_done++;
      end
      if (read_en && written[read_ch]) begin
        forwarded += hit_now;
        expect_valid <= 1'b1;
        expect_corr  <= to_word(corr[read_ch]);
        expect_prev  <= to_word(corr_prev[read_ch]);
      end else begin
        expect_valid <= 1'b0;
      end
      if (read_en && (cycle - last_request[read_ch]) == WRITE_DELAY + 1) begin
        distance_one++;
      end

      // Table entries, one clock after the filter row
      if (fll_wr.valid) begin
        if (entries.size() == 0) begin
          result.fail($sformatf("unexpected table entry of channel %0d", fll_wr.ch));
        end else begin
          entry_t entry;
          entry = entries.pop_front();
          entries_checked++;
          result.compare("entry channel", fll_wr.ch, entry.ch);
          result.compare("entry generation", fll_wr.entry.gen, entry.gen);
          result.compare("entry kind", fll_wr.entry.kind,
                         entry.track ? UNIT_INTERVAL : UNIT_SEGMENT);
          result.compare("entry unit", fll_wr.entry.unit, entry.unit);
          result.compare("entry value", fll_wr.entry.value, to_word(entry.value));
          result.compare("entry saturation", fll_wr.entry.sat, entry.sat);
          sat_entries += entry.sat;
        end
      end
    end

    drive_next();
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int unsigned seed;
    seed   = seed_random();
    result = new(test_name("freq_fll"));
    cycle  = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      gen[ch] = GEN_W'($urandom());
    end
    loop_cfg               = '0;
    loop_cfg.fll_kp_pullin = FLL_GAIN_W'($urandom());
    loop_cfg.fll_ki_pullin = FLL_GAIN_W'($urandom());
    loop_cfg.fll_kp_track  = FLL_GAIN_W'($urandom());
    loop_cfg.fll_ki_track  = FLL_GAIN_W'($urandom());
    seg_valid              = 1'b0;
    interval_valid         = 1'b0;
    read_en                = 1'b0;
    expect_valid           = 1'b0;
    directed               = 1'b0;
    directed_go            = 1'b0;
    entries_checked        = 0;
    drift_sat_count        = 0;
    corr_sat_count         = 0;
    sat_entries            = 0;
    clear_entries          = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) directed_step[ch] = 0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (RESET_AT) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES - RESET_AT) @(posedge clk);

    // Saturation with the largest gains, once the random traffic has drained
    seg_valid      <= 1'b0;
    interval_valid <= 1'b0;
    read_en        <= 1'b0;
    directed = 1'b1;
    repeat (2 * WRITE_DELAY) @(posedge clk);
    result.check(updates.size() == 0 && entries.size() == 0, "random traffic left in flight");
    loop_cfg.fll_kp_pullin = '1;
    loop_cfg.fll_ki_pullin = '1;
    loop_cfg.fll_kp_track  = '1;
    loop_cfg.fll_ki_track  = '1;
    directed_go = 1'b1;
    begin
      bit busy;
      busy = 1'b1;
      while (busy) begin
        @(posedge clk);
        busy = (updates.size() != 0) || (entries.size() != 0);
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          if (directed_step[ch] < DIRECTED_STEPS + DIRECTED_TAIL) busy = 1'b1;
        end
      end
    end
    repeat (2 * WRITE_DELAY) @(posedge clk);

    $display(
        "freq_fll: seed %0d, %0d channels, %0d updates, reads of a write on the read clock %0d, one clock later %0d",
        seed, NUM_CHANNELS, updates_done, forwarded, distance_one);
    $display("freq_fll: %0d table entries, %0d saturated; directed drift %0d, correction alone %0d, neither %0d",
             entries_checked, sat_entries, drift_sat_count, corr_sat_count, clear_entries);
    result.check(forwarded > 0, "no read on the clock of its row's write");
    result.check(entries.size() == 0, "table entries missing at the end");
    result.check(drift_sat_count >= NUM_CHANNELS && corr_sat_count >= NUM_CHANNELS,
                 "directed phase did not saturate drift and correction on every channel");
    result.check(clear_entries >= NUM_CHANNELS * DIRECTED_TAIL,
                 "directed phase left too few writes without saturation");
    result.check(distance_one > 0, "no read one clock after its row's write");
    result.finish(CYCLES / 4);
  end

endmodule
