// ============================================================================
// tb_fifo.sv
// Random test of glj_fifo against a queue model
// ============================================================================

module tb_fifo #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 8,
    parameter int TRIALS = 40,
    parameter int CYCLES_PER_TRIAL = 500
);

  import glj_tb_pkg::*;

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int RESET_CYCLES = 3;
  localparam int WATCHDOG_CYCLES = TRIALS * (CYCLES_PER_TRIAL + RESET_CYCLES) + 1000;
  localparam int MIN_CHECKS = TRIALS * CYCLES_PER_TRIAL;

  logic                   clk;
  logic                   rst_n;
  logic                   push;
  logic [      WIDTH-1:0] push_data;
  logic                   full;
  logic                   pop;
  logic [      WIDTH-1:0] pop_data;
  logic                   empty;
  logic [COUNT_WIDTH-1:0] count;

  glj_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (push),
      .i_push_data(push_data),
      .o_full     (full),
      .i_pop      (pop),
      .o_pop_data (pop_data),
      .o_empty    (empty),
      .o_count    (count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Trial settings
  // ==========================================================================

  // Unequal push and pop rates walk the FIFO to full and to empty.
  class FifoTrial;
    rand int unsigned push_percent;
    rand int unsigned pop_percent;

    constraint c_rates {
      push_percent inside {[0 : 100]};
      pop_percent inside {[0 : 100]};
      push_percent dist {
        0 :/ 1,
        [1 : 99] :/ 6,
        100 :/ 2
      };
      pop_percent dist {
        0 :/ 1,
        [1 : 99] :/ 6,
        100 :/ 2
      };
    }
  endclass

  // ==========================================================================
  // Stimulus and checking
  // ==========================================================================

  TestResult result;
  FifoTrial  trial;
  word_t     model  [$];

  initial begin
    int unsigned seed;

    result = new(test_name("fifo"));
    seed   = seed_random();
    trial  = new();
    trial.srandom(seed);

    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;

    for (int trial_index = 0; trial_index < TRIALS; trial_index++) begin
      if (!trial.randomize()) begin
        result.fail("trial randomize failed");
      end

      // Every other trial starts from reset, the rest keep the contents.
      if ((trial_index % 2) == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        push  = 1'b0;
        pop   = 1'b0;
        repeat (RESET_CYCLES) @(negedge clk);
        rst_n = 1'b1;
        model.delete();
      end

      for (int cycle = 0; cycle < CYCLES_PER_TRIAL; cycle++) begin
        @(negedge clk);

        result.at(trial_index, cycle);
        result.compare("count", word_t'(count), word_t'(model.size()));
        result.compare("empty", word_t'(empty), word_t'(model.size() == 0));
        result.compare("full", word_t'(full), word_t'(model.size() == DEPTH));
        if (model.size() != 0) begin
          result.compare("head", word_t'(pop_data), model[0]);
        end

        push = ($urandom_range(99) < trial.push_percent) && (model.size() < DEPTH);
        pop = ($urandom_range(99) < trial.pop_percent) && (model.size() != 0);
        push_data = WIDTH'(random_word(WIDTH));

        @(posedge clk);

        if (pop) begin
          void'(model.pop_front());
        end
        if (push) begin
          model.push_back(word_t'(push_data));
        end
      end
    end

    result.finish(MIN_CHECKS);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("fifo"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
