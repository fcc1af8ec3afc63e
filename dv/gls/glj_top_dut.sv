// ============================================================================
// glj_top_dut.sv
// Synthesized glj_top connected to the testbench bundle
// ============================================================================

// The netlist has the parameters of its build applied. The parameters below
// only keep tb_top unchanged, and the REG_BUILD read of the test catches a
// netlist of another build.
/* verilator lint_off UNUSEDPARAM */
module glj_top_dut #(
    parameter int NUM_CHANNELS = 32,
    parameter bit ACQ_EN = 1'b1,
    parameter bit FLL_EN = 1'b1
) (
    glj_top_if bench
);
  /* verilator lint_on UNUSEDPARAM */

  glj_top dut (
      .i_clk(bench.i_clk),
      .i_rst_n(bench.i_rst_n),
      .s_axis_sample_tvalid(bench.sample_if.tvalid),
      .s_axis_sample_tready(bench.sample_if.tready),
      .s_axis_sample_tdata(bench.sample_if.tdata),
      .s_axis_sample_tuser(bench.sample_if.tuser),
      .m_axis_gain_tvalid(bench.gain_if.tvalid),
      .m_axis_gain_tready(bench.gain_if.tready),
      .m_axis_gain_tdata(bench.gain_if.tdata),
      .m_axis_gain_tuser(bench.gain_if.tuser),
      .m_axis_rec_tvalid(bench.rec_if.tvalid),
      .m_axis_rec_tready(bench.rec_if.tready),
      .m_axis_rec_tdata(bench.rec_if.tdata),
      .m_axis_rec_tlast(bench.rec_if.tlast),
      .paddr(bench.paddr),
      .psel(bench.psel),
      .penable(bench.penable),
      .pwrite(bench.pwrite),
      .pwdata(bench.pwdata),
      .pstrb(bench.pstrb),
      .pprot(bench.pprot),
      .prdata(bench.prdata),
      .pready(bench.pready),
      .pslverr(bench.pslverr),
      .o_irq(bench.o_irq)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Every output, data included, from the first clock out of reset
  assert property (@(posedge bench.i_clk) disable iff (!bench.i_rst_n) !$isunknown(
      {
        bench.sample_if.tready,
        bench.gain_if.tvalid,
        bench.gain_if.tdata,
        bench.gain_if.tuser,
        bench.rec_if.tvalid,
        bench.rec_if.tdata,
        bench.rec_if.tlast,
        bench.prdata,
        bench.pready,
        bench.pslverr,
        bench.o_irq
      }
  ))
  else bench.assertion_failed("unknown or floating output");

endmodule
