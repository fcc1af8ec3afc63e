// ============================================================================
// tb_top.sv
// Top-level testbench of glj_top against the reference model
// ============================================================================

`timescale 1ns / 1ps

module tb_top #(
    parameter int NUM_CHANNELS = 32,
    parameter bit ACQ_EN = 1'b1,
    parameter bit FLL_EN = 1'b1
);

  import glj_model_pkg::*;
  import glj_top_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.302ns;
  localparam int unsigned DEFAULT_BUDGET = 3_000_000;

  logic clk;
  int unsigned assertion_failures;
  string first_assertion;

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

  // Streams without these sidebands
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
  // Test run
  // ==========================================================================

  function automatic void assertion_failed(string text);
    assertion_failures++;
    if (assertion_failures == 1) first_assertion = text;
    if (assertion_failures <= 20) $display("assertion: %s at %0t", text, $time);
  endfunction

  initial begin
    string test;
    string name;
    int unsigned seed;
    int unsigned budget;
    glj_model model;
    glj_top_env env;
    glj_top_acq_tests tests;
    string reason;

    if (!$value$plusargs("test=%s", test)) test = "one_channel";
    if (!$value$plusargs("testname=%s", name)) name = test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", budget)) budget = DEFAULT_BUDGET;
    void'($urandom(seed));
    assertion_failures = 0;
    first_assertion = "";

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
    tests = new(env);

    fork
      env.run();
      begin
        repeat (budget) @(posedge clk);
        $display("FAIL %s: watchdog after %0d clocks, seed %0d", name, budget, seed);
        $finish;
      end
    join_none

    env.reset(8);
    tests.run(test);

    // Result
    reason = "";
    if (env.sb.errors > 0) reason = env.sb.first_error;
    else if (env.apb_errors > 0) reason = env.first_apb_error;
    else if (assertion_failures > 0) reason = first_assertion;
    else if (tests.errors.size() > 0) reason = tests.errors[0];
    $display("%s: %0d clocks, %0d samples, %0d records (%0d track, %0d events), %0d gain words",
             name, env.cycles, env.accepted, env.rec_count, env.sb.track_matched,
             env.sb.events_matched, env.gain_count);
    $display("%s: worst frequency %0.1f, code phase %0.6f chip, magnitude %0.2f, gain %0.2f", name,
             env.sb.worst_freq / REC_FREQ_SCALE, env.sb.worst_phase, env.sb.worst_mag,
             env.sb.worst_gain);
    if (model.close_calls() > 0) begin
      foreach (model.chan[ch]) begin
        foreach (model.chan[ch].close_call_log[k]) begin
          $display("%s: decision near a threshold, %s", name, model.chan[ch].close_call_log[k]);
        end
      end
    end
    if (reason == "") $display("PASS %s", name);
    else
      $display(
          "FAIL %s: %s (%0d scoreboard, %0d APB, %0d assertion errors)",
          name,
          reason,
          env.sb.errors,
          env.apb_errors,
          assertion_failures
      );
    $finish;
  end

  // ==========================================================================
  // Port assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Nothing is transferred in reset
  assert property (@(posedge clk) !bus.i_rst_n |-> !sample_if.tready && !bus.pready
                   && !gain_if.tvalid && !rec_if.tvalid)
  else assertion_failed("transfer possible in reset");

  // Samples are never refused outside reset
  assert property (@(posedge clk) bus.i_rst_n |-> sample_if.tready)
  else assertion_failed("s_axis_sample_tready low outside reset");

  // Presented words are held until accepted
  assert property (@(posedge clk) disable iff (!bus.i_rst_n)
                   gain_if.tvalid && !gain_if.tready |=> gain_if.tvalid
                   && $stable(
      gain_if.tdata
  ) && $stable(
      gain_if.tuser
  ))
  else assertion_failed("gain word changed before it was accepted");

  assert property (@(posedge clk) disable iff (!bus.i_rst_n)
                   rec_if.tvalid && !rec_if.tready |=> rec_if.tvalid
                   && $stable(
      rec_if.tdata
  ) && $stable(
      rec_if.tlast
  ))
  else assertion_failed("record word changed before it was accepted");

  // At most one wait state
  assert property (@(posedge clk) disable iff (!bus.i_rst_n)
                   bus.psel && bus.penable && !bus.pready |=> bus.pready)
  else assertion_failed("APB access with more than one wait state");

  // Known values on every handshake
  assert property (@(posedge clk) disable iff (!bus.i_rst_n) !$isunknown(
      {sample_if.tready, gain_if.tvalid, rec_if.tvalid, bus.pready, bus.o_irq}
  ))
  else assertion_failed("unknown handshake or interrupt");

  assert property (@(posedge clk) disable iff (!bus.i_rst_n)
                   bus.psel && bus.penable && bus.pready |-> !$isunknown(
      {bus.prdata, bus.pslverr}
  ))
  else assertion_failed("unknown APB response");
`endif

endmodule
