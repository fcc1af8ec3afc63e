// ============================================================================
// tb_ctrl_rec_formal.sv
// Random simulation of the glj_ctrl_rec proof wrapper
// ============================================================================

module tb_ctrl_rec_formal #(
    parameter int NUM_CHANNELS = 2,
    parameter bit LIVE_ONLY = 1'b1,
    parameter int TRIALS = 60,
    parameter int CYCLES_PER_TRIAL = 400
);

  import glj_pkg::*;
  import glj_ctrl_pkg::*;
  import glj_tb_pkg::*;

  localparam int SOURCE_W = $clog2(RECORD_SOURCES);
  localparam int EVENT_CODE_W = $bits(glj_event_e);
  localparam int DRAIN_CLOCKS = 32;
  localparam int QUIET_CLOCKS = DRAIN_CLOCKS + 8;
  localparam int RESET_CYCLES = 2;
  localparam int WATCHDOG_CYCLES = TRIALS * (CYCLES_PER_TRIAL + QUIET_CLOCKS + RESET_CYCLES + 2) +
      1000;
  localparam int MIN_RECORDS = TRIALS * 20;
  localparam int MIN_DROPS = TRIALS;
  localparam int MIN_MARKED = TRIALS / 4;
  localparam int MIN_ACROSS = TRIALS / 20;

  logic                                        clk;
  logic                                        rst_n;
  logic [RECORD_SOURCES-1:0]                   valid;
  logic [RECORD_SOURCES-1:0][        CH_W-1:0] ch;
  logic [RECORD_SOURCES-1:0][       GEN_W-1:0] gen;
  logic [ EVENT_SOURCES-1:0][EVENT_CODE_W-1:0] event_code;
  logic                                        acq_ends_run;
  logic [  NUM_CHANNELS-1:0][       GEN_W-1:0] live_gen;
  logic                                        pick_first;
  logic                                        pick_second;
  logic [      SOURCE_W-1:0]                   pick_source;
  logic                                        rec_ready;
  logic                                        rec_valid;
  logic [         REC_W-1:0]                   rec_data;
  logic                                        rec_last;
  logic                                        across_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         REC_W-1:0]                   across_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        across_last;
  // The queue-of-one wrapper is checked by its own assertions alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        channel_valid;
  logic [         REC_W-1:0]                   channel_data;
  logic                                        channel_last;
  /* verilator lint_on UNUSEDSIGNAL */

  glj_ctrl_rec_formal #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .LIVE_ONLY   (LIVE_ONLY),
      .DRAIN_CLOCKS(DRAIN_CLOCKS)
  ) u_wrapper (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_valid          (valid),
      .i_ch             (ch),
      .i_gen            (gen),
      .i_event_code     (event_code),
      .i_acq_ends_run   (acq_ends_run),
      .i_live_gen       (live_gen),
      .i_pick_first     (pick_first),
      .i_pick_second    (pick_second),
      .i_pick_source    (pick_source),
      .m_axis_rec_tready(rec_ready),
      .m_axis_rec_tvalid(rec_valid),
      .m_axis_rec_tdata (rec_data),
      .m_axis_rec_tlast (rec_last)
  );

  // Same stimulus, second mark on a later record of the first one's channel
  glj_ctrl_rec_formal #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .LIVE_ONLY   (LIVE_ONLY),
      .DRAIN_CLOCKS(DRAIN_CLOCKS),
      .ORDER_ACROSS(1'b1)
  ) u_across (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_valid          (valid),
      .i_ch             (ch),
      .i_gen            (gen),
      .i_event_code     (event_code),
      .i_acq_ends_run   (acq_ends_run),
      .i_live_gen       (live_gen),
      .i_pick_first     (pick_first),
      .i_pick_second    (pick_second),
      .i_pick_source    (pick_source),
      .m_axis_rec_tready(rec_ready),
      .m_axis_rec_tvalid(across_valid),
      .m_axis_rec_tdata (across_data),
      .m_axis_rec_tlast (across_last)
  );

  // Channel order at queues of one with the invariants of its proof
  glj_ctrl_rec_formal #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .QUEUE_DEPTH  (1),
      .LIVE_ONLY    (LIVE_ONLY),
      .DRAIN_CLOCKS (DRAIN_CLOCKS),
      .ORDER_ACROSS (1'b1),
      .CHECK_CHANNEL(1'b1)
  ) u_channel (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_valid          (valid),
      .i_ch             (ch),
      .i_gen            (gen),
      .i_event_code     (event_code),
      .i_acq_ends_run   (acq_ends_run),
      .i_live_gen       (live_gen),
      .i_pick_first     (pick_first),
      .i_pick_second    (pick_second),
      .i_pick_source    (pick_source),
      .m_axis_rec_tready(rec_ready),
      .m_axis_rec_tvalid(channel_valid),
      .m_axis_rec_tdata (channel_data),
      .m_axis_rec_tlast (channel_last)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Trial settings
  // ==========================================================================

  class RecTrial;
    rand int unsigned offer_percent;
    rand int unsigned ready_percent;
    rand int unsigned pick_percent;
    rand int unsigned stale_percent;

    constraint c_rates {
      offer_percent inside {[2 : 60]};
      ready_percent inside {[10 : 100]};
      pick_percent inside {[1 : 10]};
      stale_percent inside {[0 : 40]};
    }
  endclass

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  TestResult   result;
  RecTrial     trial;
  int unsigned records_seen = 0;
  int unsigned drops_seen = 0;
  int unsigned marked_seen = 0;
  int unsigned drained_seen = 0;
  int unsigned across_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rec_valid && rec_ready && rec_last) begin
        records_seen <= records_seen + 1;
      end
      if (u_wrapper.dropped != '0) begin
        drops_seen <= drops_seen + 1;
      end
      if (u_wrapper.word_fire && u_wrapper.first_word && (u_wrapper.word_mark != '0)) begin
        marked_seen <= marked_seen + 1;
      end
      if (u_across.word_fire && u_across.first_word && u_across.word_mark[1] &&
          u_across.first_seen_r && (u_across.second_source_r != u_across.first_source_r)) begin
        across_seen <= across_seen + 1;
      end
      if (u_wrapper.quiet_r == $bits(u_wrapper.quiet_r)'(DRAIN_CLOCKS)) begin
        drained_seen <= drained_seen + 1;
      end
    end
  end

  // One clock of offers; with LIVE_ONLY every record carries its channel's
  // live generation, otherwise some carry an old one.
  task automatic drive_offers(bit quiet);
    int channel;
    for (int source = 0; source < RECORD_SOURCES; source++) begin
      channel       = $urandom_range(NUM_CHANNELS - 1);
      valid[source] = !quiet && ($urandom_range(99) < trial.offer_percent);
      ch[source]    = CH_W'(channel);
      gen[source]   = live_gen[channel];
      if (!LIVE_ONLY && ($urandom_range(99) < trial.stale_percent)) begin
        gen[source] = GEN_W'($urandom());
      end
    end
    for (int source = 0; source < EVENT_SOURCES; source++) begin
      event_code[source] = EVENT_CODE_W'($urandom_range(int'(EVT_STOPPED), int'(EVT_STARTED)));
    end
    acq_ends_run = ($urandom_range(3) == 0);
    pick_first   = ($urandom_range(99) < trial.pick_percent);
    pick_second  = ($urandom_range(99) < trial.pick_percent);
    pick_source  = SOURCE_W'($urandom_range(RECORD_SOURCES - 1));
    if (!LIVE_ONLY && ($urandom_range(99) < 2)) begin
      live_gen[$urandom_range(NUM_CHANNELS-1)] = GEN_W'($urandom());
    end
  endtask

  initial begin
    int unsigned seed;

    result = new(test_name("formal_ctrl_rec"));
    seed   = seed_random();
    trial  = new();
    trial.srandom(seed);

    rst_n        = 1'b0;
    valid        = '0;
    ch           = '0;
    gen          = '0;
    event_code   = '0;
    acq_ends_run = 1'b0;
    live_gen     = '0;
    pick_first   = 1'b0;
    pick_second  = 1'b0;
    pick_source  = '0;
    rec_ready    = 1'b0;

    for (int trial_index = 0; trial_index < TRIALS; trial_index++) begin
      if (trial.randomize() == 0) begin
        result.fail("trial randomize failed");
      end

      // A reset starts every trial, with new live generations and new marks.
      @(negedge clk);
      rst_n = 1'b0;
      valid = '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        live_gen[channel] = GEN_W'($urandom());
      end
      repeat (RESET_CYCLES) @(negedge clk);
      rst_n = 1'b1;

      for (int cycle = 0; cycle < CYCLES_PER_TRIAL; cycle++) begin
        @(negedge clk);
        drive_offers(1'b0);
        rec_ready = ($urandom_range(99) < trial.ready_percent);
        result.check((across_valid == rec_valid) && (across_last == rec_last),
                     "the two wrappers' record streams differ");
      end

      // Quiet tail with the output always ready, so the block drains.
      for (int cycle = 0; cycle < QUIET_CLOCKS; cycle++) begin
        @(negedge clk);
        drive_offers(1'b1);
        rec_ready = 1'b1;
      end
    end

    @(negedge clk);
    result.check(records_seen >= MIN_RECORDS, $sformatf("only %0d records sent", records_seen));
    result.check(drops_seen >= MIN_DROPS, $sformatf("only %0d clocks with drops", drops_seen));
    result.check(marked_seen >= MIN_MARKED, $sformatf("only %0d marked records", marked_seen));
    result.check(across_seen >= MIN_ACROSS, $sformatf(
                 "only %0d channel pairs from two sources", across_seen));
    result.check(drained_seen >= TRIALS, $sformatf("only %0d drained checks", drained_seen));
    result.finish(TRIALS * CYCLES_PER_TRIAL);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("formal_ctrl_rec"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
