// ============================================================================
// tb_interp.sv
// Unit testbench of glj_interp and glj_dll
// ============================================================================

module tb_interp #(
    parameter int NUM_CHANNELS = 32,
    parameter bit FLL_EN = 1'b1
);

  import glj_pkg::*;
  import glj_tb_pkg::*;
  import glj_interp_tb_pkg::*;

  // ==========================================================================
  // Clock and the unit
  // ==========================================================================

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  glj_interp_tb_if tb_if (.clk(clk));

  glj_interp #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FLL_EN      (FLL_EN)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (tb_if.rst_n),
      .i_head       (tb_if.head),
      .i_cfg_wr     (tb_if.cfg_wr),
      .i_loop_cfg   (tb_if.loop_cfg),
      .i_disc       (tb_if.disc),
      .i_fll_wr     (tb_if.fll_wr),
      .i_mode_wr    (tb_if.mode_wr),
      .o_interp     (tb_if.interp_out),
      .o_loop_clamp (tb_if.loop_clamp),
      .o_table_error(tb_if.table_error)
  );

  // Context write port and the DLL filter output, for the scoreboard
  assign tb_if.ctx_wr_en = u_dut.ctx_wr_en_r;
  assign tb_if.ctx_wr_ch = u_dut.ctx_wr_ch_r;
  assign tb_if.dll_wr = u_dut.dll_wr;

  // ==========================================================================
  // Test
  // ==========================================================================

  InterpEnv env;

  initial begin
    string scenario;
    int unsigned seed;
    seed = seed_random();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    env = new(tb_if, test_name("interp"), NUM_CHANNELS, FLL_EN, u_dut.INTERP_LATENCY);
    env.trace_bias = $test$plusargs("trace");

    // Missing entries are provoked on purpose, the output pulse is checked instead
    if (scenario == "tables") begin
      $assertoff(0, tb_interp.u_dut.a_dll_entry_present);
      $assertoff(0, tb_interp.u_dut.a_fll_entry_present);
    end

    env.run(scenario);
  end

endmodule
