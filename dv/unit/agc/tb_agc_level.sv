// ============================================================================
// tb_agc_level.sv
// Level accuracy of glj_agc_level over the input range
// ============================================================================

module tb_agc_level;

  import glj_pkg::*;
  import glj_agc_pkg::*;
  import glj_tb_pkg::*;

  localparam int TAG_W = 32;
  localparam int RANDOM_SUMS = 200000;
  localparam int OCTAVE_STEPS = 65536;
  localparam int MAX_SUM_LOG2 = POWER_SUM_W - 1;
  localparam int WATCHDOG_CYCLES = 2 * (RANDOM_SUMS + OCTAVE_STEPS + 1000) + 1000;

  // Rounding to 1/64 dB allows 0.5, the table and its interpolation a little more
  localparam real LEVEL_TOLERANCE = 0.52;
  localparam real DB_PER_LOG2 = 192.65919722494796;

  logic                           clk;
  logic                           rst_n;
  logic                           in_valid;
  logic        [ POWER_SUM_W-1:0] in_sum;
  logic        [BLOCK_LOG2_W-1:0] in_block_log2;
  logic        [       TAG_W-1:0] in_tag;
  logic                           out_valid;
  logic signed [      GAIN_W-1:0] out_level;
  logic        [       TAG_W-1:0] out_tag;

  glj_agc_level #(
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (in_valid),
      .i_sum       (in_sum),
      .i_block_log2(in_block_log2),
      .i_tag       (in_tag),
      .o_valid     (out_valid),
      .o_level     (out_level),
      .o_tag       (out_tag)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Model and checks
  // ==========================================================================

  typedef struct {
    logic [POWER_SUM_W-1:0]  sum;
    logic [BLOCK_LOG2_W-1:0] block_log2;
  } request_t;

  TestResult result;
  request_t requests[$];
  int unsigned sent;
  int unsigned received;
  int unsigned rounding_differences;
  real worst_error;
  logic [POWER_SUM_W-1:0] worst_sum;

  // Exact level of P_B = sum / 2^block_log2, a zero sum read as one
  function automatic real exact_level(logic [POWER_SUM_W-1:0] sum, int block_log2);
    real power;
    power = (sum == '0) ? 1.0 : real'(sum);
    return 640.0 * $log10(power) - DB_PER_LOG2 * real'(block_log2);
  endfunction

  function automatic int round_half_up(real value);
    return int'($floor(value + 0.5));
  endfunction

  always @(posedge clk) begin
    request_t request;
    real exact;
    real error;
    if (rst_n && out_valid) begin
      if (requests.size() == 0) begin
        result.fail("level without request");
      end else begin
        request = requests.pop_front();
        result.check(out_tag == TAG_W'(received), $sformatf(
                     "tag %0d, expected %0d", out_tag, received));
        exact = exact_level(request.sum, int'(request.block_log2));
        error = real'(out_level) - exact;
        if (error < 0.0) error = -error;
        if (error > worst_error) begin
          worst_error = error;
          worst_sum   = request.sum;
        end
        if (int'(out_level) != round_half_up(exact)) begin
          rounding_differences++;
        end
        result.check(error <= LEVEL_TOLERANCE, $sformatf(
                     "sum %0d L 2^%0d: level %0d, exact %.4f",
                     request.sum,
                     request.block_log2,
                     out_level,
                     exact
                     ));
      end
      received++;
    end
  end

  task automatic send(logic [POWER_SUM_W-1:0] sum, logic [BLOCK_LOG2_W-1:0] block_log2);
    request_t request;
    request.sum = sum;
    request.block_log2 = block_log2;
    requests.push_back(request);
    in_valid <= 1'b1;
    in_sum <= sum;
    in_block_log2 <= block_log2;
    in_tag <= TAG_W'(sent);
    sent++;
    @(posedge clk);
  endtask

  function automatic logic [BLOCK_LOG2_W-1:0] random_block_log2();
    return BLOCK_LOG2_W'($urandom_range(BLOCK_LOG2_MAX, BLOCK_LOG2_MIN));
  endfunction

  // ==========================================================================
  // Sweeps
  // ==========================================================================

  initial begin
    logic [POWER_SUM_W-1:0] sum;
    logic [POWER_SUM_W-1:0] base;
    logic [POWER_SUM_W-1:0] mask;
    int                     exponent;

    result = new(test_name("agc_level"));
    void'(seed_random());
    sent = 0;
    received = 0;
    rounding_differences = 0;
    worst_error = 0.0;
    worst_sum = '0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_sum = '0;
    in_block_log2 = BLOCK_LOG2_W'(BLOCK_LOG2_MIN);
    in_tag = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Zero, powers of two and their neighbours, every block length
    for (int block_log2 = BLOCK_LOG2_MIN; block_log2 <= BLOCK_LOG2_MAX; block_log2++) begin
      send('0, BLOCK_LOG2_W'(block_log2));
      for (int position = 0; position <= MAX_SUM_LOG2; position++) begin
        base = POWER_SUM_W'(1) << position;
        send(base, BLOCK_LOG2_W'(block_log2));
        send(base - 1'b1, BLOCK_LOG2_W'(block_log2));
        send(base + 1'b1, BLOCK_LOG2_W'(block_log2));
      end
    end

    // Log-uniform sums over the whole range
    for (int count = 0; count < RANDOM_SUMS; count++) begin
      exponent = $urandom_range(MAX_SUM_LOG2);
      mask = (POWER_SUM_W'(1) << exponent) - 1'b1;
      sum = (POWER_SUM_W'(1) << exponent) | (POWER_SUM_W'(random_word(POWER_SUM_W)) & mask);
      send(sum, random_block_log2());
    end

    // One octave in fine steps, where the table interpolation shows
    base = POWER_SUM_W'(1) << 30;
    for (int step = 0; step < OCTAVE_STEPS; step++) begin
      send(
          base + (base / POWER_SUM_W'(OCTAVE_STEPS)) * POWER_SUM_W'(step) +
               POWER_SUM_W'($urandom_range(
          1023)), random_block_log2());
    end

    in_valid <= 1'b0;
    repeat (LEVEL_LATENCY + 4) @(posedge clk);
    result.check(requests.size() == 0, $sformatf("%0d levels missing", requests.size()));
    $display("levels %0d, max |level - 640 log10(P_B)| %.4f (1/64 dB) at sum %0d", received,
             worst_error, worst_sum);
    $display("levels differing from the rounded exact value: %0d (%.3f %%)", rounding_differences,
             100.0 * real'(rounding_differences) / real'(received));
    result.finish(RANDOM_SUMS + OCTAVE_STEPS);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", result.name, WATCHDOG_CYCLES);
    $finish;
  end

endmodule
