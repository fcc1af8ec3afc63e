// ============================================================================
// glj_interp_farrow.sv
// Cubic Lagrange evaluation on the upsampled grid
// ============================================================================

module glj_interp_farrow
  import glj_pkg::*;
  import glj_interp_pkg::*;
#(
    parameter int FIRST = 0
) (
    input  logic              i_clk,
    input  glj_interp_u_t     i_grid [GRID_LEN],
    input  glj_interp_point_t i_point,
    output glj_iq_t           o_value,
    output logic              o_sat
);

  localparam int COMPONENTS = 2;
  localparam int PRODUCT_DELAY = 2;

  // Clock on which each step's result is registered, counted from the input
  localparam int SELECT_STAGE = 1;
  localparam int COEF_STAGE = SELECT_STAGE + 1;
  localparam int H2_STAGE = COEF_STAGE + PRODUCT_DELAY + 1;
  localparam int H1_STAGE = H2_STAGE + PRODUCT_DELAY + 1;
  localparam int SUM_STAGE = H1_STAGE + PRODUCT_DELAY + 1;
  localparam int OUT_STAGE = SUM_STAGE + 1;

  localparam int MU_DELAY = H2_STAGE;
  localparam int MU6_DELAY = H1_STAGE - PRODUCT_DELAY;
  localparam int W2_DELAY = H2_STAGE - 1 - COEF_STAGE;
  localparam int W1_DELAY = H1_STAGE - 1 - COEF_STAGE;
  localparam int Y0_DELAY = SUM_STAGE - 1 - COEF_STAGE;

  localparam int SIGNED_MU_W = MU_W + 1;
  localparam int SIGNED_MU6_W = MU6_W + 1;
  localparam int MU6_PRODUCT_W = MU_W + MU6_SCALE_W;
  localparam int P1_W = COEF_W + SIGNED_MU_W;
  localparam int P2_W = HORNER_W + SIGNED_MU_W;
  localparam int P3_W = HORNER_W + SIGNED_MU6_W;
  localparam int TOTAL_W = HORNER_W + 1;
  localparam int TOTAL_FRAC_W = U_FRAC_W + FINAL_GUARD_W;

  localparam logic [MU6_PRODUCT_W-1:0] MU6_ROUND = MU6_PRODUCT_W'(1) << (MU_W - 1);
  localparam logic signed [TOTAL_W-1:0] TOTAL_ROUND = TOTAL_W'(1) <<< (TOTAL_FRAC_W - 1);
  localparam logic signed [TOTAL_W-1:0] IQ_MAX = TOTAL_W'((1 << (IQ_W - 1)) - 1);
  localparam logic signed [TOTAL_W-1:0] IQ_MIN = -TOTAL_W'(1 << (IQ_W - 1));

  typedef logic signed [U_W-1:0] grid_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [HORNER_W-1:0] horner_t;

  // ==========================================================================
  // Window select
  // ==========================================================================

  grid_t y_r[COMPONENTS][4];

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < 4; tap++) begin
      y_r[0][tap] <= i_grid[FIRST+32'(i_point.select)+tap].i;
      y_r[1][tap] <= i_grid[FIRST+32'(i_point.select)+tap].q;
    end
  end

  // ==========================================================================
  // Fraction and mu/6
  // ==========================================================================

  logic [MU_W-1:0] mu_r[MU_DELAY];

  always_ff @(posedge i_clk) begin
    mu_r[0] <= i_point.mu;
    for (int stage = 1; stage < MU_DELAY; stage++) begin
      mu_r[stage] <= mu_r[stage-1];
    end
  end

  logic [MU6_PRODUCT_W-1:0] mu6_product;
  logic [MU6_PRODUCT_W-1:0] mu6_rounded;
  logic [        MU6_W-1:0] mu6_r       [MU6_DELAY];

  glj_mult #(
      .A_W   (MU_W),
      .B_W   (MU6_SCALE_W),
      .SIGNED(1'b0)
  ) u_mult_mu6 (
      .i_clk(i_clk),
      .i_a  (i_point.mu),
      .i_b  (MU6_SCALE),
      .o_p  (mu6_product)
  );

  assign mu6_rounded = mu6_product + MU6_ROUND;

  always_ff @(posedge i_clk) begin
    mu6_r[0] <= MU6_W'(mu6_rounded >> MU_W);
    for (int stage = 1; stage < MU6_DELAY; stage++) begin
      mu6_r[stage] <= mu6_r[stage-1];
    end
  end

  logic signed [ SIGNED_MU_W-1:0] mu_coef;
  logic signed [ SIGNED_MU_W-1:0] mu_h2;
  logic signed [SIGNED_MU6_W-1:0] mu6_h1;

  assign mu_coef = SIGNED_MU_W'(mu_r[COEF_STAGE-1]);
  assign mu_h2   = SIGNED_MU_W'(mu_r[H2_STAGE-1]);
  assign mu6_h1  = SIGNED_MU6_W'(mu6_r[MU6_DELAY-1]);

  // ==========================================================================
  // Per component
  // ==========================================================================

  logic signed [IQ_W-1:0] value_r[COMPONENTS];
  logic sat_r[COMPONENTS];

  for (genvar comp = 0; comp < COMPONENTS; comp++) begin : g_comp

    // Scaled coefficients 6 c3, 6 c2, 6 c1
    coef_t ym1;
    coef_t y0;
    coef_t y1;
    coef_t y2;
    coef_t outer_diff;
    coef_t inner_diff;
    coef_t outer_sum;
    coef_t w3_r;
    coef_t w2_r;
    coef_t w1_r;
    coef_t y0_r;

    assign ym1 = COEF_W'(y_r[comp][0]);
    assign y0 = COEF_W'(y_r[comp][1]);
    assign y1 = COEF_W'(y_r[comp][2]);
    assign y2 = COEF_W'(y_r[comp][3]);

    assign outer_diff = y2 - ym1;
    assign inner_diff = y0 - y1;
    assign outer_sum = ym1 + y1;

    always_ff @(posedge i_clk) begin
      w3_r <= outer_diff + (inner_diff <<< 1) + inner_diff;
      w2_r <= (outer_sum <<< 1) + outer_sum - (y0 <<< 2) - (y0 <<< 1);
      w1_r <= (y1 <<< 2) + (y1 <<< 1) - y2 - (y0 <<< 1) - y0 - (ym1 <<< 1);
      y0_r <= y0;
    end

    // Coefficient delays
    coef_t w2_d[W2_DELAY];
    coef_t w1_d[W1_DELAY];
    coef_t y0_d[Y0_DELAY];

    always_ff @(posedge i_clk) begin
      w2_d[0] <= w2_r;
      w1_d[0] <= w1_r;
      y0_d[0] <= y0_r;
      for (int stage = 1; stage < W2_DELAY; stage++) begin
        w2_d[stage] <= w2_d[stage-1];
      end
      for (int stage = 1; stage < W1_DELAY; stage++) begin
        w1_d[stage] <= w1_d[stage-1];
      end
      for (int stage = 1; stage < Y0_DELAY; stage++) begin
        y0_d[stage] <= y0_d[stage-1];
      end
    end

    // Horner step 1
    logic signed [P1_W-1:0] p1;
    horner_t h2_r;

    glj_mult #(
        .A_W   (COEF_W),
        .B_W   (SIGNED_MU_W),
        .SIGNED(1'b1)
    ) u_mult_c3 (
        .i_clk(i_clk),
        .i_a  (w3_r),
        .i_b  (mu_coef),
        .o_p  (p1)
    );

    always_ff @(posedge i_clk) begin
      h2_r <= HORNER_W'(p1 >>> MU_W) + HORNER_W'(w2_d[W2_DELAY-1]);
    end

    // Horner step 2
    logic signed [P2_W-1:0] p2;
    horner_t h1_r;

    glj_mult #(
        .A_W   (HORNER_W),
        .B_W   (SIGNED_MU_W),
        .SIGNED(1'b1)
    ) u_mult_c2 (
        .i_clk(i_clk),
        .i_a  (h2_r),
        .i_b  (mu_h2),
        .o_p  (p2)
    );

    always_ff @(posedge i_clk) begin
      h1_r <= HORNER_W'(p2 >>> MU_W) + HORNER_W'(w1_d[W1_DELAY-1]);
    end

    // Horner step 3, scaled by mu/6
    logic signed [P3_W-1:0] p3;
    logic signed [TOTAL_W-1:0] total_r;

    glj_mult #(
        .A_W   (HORNER_W),
        .B_W   (SIGNED_MU6_W),
        .SIGNED(1'b1)
    ) u_mult_c1 (
        .i_clk(i_clk),
        .i_a  (h1_r),
        .i_b  (mu6_h1),
        .o_p  (p3)
    );

    always_ff @(posedge i_clk) begin
      total_r <= TOTAL_W'(p3 >>> (MU6_FRAC_W - FINAL_GUARD_W)) +
          (TOTAL_W'(y0_d[Y0_DELAY-1]) <<< FINAL_GUARD_W) + TOTAL_ROUND;
    end

    // Round and clamp
    logic signed [TOTAL_W-1:0] rounded;

    assign rounded = total_r >>> TOTAL_FRAC_W;

    always_ff @(posedge i_clk) begin
      if (rounded > IQ_MAX) begin
        value_r[comp] <= IQ_MAX[IQ_W-1:0];
        sat_r[comp]   <= 1'b1;
      end else if (rounded < IQ_MIN) begin
        value_r[comp] <= IQ_MIN[IQ_W-1:0];
        sat_r[comp]   <= 1'b1;
      end else begin
        value_r[comp] <= rounded[IQ_W-1:0];
        sat_r[comp]   <= 1'b0;
      end
    end

  end

  assign o_value.i = value_r[0];
  assign o_value.q = value_r[1];
  assign o_sat = sat_r[0] || sat_r[1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (OUT_STAGE == FARROW_LATENCY)
    else $error("Farrow stages do not add up to FARROW_LATENCY");
  end
`endif

endmodule
