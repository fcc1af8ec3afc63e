// ============================================================================
// tb_jump.sv
// Jump engine against the software polynomial power
// ============================================================================

module tb_jump;

  import glj_pkg::*;
  import glj_pngen_pkg::*;
  import glj_tb_pkg::*;
  import glj_pngen_tb_pkg::*;

  localparam int RANDOM_JUMPS = 400;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MIN_CHECKS = 4 * RANDOM_JUMPS;
  localparam int STEP_CHECK_CHIPS = 2000;
  localparam int LAST_CHIP = (1 << CHIP_BITS) - 2;

  // Primitive polynomials, x^2 + x + 1 and x^25 + x^3 + 1
  localparam poly_t POLY_DEGREE_2 = 25'h3;
  localparam poly_t POLY_DEGREE_25 = 25'h9;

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
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  class JumpCase;
    glj_jump_req_t request;
    string         label;

    function new(string label, int unsigned degree, poly_t poly_i, poly_t poly_q, poly_t seed_i,
                 poly_t seed_q, int unsigned chip);
      this.label     = label;
      request.ch     = CH_W'($urandom());
      request.gen    = GEN_W'($urandom());
      request.degree = DEGREE_W'(degree);
      request.poly_i = poly_i;
      request.poly_q = poly_q;
      request.seed_i = seed_i;
      request.seed_q = seed_q;
      request.chip   = CHIP_W'(chip);
    endfunction

    static function JumpCase random_case();
      CodeConfig config_item;
      JumpCase jump;
      int unsigned chip;
      config_item = new();
      config_item.pick();
      case ($urandom_range(
          3
      ))
        0:       chip = config_item.start_chip;
        1:       chip = $urandom_range(LAST_CHIP + 1);
        2:       chip = $urandom_range(STEP_CHECK_CHIPS);
        default: chip = LAST_CHIP + 1 - $urandom_range(2);
      endcase
      jump = new(
          "random",
          config_item.degree,
          config_item.poly_i,
          config_item.poly_q,
          config_item.seed_i,
          config_item.seed_q,
          chip
      );
      return jump;
    endfunction
  endclass

  function automatic JumpCase make_case(string label, int unsigned degree, poly_t poly_i,
                                        poly_t poly_q, poly_t seed_i, poly_t seed_q,
                                        int unsigned chip);
    JumpCase jump;
    jump = new(label, degree, poly_i, poly_q, seed_i, seed_q, chip);
    return jump;
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================

  TestResult   result;
  JumpCase     cases       [$];
  int unsigned max_latency;

  task automatic run_case(JumpCase jump, bit print_latency);
    int unsigned latency;
    int unsigned degree;
    poly_t expect_i;
    poly_t expect_q;

    degree   = jump.request.degree;
    expect_i = chip_state(jump.request.seed_i, jump.request.chip, jump.request.poly_i, degree);
    expect_q = chip_state(jump.request.seed_q, jump.request.chip, jump.request.poly_q, degree);
    if (jump.request.chip <= CHIP_W'(STEP_CHECK_CHIPS)) begin
      result.check(expect_i == chip_state_stepped(
                   jump.request.seed_i, jump.request.chip, jump.request.poly_i, degree), $sformatf(
                   "model self-check failed for chip %0d", jump.request.chip));
    end

    @(negedge clk);
    req_valid <= 1'b1;
    req <= jump.request;
    @(negedge clk);
    req_valid <= 1'b0;
    req <= glj_jump_req_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    result.check(busy && !req_ready, "engine not busy after accepting a request");

    latency = 1;
    while (!rsp_valid) begin
      @(negedge clk);
      latency++;
      if (latency > 2 * JUMP_MAX_CYCLES) begin
        break;
      end
    end
    if (latency > max_latency) begin
      max_latency = latency;
    end

    result.check(latency < JUMP_MAX_CYCLES, $sformatf(
                 "%s jump took %0d cycles (degree %0d chip %0d)",
                 jump.label,
                 latency,
                 degree,
                 jump.request.chip
                 ));
    result.check((rsp.state_i == expect_i) && (rsp.state_q == expect_q), $sformatf(
                 "%s jump degree %0d chip %0d: states %h %h, expected %h %h",
                 jump.label,
                 degree,
                 jump.request.chip,
                 rsp.state_i,
                 rsp.state_q,
                 expect_i,
                 expect_q
                 ));
    result.check((rsp.ch == jump.request.ch) && (rsp.gen == jump.request.gen), $sformatf(
                 "%s jump returned ch %0d gen %0d, expected ch %0d gen %0d",
                 jump.label,
                 rsp.ch,
                 rsp.gen,
                 jump.request.ch,
                 jump.request.gen
                 ));
    result.check(req_ready && !busy, "engine not idle with its response");
    if (print_latency) begin
      $display("jump latency %0d cycles: %s", latency, jump.label);
    end

    @(negedge clk);
    result.check(!rsp_valid, "response valid for more than one cycle");
  endtask

  // A second request is held while the engine is busy and served after it
  task automatic run_pair();
    JumpCase first;
    JumpCase second;
    int unsigned waited;
    first  = JumpCase::random_case();
    second = JumpCase::random_case();

    @(negedge clk);
    req_valid <= 1'b1;
    req <= first.request;
    @(negedge clk);
    req <= second.request;
    waited = 0;
    while (!rsp_valid) begin
      @(negedge clk);
      waited++;
      result.check(req_valid && (req == second.request), "held request changed");
      if (waited > 2 * JUMP_MAX_CYCLES) begin
        break;
      end
    end
    result.check(rsp.gen == first.request.gen && rsp.ch == first.request.ch,
                 "first of two requests answered out of order");
    result.check(
        rsp.state_i == chip_state(
        first.request.seed_i, first.request.chip, first.request.poly_i, first.request.degree),
        "first of two requests answered wrongly");

    // Ready with the response, so the held request goes in on this edge
    @(negedge clk);
    req_valid <= 1'b0;
    result.check(busy, "held request not accepted after the response");
    waited = 0;
    while (!rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 2 * JUMP_MAX_CYCLES) begin
        break;
      end
    end
    result.check(
        rsp.state_q == chip_state(
        second.request.seed_q, second.request.chip, second.request.poly_q, second.request.degree
        ) && (rsp.gen == second.request.gen), "second of two requests answered wrongly");
    @(negedge clk);
  endtask

  initial begin
    JumpCase jump;
    result = new(test_name("jump"));
    void'(seed_random());
    max_latency = 0;

    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    result.check(req_ready && !busy && !rsp_valid, "engine not idle after reset");

    // Chips 0, 1, P-1 of the m-sequence and the largest legal chip
    cases.push_back(make_case("degree 2 chip 0", 2, POLY_DEGREE_2, 25'h1, 25'h1, 25'h2, 0));
    cases.push_back(make_case("degree 2 chip 1", 2, POLY_DEGREE_2, 25'h1, 25'h1, 25'h2, 1));
    cases.push_back(make_case(
                    "degree 2 chip P-1", 2, POLY_DEGREE_2, 25'h1, 25'h1, 25'h2, (1 << 2) - 2));
    cases.push_back(make_case(
                    "degree 2 chip 2^25-2", 2, POLY_DEGREE_2, 25'h1, 25'h3, 25'h2, LAST_CHIP));
    cases.push_back(make_case(
                    "degree 25 chip 0", 25, POLY_DEGREE_25, 25'h1234567, 25'h1, 25'h1ffffff, 0));
    cases.push_back(make_case(
                    "degree 25 chip 1", 25, POLY_DEGREE_25, 25'h1234567, 25'h1, 25'h1ffffff, 1));
    cases.push_back(make_case(
                    "degree 25 chip P-1, P 5000000",
                    25,
                    POLY_DEGREE_25,
                    25'h1234567,
                    25'h1,
                    25'h1ffffff,
                    4999999
                    ));
    cases.push_back(
        make_case(
        "degree 25 chip 2^25-2", 25, POLY_DEGREE_25, 25'h0, 25'h1000000, 25'h0abcdef, LAST_CHIP));
    foreach (cases[index]) run_case(cases[index], 1'b1);

    // Chip P-1 of the m-sequence steps back to the seed
    jump = make_case("degree 25 chip P", 25, POLY_DEGREE_25, POLY_DEGREE_25, 25'h1, 25'h0abcdef,
                     LAST_CHIP + 1);
    run_case(jump, 1'b1);
    result.check((rsp.state_i == 25'h1) && (rsp.state_q == 25'h0abcdef),
                 "x^(2^25-1) is not one for a primitive polynomial");

    run_pair();

    repeat (RANDOM_JUMPS) begin
      jump = JumpCase::random_case();
      run_case(jump, 1'b0);
    end

    $display("longest jump %0d cycles", max_latency);
    result.finish(MIN_CHECKS);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("jump"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
