// ============================================================================
// tb_ram_1p.sv
// Random test of glj_ram_1p against an array model
// ============================================================================

module tb_ram_1p #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 20,
    parameter int TRIALS = 40,
    parameter int CYCLES_PER_TRIAL = 500
);

  import glj_tb_pkg::*;

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WATCHDOG_CYCLES = TRIALS * CYCLES_PER_TRIAL + 1000;
  localparam int MIN_CHECKS = TRIALS * CYCLES_PER_TRIAL / 4;

  logic                  clk;
  logic                  en;
  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wr_data;
  logic [     WIDTH-1:0] rd_data;

  glj_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (clk),
      .i_en     (en),
      .i_wr_en  (wr_en),
      .i_addr   (addr),
      .i_wr_data(wr_data),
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
    rand int unsigned enable_percent;
    rand int unsigned write_percent;
    rand int unsigned span;
    rand int unsigned base;

    constraint c_rates {
      enable_percent inside {[0 : 100]};
      write_percent inside {[0 : 100]};
    }

    constraint c_span {
      span inside {[1 : DEPTH]};
      span dist {
        [1 : 8] :/ 1,
        [9 : DEPTH] :/ 2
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

  // ==========================================================================
  // Stimulus and checking
  // ==========================================================================

  initial begin
    int unsigned seed;
    int unsigned offset;

    result = new(test_name("ram_1p"));
    seed   = seed_random();
    trial  = new();
    trial.srandom(seed);

    en = 1'b0;
    wr_en = 1'b0;
    addr = '0;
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

        // Read data from the last read, held over writes and idle cycles
        result.at(trial_index, cycle);
        if (expected_known) begin
          result.compare("read data", word_t'(rd_data), expected);
        end

        en = $urandom_range(99) < trial.enable_percent;
        wr_en = $urandom_range(99) < trial.write_percent;
        offset = $urandom_range(trial.span - 1);
        addr = ADDR_WIDTH'((trial.base + offset) % DEPTH);
        wr_data = WIDTH'(random_word(WIDTH));

        @(posedge clk);

        if (en && wr_en) begin
          model_data[addr]  = word_t'(wr_data);
          model_valid[addr] = 1'b1;
        end else if (en) begin
          expected = model_data[addr];
          expected_known = model_valid[addr];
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
    $display("FAIL %s: watchdog after %0d cycles", test_name("ram_1p"), WATCHDOG_CYCLES);
    $finish;
  end

endmodule
