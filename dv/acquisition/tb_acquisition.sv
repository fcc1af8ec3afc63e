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

  import glj_top_tb_pkg::*;
  import glj_acquisition_pkg::*;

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

  // The model has no acquisition, so it sees the samples and the register
  // writes but none of its records or PSLVERR predictions are checked here.
  initial begin
    glj_top_env env;
    glj_acq_trials trials;
    string reason;

    env = new(bench, NUM_CHANNELS, ACQ_EN, FLL_EN, "signal", DEFAULT_BUDGET);
    env.sb.print_limit = 0;
    trials = new(env, env.seed);
    env.start();
    trials.run_acquisition(env.test, env.log_path);

    // Result
    reason = env.protocol_failure();
    if (trials.errors.size() > 0) reason = $sformatf("seed %0d, %s", env.seed, trials.errors[0]);
    $display("%s: %0d clocks, %0d samples, %0d trials, %0d acquired, %0d detections", env.name,
             env.cycles, env.accepted, trials.trials_done, trials.acquired, trials.detections);
    if (reason == "") $display("PASS %s", env.name);
    else $display("FAIL %s: %s", env.name, reason);
    $finish;
  end

endmodule
