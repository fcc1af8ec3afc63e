// ============================================================================
// glj_acq_decide.sv
// Threshold decision and peak positions
// ============================================================================

module glj_acq_decide
  import glj_pkg::*;
  import glj_acq_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_abort,
    input  logic                                   i_start,
    input  glj_acq_listed_t [       ACQ_PEAKS-1:0] i_list,
    input  logic            [     ACQ_NOISE_W-1:0] i_noise_sum,
    input  logic            [ACQ_CELL_COUNT_W-1:0] i_cells,
    input  logic            [ ACQ_THRESHOLD_W-1:0] i_threshold,
    input  logic            [       ACQ_POS_W-1:0] i_base2,
    input  logic            [       ACQ_POS_W-1:0] i_period4,
    output logic                                   o_done,
    output logic                                   o_detected,
    output glj_acq_peak_t   [       ACQ_PEAKS-1:0] o_peaks
);

  // peak energy x cells x 2^12 >= threshold x noise sum, both sides below
  // 2^60, built from 16 x 16 products
  localparam int THRESHOLD_FRAC_W = 12;
  localparam int DIGIT_W = 16;
  localparam int DIGIT_PROD_W = 2 * DIGIT_W;
  localparam int CMP_W = 62;
  localparam int CMP_HALF = CMP_W / 2;
  localparam int LATENCY = 6;

  localparam int E_LO = 0;
  localparam int E_HI = 1;
  localparam int N_0 = 2;
  localparam int N_1 = 3;
  localparam int N_2 = 4;
  localparam int PRODUCTS = 5;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  logic [LATENCY-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[LATENCY-2:0], i_start};
    end
  end

  assign o_done = stage_r[LATENCY-1];

  // ==========================================================================
  // Products
  // ==========================================================================

  logic [     DIGIT_W-1:0] op_a   [PRODUCTS];
  logic [     DIGIT_W-1:0] op_b   [PRODUCTS];
  logic [DIGIT_PROD_W-1:0] product[PRODUCTS];

  always_comb begin
    op_a[E_LO] = i_list[0].energy[DIGIT_W-1:0];
    op_a[E_HI] = i_list[0].energy[2*DIGIT_W-1:DIGIT_W];
    op_a[N_0]  = i_noise_sum[DIGIT_W-1:0];
    op_a[N_1]  = i_noise_sum[2*DIGIT_W-1:DIGIT_W];
    op_a[N_2]  = DIGIT_W'(i_noise_sum[ACQ_NOISE_W-1:2*DIGIT_W]);
    op_b[E_LO] = DIGIT_W'(i_cells);
    op_b[E_HI] = DIGIT_W'(i_cells);
    op_b[N_0]  = DIGIT_W'(i_threshold);
    op_b[N_1]  = DIGIT_W'(i_threshold);
    op_b[N_2]  = DIGIT_W'(i_threshold);
  end

  for (genvar index = 0; index < PRODUCTS; index++) begin : g_product
    glj_mult #(
        .A_W   (DIGIT_W),
        .B_W   (DIGIT_W),
        .SIGNED(1'b0)
    ) u_mult (
        .i_clk(i_clk),
        .i_a  (op_a[index]),
        .i_b  (op_b[index]),
        .o_p  (product[index])
    );
  end

  // ==========================================================================
  // Partial sums and comparison
  // ==========================================================================

  logic [  DIGIT_PROD_W:0] lhs_high_r;
  logic [     DIGIT_W-1:0] lhs_low_r;
  logic [  DIGIT_PROD_W:0] rhs_mid_r;
  logic [     DIGIT_W-1:0] rhs_low_r;
  logic [DIGIT_PROD_W-1:0] rhs_top_r;
  logic [       CMP_W-1:0] lhs_r;
  logic [       CMP_W-1:0] rhs_r;
  logic                    high_greater_r;
  logic                    high_equal_r;
  logic                    low_not_less_r;
  logic                    peak_seen_r;

  always_ff @(posedge i_clk) begin
    lhs_high_r <= (DIGIT_PROD_W + 1)'(product[E_HI]) +
        (DIGIT_PROD_W + 1)'(product[E_LO][DIGIT_PROD_W-1:DIGIT_W]);
    lhs_low_r <= product[E_LO][DIGIT_W-1:0];
    rhs_mid_r  <= (DIGIT_PROD_W + 1)'(product[N_1]) +
        (DIGIT_PROD_W + 1)'(product[N_0][DIGIT_PROD_W-1:DIGIT_W]);
    rhs_low_r <= product[N_0][DIGIT_W-1:0];
    rhs_top_r <= product[N_2];
  end

  always_ff @(posedge i_clk) begin
    lhs_r <= CMP_W'({lhs_high_r, lhs_low_r}) << THRESHOLD_FRAC_W;
    rhs_r <= CMP_W'({
      rhs_top_r + DIGIT_PROD_W'(rhs_mid_r[DIGIT_PROD_W:DIGIT_W]), rhs_mid_r[DIGIT_W-1:0], rhs_low_r
    });
  end

  always_ff @(posedge i_clk) begin
    high_greater_r <= lhs_r[CMP_W-1:CMP_HALF] > rhs_r[CMP_W-1:CMP_HALF];
    high_equal_r   <= lhs_r[CMP_W-1:CMP_HALF] == rhs_r[CMP_W-1:CMP_HALF];
    low_not_less_r <= lhs_r[CMP_HALF-1:0] >= rhs_r[CMP_HALF-1:0];
    peak_seen_r    <= i_list[0].valid && (i_list[0].energy != '0);
  end

  // An all-zero search is never a detection, whatever the threshold
  always_ff @(posedge i_clk) begin
    if (stage_r[LATENCY-2]) begin
      o_detected <= peak_seen_r && (high_greater_r || (high_equal_r && low_not_less_r));
    end
  end

  // ==========================================================================
  // Positions
  // ==========================================================================

  // Position 2 B0 + u - 1 modulo 4P, with 2 B0 below 4P and u below 4W <= 4P.
  // The quarter-chip is taken off because an ordinary cell of half-chip
  // hypothesis D peaks for a pilot at code phase D/2 - 1/4.
  logic [  ACQ_POS_W:0] position_sum_r  [ACQ_PEAKS];
  logic [  ACQ_POS_W:0] position_wrapped[ACQ_PEAKS];
  logic [  ACQ_POS_W:0] position_plain  [ACQ_PEAKS];
  logic [ACQ_POS_W-1:0] position_last;

  always_ff @(posedge i_clk) begin
    for (int rank = 0; rank < ACQ_PEAKS; rank++) begin
      position_sum_r[rank] <= (ACQ_POS_W + 1)'(i_base2) + (ACQ_POS_W + 1)'(i_list[rank].quarter);
    end
  end

  assign position_last = i_period4 - ACQ_POS_W'(1);

  // sum - 4P - 1 is sum plus the complement of 4P
  always_comb begin
    for (int rank = 0; rank < ACQ_PEAKS; rank++) begin
      position_wrapped[rank] = position_sum_r[rank] + ~((ACQ_POS_W + 1)'(i_period4));
      position_plain[rank]   = position_sum_r[rank] - (ACQ_POS_W + 1)'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      for (int rank = 0; rank < ACQ_PEAKS; rank++) begin
        if (!i_list[rank].valid) begin
          o_peaks[rank] <= '0;
        end else begin
          o_peaks[rank].energy <= i_list[rank].energy;
          if (position_sum_r[rank] == '0) begin
            o_peaks[rank].position <= position_last;
          end else if (position_sum_r[rank] > (ACQ_POS_W + 1)'(i_period4)) begin
            o_peaks[rank].position <= ACQ_POS_W'(position_wrapped[rank]);
          end else begin
            o_peaks[rank].position <= ACQ_POS_W'(position_plain[rank]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_inputs_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|stage_r) |-> ($stable(
      i_list
  ) && $stable(
      i_noise_sum
  ) && $stable(
      i_cells
  ) && $stable(
      i_threshold
  )))
  else $error("decision inputs changed during the decision");

  a_one_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (stage_r == '0))
  else $error("decision started while another is running");

  a_base_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_base2 < i_period4))
  else $error("window base beyond 4P");
`endif

endmodule
