// ============================================================================
// tb_mult.sv
// Random test of glj_mult against integer products
// ============================================================================

module tb_mult #(
    parameter int A_W = 16,
    parameter int B_W = 16,
    parameter bit SIGNED = 1'b1,
    parameter int TRIALS = 20,
    parameter int CYCLES_PER_TRIAL = 1000
);

  import glj_tb_pkg::*;

  localparam int P_W = A_W + B_W;
  localparam int LATENCY = 2;
  localparam int MODEL_MAX_WIDTH = 64;
  localparam int WATCHDOG_CYCLES = TRIALS * CYCLES_PER_TRIAL + 1000;
  localparam int MIN_CHECKS = TRIALS * (CYCLES_PER_TRIAL - LATENCY);

  logic           clk;
  logic [A_W-1:0] a;
  logic [B_W-1:0] b;
  logic [P_W-1:0] p;

  glj_mult #(
      .A_W   (A_W),
      .B_W   (B_W),
      .SIGNED(SIGNED)
  ) u_dut (
      .i_clk(clk),
      .i_a  (a),
      .i_b  (b),
      .o_p  (p)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Trial settings
  // ==========================================================================

  // Corner operands (zero, one, extremes) are mixed in at a per-trial rate.
  class MultTrial;
    rand int unsigned corner_percent;

    constraint c_corner {corner_percent inside {[0 : 60]};}
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================

  TestResult result;
  MultTrial  trial;
  word_t     expected[$];

  // Operand value as a mathematical integer
  function automatic longint operand_value(word_t raw, int width);
    longint value;
    value = longint'(raw);
    if (SIGNED && raw[width-1]) begin
      value = value - (longint'(1) << width);
    end
    return value;
  endfunction

  function automatic word_t operand(int width);
    word_t raw;
    if ($urandom_range(99) < trial.corner_percent) begin
      case ($urandom_range(
          4
      ))
        0: raw = '0;
        1: raw = word_t'(1);
        2: raw = (word_t'(1) << width) - 1'b1;
        3: raw = word_t'(1) << (width - 1);
        default: raw = (word_t'(1) << (width - 1)) - 1'b1;
      endcase
    end else begin
      raw = random_word(width);
    end
    return raw;
  endfunction

  // ==========================================================================
  // Stimulus and checking
  // ==========================================================================

  initial begin
    int unsigned seed;
    word_t       a_raw;
    word_t       b_raw;
    longint      product;
    word_t       product_mask;

    result = new(test_name("mult"));
    seed   = seed_random();
    trial  = new();
    trial.srandom(seed);
    product_mask = (word_t'(1) << P_W) - 1'b1;
    if (P_W > MODEL_MAX_WIDTH) begin
      result.fail($sformatf("product width %0d exceeds the %0d-bit model", P_W, MODEL_MAX_WIDTH));
    end

    a = '0;
    b = '0;

    for (int trial_index = 0; trial_index < TRIALS; trial_index++) begin
      if (!trial.randomize()) begin
        result.fail("trial randomize failed");
      end

      for (int cycle = 0; cycle < CYCLES_PER_TRIAL; cycle++) begin
        @(negedge clk);

        result.at(trial_index, cycle);
        if (expected.size() >= LATENCY) begin
          result.compare("product", word_t'(p), expected.pop_front());
        end

        a_raw = operand(A_W);
        b_raw = operand(B_W);
        a = A_W'(a_raw);
        b = B_W'(b_raw);
        product = operand_value(a_raw, A_W) * operand_value(b_raw, B_W);
        expected.push_back(word_t'(product) & product_mask);
      end
    end

    result.finish(MIN_CHECKS);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("mult"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
