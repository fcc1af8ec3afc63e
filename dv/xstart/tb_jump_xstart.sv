// ============================================================================
// tb_jump_xstart.sv
// glj_jump from unknown flops, handshake after reset
// ============================================================================

`timescale 1ns / 1ps

module tb_jump_xstart;

  import glj_pkg::*;

  localparam real CLOCK_HALF_NS = 1.302;
  localparam int RESET_CYCLES = 4;
  localparam int RESPONSE_CYCLES = 64;
  localparam int MAX_JUMPS = 8;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int LAST_CHIP = (1 << CHIP_W) - 2;
  localparam logic [LFSR_W-1:0] POLY_DEGREE_2 = 25'h3;
  localparam logic [LFSR_W-1:0] POLY_DEGREE_25 = 25'h9;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic          clk;
  logic          rst_n;
  logic          req_valid;
  logic          req_ready;
  glj_jump_req_t req;
  logic          rsp_valid;
  glj_jump_rsp_t rsp;
  logic          busy;

  glj_jump u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req      (req),
      .o_rsp_valid(rsp_valid),
      .o_rsp      (rsp),
      .o_busy     (busy)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_NS) clk = ~clk;
  end

  // ==========================================================================
  // Model
  // ==========================================================================

  function automatic logic [LFSR_W-1:0] lfsr_step(logic [LFSR_W-1:0] state, logic [LFSR_W-1:0] poly,
                                                  int degree);
    logic [LFSR_W-1:0] mask;
    mask = LFSR_W'((64'(1) << degree) - 1);
    return ((state << 1) & mask) ^ (state[degree-1] ? poly : '0);
  endfunction

  function automatic logic [LFSR_W-1:0] mul_mod(logic [LFSR_W-1:0] a, logic [LFSR_W-1:0] b,
                                                logic [LFSR_W-1:0] poly, int degree);
    logic [LFSR_W-1:0] product;
    product = '0;
    for (int bit_pos = degree - 1; bit_pos >= 0; bit_pos--) begin
      product = lfsr_step(product, poly, degree);
      if (b[bit_pos]) product = product ^ a;
    end
    return product;
  endfunction

  function automatic logic [LFSR_W-1:0] chip_state(logic [LFSR_W-1:0] seed, int chip,
                                                   logic [LFSR_W-1:0] poly, int degree);
    logic [LFSR_W-1:0] power;
    power = LFSR_W'(1);
    for (int bit_pos = CHIP_W - 1; bit_pos >= 0; bit_pos--) begin
      power = mul_mod(power, power, poly, degree);
      if (chip[bit_pos]) power = lfsr_step(power, poly, degree);
    end
    return mul_mod(seed, power, poly, degree);
  endfunction

  // ==========================================================================
  // Result
  // ==========================================================================

  string       test_name;
  int unsigned errors;
  string       first_error;
  int unsigned checked_cycles;
  logic        checking;
  logic        in_reset_check;

  task automatic report(string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  function automatic bit known(logic value);
    return (value === 1'b0) || (value === 1'b1);
  endfunction

  // ==========================================================================
  // Handshake and responses on every clock
  // ==========================================================================

  glj_jump_rsp_t expected[MAX_JUMPS];
  int unsigned jumps_sent;
  int unsigned jumps_seen;
  glj_jump_rsp_t want;

  // Checked in the middle of each clock, when the outputs have settled.
  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      if (!known(req_ready)) report("o_req_ready unknown");
      if (!known(busy)) report("o_busy unknown");
      if (!known(rsp_valid)) report("o_rsp_valid unknown");
      if (rsp_valid === 1'b1) begin
        want = expected[jumps_seen];
        if (jumps_seen >= jumps_sent) begin
          report("response without a request");
        end else if (rsp !== want) begin
          report($sformatf("response %0d is %h, expected %h", jumps_seen, rsp, want));
        end
        jumps_seen++;
      end
    end
    if (in_reset_check) begin
      if (req_ready !== 1'b1) report("o_req_ready not high in reset");
      if (busy !== 1'b0) report("o_busy not low in reset");
      if (rsp_valid !== 1'b0) report("o_rsp_valid not low in reset");
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Presents the request from a negative edge until the engine is ready,
  // so that a request sent while a jump runs is held.
  task automatic jump(int degree, logic [LFSR_W-1:0] poly, logic [LFSR_W-1:0] seed_i,
                      logic [LFSR_W-1:0] seed_q, int chip);
    req.ch = CH_W'(jumps_sent + 3);
    req.gen = GEN_W'(jumps_sent + 1);
    req.degree = DEGREE_W'(degree);
    req.poly_i = poly;
    req.poly_q = poly;
    req.seed_i = seed_i;
    req.seed_q = seed_q;
    req.chip = CHIP_W'(chip);

    expected[jumps_sent] = {
      req.ch,
      req.gen,
      chip_state(seed_i, chip, poly, degree),
      chip_state(seed_q, chip, poly, degree)
    };
    jumps_sent++;
    req_valid = 1'b1;
    while (req_ready !== 1'b1) @(negedge clk);
    @(negedge clk);
    req_valid = 1'b0;
    req       = '0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("testname=%s", test_name)) begin
      test_name = "jump_xstart";
    end
    errors         = 0;
    first_error    = "";
    checked_cycles = 0;
    checking       = 1'b0;
    in_reset_check = 1'b0;
    jumps_sent     = 0;
    jumps_seen     = 0;

    // Inputs are known from time zero, every flop starts unknown.
    rst_n          = 1'b0;
    req_valid      = 1'b0;
    req            = '0;

    @(negedge clk);
    in_reset_check = 1'b1;
    repeat (RESET_CYCLES - 1) @(negedge clk);
    in_reset_check = 1'b0;
    rst_n    = 1'b1;
    checking = 1'b1;
    repeat (2) @(negedge clk);

    // Back to back, so each waits while the one before runs
    jump(2, POLY_DEGREE_2, 25'h1, 25'h2, 0);
    jump(2, POLY_DEGREE_2, 25'h1, 25'h3, LAST_CHIP);
    jump(25, POLY_DEGREE_25, 25'h1234567, 25'h1ffffff, 1);
    jump(25, POLY_DEGREE_25, 25'h0000001, 25'h0abcdef, LAST_CHIP);
    jump(2, POLY_DEGREE_2, 25'h2, 25'h1, 1);

    // Last response, then idle clocks
    repeat (RESPONSE_CYCLES) @(negedge clk);
    checking = 1'b0;
    if (jumps_seen != jumps_sent) begin
      report($sformatf("%0d responses to %0d requests", jumps_seen, jumps_sent));
    end
    if (errors != 0) begin
      $display("FAIL %s: %0d errors in %0d clocks, first: %s", test_name, errors, checked_cycles,
               first_error);
    end else begin
      $display("%0d jumps in %0d clocks", jumps_seen, checked_cycles);
      $display("PASS %s", test_name);
    end
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles, %0d errors, first: %s", test_name,
             WATCHDOG_CYCLES, errors, first_error);
    $finish;
  end

endmodule
