// ============================================================================
// glj_fin_divide.sv
// Restoring divider spread over record lane beats
// ============================================================================

module glj_fin_divide
  import glj_freq_pkg::*;
#(
    parameter  int DIVISOR_W = 48,
    parameter  int STEPS_PER_CLOCK = 1,
    parameter  int STAGES = 3,
    localparam int LOW_W = STAGES * FIN_BEAT * STEPS_PER_CLOCK
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_beat_end,
    input  logic                 i_load,
    input  logic [DIVISOR_W-1:0] i_remainder,
    input  logic [    LOW_W-1:0] i_low,
    input  logic [DIVISOR_W-1:0] i_divisor,
    output logic [    LOW_W-1:0] o_quotient,
    output logic [DIVISOR_W-1:0] o_remainder
);

  // The dividend is {i_remainder, i_low} and the caller keeps i_remainder
  // below i_divisor. Every stage holds one division for a beat and takes
  // STEPS_PER_CLOCK quotient bits a clock, shifting them in where the low
  // dividend bits leave. The last step of a beat is written into the next
  // stage, so the output holds the result over the following beat.
  localparam int TRIAL_W = DIVISOR_W + 2;

  typedef struct packed {
    logic [DIVISOR_W-1:0] remainder;
    logic [DIVISOR_W-1:0] divisor;
    logic [LOW_W-1:0]     low;
  } division_t;

  function automatic division_t step(division_t value);
    division_t          stepped_value;
    logic [TRIAL_W-1:0] widened;
    logic [TRIAL_W-1:0] trial;
    logic               fits;
    stepped_value = value;
    for (int bit_index = 0; bit_index < STEPS_PER_CLOCK; bit_index++) begin
      widened          = {1'b0, stepped_value.remainder, stepped_value.low[LOW_W-1]};
      trial            = widened - {2'b00, stepped_value.divisor};
      fits             = !trial[TRIAL_W-1];
      stepped_value.remainder = fits ? DIVISOR_W'(trial) : DIVISOR_W'(widened);
      stepped_value.low       = {stepped_value.low[LOW_W-2:0], fits};
    end
    return stepped_value;
  endfunction

  // ==========================================================================
  // Stages
  // ==========================================================================

  division_t stage_r [STAGES];
  division_t stepped [STAGES];
  division_t result_r;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_step
    assign stepped[stage] = step(stage_r[stage]);
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_end) begin
      stage_r[0].remainder <= i_remainder;
      stage_r[0].divisor   <= i_divisor;
      stage_r[0].low       <= i_low;
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_r[stage] <= stepped[stage-1];
      end
      result_r <= stepped[STAGES-1];
    end else begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_r[stage] <= stepped[stage];
      end
    end
  end

  assign o_quotient  = result_r.low;
  assign o_remainder = result_r.remainder;

  logic unused_divisor;
  assign unused_divisor = ^result_r.divisor;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_beat_end && i_load) |-> (i_remainder < i_divisor));

  initial begin
    if (STEPS_PER_CLOCK < 1 || STAGES < 1) begin
      $error("glj_fin_divide: %0d steps a clock over %0d stages", STEPS_PER_CLOCK, STAGES);
    end
  end
`endif

endmodule
