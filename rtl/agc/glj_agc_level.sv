// ============================================================================
// glj_agc_level.sv
// Block power sum to level in 1/64 dB
// ============================================================================

module glj_agc_level
  import glj_pkg::*;
  import glj_agc_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic        [ POWER_SUM_W-1:0] i_sum,
    input  logic        [BLOCK_LOG2_W-1:0] i_block_log2,
    input  logic        [       TAG_W-1:0] i_tag,
    output logic                           o_valid,
    output logic signed [      GAIN_W-1:0] o_level,
    output logic        [       TAG_W-1:0] o_tag
);

  localparam int MULT_LATENCY = 2;
  localparam int MANTISSA_W = POWER_SUM_W - 1;
  localparam logic [LOG_STEP_W-1:0] STEP_ROUND = LOG_STEP_W'(1) << (LOG_INTERP_W - 1);
  localparam logic signed [LEVEL_PRODUCT_W-1:0] LEVEL_ROUND =
      LEVEL_PRODUCT_W'(1) << (LEVEL_SHIFT - 1);

  // ==========================================================================
  // Leading one and mantissa
  // ==========================================================================

  function automatic logic [LEAD_W-1:0] leading_one(logic [POWER_SUM_W-1:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < POWER_SUM_W; bit_index++) begin
      if (value[bit_index]) begin
        position = LEAD_W'(bit_index);
      end
    end
    return position;
  endfunction

  // A zero sum is taken as one, so an empty block reads as the smallest level
  logic [POWER_SUM_W-1:0] sum;
  logic [     LEAD_W-1:0] lead;
  logic [POWER_SUM_W-1:0] normalized;

  assign sum = (i_sum == '0) ? POWER_SUM_W'(1) : i_sum;
  assign lead = leading_one(sum);
  assign normalized = sum << (LEAD_W'(POWER_SUM_W - 1) - lead);

  logic                           norm_valid_r;
  logic        [       TAG_W-1:0] norm_tag_r;
  logic signed [   LOG_INT_W-1:0] norm_exponent_r;
  logic        [ LOG_INDEX_W-1:0] norm_index_r;
  logic        [LOG_INTERP_W-1:0] norm_interp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
    end else begin
      norm_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    norm_tag_r      <= i_tag;
    norm_exponent_r <= $signed(LOG_INT_W'(lead)) - $signed(LOG_INT_W'(i_block_log2));
    norm_index_r    <= normalized[MANTISSA_W-1-:LOG_INDEX_W];
    norm_interp_r   <= normalized[MANTISSA_W-LOG_INDEX_W-1-:LOG_INTERP_W];
  end

  // ==========================================================================
  // Table interpolation
  // ==========================================================================

  logic [ LOG_BASE_W-1:0] table_base;
  logic [LOG_DELTA_W-1:0] table_delta;
  logic [ LOG_STEP_W-1:0] step_product;

  glj_agc_log2_table u_table (
      .i_index(norm_index_r),
      .o_base (table_base),
      .o_delta(table_delta)
  );

  glj_mult #(
      .A_W   (LOG_DELTA_W),
      .B_W   (LOG_INTERP_W),
      .SIGNED(1'b0)
  ) u_step (
      .i_clk(i_clk),
      .i_a  (table_delta),
      .i_b  (norm_interp_r),
      .o_p  (step_product)
  );

  logic                         step_valid_r   [MULT_LATENCY];
  logic        [     TAG_W-1:0] step_tag_r     [MULT_LATENCY];
  logic signed [ LOG_INT_W-1:0] step_exponent_r[MULT_LATENCY];
  logic        [LOG_BASE_W-1:0] step_base_r    [MULT_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < MULT_LATENCY; stage++) begin
        step_valid_r[stage] <= 1'b0;
      end
    end else begin
      step_valid_r[0] <= norm_valid_r;
      for (int stage = 1; stage < MULT_LATENCY; stage++) begin
        step_valid_r[stage] <= step_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    step_tag_r[0]      <= norm_tag_r;
    step_exponent_r[0] <= norm_exponent_r;
    step_base_r[0]     <= table_base;
    for (int stage = 1; stage < MULT_LATENCY; stage++) begin
      step_tag_r[stage]      <= step_tag_r[stage-1];
      step_exponent_r[stage] <= step_exponent_r[stage-1];
      step_base_r[stage]     <= step_base_r[stage-1];
    end
  end

  // ==========================================================================
  // Scale to 1/64 dB
  // ==========================================================================

  logic        [     LOG_STEP_W-1:0] step_rounded;
  logic signed [          LOG_W-1:0] log_fraction;
  logic signed [          LOG_W-1:0] log_value;
  logic        [LEVEL_PRODUCT_W-1:0] level_product;

  assign step_rounded = (step_product + STEP_ROUND) >> LOG_INTERP_W;
  assign log_fraction = LOG_W'(step_base_r[MULT_LATENCY-1]) + LOG_W'(step_rounded);
  assign log_value = (LOG_W'(step_exponent_r[MULT_LATENCY-1]) <<< LOG_FRAC_W) + log_fraction;

  glj_mult #(
      .A_W(LOG_W),
      .B_W(LEVEL_SCALE_W)
  ) u_scale (
      .i_clk(i_clk),
      .i_a  (log_value),
      .i_b  (LEVEL_SCALE),
      .o_p  (level_product)
  );

  logic             scale_valid_r[MULT_LATENCY];
  logic [TAG_W-1:0] scale_tag_r  [MULT_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < MULT_LATENCY; stage++) begin
        scale_valid_r[stage] <= 1'b0;
      end
    end else begin
      scale_valid_r[0] <= step_valid_r[MULT_LATENCY-1];
      for (int stage = 1; stage < MULT_LATENCY; stage++) begin
        scale_valid_r[stage] <= scale_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    scale_tag_r[0] <= step_tag_r[MULT_LATENCY-1];
    for (int stage = 1; stage < MULT_LATENCY; stage++) begin
      scale_tag_r[stage] <= scale_tag_r[stage-1];
    end
  end

  logic                     out_valid_r;
  logic        [ TAG_W-1:0] out_tag_r;
  logic signed [GAIN_W-1:0] out_level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= scale_valid_r[MULT_LATENCY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    out_tag_r   <= scale_tag_r[MULT_LATENCY-1];
    out_level_r <= GAIN_W'(($signed(level_product) + LEVEL_ROUND) >>> LEVEL_SHIFT);
  end

  assign o_valid = out_valid_r;
  assign o_tag   = out_tag_r;
  assign o_level = out_level_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  int unsigned settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 0;
    end else if (settled_r < LEVEL_LATENCY) begin
      settled_r <= settled_r + 1;
    end
  end

  a_block_log2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_block_log2 >= BLOCK_LOG2_W'(BLOCK_LOG2_MIN)) &&
                  (i_block_log2 <= BLOCK_LOG2_W'(BLOCK_LOG2_MAX)));

  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> normalized[POWER_SUM_W-1]);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (settled_r == LEVEL_LATENCY) |-> (o_valid == $past(
      i_valid, LEVEL_LATENCY
  )));
`endif

endmodule
