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

  localparam int unsigned DEFAULT_BUDGET = 3_000_000;

  glj_top_if bench ();

  glj_top_dut #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ACQ_EN(ACQ_EN),
      .FLL_EN(FLL_EN)
  ) dut (
      .bench(bench)
  );

  // ==========================================================================
  // Test run
  // ==========================================================================

  initial begin
    glj_top_env env;
    glj_top_clamp_tests tests;
    string reason;
    int unsigned clamped;

    env   = new(bench, NUM_CHANNELS, ACQ_EN, FLL_EN, "one_channel", DEFAULT_BUDGET);
    tests = new(env);
    env.start();
    tests.run(env.test);

    // Result
    reason = env.failure();
    if (reason == "" && tests.errors.size() > 0) reason = tests.errors[0];
    $display("%s: %0d clocks, %0d samples, %0d records (%0d track, %0d events), %0d gain words",
             env.name, env.cycles, env.accepted, env.rec_count, env.sb.track_matched,
             env.sb.events_matched, env.gain_count);
    $display("%s: worst frequency %0.1f, code phase %0.6f chip, magnitude %0.2f, gain %0.2f",
             env.name, env.sb.worst_freq / REC_FREQ_SCALE, env.sb.worst_phase, env.sb.worst_mag,
             env.sb.worst_gain);
    clamped = 0;
    foreach (env.sb.clamp_per_ch[ch]) clamped += env.sb.clamp_per_ch[ch];
    $display("%s: %0d events with the run clamp set, %0d with it not compared", env.name, clamped,
             env.sb.clamp_open);
    env.report_close_calls();
    env.report(reason);
    $finish;
  end

endmodule
