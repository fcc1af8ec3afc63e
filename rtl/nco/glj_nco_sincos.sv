// ============================================================================
// glj_nco_sincos.sv
// Cosine and sine of a 32-bit phase
// ============================================================================

module glj_nco_sincos
  import glj_pkg::*;
  import glj_nco_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic        [ PHASE_W-1:0] i_phase,
    input  logic        [   TAG_W-1:0] i_tag,
    output logic                       o_valid,
    output logic signed [SINCOS_W-1:0] o_cos,
    output logic signed [SINCOS_W-1:0] o_sin,
    output logic        [   TAG_W-1:0] o_tag
);

  localparam int WAVES = 2;
  localparam int WAVE_COS = 0;
  localparam int WAVE_SIN = 1;

  localparam logic [PHASE_W-1:0] ROUND_BIAS = PHASE_W'(1) << (PHASE_DROP_W - 1);
  localparam logic [QUARTER_ADDR_W-1:0] QUARTER_FULL = QUARTER_ADDR_W'(1) << QUARTER_W;
  localparam logic [SINE_STEP_W-1:0] STEP_ROUND = SINE_STEP_W'(1) << (SINE_STEP_SHIFT - 1);

  // ==========================================================================
  // Phase rounding and quadrant folding
  // ==========================================================================

  logic [PHASE_ROUND_W-1:0] phase_round;
  logic [   QUADRANT_W-1:0] quadrant    [WAVES];
  logic [    QUARTER_W-1:0] offset;

  assign phase_round = PHASE_ROUND_W'((i_phase + ROUND_BIAS) >> PHASE_DROP_W);
  assign offset = phase_round[QUARTER_W-1:0];
  assign quadrant[WAVE_SIN] = phase_round[PHASE_ROUND_W-1-:QUADRANT_W];
  assign quadrant[WAVE_COS] = quadrant[WAVE_SIN] + 1'b1;

  logic                      fold_valid_r;
  logic [         TAG_W-1:0] fold_tag_r;
  logic [QUARTER_ADDR_W-1:0] fold_addr_r    [WAVES];
  logic                      fold_negative_r[WAVES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_valid_r <= 1'b0;
    end else begin
      fold_valid_r <= i_valid;
    end
  end

  // Odd quadrants read the table backwards, the upper half is negative
  always_ff @(posedge i_clk) begin
    fold_tag_r <= i_tag;
    for (int wave = 0; wave < WAVES; wave++) begin
      fold_addr_r[wave] <= quadrant[wave][0] ? QUARTER_FULL - QUARTER_ADDR_W'(offset) :
          QUARTER_ADDR_W'(offset);
      fold_negative_r[wave] <= quadrant[wave][1];
    end
  end

  // ==========================================================================
  // Table and first-order correction
  // ==========================================================================

  logic [SINE_VALUE_W-1:0] table_value       [WAVES];
  logic [SINE_SLOPE_W-1:0] table_slope       [WAVES];
  logic [ SINE_FRAC_W-1:0] table_frac        [WAVES];
  logic [ SINE_STEP_W-1:0] step_product      [WAVES];

  logic                    lookup_valid_r;
  logic                    product_valid_r;
  logic [       TAG_W-1:0] lookup_tag_r;
  logic [       TAG_W-1:0] product_tag_r;
  logic [SINE_VALUE_W-1:0] lookup_value_r    [WAVES];
  logic [SINE_VALUE_W-1:0] product_value_r   [WAVES];
  logic                    lookup_negative_r [WAVES];
  logic                    product_negative_r[WAVES];

  for (genvar wave = 0; wave < WAVES; wave++) begin : g_wave
    assign table_frac[wave] = fold_addr_r[wave][SINE_FRAC_W-1:0];

    glj_sincos_table u_table (
        .i_addr (fold_addr_r[wave][QUARTER_ADDR_W-1:SINE_FRAC_W]),
        .o_value(table_value[wave]),
        .o_slope(table_slope[wave])
    );

    glj_mult #(
        .A_W   (SINE_SLOPE_W),
        .B_W   (SINE_FRAC_W),
        .SIGNED(1'b0)
    ) u_step (
        .i_clk(i_clk),
        .i_a  (table_slope[wave]),
        .i_b  (table_frac[wave]),
        .o_p  (step_product[wave])
    );
  end

  // Base value and sign wait for the slope product
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r  <= 1'b0;
      product_valid_r <= 1'b0;
    end else begin
      lookup_valid_r  <= fold_valid_r;
      product_valid_r <= lookup_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_tag_r  <= fold_tag_r;
    product_tag_r <= lookup_tag_r;
    for (int wave = 0; wave < WAVES; wave++) begin
      lookup_value_r[wave]     <= table_value[wave];
      lookup_negative_r[wave]  <= fold_negative_r[wave];
      product_value_r[wave]    <= lookup_value_r[wave];
      product_negative_r[wave] <= lookup_negative_r[wave];
    end
  end

  // ==========================================================================
  // Sum and sign
  // ==========================================================================

  logic        [SINE_VALUE_W-1:0] magnitude[WAVES];
  logic signed [    SINCOS_W-1:0] wave_out [WAVES];

  always_comb begin
    for (int wave = 0; wave < WAVES; wave++) begin
      magnitude[wave] = product_value_r[wave] +
          SINE_VALUE_W'((step_product[wave] + STEP_ROUND) >> SINE_STEP_SHIFT);
      wave_out[wave] = product_negative_r[wave] ? -$signed({1'b0, magnitude[wave]}) :
          $signed({1'b0, magnitude[wave]});
    end
  end

  logic                       out_valid_r;
  logic        [   TAG_W-1:0] out_tag_r;
  logic signed [SINCOS_W-1:0] out_cos_r;
  logic signed [SINCOS_W-1:0] out_sin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= product_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_tag_r <= product_tag_r;
    out_cos_r <= wave_out[WAVE_COS];
    out_sin_r <= wave_out[WAVE_SIN];
  end

  assign o_valid = out_valid_r;
  assign o_tag   = out_tag_r;
  assign o_cos   = out_cos_r;
  assign o_sin   = out_sin_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam logic [SINE_VALUE_W-1:0] FULL_SCALE = SINE_VALUE_W'(1) << SINE_AMPL_FRAC_W;

  a_fold_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fold_valid_r |-> (fold_addr_r[WAVE_COS] <= QUARTER_FULL) && (fold_addr_r[WAVE_SIN] <= QUARTER_FULL));

  a_magnitude_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      product_valid_r |-> (magnitude[WAVE_COS] <= FULL_SCALE) && (magnitude[WAVE_SIN] <= FULL_SCALE));

  int unsigned settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 0;
    end else if (settled_r < SINCOS_LATENCY) begin
      settled_r <= settled_r + 1;
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (settled_r == SINCOS_LATENCY) |-> (o_valid == $past(
      i_valid, SINCOS_LATENCY
  )));
`endif

endmodule
