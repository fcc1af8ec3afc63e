// ============================================================================
// glj_cordic.sv
// Pipelined vectoring CORDIC, angle and magnitude
// ============================================================================

module glj_cordic
  import glj_pkg::*;
#(
    parameter int IN_W = ACC_W,
    parameter int TAG_W = 2,
    localparam int LATENCY = CORDIC_ITER + 8
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_x,
    input  logic signed [   IN_W-1:0] i_y,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_valid,
    output logic        [  TAG_W-1:0] o_tag,
    output logic        [ANGLE_W-1:0] o_angle,
    output logic        [  MAG_W-1:0] o_mag
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // Half-plane input is one bit wider so that -x of the most negative value fits
  localparam int HALF_W = IN_W + 1;
  localparam int SHIFT_W = $clog2(HALF_W);

  // Normalised values keep their leading one at NORM_MSB, with room for the
  // vector length, the CORDIC gain and the sign
  localparam int NORM_MSB = 21;
  localparam int NORM_DROP = HALF_W - 2 - NORM_MSB;
  localparam int DATA_W = NORM_MSB + 5;

  // Angle accumulator in turns
  localparam int Z_W = 24;
  localparam int Z_ROUND = Z_W - ANGLE_W;
  localparam logic [Z_W-1:0] HALF_TURN = Z_W'(1) << (Z_W - 1);

  localparam logic [Z_W-1:0] ATAN_TURNS[CORDIC_ITER] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81
  };

  // Gain compensation by 2^18 / K16, applied to x >> GAIN_DROP
  localparam int INV_GAIN_W = 18;
  localparam logic [INV_GAIN_W-1:0] INV_GAIN = 18'd159188;
  localparam int GAIN_DROP = 5;
  localparam int GAIN_IN_W = DATA_W - 1 - GAIN_DROP;
  localparam int GAIN_PROD_W = GAIN_IN_W + INV_GAIN_W;

  // Magnitude = product >> (MAG_SHIFT_BASE + leading zeros), in 2^11 units
  localparam int MAG_SHIFT_BASE = 18;
  localparam int MAG_SHIFT_W = $clog2(GAIN_PROD_W + 1) + 1;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  // ==========================================================================
  // Valid and tag pipeline
  // ==========================================================================

  logic [LATENCY-1:0] valid_r;
  logic [  TAG_W-1:0] tag_r   [LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= i_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_tag   = tag_r[LATENCY-1];

  // ==========================================================================
  // Input and half-plane rotation
  // ==========================================================================

  logic signed [  IN_W-1:0] in_x_r;
  logic signed [  IN_W-1:0] in_y_r;
  logic signed [HALF_W-1:0] half_x_r;
  logic signed [HALF_W-1:0] half_y_r;
  logic        [   Z_W-1:0] half_z_r;

  always_ff @(posedge i_clk) begin
    in_x_r <= i_x;
    in_y_r <= i_y;
  end

  always_ff @(posedge i_clk) begin
    if (in_x_r < 0) begin
      half_x_r <= -HALF_W'(in_x_r);
      half_y_r <= -HALF_W'(in_y_r);
      half_z_r <= HALF_TURN;
    end else begin
      half_x_r <= HALF_W'(in_x_r);
      half_y_r <= HALF_W'(in_y_r);
      half_z_r <= '0;
    end
  end

  // ==========================================================================
  // Normalisation
  // ==========================================================================

  // The leading one of x | ~|y| can sit one place below that of |y|, so the
  // normalised y may reach twice NORM_MSB. DATA_W leaves room for it.
  logic        [ HALF_W-1:0] span;
  logic        [SHIFT_W-1:0] lead_zeros;
  logic signed [ HALF_W-1:0] lead_x_r;
  logic signed [ HALF_W-1:0] lead_y_r;
  logic        [    Z_W-1:0] lead_z_r;
  logic        [SHIFT_W-1:0] lead_zeros_r;

  assign span = half_x_r | (half_y_r[HALF_W-1] ? ~half_y_r : half_y_r);

  always_comb begin
    lead_zeros = SHIFT_W'(HALF_W - 2);
    for (int bit_index = 0; bit_index < HALF_W - 1; bit_index++) begin
      if (span[bit_index]) begin
        lead_zeros = SHIFT_W'(HALF_W - 2 - bit_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lead_x_r     <= half_x_r;
    lead_y_r     <= half_y_r;
    lead_z_r     <= half_z_r;
    lead_zeros_r <= lead_zeros;
  end

  logic signed [ HALF_W-1:0] shifted_x;
  logic signed [ HALF_W-1:0] shifted_y;
  logic signed [ DATA_W-1:0] norm_x_r;
  logic signed [ DATA_W-1:0] norm_y_r;
  logic        [    Z_W-1:0] norm_z_r;
  logic        [SHIFT_W-1:0] norm_zeros_r;

  assign shifted_x = lead_x_r <<< lead_zeros_r;
  assign shifted_y = lead_y_r <<< lead_zeros_r;

  always_ff @(posedge i_clk) begin
    norm_x_r     <= DATA_W'(shifted_x >>> NORM_DROP);
    norm_y_r     <= DATA_W'(shifted_y >>> NORM_DROP);
    norm_z_r     <= lead_z_r;
    norm_zeros_r <= lead_zeros_r;
  end

  // ==========================================================================
  // Iterations
  // ==========================================================================

  logic signed [ DATA_W-1:0] iter_x_r    [CORDIC_ITER+1];
  logic signed [ DATA_W-1:0] iter_y_r    [CORDIC_ITER+1];
  logic        [    Z_W-1:0] iter_z_r    [CORDIC_ITER+1];
  logic        [SHIFT_W-1:0] iter_zeros_r[CORDIC_ITER+1];

  assign iter_x_r[0]     = norm_x_r;
  assign iter_y_r[0]     = norm_y_r;
  assign iter_z_r[0]     = norm_z_r;
  assign iter_zeros_r[0] = norm_zeros_r;

  for (genvar iter = 0; iter < CORDIC_ITER; iter++) begin : g_iter
    always_ff @(posedge i_clk) begin
      if (iter_y_r[iter] >= 0) begin
        iter_x_r[iter+1] <= iter_x_r[iter] + (iter_y_r[iter] >>> iter);
        iter_y_r[iter+1] <= iter_y_r[iter] - (iter_x_r[iter] >>> iter);
        iter_z_r[iter+1] <= iter_z_r[iter] + ATAN_TURNS[iter];
      end else begin
        iter_x_r[iter+1] <= iter_x_r[iter] - (iter_y_r[iter] >>> iter);
        iter_y_r[iter+1] <= iter_y_r[iter] + (iter_x_r[iter] >>> iter);
        iter_z_r[iter+1] <= iter_z_r[iter] - ATAN_TURNS[iter];
      end
      iter_zeros_r[iter+1] <= iter_zeros_r[iter];
    end
  end

  // ==========================================================================
  // Angle rounding
  // ==========================================================================

  logic [ANGLE_W-1:0] angle_r[4];

  always_ff @(posedge i_clk) begin
    angle_r[0] <= ANGLE_W'((iter_z_r[CORDIC_ITER] + (Z_W'(1) << (Z_ROUND - 1))) >> Z_ROUND);
    for (int stage = 1; stage < 4; stage++) begin
      angle_r[stage] <= angle_r[stage-1];
    end
  end

  assign o_angle = angle_r[3];

  // ==========================================================================
  // Gain compensation and scaling
  // ==========================================================================

  logic [  GAIN_IN_W-1:0] gain_in;
  logic [GAIN_PROD_W-1:0] gain_prod;
  logic [    SHIFT_W-1:0] gain_zeros_r[2];

  // x is never negative after the half-plane rotation
  assign gain_in = GAIN_IN_W'(iter_x_r[CORDIC_ITER] >>> GAIN_DROP);

  glj_mult #(
      .A_W   (GAIN_IN_W),
      .B_W   (INV_GAIN_W),
      .SIGNED(1'b0)
  ) u_gain_mult (
      .i_clk(i_clk),
      .i_a  (gain_in),
      .i_b  (INV_GAIN),
      .o_p  (gain_prod)
  );

  always_ff @(posedge i_clk) begin
    gain_zeros_r[0] <= iter_zeros_r[CORDIC_ITER];
    gain_zeros_r[1] <= gain_zeros_r[0];
  end

  // Shift with one extra bit, then round and saturate
  logic [MAG_SHIFT_W-1:0] mag_shift;
  logic [GAIN_PROD_W-1:0] mag_half_r;
  logic [GAIN_PROD_W-1:0] mag_rounded;
  logic [      MAG_W-1:0] mag_r;

  assign mag_shift = MAG_SHIFT_W'(MAG_SHIFT_BASE - 1) + MAG_SHIFT_W'(gain_zeros_r[1]);

  always_ff @(posedge i_clk) begin
    mag_half_r <= gain_prod >> mag_shift;
  end

  assign mag_rounded = (mag_half_r + 1'b1) >> 1;

  always_ff @(posedge i_clk) begin
    if (mag_rounded > GAIN_PROD_W'(MAG_MAX)) begin
      mag_r <= MAG_MAX;
    end else begin
      mag_r <= MAG_W'(mag_rounded);
    end
  end

  assign o_mag = mag_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_x_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[CORDIC_ITER+3] |->
      (iter_x_r[CORDIC_ITER] >= 0));
`endif

endmodule
