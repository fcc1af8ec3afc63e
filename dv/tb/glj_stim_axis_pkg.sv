// ============================================================================
// glj_stim_axis_pkg.sv
// Sample driver and gain and record acceptors
// ============================================================================

// Classes take the names of what they model, not of the file
// verilator lint_off DECLFILENAME
package glj_stim_axis_pkg;

  import glj_channelizer_base_pkg::*;
  import glj_channelizer_pkg::*;
  import glj_stim_pkg::*;

  localparam int STREAM_DATA_WIDTH = 32;
  localparam int RECORD_DATA_WIDTH = glj_pkg::REC_W;
  localparam int RECORD_USER_WIDTH = 1;

  // Sample stream, transmitted by the testbench
  typedef virtual glj_axis_if #(
      .DATA_WIDTH(STREAM_DATA_WIDTH),
      .USER_WIDTH(CHANNEL_WIDTH),
      .TB_SOURCE (1'b1)
  ) glj_source_vif;

  // Gain stream, received by the testbench
  typedef virtual glj_axis_if #(
      .DATA_WIDTH(STREAM_DATA_WIDTH),
      .USER_WIDTH(CHANNEL_WIDTH),
      .TB_SOURCE (1'b0)
  ) glj_sink_vif;

  typedef virtual glj_axis_if #(
      .DATA_WIDTH(RECORD_DATA_WIDTH),
      .USER_WIDTH(RECORD_USER_WIDTH),
      .TB_SOURCE (1'b0)
  ) glj_record_vif;

  typedef logic [RECORD_DATA_WIDTH-1:0] glj_record_word_t;

  typedef struct {
    longint                      cycle;
    int                          channel;
    logic [GAIN_INDEX_WIDTH-1:0] apply_field;
    logic [GAIN_WIDTH-1:0]       gain;
    longint                      next_index;
    longint                      effect_index;
  } glj_gain_word_t;

  // ==========================================================================
  // Sample driver
  // ==========================================================================

  // Presents the channelizer's samples in the interleaver's order. A sample
  // is drawn when presented and counted as sent only when accepted, so one
  // that meets a reset is drawn again with the new index.
  class glj_sample_driver;

    glj_source_vif    vif;
    glj_channelizer   channelizer;
    glj_interleaver   interleaver;
    bit               enable;
    bit               keep_samples;

    bit               presented;
    int               presented_channel;
    glj_chan_sample_t presented_sample;

    longint           accepted          [NUM_CHANNELS];
    longint           accepted_total;
    glj_chan_sample_t samples           [NUM_CHANNELS] [$];

    function new(glj_source_vif stream_vif, glj_channelizer source, glj_interleaver order);
      vif = stream_vif;
      channelizer = source;
      interleaver = order;
      enable = 1'b1;
      keep_samples = 1'b0;
      presented = 1'b0;
      presented_channel = 0;
      accepted_total = 0;
      foreach (accepted[channel]) accepted[channel] = 0;
    endfunction

    // Transfer at the edge just passed
    function void observe();
      if (presented && vif.source_cb.tready) begin
        channelizer.commit(presented_channel, presented_sample);
        accepted[presented_channel]++;
        accepted_total++;
        if (keep_samples) samples[presented_channel].push_back(presented_sample);
        presented = 1'b0;
      end
    endfunction

    function void on_reset();
      presented = 1'b0;
    endfunction

    task drive();
      int channel;
      if (!presented && enable && interleaver.next(channel)) begin
        presented_sample = channelizer.peek_next(channel);
        presented_channel = channel;
        presented = 1'b1;
      end
      vif.source_cb.tvalid <= presented;
      vif.source_cb.tdata <= {SAMPLE_WIDTH'(presented_sample.q), SAMPLE_WIDTH'(presented_sample.i)};
      vif.source_cb.tuser <= CHANNEL_WIDTH'(presented_channel);
      vif.source_cb.tlast <= 1'b0;
    endtask

  endclass

  // ==========================================================================
  // Gain acceptor
  // ==========================================================================

  // Accepts gain words with the ready pattern and hands each to the
  // channelizer on the clock of the transfer
  class glj_gain_acceptor;

    glj_sink_vif      vif;
    glj_channelizer   channelizer;
    glj_ready_pattern ready_pattern;
    glj_gain_word_t   words         [$];

    function new(glj_sink_vif stream_vif, glj_channelizer sink, glj_ready_pattern pattern);
      vif = stream_vif;
      channelizer = sink;
      ready_pattern = pattern;
    endfunction

    function void observe(longint cycle);
      glj_gain_word_t word;
      if (vif.monitor_cb.tvalid && vif.monitor_cb.tready) begin
        word.cycle = cycle;
        word.channel = int'(vif.monitor_cb.tuser);
        {word.apply_field, word.gain} = vif.monitor_cb.tdata;
        word.next_index = channelizer.next_index(word.channel);
        word.effect_index = channelizer.accept_gain(word.channel, word.apply_field, word.gain);
        words.push_back(word);
      end
    endfunction

    task drive();
      vif.sink_cb.tready <= ready_pattern.next();
    endtask

  endclass

  // ==========================================================================
  // Record acceptor
  // ==========================================================================

  class glj_record;
    glj_record_word_t words[$];
  endclass

  // Collects record words into records by TLAST
  class glj_record_acceptor;

    glj_record_vif    vif;
    glj_ready_pattern ready_pattern;
    glj_record        current;
    glj_record        records       [$];
    longint           word_count;

    function new(glj_record_vif stream_vif, glj_ready_pattern pattern);
      vif = stream_vif;
      ready_pattern = pattern;
      current = null;
      word_count = 0;
    endfunction

    function void observe();
      if (vif.monitor_cb.tvalid && vif.monitor_cb.tready) begin
        if (current == null) current = new();
        current.words.push_back(vif.monitor_cb.tdata);
        word_count++;
        if (vif.monitor_cb.tlast) begin
          records.push_back(current);
          current = null;
        end
      end
    endfunction

    // A record cut by a reset is dropped
    function void on_reset();
      current = null;
    endfunction

    task drive();
      vif.sink_cb.tready <= ready_pattern.next();
    endtask

  endclass

  // ==========================================================================
  // Stream environment
  // ==========================================================================

  // Runs the driver and acceptors from one clocked loop, so that on every
  // clock a sample accepted at the edge is counted before a gain word of the
  // same edge, and both before the next sample is drawn
  class glj_stream_env;

    glj_source_vif      sample_vif;
    glj_channelizer     channelizer;
    glj_sample_driver   sample_driver;
    glj_gain_acceptor   gain_acceptor;
    glj_record_acceptor record_acceptor;
    longint             cycle;
    longint             reset_cycles;
    bit                 stop;

    function new(glj_source_vif sample_stream, glj_sink_vif gain_vif, glj_record_vif record_vif,
                 glj_channelizer model, glj_interleaver interleaver, glj_ready_pattern gain_ready,
                 glj_ready_pattern record_ready);
      sample_vif = sample_stream;
      channelizer = model;
      sample_driver = new(sample_vif, channelizer, interleaver);
      gain_acceptor = null;
      record_acceptor = null;
      if (gain_vif != null) gain_acceptor = new(gain_vif, channelizer, gain_ready);
      if (record_vif != null) record_acceptor = new(record_vif, record_ready);
      cycle = 0;
      reset_cycles = 0;
      stop = 1'b0;
    endfunction

    task step();
      cycle++;
      sample_driver.observe();
      if (gain_acceptor != null) gain_acceptor.observe(cycle);
      if (record_acceptor != null) record_acceptor.observe();

      // The block was in reset at this edge, so its indices restart
      if (!sample_vif.source_cb.i_rst_n) begin
        reset_cycles++;
        channelizer.block_reset();
        sample_driver.on_reset();
        if (record_acceptor != null) record_acceptor.on_reset();
      end

      sample_driver.drive();
      if (gain_acceptor != null) gain_acceptor.drive();
      if (record_acceptor != null) record_acceptor.drive();
    endtask

    // Runs until stop is set
    task run();
      stop = 1'b0;
      while (!stop) begin
        @(sample_vif.source_cb);
        step();
      end
    endtask

  endclass

endpackage
