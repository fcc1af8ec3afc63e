// ============================================================================
// glj_acq_remainder.sv
// Sequential shift-subtract remainder, one dividend bit per clock
// ============================================================================

module glj_acq_remainder #(
    parameter int DIVIDEND_W = 32,
    parameter int DIVISOR_W  = 26
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic                  o_busy,
    output logic                  o_done,
    output logic [ DIVISOR_W-1:0] o_remainder
);

  localparam int STEP_W = $clog2(DIVIDEND_W + 1);
  localparam int TRIAL_W = DIVISOR_W + 1;

  // ==========================================================================
  // Step control
  // ==========================================================================

  // A start while busy abandons the running remainder

  logic [STEP_W-1:0] steps_left_r;
  logic              done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_left_r <= '0;
      done_r       <= 1'b0;
    end else begin
      done_r <= (steps_left_r == STEP_W'(1)) && !i_start;
      if (i_start) begin
        steps_left_r <= STEP_W'(DIVIDEND_W);
      end else if (steps_left_r != '0) begin
        steps_left_r <= steps_left_r - 1'b1;
      end
    end
  end

  assign o_busy = (steps_left_r != '0);
  assign o_done = done_r;

  // ==========================================================================
  // Datapath
  // ==========================================================================

  // The remainder stays below the divisor, so the shifted trial needs one bit
  // more than the divisor and one conditional subtraction.
  logic [DIVIDEND_W-1:0] dividend_r;
  logic [ DIVISOR_W-1:0] divisor_r;
  logic [ DIVISOR_W-1:0] remainder_r;
  logic [   TRIAL_W-1:0] trial;
  logic [ DIVISOR_W-1:0] reduced;

  assign trial   = {remainder_r, dividend_r[DIVIDEND_W-1]};
  assign reduced = DIVISOR_W'(trial - TRIAL_W'(divisor_r));

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      dividend_r  <= i_dividend;
      divisor_r   <= i_divisor;
      remainder_r <= '0;
    end else if (steps_left_r != '0) begin
      dividend_r  <= dividend_r << 1;
      remainder_r <= (trial >= TRIAL_W'(divisor_r)) ? reduced : DIVISOR_W'(trial);
    end
  end

  assign o_remainder = remainder_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_divisor_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_divisor != '0))
  else $error("remainder by zero");
`endif

endmodule
