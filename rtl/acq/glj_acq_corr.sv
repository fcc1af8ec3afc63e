// ============================================================================
// glj_acq_corr.sv
// Half-chip correlator bank and its shadow bank
// ============================================================================

module glj_acq_corr
  import glj_pkg::*;
  import glj_acq_pkg::*;
#(
    parameter int CELLS = ACQ_CELLS
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    input  logic                               i_first,
    input  logic                               i_last,
    input  glj_acq_term_t [ACQ_CHIP_PAIRS-1:0] i_terms,
    input  logic          [         CELLS-1:0] i_tap_i,
    input  logic          [         CELLS-1:0] i_tap_q,
    input  logic                               i_shift,
    output glj_acq_corr_t                      o_cell,
    output glj_acq_corr_t                      o_next
);

  // ==========================================================================
  // Correlators
  // ==========================================================================

  // Each correlator picks the term of its chip pair and accumulates it. This
  // is the one-clock recurrence of the unit.
  glj_acq_corr_t [CELLS-1:0] acc_r;
  glj_acq_corr_t [CELLS-1:0] shadow_r;

  for (genvar lag = 0; lag < CELLS; lag++) begin : g_cell

    glj_acq_term_t term;
    glj_acq_corr_t start;
    glj_acq_corr_t sum;

    assign term   = i_terms[{i_tap_i[lag], i_tap_q[lag]}];
    assign start  = i_first ? '0 : acc_r[lag];
    assign sum.re = start.re + ACQ_CORR_W'(term.re);
    assign sum.im = start.im + ACQ_CORR_W'(term.im);

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        acc_r[lag] <= sum;
      end
    end

    // Dump on the last sample of a dwell, then shift out towards lag 0
    glj_acq_corr_t shifted;

    if (lag < CELLS - 1) begin : g_inner
      assign shifted = shadow_r[lag+1];
    end else begin : g_end
      assign shifted = shadow_r[lag];
    end

    always_ff @(posedge i_clk) begin
      if (i_valid && i_last) begin
        shadow_r[lag] <= sum;
      end else if (i_shift) begin
        shadow_r[lag] <= shifted;
      end
    end

  end

  assign o_cell = shadow_r[0];
  assign o_next = shadow_r[1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_dump_not_in_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_last) |-> !i_shift)
  else $error("correlator dump while the shadow bank is still shifting");
`endif

endmodule
