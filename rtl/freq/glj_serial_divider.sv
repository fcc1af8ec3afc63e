// ============================================================================
// glj_serial_divider.sv
// Sequential restoring divider, one quotient bit per clock
// ============================================================================

module glj_serial_divider #(
    parameter int DIVISOR_W = 48,
    parameter int LOW_W = 48,
    localparam int STEP_W = $clog2(LOW_W + 1)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_start,
    input  logic [DIVISOR_W-1:0] i_remainder,
    input  logic [    LOW_W-1:0] i_low,
    input  logic [DIVISOR_W-1:0] i_divisor,
    input  logic [   STEP_W-1:0] i_steps,
    output logic                 o_busy,
    output logic                 o_done,
    output logic [    LOW_W-1:0] o_quotient,
    output logic [DIVISOR_W-1:0] o_remainder
);

  // The dividend is {i_remainder, i_low[LOW_W-1 -: i_steps]}. The caller
  // keeps i_remainder below i_divisor, so the quotient has i_steps bits.
  localparam int TRIAL_W = DIVISOR_W + 2;

  logic [   STEP_W-1:0] steps_left_r;
  logic                 done_r;
  logic [DIVISOR_W-1:0] remainder_r;
  logic [DIVISOR_W-1:0] divisor_r;
  logic [    LOW_W-1:0] low_r;
  logic [    LOW_W-1:0] quotient_r;

  logic [  TRIAL_W-1:0] widened;
  logic [  TRIAL_W-1:0] trial;
  logic                 fits;

  // ==========================================================================
  // Step control
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_left_r <= '0;
      done_r       <= 1'b0;
    end else begin
      done_r <= (steps_left_r == STEP_W'(1));
      if (i_start) begin
        steps_left_r <= i_steps;
      end else if (steps_left_r != '0) begin
        steps_left_r <= steps_left_r - 1'b1;
      end
    end
  end

  assign o_busy = (steps_left_r != '0);
  assign o_done = done_r;

  // ==========================================================================
  // Shift and subtract
  // ==========================================================================

  assign widened = {1'b0, remainder_r, low_r[LOW_W-1]};
  assign trial = widened - {2'b00, divisor_r};
  assign fits = !trial[TRIAL_W-1];

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      remainder_r <= i_remainder;
      divisor_r   <= i_divisor;
      low_r       <= i_low;
      quotient_r  <= '0;
    end else if (steps_left_r != '0) begin
      remainder_r <= fits ? DIVISOR_W'(trial) : DIVISOR_W'(widened);
      low_r       <= low_r << 1;
      quotient_r  <= {quotient_r[LOW_W-2:0], fits};
    end
  end

  assign o_quotient  = quotient_r;
  assign o_remainder = remainder_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_steps_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> ((i_steps != '0) && (i_steps <= STEP_W'(LOW_W))));

  a_remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_remainder < i_divisor));
`endif

endmodule
