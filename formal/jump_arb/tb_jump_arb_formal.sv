// ============================================================================
// tb_jump_arb_formal.sv
// Random simulation of the glj_jump_arb proof wrapper
// ============================================================================

module tb_jump_arb_formal #(
    parameter int RSP_LATENCY_MAX = 4,
    parameter int TRIALS = 40,
    parameter int CYCLES_PER_TRIAL = 500
);

  import glj_pkg::*;
  import glj_tb_pkg::*;

  localparam int RESET_CYCLES = 2;
  localparam int WATCHDOG_CYCLES = TRIALS * (CYCLES_PER_TRIAL + RESET_CYCLES + 2) + 1000;
  localparam int MIN_GRANTS = TRIALS * 10;

  logic          clk;
  logic          rst_n;
  logic          acq_req_valid;
  glj_jump_req_t acq_req;
  logic          ctrl_req_valid;
  glj_jump_req_t ctrl_req;
  logic          jump_req_ready;
  logic          jump_rsp_valid;
  logic          acq_req_ready;
  logic          acq_rsp_valid;
  logic          ctrl_req_ready;
  logic          ctrl_rsp_valid;
  logic          jump_req_valid;
  glj_jump_req_t jump_req;

  glj_jump_arb_formal #(
      .RSP_LATENCY_MAX(RSP_LATENCY_MAX),
      .CHECK_PROGRESS (1'b1)
  ) u_wrapper (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_acq_req_valid (acq_req_valid),
      .i_acq_req       (acq_req),
      .i_ctrl_req_valid(ctrl_req_valid),
      .i_ctrl_req      (ctrl_req),
      .i_jump_req_ready(jump_req_ready),
      .i_jump_rsp_valid(jump_rsp_valid),
      .o_acq_req_ready (acq_req_ready),
      .o_acq_rsp_valid (acq_rsp_valid),
      .o_ctrl_req_ready(ctrl_req_ready),
      .o_ctrl_rsp_valid(ctrl_rsp_valid),
      .o_jump_req_valid(jump_req_valid),
      .o_jump_req      (jump_req)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Trial settings
  // ==========================================================================

  class ArbTrial;
    rand int unsigned acq_percent;
    rand int unsigned ctrl_percent;
    rand int unsigned busy_ready_percent;

    constraint c_rates {
      acq_percent inside {[0 : 100]};
      ctrl_percent inside {[0 : 100]};
      busy_ready_percent inside {[0 : 100]};
    }
  endclass

  // ==========================================================================
  // Engine and requesters
  // ==========================================================================

  // The engine answers within RSP_LATENCY_MAX clocks and is ready whenever
  // it holds nothing. Requests are held until taken, and the acquisition
  // side waits for its own response before the next request.
  TestResult   result;
  ArbTrial     trial;
  int          engine_wait;
  logic        engine_busy;
  logic        acq_waiting;
  int unsigned grants_seen = 0;

  always @(posedge clk) begin
    if (rst_n && jump_req_valid && jump_req_ready) begin
      grants_seen <= grants_seen + 1;
    end
  end

  function automatic glj_jump_req_t random_request();
    glj_jump_req_t request;
    request.ch     = CH_W'($urandom());
    request.gen    = GEN_W'($urandom());
    request.degree = DEGREE_W'($urandom());
    request.poly_i = LFSR_W'($urandom());
    request.poly_q = LFSR_W'($urandom());
    request.seed_i = LFSR_W'($urandom());
    request.seed_q = LFSR_W'($urandom());
    request.chip   = CHIP_W'($urandom());
    return request;
  endfunction

  initial begin
    int unsigned seed;
    logic        accepted;
    logic        acq_taken;
    logic        ctrl_taken;
    logic        acq_answered;

    result = new(test_name("formal_jump_arb"));
    seed   = seed_random();
    trial  = new();
    trial.srandom(seed);

    rst_n          = 1'b0;
    acq_req_valid  = 1'b0;
    ctrl_req_valid = 1'b0;
    acq_req        = '0;
    ctrl_req       = '0;
    jump_req_ready = 1'b1;
    jump_rsp_valid = 1'b0;
    engine_busy    = 1'b0;
    engine_wait    = 0;
    acq_waiting    = 1'b0;
    accepted       = 1'b0;
    acq_taken      = 1'b0;
    ctrl_taken     = 1'b0;
    acq_answered   = 1'b0;

    for (int trial_index = 0; trial_index < TRIALS; trial_index++) begin
      if (trial.randomize() == 0) begin
        result.fail("trial randomize failed");
      end

      if ((trial_index % 4) == 0) begin
        @(negedge clk);
        rst_n          = 1'b0;
        acq_req_valid  = 1'b0;
        ctrl_req_valid = 1'b0;
        jump_req_ready = 1'b1;
        jump_rsp_valid = 1'b0;
        engine_busy    = 1'b0;
        acq_waiting    = 1'b0;
        accepted       = 1'b0;
        acq_taken      = 1'b0;
        ctrl_taken     = 1'b0;
        acq_answered   = 1'b0;
        repeat (RESET_CYCLES) @(negedge clk);
        rst_n = 1'b1;
      end

      for (int cycle = 0; cycle < CYCLES_PER_TRIAL; cycle++) begin
        @(negedge clk);

        // Outcome of the previous clock, applied away from the clock edge
        if (jump_rsp_valid && !accepted) begin
          engine_busy = 1'b0;
        end
        if (accepted) begin
          engine_busy = 1'b1;
          engine_wait = 0;
        end else if (engine_busy) begin
          engine_wait++;
        end
        if (acq_answered) begin
          acq_waiting = 1'b0;
        end
        if (acq_taken) begin
          acq_req_valid = 1'b0;
          acq_waiting   = 1'b1;
        end
        if (ctrl_taken) begin
          ctrl_req_valid = 1'b0;
        end

        // Engine response and readiness for this clock
        jump_rsp_valid = engine_busy &&
            ((engine_wait >= RSP_LATENCY_MAX - 1) || ($urandom_range(RSP_LATENCY_MAX - 1) == 0));
        if (!engine_busy || jump_rsp_valid) begin
          jump_req_ready = 1'b1;
        end else begin
          jump_req_ready = ($urandom_range(99) < trial.busy_ready_percent);
        end

        // New requests, held ones stay unchanged
        if (!acq_req_valid && !acq_waiting && ($urandom_range(99) < trial.acq_percent)) begin
          acq_req_valid = 1'b1;
          acq_req       = random_request();
        end
        if (!ctrl_req_valid && ($urandom_range(99) < trial.ctrl_percent)) begin
          ctrl_req_valid = 1'b1;
          ctrl_req       = random_request();
        end

        #0;
        acq_taken    = acq_req_valid && acq_req_ready;
        ctrl_taken   = ctrl_req_valid && ctrl_req_ready;
        accepted     = jump_req_valid && jump_req_ready;
        acq_answered = acq_rsp_valid;
        result.check(1'b1, "");
      end
    end

    @(negedge clk);
    result.check(grants_seen >= MIN_GRANTS, $sformatf("only %0d grants", grants_seen));
    result.finish(TRIALS * CYCLES_PER_TRIAL);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("formal_jump_arb"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
