// ============================================================================
// tb_mut_ctrl_acq.sv
// Acquisition results outside the channel count are ignored
// ============================================================================

module tb_mut_ctrl_acq
  import glj_pkg::*;
  import glj_ctrl_pkg::*;
  import glj_tb_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    parameter int ROUNDS = 3
);

  localparam time CLOCK_PERIOD = 10ns;
  localparam time SETTLE = 1ns;
  localparam int CHANNEL_NUMBERS = 1 << CH_W;
  localparam int COMMAND_WAIT = 32;
  localparam int MAX_CYCLES = 50000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #(CLOCK_PERIOD / 2) i_clk = !i_clk;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                  [       GEN_W-1:0] gen             [NUM_CHANNELS];
  logic                  [NUM_CHANNELS-1:0] acquiring;
  logic                                     start_valid;
  logic                  [        CH_W-1:0] start_ch;
  logic                  [     INDEX_W-1:0] start_index;
  logic                                     cmd_valid;
  glj_acq_cmd_t                             cmd;
  logic                                     result_valid;
  glj_acq_result_t                          acq_result;
  logic                                     outcome_valid;
  logic                  [        CH_W-1:0] outcome_ch;
  glj_ctrl_acq_outcome_e                    outcome;
  logic                                     outcome_aborted;
  logic                                     rec_valid;
  glj_ctrl_acq_rec_t                        rec;
  logic                                     handoff_early;
  logic                                     handoff_offer;
  logic                                     handoff_valid;
  glj_ctrl_handoff_t                        handoff;

  glj_ctrl_acq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_gen            (gen),
      .i_acquiring      (acquiring),
      .i_handoff_open   ('0),
      .i_command_valid  (1'b0),
      .i_command_ch     ('0),
      .i_start_valid    (start_valid),
      .i_start_ch       (start_ch),
      .i_start_index    (start_index),
      .i_cfg_wr         ('0),
      .i_shift          ('0),
      .i_threshold      ('0),
      .i_timeout        ('0),
      .i_retries        ('0),
      .o_cmd_valid      (cmd_valid),
      .i_cmd_ready      (1'b1),
      .o_cmd            (cmd),
      .i_result_valid   (result_valid),
      .i_result         (acq_result),
      .o_outcome_valid  (outcome_valid),
      .o_outcome_ch     (outcome_ch),
      .o_outcome        (outcome),
      .o_outcome_aborted(outcome_aborted),
      .o_rec_valid      (rec_valid),
      .o_rec            (rec),
      .o_handoff_early  (handoff_early),
      .o_handoff_offer  (handoff_offer),
      .o_handoff_valid  (handoff_valid),
      .o_handoff        (handoff),
      .i_handoff_taken  (1'b0)
  );

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  TestResult result;
  int cycle = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  // Result of a failed search with no retries left
  function automatic glj_acq_result_t failed_result(int ch, logic [GEN_W-1:0] generation);
    glj_acq_result_t value;
    value = '0;
    value.ch = CH_W'(ch);
    value.gen = generation;
    return value;
  endfunction

  task automatic present_result(glj_acq_result_t value);
    @(negedge i_clk);
    result_valid = 1'b1;
    acq_result   = value;
    #(SETTLE);
  endtask

  task automatic search(int trial, int ch);
    logic [GEN_W-1:0] generation;
    int waited;
    generation = GEN_W'($urandom());
    result.at(trial, cycle);

    // Start and wait for the command
    @(negedge i_clk);
    gen[ch]       = generation;
    acquiring[ch] = 1'b1;
    start_valid   = 1'b1;
    start_ch      = CH_W'(ch);
    start_index   = INDEX_W'($urandom());
    @(negedge i_clk);
    start_valid = 1'b0;
    waited = 0;
    while (!cmd_valid && waited < COMMAND_WAIT) begin
      @(negedge i_clk);
      waited++;
    end
    result.check(cmd_valid, $sformatf("trial %0d: no command for channel %0d", trial, ch));
    result.compare("command channel", cmd.ch, CH_W'(ch));
    result.compare("command generation", cmd.gen, generation);

    // Results for channel numbers the build does not have, same generation
    for (int stray = NUM_CHANNELS; stray < CHANNEL_NUMBERS; stray++) begin
      present_result(failed_result(stray, generation));
      result.at(trial, cycle);
      result.compare($sformatf("outcome valid for channel %0d", stray), outcome_valid, 1'b0);
      result.compare($sformatf("record valid for channel %0d", stray), rec_valid, 1'b0);
    end

    // Own result ends the run
    present_result(failed_result(ch, generation));
    result.at(trial, cycle);
    result.compare("outcome valid", outcome_valid, 1'b1);
    result.compare("outcome channel", outcome_ch, CH_W'(ch));
    result.compare("outcome", outcome, ACQ_OUT_FAILED);
    result.compare("record valid", rec_valid, 1'b1);

    @(negedge i_clk);
    result_valid  = 1'b0;
    acquiring[ch] = 1'b0;
    repeat (2) @(negedge i_clk);
  endtask

  initial begin
    result = new(test_name("mut_ctrl_acq_range"));
    void'(seed_random());

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      gen[ch] = '0;
    end
    acquiring    = '0;
    start_valid  = 1'b0;
    start_ch     = '0;
    start_index  = '0;
    result_valid = 1'b0;
    acq_result   = '0;

    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    // Channel number NUM_CHANNELS reads past the per-channel arrays, and the
    // simulator folds that read onto channel 0 at a power-of-two size, so
    // every channel takes its turn as the one searching.
    for (int round = 0; round < ROUNDS; round++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        search(round * NUM_CHANNELS + ch, ch);
      end
    end

    result.finish(ROUNDS * NUM_CHANNELS * (2 * (CHANNEL_NUMBERS - NUM_CHANNELS) + 7));
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge i_clk);
    result.fail($sformatf("watchdog after %0d cycles", MAX_CYCLES));
    result.finish(0);
  end

endmodule
