// ============================================================================
// tb_ctrl_rec.sv
// Record path test of per-channel order and content
// ============================================================================

module tb_ctrl_rec #(
    parameter int NUM_CHANNELS = 4,
    parameter int TRIALS = 40,
    parameter int CYCLES_PER_TRIAL = 500
);

  import glj_pkg::*;
  import glj_ctrl_pkg::*;
  import glj_tb_pkg::*;

  localparam int SOURCE_W = $clog2(RECORD_SOURCES);
  localparam int DROP_W = 3;
  localparam int DRAIN_CLOCKS = 400;
  localparam int RESET_CYCLES = 2;
  localparam int BACKLOG_CLOCKS = 8;
  localparam int WATCHDOG_CYCLES = (TRIALS + 1) * (CYCLES_PER_TRIAL + DRAIN_CLOCKS + 64) + 1000;
  localparam int MIN_RECORDS = TRIALS * 100;
  localparam int MIN_SWITCHES = TRIALS * 10;

  // Record layout of the interface
  localparam int TYPE_LSB = 124;
  localparam int CH_LSB = 119;
  localparam int GEN_LSB = 115;
  localparam int TAG_EVENT_LSB = 64;
  localparam int TAG_WORD0_LSB = 32;
  localparam int TYPE_EVENT = 2;
  localparam int TYPE_TRACK = 1;
  localparam int TYPE_ACQ = 3;

  logic                                     clk;
  logic                                     rst_n;
  logic                 [EVENT_SOURCES-1:0] event_valid;
  glj_ctrl_event_t                          event_in    [EVENT_SOURCES];
  logic                                     track_valid;
  glj_interval_result_t                     track_in;
  logic                                     acq_valid;
  glj_ctrl_acq_rec_t                        acq_in;
  logic                 [        GEN_W-1:0] live_gen    [ NUM_CHANNELS];
  logic                                     rec_valid;
  logic                                     rec_ready;
  logic                 [        REC_W-1:0] rec_data;
  logic                                     rec_last;
  logic                 [       DROP_W-1:0] dropped;

  glj_ctrl_rec #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_event_valid    (event_valid),
      .i_event          (event_in),
      .i_track_valid    (track_valid),
      .i_track          (track_in),
      .i_acq_valid      (acq_valid),
      .i_acq            (acq_in),
      .i_gen            (live_gen),
      .m_axis_rec_tvalid(rec_valid),
      .m_axis_rec_tready(rec_ready),
      .m_axis_rec_tdata (rec_data),
      .m_axis_rec_tlast (rec_last),
      .o_dropped        (dropped)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Expected records
  // ==========================================================================

  typedef struct {
    int unsigned      tag;
    int               words;
    logic [REC_W-1:0] word[MAX_RECORD_WORDS];
    logic             ends_run;
    int unsigned      run;
    int               source;
  } expected_t;

  expected_t   offered       [int unsigned];
  int unsigned offered_count;
  int unsigned next_tag;
  int          last_position [NUM_CHANNELS];
  int          last_source   [NUM_CHANNELS];
  int unsigned position      [int unsigned];
  int unsigned channel_count [NUM_CHANNELS];
  int unsigned run_count     [NUM_CHANNELS];
  int          ended_run     [NUM_CHANNELS];

  function automatic logic [REC_W-1:0] header(int rec_type, int channel, logic [GEN_W-1:0] gen);
    logic [REC_W-1:0] word;
    word                 = '0;
    word[TYPE_LSB+:4]    = 4'(rec_type);
    word[CH_LSB+:CH_W]   = CH_W'(channel);
    word[GEN_LSB+:GEN_W] = gen;
    return word;
  endfunction

  function automatic void remember(int channel, expected_t record);
    record.run = run_count[channel];
    position[record.tag] = channel_count[channel];
    channel_count[channel]++;
    offered[record.tag] = record;
    offered_count++;
  endfunction

  // ==========================================================================
  // Offers
  // ==========================================================================

  class RecTrial;
    rand int unsigned offer_percent;
    rand int unsigned ready_percent;
    rand int unsigned end_percent;

    constraint c_rates {
      offer_percent inside {[5 : 70]};
      ready_percent inside {[20 : 100]};
      end_percent inside {[0 : 30]};
    }
  endclass

  RecTrial                    trial;
  logic    [NUM_CHANNELS-1:0] bump_pending;

  function automatic int pick_channel(ref logic [NUM_CHANNELS-1:0] used);
    int channel;
    if (&used) begin
      return -1;
    end
    do begin
      channel = $urandom_range(NUM_CHANNELS - 1);
    end while (used[channel]);
    used[channel] = 1'b1;
    return channel;
  endfunction

  // Run-ending events carry the generation of the run, and the channel
  // moves on to the next one on the clock that takes the event. After a
  // refused start the next start moves it on, which is modelled the same way.
  task automatic offer_event(int source, int channel, glj_event_e code);
    expected_t record;
    event_valid[source]        = 1'b1;
    event_in[source].ch        = CH_W'(channel);
    event_in[source].gen       = live_gen[channel];
    event_in[source].code      = code;
    event_in[source].index     = next_tag;
    event_in[source].seg_unit  = UNIT_W'($urandom());
    event_in[source].run_clamp = (code inside {EVT_LOCK_LOST, EVT_STOPPED}) && $urandom_range(1);
    record.tag                 = next_tag;
    record.words               = 1;
    record.ends_run            = code inside {EVT_START_REFUSED, EVT_LOCK_LOST, EVT_STOPPED};
    record.source              = source;
    record.word[0]             = header(TYPE_EVENT, channel, live_gen[channel]);
    record.word[0][111:108]    = 4'(code);
    record.word[0][96]         = event_in[source].run_clamp;
    record.word[0][95:64]      = next_tag;
    record.word[0][63:48]      = event_in[source].seg_unit;
    if (record.ends_run) begin
      bump_pending[channel] = 1'b1;
    end
    remember(channel, record);
    next_tag++;
  endtask

  task automatic offer_track(int channel);
    expected_t record;
    track_valid            = 1'b1;
    track_in.ch            = CH_W'(channel);
    track_in.gen           = live_gen[channel];
    track_in.interval_unit = UNIT_W'($urandom());
    track_in.segments      = INTERVAL_W'($urandom());
    track_in.ref_index     = next_tag;
    track_in.freq          = {$urandom(), $urandom()};
    track_in.code_phase    = {$urandom(), $urandom()};
    track_in.prompt_mag    = MAG_W'($urandom());
    track_in.sat           = 1'($urandom());
    track_in.code_lock     = 1'($urandom());
    track_in.freq_lock     = 1'($urandom());
    record.tag             = next_tag;
    record.words           = 2;
    record.ends_run        = 1'b0;
    record.source          = SOURCE_TRACK;
    record.word[0]         = header(TYPE_TRACK, channel, live_gen[channel]);
    record.word[0][111:96] = track_in.interval_unit;
    record.word[0][95:88]  = track_in.segments;
    record.word[0][82]     = track_in.sat;
    record.word[0][81]     = track_in.code_lock;
    record.word[0][80]     = track_in.freq_lock;
    record.word[0][79:64]  = track_in.prompt_mag;
    record.word[0][63:32]  = next_tag;
    record.word[1]         = '0;
    record.word[1][127:88] = track_in.freq;
    record.word[1][87:47]  = track_in.code_phase;
    remember(channel, record);
    next_tag++;
  endtask

  task automatic offer_acq(int channel, bit ends_run);
    expected_t record;
    acq_valid                 = 1'b1;
    acq_in                    = '0;
    acq_in.result.ch          = CH_W'(channel);
    acq_in.result.gen         = live_gen[channel];
    acq_in.result.aborted     = 1'($urandom());
    acq_in.result.detected    = 1'($urandom());
    acq_in.result.gain_change = 1'($urandom());
    acq_in.result.s0          = next_tag;
    acq_in.result.h0          = (CHIP_W + 1)'($urandom());
    acq_in.result.noise_sum   = {$urandom(), $urandom()};
    acq_in.result.cells       = 16'($urandom());
    for (int peak = 0; peak < ACQ_PEAKS; peak++) begin
      acq_in.result.peaks[peak].energy   = $urandom();
      acq_in.result.peaks[peak].position = ACQ_POS_W'($urandom());
    end
    acq_in.attempt          = ACQ_ATTEMPT_W'($urandom());
    acq_in.ends_run         = ends_run;
    record.tag              = next_tag;
    record.words            = 3;
    record.ends_run         = ends_run;
    record.source           = SOURCE_ACQ;
    record.word[0]          = header(TYPE_ACQ, channel, live_gen[channel]);
    record.word[0][114]     = acq_in.result.detected;
    record.word[0][113]     = acq_in.result.aborted;
    record.word[0][112]     = acq_in.result.gain_change;
    record.word[0][111:108] = 4'(acq_in.attempt);
    record.word[0][107:64]  = acq_in.result.noise_sum;
    record.word[0][63:32]   = next_tag;
    record.word[0][25:0]    = 26'(acq_in.result.h0);
    record.word[2]          = '0;
    record.word[2][127:112] = acq_in.result.cells;
    for (int peak = 0; peak < ACQ_PEAKS; peak++) begin
      record.word[1][127-32*peak-:32] = acq_in.result.peaks[peak].energy;
      record.word[2][107-27*peak-:27] = acq_in.result.peaks[peak].position;
    end
    if (ends_run) begin
      bump_pending[channel] = 1'b1;
    end
    remember(channel, record);
    next_tag++;
  endtask

  task automatic clear_offers();
    event_valid = '0;
    track_valid = 1'b0;
    acq_valid   = 1'b0;
    for (int source = 0; source < EVENT_SOURCES; source++) begin
      event_in[source] = '0;
    end
    track_in = '0;
    acq_in   = '0;
  endtask

  // Generations move on one clock after the record that ends the run, as
  // the channel states do.
  task automatic apply_bumps();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (bump_pending[channel]) begin
        live_gen[channel]  = live_gen[channel] + 1'b1;
        run_count[channel] = run_count[channel] + 1;
      end
    end
    bump_pending = '0;
  endtask

  // One clock of random offers, at most one per channel
  task automatic drive_random(bit runs);
    logic       [NUM_CHANNELS-1:0] used;
    int                            channel;
    bit                            ends;
    glj_event_e                    code;
    apply_bumps();
    clear_offers();
    used = '0;
    for (int source = 0; source < RECORD_SOURCES; source++) begin
      if ($urandom_range(99) < trial.offer_percent) begin
        channel = pick_channel(used);
        if (channel >= 0) begin
          ends = runs && ($urandom_range(99) < trial.end_percent);
          case (source)
            SOURCE_START: begin
              code = (ends && $urandom_range(1)) ? EVT_START_REFUSED : EVT_STARTED;
              offer_event(source, channel, code);
            end
            SOURCE_LOCK: offer_event(source, channel, ends ? EVT_LOCK_LOST : EVT_TRACK);
            SOURCE_COMMAND: begin
              if (ends) begin
                offer_event(source, channel, EVT_STOPPED);
              end
            end
            SOURCE_TRACK: offer_track(channel);
            default: offer_acq(channel, ends);
          endcase
        end
      end
    end
  endtask

  // ==========================================================================
  // Output checks
  // ==========================================================================

  TestResult               result;
  logic        [REC_W-1:0] out_word      [MAX_RECORD_WORDS];
  int                      out_words;
  int unsigned             records_seen;
  int unsigned             switches_seen;
  int unsigned             drops_counted;

  function automatic void check_record();
    int unsigned             tag;
    int                      rec_type;
    int                      channel;
    logic        [GEN_W-1:0] gen;
    expected_t               record;

    rec_type = int'(out_word[0][TYPE_LSB+:4]);
    channel = int'(out_word[0][CH_LSB+:CH_W]);
    gen = out_word[0][GEN_LSB+:GEN_W];
    tag      = (rec_type == TYPE_EVENT) ? out_word[0][TAG_EVENT_LSB+:32] :
        out_word[0][TAG_WORD0_LSB+:32];
    if (!offered.exists(tag)) begin
      result.fail($sformatf("record of type %0d with unknown tag %0d", rec_type, tag));
      return;
    end
    record = offered[tag];
    offered.delete(tag);
    records_seen++;

    result.check(out_words == record.words, $sformatf(
                 "record %0d has %0d words, expected %0d", tag, out_words, record.words));
    for (int word = 0; (word < record.words) && (word < out_words); word++) begin
      result.compare($sformatf("record %0d word %0d", tag, word), out_word[word],
                     record.word[word]);
    end

    // Each channel's records leave in the order they were offered.
    result.check(int'(position[tag]) > last_position[channel], $sformatf(
                 "channel %0d record %0d from source %0d left after a later one from source %0d",
                 channel,
                 tag,
                 record.source,
                 last_source[channel]
                 ));
    if ((last_source[channel] >= 0) && (last_source[channel] != record.source)) begin
      switches_seen++;
    end
    last_position[channel] = int'(position[tag]);
    last_source[channel]   = record.source;

    // Nothing of a run follows the record that ended it.
    result.check(
        int'(record.run) > ended_run[channel], $sformatf(
        "channel %0d record %0d of generation %0d after the end of its run", channel, tag, gen));
    if (record.ends_run) begin
      ended_run[channel] = int'(record.run);
    end
    position.delete(tag);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      drops_counted <= drops_counted + int'(dropped);
      if (rec_valid && rec_ready) begin
        out_word[out_words] = rec_data;
        if (rec_last || (out_words == MAX_RECORD_WORDS - 1)) begin
          out_words = out_words + 1;
          check_record();
          out_words = 0;
        end else begin
          out_words = out_words + 1;
        end
      end
    end
  end

  // ==========================================================================
  // Trials
  // ==========================================================================

  task automatic start_trial();
    @(negedge clk);
    rst_n = 1'b0;
    clear_offers();
    repeat (RESET_CYCLES) @(negedge clk);
    offered.delete();
    position.delete();
    offered_count = 0;
    drops_counted = 0;
    out_words     = 0;
    bump_pending  = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      live_gen[channel]      = GEN_W'($urandom());
      last_position[channel] = -1;
      last_source[channel]   = -1;
      channel_count[channel] = 0;
      run_count[channel]     = 0;
      ended_run[channel]     = -1;
    end
    rst_n = 1'b1;
  endtask

  task automatic drain(bit exact);
    for (int cycle = 0; cycle < DRAIN_CLOCKS; cycle++) begin
      @(negedge clk);
      apply_bumps();
      clear_offers();
      rec_ready = 1'b1;
    end
    result.check(!rec_valid, "record stream not drained");
    if (exact) begin
      result.check(
          offered.size() == int'(drops_counted), $sformatf(
          "%0d records offered and not sent, %0d counted as dropped", offered.size(), drops_counted
          ));
    end
  endtask

  // A lock loss of channel 0 and its STOP two clocks later, behind a
  // backlog of other channels' lock decisions, start events and intervals
  task automatic run_lock_lost_then_stop();
    int unsigned first_tag;
    start_trial();
    rec_ready = 1'b1;
    for (int cycle = 0; cycle < BACKLOG_CLOCKS; cycle++) begin
      @(negedge clk);
      apply_bumps();
      clear_offers();
      offer_event(SOURCE_START, 1 + (cycle % (NUM_CHANNELS - 1)), EVT_STARTED);
      offer_event(SOURCE_LOCK, 1 + ((cycle + 1) % (NUM_CHANNELS - 1)), EVT_TRACK);
      offer_track(1 + ((cycle + 2) % (NUM_CHANNELS - 1)));
    end
    @(negedge clk);
    apply_bumps();
    clear_offers();
    first_tag = next_tag;
    offer_event(SOURCE_LOCK, 0, EVT_LOCK_LOST);
    @(negedge clk);
    apply_bumps();
    clear_offers();
    @(negedge clk);
    apply_bumps();
    clear_offers();
    offer_event(SOURCE_COMMAND, 0, EVT_STOPPED);
    drain(1'b1);
    result.check(last_position[0] == 1, $sformatf(
                 "lock-lost record %0d and stopped record %0d not both sent in order",
                 first_tag,
                 first_tag + 1
                 ));
  endtask

  initial begin
    int unsigned seed;
    bit          runs;

    result = new(test_name("ctrl_rec"));
    seed   = seed_random();
    trial  = new();
    trial.srandom(seed);

    rst_n         = 1'b0;
    rec_ready     = 1'b0;
    next_tag      = 1;
    records_seen  = 0;
    switches_seen = 0;
    drops_counted = 0;
    out_words     = 0;
    bump_pending  = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      live_gen[channel] = '0;
    end
    clear_offers();

    run_lock_lost_then_stop();

    // Odd trials end runs, so generations move and stale records drop.
    for (int trial_index = 0; trial_index < TRIALS; trial_index++) begin
      if (trial.randomize() == 0) begin
        result.fail("trial randomize failed");
      end
      runs = trial_index[0];
      start_trial();
      for (int cycle = 0; cycle < CYCLES_PER_TRIAL; cycle++) begin
        @(negedge clk);
        result.at(trial_index, cycle);
        drive_random(runs);
        rec_ready = ($urandom_range(99) < trial.ready_percent);
      end
      drain(!runs);
    end

    @(negedge clk);
    result.check(records_seen >= MIN_RECORDS, $sformatf("only %0d records sent", records_seen));
    result.check(switches_seen >= MIN_SWITCHES, $sformatf(
                 "only %0d source changes within a channel", switches_seen));
    result.finish(MIN_RECORDS);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("ctrl_rec"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
