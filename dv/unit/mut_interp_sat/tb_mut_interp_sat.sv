// ============================================================================
// tb_mut_interp_sat.sv
// glj_interp clamp and saturation flag under forced sums
// ============================================================================

module tb_mut_interp_sat
  import glj_pkg::*;
  import glj_interp_pkg::*;
  import glj_tb_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int ROUNDS = 16
);

  localparam time CLOCK_PERIOD = 10ns;
  localparam int POINTS = 3;
  localparam int COMPONENTS = 2;
  localparam int CASES = 1 << POINTS;
  localparam int MAX_CYCLES = 20000;

  // Clamp input width of glj_interp_farrow, and the output range
  localparam int SUM_W = COEF_W + 2;
  localparam int RANGE_MAX = (1 << (IQ_W - 1)) - 1;
  localparam int RANGE_MIN = -(1 << (IQ_W - 1));
  localparam int SUM_MAX = (1 << (SUM_W - 1)) - 1;
  localparam int SUM_MIN = -(1 << (SUM_W - 1));

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [IQ_W-1:0] iq_t;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #(CLOCK_PERIOD / 2) i_clk = !i_clk;

  // ==========================================================================
  // Design
  // ==========================================================================

  glj_interp_out_t interp;
  logic            table_error;
  glj_loop_clamp_t loop_clamp;

  glj_interp #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_head       ('0),
      .i_cfg_wr     ('0),
      .i_loop_cfg   ('0),
      .i_disc       ('0),
      .i_fll_wr     ('0),
      .i_mode_wr    ('0),
      .o_interp     (interp),
      .o_loop_clamp (loop_clamp),
      .o_table_error(table_error)
  );

  // ==========================================================================
  // Forced sums
  // ==========================================================================

  // The clamp cannot be reached from 16-bit samples, so the rounded sum in
  // front of it is forced in every point and component.
  sum_t forced[POINTS][COMPONENTS];

  initial begin
    for (int point = 0; point < POINTS; point++) begin
      for (int comp = 0; comp < COMPONENTS; comp++) begin
        forced[point][comp] = '0;
      end
    end
    force dut.g_point[0].u_farrow.g_comp[0].rounded = forced[0][0];
    force dut.g_point[0].u_farrow.g_comp[1].rounded = forced[0][1];
    force dut.g_point[1].u_farrow.g_comp[0].rounded = forced[1][0];
    force dut.g_point[1].u_farrow.g_comp[1].rounded = forced[1][1];
    force dut.g_point[2].u_farrow.g_comp[0].rounded = forced[2][0];
    force dut.g_point[2].u_farrow.g_comp[1].rounded = forced[2][1];
  end

  // ==========================================================================
  // Model
  // ==========================================================================

  function automatic iq_t clamp(sum_t value);
    if (value > sum_t'(RANGE_MAX)) return iq_t'(RANGE_MAX);
    if (value < sum_t'(RANGE_MIN)) return iq_t'(RANGE_MIN);
    return iq_t'(value);
  endfunction

  function automatic bit outside(sum_t value);
    return (value > sum_t'(RANGE_MAX)) || (value < sum_t'(RANGE_MIN));
  endfunction

  // A value inside the range, or past either end of it
  function automatic sum_t draw(bit over);
    if (!over) return sum_t'($urandom_range(RANGE_MAX - RANGE_MIN) + RANGE_MIN);
    if ($urandom_range(1) == 0) return sum_t'($urandom_range(SUM_MAX, RANGE_MAX + 1));
    return sum_t'(-$urandom_range(-SUM_MIN, -RANGE_MIN + 1));
  endfunction

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  TestResult result;
  int cycle = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  initial begin
    int trial;
    bit over;
    bit expected_sat;
    result = new(test_name("mut_interp_sat"));
    void'(seed_random());

    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    // Every set of saturating points, one component of a point at a time
    trial   = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int mask = 0; mask < CASES; mask++) begin
        expected_sat = 1'b0;
        for (int point = 0; point < POINTS; point++) begin
          for (int comp = 0; comp < COMPONENTS; comp++) begin
            over = mask[point] && (comp == (round % COMPONENTS) || $urandom_range(1) == 1);
            forced[point][comp] = draw(over);
            expected_sat |= outside(forced[point][comp]);
          end
        end

        @(negedge i_clk);
        @(negedge i_clk);
        result.at(trial, cycle);
        result.compare($sformatf("saturation flag, points %03b", mask), interp.chip.sat,
                       expected_sat);
        result.compare("early i", interp.chip.early.i, clamp(forced[0][0]));
        result.compare("early q", interp.chip.early.q, clamp(forced[0][1]));
        result.compare("prompt i", interp.chip.prompt.i, clamp(forced[1][0]));
        result.compare("prompt q", interp.chip.prompt.q, clamp(forced[1][1]));
        result.compare("late i", interp.chip.late.i, clamp(forced[2][0]));
        result.compare("late q", interp.chip.late.q, clamp(forced[2][1]));
        trial++;
      end
    end

    result.finish(ROUNDS * CASES * 7);
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge i_clk);
    result.fail($sformatf("watchdog after %0d cycles", MAX_CYCLES));
    result.finish(0);
  end

endmodule
