// ============================================================================
// glj_top_load_tests.svh
// Every channel with AGC, acquisition and reads
// ============================================================================

class glj_top_load_tests extends glj_top_cmd_tests;
  localparam int unsigned LOAD_RECORDS = 2;
  localparam longint unsigned LOAD_BUDGET = 1500000;
  localparam int unsigned LOAD_LEAD = 400;
  localparam int unsigned READ_GAP = 2000;
  localparam int READ_CHANNELS = 4;
  localparam int LOAD_DEGREE = 10;
  localparam int unsigned LOAD_WINDOW = 64;
  localparam longint unsigned LOAD_SEARCH = 60000;
  localparam real LOAD_REC_READY = 0.8;
  localparam int LOAD_GAIN_OPEN = 40;
  localparam int LOAD_GAIN_STALL = 8000;

  function new(glj_top_env test_env);
    super.new(test_env);
  endfunction

  // Status and index of a few channels and the interrupt registers, back to back
  task read_round(int first);
    glj_apb_req req;
    int ch;
    for (int k = 0; k < READ_CHANNELS; k++) begin
      ch  = (first + k) % num_channels;
      req = env.post(0, bank(ch, CH_STATUS));
      req = env.post(0, bank(ch, CH_SAMPLE_INDEX));
    end
    req = env.post(0, REG_IRQ_STATUS);
    req = env.post(0, REG_IRQ_RAW);
    env.apb_drain();
  endtask

  // ==========================================================================
  // full_load
  // ==========================================================================

  task full_load();
    bit [MAX_CHANNELS-1:0] everyone;
    bit [MAX_CHANNELS-1:0] running;
    int searched;
    int first;
    int unsigned offset;
    int unsigned value;
    longint unsigned deadline;
    bit done;
    everyone = all_channels_mask();
    searched = 5 % num_channels;
    running  = '0;

    env.read(REG_ID, value);
    env.read(REG_VERSION, value);
    env.read(REG_BUILD, value);

    // One acquisition, its channel fed alone until the result
    if (model.acq_en) begin
      search_setup();
      offset = $urandom_range(1000);
      search_channel(searched, LOAD_DEGREE, 0, offset, LOAD_WINDOW);
      env.order(ORDER_ROUND_ROBIN, 32'd1 << searched);
      env.wait_cycles(500);
      search_start(searched, real'(offset) + 2.0 + real'($urandom_range(5800)) / 100.0, 1);
      search_wait(32'd1 << searched, 1, LOAD_SEARCH, "full_load");
      search_truth(searched, 0, "full_load");
      check_acq_irq(cause(IRQ_ACQ_DONE), "full_load");
      running[searched] = 1'b1;
    end else begin
      setup();
    end

    // The other channels from the draw
    for (int ch = 0; ch < num_channels; ch++) begin
      if (running[ch]) continue;
      drawn(ch);
      program_channel(ch);
    end

    // AGC on every channel, gain stream stalled, record stream throttled
    env.write(REG_AGC_CFG, AGC_BLOCK_LOG2);
    env.ready(env.gain_ready, READY_STALLS, 0.5, LOAD_GAIN_OPEN, LOAD_GAIN_STALL);
    env.ready(env.rec_ready, READY_RANDOM, LOAD_REC_READY);
    env.order(ORDER_RUNS, everyone, 1.0, 1, 64);
    env.wait_cycles(2000);
    enable_agc(everyone);
    for (int ch = 0; ch < num_channels; ch++) begin
      if (!running[ch]) start(ch, LOAD_LEAD);
    end

    // Reads in rounds until every channel has its track records
    deadline = env.cycles + LOAD_BUDGET;
    first = 0;
    done = 0;
    while (!done) begin
      env.wait_cycles(READ_GAP);
      read_round(first);
      first = (first + READ_CHANNELS) % num_channels;
      done  = 1;
      for (int ch = 0; ch < num_channels; ch++) begin
        if (env.sb.track_per_ch[ch] < LOAD_RECORDS) done = 0;
      end
      if (env.sb.errors > 0 && !keep_going) done = 1;
      if (!done && env.cycles > deadline) begin
        for (int ch = 0; ch < num_channels; ch++) begin
          if (env.sb.track_per_ch[ch] < LOAD_RECORDS) begin
            error($sformatf(
                  "full_load: ch %0d has %0d of %0d track records after %0d clocks",
                  ch,
                  env.sb.track_per_ch[ch],
                  LOAD_RECORDS,
                  LOAD_BUDGET
                  ));
            break;
          end
        end
        done = 1;
      end
    end
    drain();
    check_dropped();

    // State and gain word counts of every channel
    for (int ch = 0; ch < num_channels; ch++) begin
      check_state(ch, ST_TRACK, "full_load");
      env.read(bank(ch, CH_AGC_COUNTS), value, 0);
      if ((value & MASK_HALF) != env.sb.late_count[ch]) begin
        error($sformatf(
              "full_load: ch %0d late words %0d, words show %0d",
              ch,
              value & MASK_HALF,
              env.sb.late_count[ch]
              ));
      end
      if ((value >> 16) < env.sb.replaced_count[ch]) begin
        error($sformatf(
              "full_load: ch %0d replaced words %0d, words show %0d",
              ch,
              value >> 16,
              env.sb.replaced_count[ch]
              ));
      end
    end
    $display("full_load: %0d gain words, %0d late, %0d replaced, %0d track records",
             env.sb.gain_matched, env.sb.gain_late, env.sb.gain_replaced, env.sb.track_matched);
    if (env.sb.errors == 0 && (env.sb.gain_late == 0 || env.sb.gain_replaced == 0)) begin
      error("full_load: no late or no replaced gain word");
    end
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  virtual task run(string name);
    if (name != "full_load") begin
      super.run(name);
      return;
    end
    if (!polys.load(POLY_FILE)) begin
      error($sformatf("cannot read %s", POLY_FILE));
      return;
    end
    full_load();
  endtask
endclass
