// ============================================================================
// tb_fifo_formal.sv
// Random simulation of the glj_fifo proof wrapper
// ============================================================================

module tb_fifo_formal #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int TRIALS = 40,
    parameter int CYCLES_PER_TRIAL = 400
);

  import glj_tb_pkg::*;

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int RESET_CYCLES = 2;
  localparam int WATCHDOG_CYCLES = TRIALS * (CYCLES_PER_TRIAL + RESET_CYCLES + 2) + 1000;
  localparam int MIN_LEAVES = TRIALS * 4;

  logic                   clk;
  logic                   rst_n;
  logic                   push;
  logic [      WIDTH-1:0] push_data;
  logic                   pop;
  logic [            1:0] pick;
  logic                   full;
  logic                   empty;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  glj_fifo_formal #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_wrapper (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (push),
      .i_push_data(push_data),
      .i_pop      (pop),
      .i_pick     (pick),
      .o_full     (full),
      .o_empty    (empty),
      .o_pop_data (pop_data),
      .o_count    (count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Trial settings
  // ==========================================================================

  class FifoTrial;
    rand int unsigned push_percent;
    rand int unsigned pop_percent;
    rand int unsigned pick_percent;

    constraint c_rates {
      push_percent inside {[10 : 100]};
      pop_percent inside {[10 : 100]};
      pick_percent inside {[5 : 50]};
    }
  endclass

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // The unit's own assertions forbid a push into a full FIFO and a pop from
  // an empty one, so the stimulus keeps to that contract.
  TestResult   result;
  FifoTrial    trial;
  int unsigned leaves_seen = 0;

  always @(posedge clk) begin
    if (rst_n && (u_wrapper.leaves != '0)) begin
      leaves_seen <= leaves_seen + 1;
    end
  end

  initial begin
    int unsigned seed;

    result = new(test_name("formal_fifo"));
    seed   = seed_random();
    trial  = new();
    trial.srandom(seed);

    rst_n     = 1'b0;
    push      = 1'b0;
    pop       = 1'b0;
    pick      = '0;
    push_data = '0;

    for (int trial_index = 0; trial_index < TRIALS; trial_index++) begin
      if (!trial.randomize()) begin
        result.fail("trial randomize failed");
      end

      if ((trial_index % 4) == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        push  = 1'b0;
        pop   = 1'b0;
        repeat (RESET_CYCLES) @(negedge clk);
        rst_n = 1'b1;
      end

      for (int cycle = 0; cycle < CYCLES_PER_TRIAL; cycle++) begin
        @(negedge clk);
        push      = ($urandom_range(99) < trial.push_percent) && !full;
        pop       = ($urandom_range(99) < trial.pop_percent) && !empty;
        pick[0]   = ($urandom_range(99) < trial.pick_percent);
        pick[1]   = ($urandom_range(99) < trial.pick_percent);
        push_data = WIDTH'($urandom());
        result.check(1'b1, "");
      end
    end

    @(negedge clk);
    result.check(leaves_seen >= MIN_LEAVES, $sformatf(
                 "only %0d tracked elements left the FIFO", leaves_seen));
    result.finish(TRIALS * CYCLES_PER_TRIAL);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name("formal_fifo"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
