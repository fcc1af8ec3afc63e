// ============================================================================
// tb_ram_1r1w.sv
// Random test of glj_ram_1r1w against an array model
// ============================================================================

module tb_ram_1r1w #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 16,
    parameter int TRIALS = 40,
    parameter int CYCLES_PER_TRIAL = 500
);

  import glj_tb_pkg::*;

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WATCHDOG_CYCLES = TRIALS * CYCLES_PER_TRIAL + 1000;
  localparam int MIN_CHECKS = TRIALS * CYCLES_PER_TRIAL / 4;

  logic                  clk;
  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [     WIDTH-1:0] wr_data;
  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [     WIDTH-1:0] rd_data;

  glj_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_mask('1),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Trial settings
  // ==========================================================================

  class RamTrial;
    rand int unsigned write_percent;
    rand int unsigned read_percent;
    rand int unsigned collide_percent;
    rand int unsigned span;
    rand int unsigned base;

    constraint c_rates {
      write_percent inside {[0 : 100]};
      read_percent inside {[0 : 100]};
      collide_percent inside {[0 : 50]};
    }

    // Narrow spans make same-address reads and writes common.
    constraint c_span {
      span inside {[1 : DEPTH]};
      span dist {
        [1 : 4] :/ 1,
        [5 : DEPTH] :/ 2
      };
      base < DEPTH;
    }
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================

  word_t     model_data     [DEPTH];
  bit        model_valid    [DEPTH];
  word_t     expected;
  bit        expected_known;

  TestResult result;
  RamTrial   trial;

  function automatic logic [ADDR_WIDTH-1:0] pick_address();
    int unsigned offset;
    offset = $urandom_range(trial.span - 1);
    return ADDR_WIDTH'((trial.base + offset) % DEPTH);
  endfunction

  // ==========================================================================
  // Stimulus and checking
  // ==========================================================================

  initial begin
    int unsigned seed;

    result = new(test_name("ram_1r1w"));
    seed   = seed_random();
    trial  = new();
    trial.srandom(seed);

    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    expected = '0;
    expected_known = 1'b0;
    for (int index = 0; index < DEPTH; index++) begin
      model_valid[index] = 1'b0;
    end

    for (int trial_index = 0; trial_index < TRIALS; trial_index++) begin
      if (!trial.randomize()) begin
        result.fail("trial randomize failed");
      end

      for (int cycle = 0; cycle < CYCLES_PER_TRIAL; cycle++) begin
        @(negedge clk);

        // Read data from the previous edge, held while idle
        result.at(trial_index, cycle);
        if (expected_known) begin
          result.compare("read data", word_t'(rd_data), expected);
        end

        wr_en   = $urandom_range(99) < trial.write_percent;
        rd_en   = $urandom_range(99) < trial.read_percent;
        wr_addr = pick_address();
        rd_addr = ($urandom_range(99) < trial.collide_percent) ? wr_addr : pick_address();
        wr_data = WIDTH'(random_word(WIDTH));

        @(posedge clk);

        // Old data on a same-address read and write
        if (rd_en) begin
          expected = model_data[rd_addr];
          expected_known = model_valid[rd_addr];
        end
        if (wr_en) begin
          model_data[wr_addr]  = word_t'(wr_data);
          model_valid[wr_addr] = 1'b1;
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
    $display("FAIL %s: watchdog after %0d cycles", test_name("ram_1r1w"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
