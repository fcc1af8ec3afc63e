// ============================================================================
// glj_tb_pkg.sv
// Result reporting and random helpers for unit tests
// ============================================================================

package glj_tb_pkg;

  localparam int MAX_WORD_WIDTH = 1024;

  typedef logic [MAX_WORD_WIDTH-1:0] word_t;

  // ==========================================================================
  // Run setup
  // ==========================================================================

  function automatic string test_name(string default_name);
    string name;
    if (!$value$plusargs("testname=%s", name)) begin
      name = default_name;
    end
    return name;
  endfunction

  // Seeds $urandom for the calling process and returns the seed for classes.
  function automatic int unsigned seed_random();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    return seed;
  endfunction

  // A random word of the given width, upper bits zero
  function automatic word_t random_word(int width);
    word_t word;
    word = '0;
    for (int base = 0; base < width; base += 32) begin
      word[base+:32] = $urandom();
    end
    return word & ((word_t'(1) << width) - 1'b1);
  endfunction

  // ==========================================================================
  // Result
  // ==========================================================================

  class TestResult;
    string name;
    int unsigned checks;
    int unsigned errors;
    string first_error;
    int trial;
    int cycle;

    function new(string name);
      this.name = name;
      checks = 0;
      errors = 0;
      first_error = "";
      trial = 0;
      cycle = 0;
    endfunction

    function void at(int trial, int cycle);
      this.trial = trial;
      this.cycle = cycle;
    endfunction

    // The message is built only on a mismatch, to keep per-cycle checks cheap.
    function void compare(string what, word_t actual, word_t expected);
      if (actual == expected) begin
        checks++;
      end else begin
        check(1'b0, $sformatf(
              "trial %0d cycle %0d: %s is %0h, expected %0h", trial, cycle, what, actual, expected
              ));
      end
    endfunction

    function void check(bit ok, string message);
      checks++;
      if (!ok) begin
        if (errors == 0) begin
          first_error = message;
        end
        errors++;
        $display("ERROR %s", message);
      end
    endfunction

    function void fail(string message);
      check(1'b0, message);
    endfunction

    // Prints the one closing line and ends the run.
    function void finish(int unsigned min_checks);
      if (errors != 0) begin
        $display("FAIL %s: %0d errors, first: %s", name, errors, first_error);
      end else if (checks < min_checks) begin
        $display("FAIL %s: only %0d checks, expected at least %0d", name, checks, min_checks);
      end else begin
        $display("PASS %s", name);
      end
      $finish;
    endfunction
  endclass

endpackage
