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
  } update_t;

  real     drift       [NUM_CHANNELS];
  real     corr        [NUM_CHANNELS];
  real     corr_prev   [NUM_CHANNELS];
  bit      written     [NUM_CHANNELS];
  int      last_request[NUM_CHANNELS];
  bit      started     [NUM_CHANNELS];
  update_t updates     [           $];

  function automatic real gain(logic [FLL_GAIN_W-1:0] value);
    return real'(value);
  endfunction

  function automatic void apply(update_t update);
    real kp;
    real ki;
    kp = update.track ? gain(loop_cfg.fll_kp_track) : gain(loop_cfg.fll_kp_pullin);
    ki = update.track ? gain(loop_cfg.fll_ki_track) : gain(loop_cfg.fll_ki_pullin);
    if (update.clear) begin
      drift[update.ch] = 0.0;
      corr[update.ch]  = 0.0;
    end
    corr_prev[update.ch] = corr[update.ch];
    drift[update.ch] =
        saturate_correction(drift[update.ch] + floor_div(ki * update.err, 16777216.0));
    corr[update.ch] = saturate_correction(
        corr[update.ch] + floor_div(kp * update.err, 65536.0) + drift[update.ch]);
    written[update.ch] = 1'b1;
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

  task automatic drive_next();
    int ch;
    bit free;
    int recent;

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
      if (track) begin
        interval_valid   <= 1'b1;
        interval_request <= request;
      end else begin
        seg_valid   <= 1'b1;
        seg_request <= request;
      end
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

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (RESET_AT) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES - RESET_AT) @(posedge clk);

    $display(
        "freq_fll: seed %0d, %0d channels, %0d updates, reads of a write on the read clock %0d, one clock later %0d",
        seed, NUM_CHANNELS, updates_done, forwarded, distance_one);
    result.check(forwarded > 0, "no read on the clock of its row's write");
    result.check(distance_one > 0, "no read one clock after its row's write");
    result.finish(CYCLES / 4);
  end

endmodule
