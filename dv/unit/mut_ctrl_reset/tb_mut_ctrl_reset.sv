// ============================================================================
// tb_mut_ctrl_reset.sv
// glj_ctrl outputs stay idle through and after reset
// ============================================================================

module tb_mut_ctrl_reset
  import glj_pkg::*;
  import glj_reg_pkg::*;
  import glj_ctrl_pkg::*;
  import glj_tb_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int TRIALS = 40
);

  localparam time CLOCK_PERIOD = 10ns;
  localparam int MAX_RESET_CYCLES = 6;
  localparam int IDLE_CYCLES = 24;
  localparam int MAX_CYCLES = 20000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #(CLOCK_PERIOD / 2) i_clk = !i_clk;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic            [  APB_DATA_W-1:0] prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               irq;
  glj_cfg_wr_t                        cfg_wr;
  glj_loop_cfg_t                      loop_cfg;
  glj_agc_cfg_t                       agc_cfg;
  logic            [NUM_CHANNELS-1:0] agc_enable;
  glj_arm_t                           arm;
  glj_stop_t                          stop;
  logic                               jump_req_valid;
  glj_jump_req_t                      jump_req;
  logic                               acq_cmd_valid;
  glj_acq_cmd_t                       acq_cmd;
  glj_table_wr_t                      mode_wr;
  glj_track_note_t                    track_note;
  logic            [     INDEX_W-1:0] index          [NUM_CHANNELS];
  glj_gain_wr_t                       gain_wr;
  logic            [     COUNT_W-1:0] late_count     [NUM_CHANNELS];
  logic            [     COUNT_W-1:0] replaced_count [NUM_CHANNELS];
  logic            [       GEN_W-1:0] gen            [NUM_CHANNELS];
  logic                               rec_tvalid;
  logic            [       REC_W-1:0] rec_tdata;
  logic                               rec_tlast;

  always_comb begin
    gain_wr = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      index[ch]          = '0;
      late_count[ch]     = '0;
      replaced_count[ch] = '0;
    end
  end

  glj_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .paddr             ('0),
      .psel              (1'b0),
      .penable           (1'b0),
      .pwrite            (1'b0),
      .pwdata            ('0),
      .pstrb             ('0),
      .pprot             ('0),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .o_irq             (irq),
      .o_cfg_wr          (cfg_wr),
      .o_loop_cfg        (loop_cfg),
      .o_agc_cfg         (agc_cfg),
      .o_agc_enable      (agc_enable),
      .o_arm             (arm),
      .o_stop            (stop),
      .i_start_event     ('0),
      .o_jump_req_valid  (jump_req_valid),
      .i_jump_req_ready  (1'b1),
      .o_jump_req        (jump_req),
      .i_jump_rsp_valid  (1'b0),
      .i_jump_rsp        ('0),
      .o_acq_cmd_valid   (acq_cmd_valid),
      .i_acq_cmd_ready   (1'b1),
      .o_acq_cmd         (acq_cmd),
      .i_acq_result_valid(1'b0),
      .i_acq_result      ('0),
      .o_mode_wr         (mode_wr),
      .o_track_note      (track_note),
      .i_lock            ('0),
      .i_loop_clamp      ('0),
      .i_interval_valid  (1'b0),
      .i_interval        ('0),
      .i_index           (index),
      .i_gain_wr         (gain_wr),
      .i_late_count      (late_count),
      .i_replaced_count  (replaced_count),
      .i_late_event      (1'b0),
      .i_sat_event       (1'b0),
      .i_table_error     (1'b0),
      .o_gen             (gen),
      .m_axis_rec_tvalid (rec_tvalid),
      .m_axis_rec_tready (1'b1),
      .m_axis_rec_tdata  (rec_tdata),
      .m_axis_rec_tlast  (rec_tlast)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  TestResult result;
  int cycle = 0;
  int trial = 0;
  bit checking = 1'b0;

  // With no command on any input, no event may leave the block, neither in
  // reset nor in the clocks after it.
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (checking) begin
      result.at(trial, cycle);
      result.compare("stop valid", stop.valid, 1'b0);
      result.compare("arm valid", arm.valid, 1'b0);
      result.compare("mode write valid", mode_wr.valid, 1'b0);
      result.compare("track note valid", track_note.valid, 1'b0);
      result.compare("jump request valid", jump_req_valid, 1'b0);
      result.compare("acquisition command valid", acq_cmd_valid, 1'b0);
      result.compare("record valid", rec_tvalid, 1'b0);
      result.compare("interrupt", irq, 1'b0);
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    int reset_cycles;
    result = new(test_name("mut_ctrl_reset"));
    void'(seed_random());

    for (trial = 0; trial < TRIALS; trial++) begin
      reset_cycles = $urandom_range(MAX_RESET_CYCLES, 1);
      @(negedge i_clk);
      i_rst_n = 1'b0;
      @(negedge i_clk);
      checking = 1'b1;
      repeat (reset_cycles) @(negedge i_clk);
      i_rst_n = 1'b1;
      repeat ($urandom_range(IDLE_CYCLES, 1)) @(negedge i_clk);
    end

    result.finish(TRIALS * 8);
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge i_clk);
    result.fail($sformatf("watchdog after %0d cycles", MAX_CYCLES));
    result.finish(0);
  end

endmodule
