// ============================================================================
// tb_accuracy.sv
// Accuracy runs of glj_top against truth and the model
// ============================================================================

`timescale 1ns / 1ps

module tb_accuracy #(
    parameter int NUM_CHANNELS = 32,
    parameter bit ACQ_EN = 1'b1,
    parameter bit FLL_EN = 1'b1
);

  import glj_model_pkg::*;
  import glj_top_tb_pkg::*;
  import glj_accuracy_pkg::*;

  localparam int unsigned DEFAULT_BUDGET = 20_000_000;

  glj_top_if bench ();

  glj_top_dut #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ACQ_EN(ACQ_EN),
      .FLL_EN(FLL_EN)
  ) dut (
      .bench(bench)
  );

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    glj_top_env env;
    glj_acc_capture capture;
    glj_acc_tests tests;
    string reason;

    env = new(bench, NUM_CHANNELS, ACQ_EN, FLL_EN, "uc1", DEFAULT_BUDGET);
    capture = new(bench.rec_if, env.model);
    tests = new(env, capture, env.seed);

    // The capture runs after the clocked process on every edge
    env.launch();
    fork
      capture.run();
    join_none
    env.reset(env.RESET_CLOCKS);
    tests.run_accuracy(env.test, env.log_path);

    // Result
    reason = env.failure();
    if (reason == "" && tests.errors.size() > 0) reason = tests.errors[0];
    $display(
        "%s: %0d clocks, %0d samples, %0d track records, %0d trials done, %0d lost, %0d timed out",
        env.name, env.cycles, env.accepted, env.sb.track_matched, tests.completed,
        tests.lost_trials, tests.timeouts);
    $display("%s: worst against the model: frequency %0.2f NCO units, code phase %0.6f chip",
             env.name, env.sb.worst_freq / REC_FREQ_SCALE, env.sb.worst_phase);
    env.report_close_calls();
    env.report(reason);
    $finish;
  end

endmodule
