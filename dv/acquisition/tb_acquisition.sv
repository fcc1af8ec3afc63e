// ============================================================================
// tb_acquisition.sv
// Blind acquisition trials on glj_top
// ============================================================================

`timescale 1ns / 1ps

module tb_acquisition #(
    parameter int NUM_CHANNELS = 32,
    parameter bit ACQ_EN = 1'b1,
    parameter bit FLL_EN = 1'b1
);

  import glj_model_pkg::*;
  import glj_top_tb_pkg::*;
  import glj_acquisition_pkg::*;

  localparam realtime HALF_PERIOD = 1.302ns;
  localparam int unsigned DEFAULT_BUDGET = 20_000_000;

  logic clk;

  glj_top_if bus (.i_clk(clk));

  glj_axis_if #(
      .DATA_WIDTH(32),
      .USER_WIDTH(5),
      .TB_SOURCE (1'b1)
  ) sample_if (
      .i_clk  (clk),
      .i_rst_n(bus.i_rst_n)
  );

  glj_axis_if #(
      .DATA_WIDTH(32),
      .USER_WIDTH(5),
      .TB_SOURCE (1'b0)
  ) gain_if (
      .i_clk  (clk),
      .i_rst_n(bus.i_rst_n)
  );

  glj_axis_if #(
      .DATA_WIDTH(128),
      .USER_WIDTH(1),
      .TB_SOURCE (1'b0)
  ) rec_if (
      .i_clk  (clk),
      .i_rst_n(bus.i_rst_n)
  );

  assign gain_if.tlast = 1'b1;
  assign rec_if.tuser  = 1'b0;

  // ==========================================================================
  // Clock and design
  // ==========================================================================

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  glj_top #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ACQ_EN(ACQ_EN),
      .FLL_EN(FLL_EN)
  ) dut (
      .i_clk(clk),
      .i_rst_n(bus.i_rst_n),
      .s_axis_sample_tvalid(sample_if.tvalid),
      .s_axis_sample_tready(sample_if.tready),
      .s_axis_sample_tdata(sample_if.tdata),
      .s_axis_sample_tuser(sample_if.tuser),
      .m_axis_gain_tvalid(gain_if.tvalid),
      .m_axis_gain_tready(gain_if.tready),
      .m_axis_gain_tdata(gain_if.tdata),
      .m_axis_gain_tuser(gain_if.tuser),
      .m_axis_rec_tvalid(rec_if.tvalid),
      .m_axis_rec_tready(rec_if.tready),
      .m_axis_rec_tdata(rec_if.tdata),
      .m_axis_rec_tlast(rec_if.tlast),
      .paddr(bus.paddr),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .pwdata(bus.pwdata),
      .pstrb(bus.pstrb),
      .pprot(bus.pprot),
      .prdata(bus.prdata),
      .pready(bus.pready),
      .pslverr(bus.pslverr),
      .o_irq(bus.o_irq)
  );

  // ==========================================================================
  // Run
  // ==========================================================================

  // The model has no acquisition, so it sees the samples and the register
  // writes but none of its records or PSLVERR predictions are checked here.
  initial begin
    string test;
    string name;
    string log_path;
    int unsigned seed;
    int unsigned budget;
    glj_model model;
    glj_top_env env;
    glj_acq_trials trials;

    if (!$value$plusargs("test=%s", test)) test = "signal";
    if (!$value$plusargs("testname=%s", name)) name = test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", budget)) budget = DEFAULT_BUDGET;
    if (!$value$plusargs("log=%s", log_path)) log_path = {name, ".log"};
    void'($urandom(seed));

    bus.i_rst_n = 1'b0;
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite = 1'b0;
    bus.paddr = '0;
    bus.pwdata = '0;
    bus.pstrb = '0;
    bus.pprot = '0;

    model = new(NUM_CHANNELS, ACQ_EN, FLL_EN);
    env = new(bus, sample_if, gain_if, rec_if, model, seed);
    env.sb.print_limit = 0;
    trials = new(env, seed);

    fork
      env.run();
      begin
        repeat (budget) @(posedge clk);
        $display("FAIL %s: watchdog after %0d clocks, seed %0d, %0d trials done", name, budget,
                 seed, trials.trials_done);
        $finish;
      end
    join_none

    env.reset(8);
    trials.run_acquisition(test, log_path);

    // Result
    $display("%s: %0d clocks, %0d samples, %0d trials, %0d acquired, %0d detections", name,
             env.cycles, env.accepted, trials.trials_done, trials.acquired, trials.detections);
    if (trials.errors.size() == 0) $display("PASS %s", name);
    else $display("FAIL %s: seed %0d, %s", name, seed, trials.errors[0]);
    $finish;
  end

endmodule
