// ============================================================================
// glj_divider.sv
// Pipelined unsigned shift-subtract divider
// ============================================================================

module glj_divider #(
    parameter int DIVIDEND_W = 32,
    parameter int DIVISOR_W = 17,
    parameter int QUOTIENT_W = 17,
    parameter int TAG_W = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    input  logic [     TAG_W-1:0] i_tag,
    output logic                  o_valid,
    output logic [QUOTIENT_W-1:0] o_quotient,
    output logic [     TAG_W-1:0] o_tag
);

  // One quotient bit per stage, most significant first. The caller keeps the
  // quotient below 2^QUOTIENT_W. A zero divisor gives all ones.
  localparam int STAGES = QUOTIENT_W;
  localparam int WORK_W = DIVIDEND_W + 1;
  localparam int BOUND_W = DIVIDEND_W + DIVISOR_W + QUOTIENT_W;

  logic [STAGES:0] valid_r;
  logic [WORK_W-1:0] remainder_r[STAGES+1];
  logic [DIVISOR_W-1:0] divisor_r[STAGES+1];
  logic [QUOTIENT_W-1:0] quotient_r[STAGES+1];
  logic [TAG_W-1:0] tag_r[STAGES+1];

  // ==========================================================================
  // Input stage
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    remainder_r[0] <= WORK_W'(i_dividend);
    divisor_r[0]   <= i_divisor;
    quotient_r[0]  <= '0;
    tag_r[0]       <= i_tag;
  end

  // ==========================================================================
  // Subtract stages
  // ==========================================================================

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int BIT = STAGES - 1 - stage;
    localparam int TRIAL_W = (DIVISOR_W + BIT + 1 > WORK_W) ? DIVISOR_W + BIT + 1 : WORK_W;

    logic [TRIAL_W-1:0] shifted_divisor;
    logic [TRIAL_W-1:0] trial;
    logic               fits;

    assign shifted_divisor = TRIAL_W'(divisor_r[stage]) << BIT;
    assign trial = TRIAL_W'(remainder_r[stage]) - shifted_divisor;
    assign fits = !trial[TRIAL_W-1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[stage+1] <= 1'b0;
      end else begin
        valid_r[stage+1] <= valid_r[stage];
      end
    end

    always_ff @(posedge i_clk) begin
      remainder_r[stage+1] <= fits ? WORK_W'(trial) : remainder_r[stage];
      divisor_r[stage+1]   <= divisor_r[stage];
      quotient_r[stage+1]  <= quotient_r[stage] | (QUOTIENT_W'(fits) << BIT);
      tag_r[stage+1]       <= tag_r[stage];
    end
  end

  assign o_valid    = valid_r[STAGES];
  assign o_quotient = quotient_r[STAGES];
  assign o_tag      = tag_r[STAGES];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_quotient_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (i_divisor != '0)) |->
      (BOUND_W'(i_dividend) < (BOUND_W'(i_divisor) << QUOTIENT_W)));
`endif

endmodule
