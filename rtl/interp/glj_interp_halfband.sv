// ============================================================================
// glj_interp_halfband.sv
// Half-band upsampler onto the four-per-chip grid
// ============================================================================

module glj_interp_halfband
  import glj_pkg::*;
  import glj_interp_pkg::*;
(
    input  logic          i_clk,
    input  glj_sample_t   i_window[WINDOW_LEN],
    output glj_interp_u_t o_grid  [  GRID_LEN]
);

  localparam int COMPONENTS = 2;
  localparam int EVEN_DELAY = HB_LATENCY;
  localparam int CSD_W = HB_COEF_W + 1;
  localparam logic signed [HB_SUM_W-1:0] ROUND_HALF = HB_SUM_W'(1) <<< (HB_COEF_FRAC_W - U_FRAC_W - 1);

  localparam logic signed [HB_COEF_W-1:0] HB_COEF[HB_TAPS] = '{
      HB_COEF0,
      HB_COEF1,
      HB_COEF2,
      HB_COEF3
  };

  typedef logic signed [HB_PAIR_W-1:0] pair_t;
  typedef logic signed [HB_PROD_W-1:0] product_t;
  typedef logic signed [HB_SUM_W-1:0] sum_t;

  // ==========================================================================
  // Coefficient digits
  // ==========================================================================

  // Canonical signed digits: a set bit of the plus mask is a digit +1, of the
  // minus mask a digit -1. The four coefficients need 21 nonzero digits.
  function automatic logic [CSD_W-1:0] csd_mask(logic signed [HB_COEF_W-1:0] coefficient,
                                                bit minus);
    logic signed [CSD_W:0] rest;
    logic [CSD_W-1:0] mask;
    rest = (CSD_W + 1)'(coefficient);
    mask = '0;
    for (int position = 0; position < CSD_W; position++) begin
      if (rest[0]) begin
        if (rest[1]) begin
          mask[position] = minus;
          rest = rest + 1'b1;
        end else begin
          mask[position] = !minus;
          rest = rest - 1'b1;
        end
      end
      rest = rest >>> 1;
    end
    return mask;
  endfunction

  // Bit position of the n-th set bit of a digit mask
  function automatic int digit_position(logic [CSD_W-1:0] mask, int n);
    int seen;
    seen = 0;
    for (int position = 0; position < CSD_W; position++) begin
      if (mask[position]) begin
        if (seen == n) return position;
        seen++;
      end
    end
    return 0;
  endfunction

  // ==========================================================================
  // Symmetric pairs
  // ==========================================================================

  pair_t pair_r[COMPONENTS][HB_OUTPUTS][HB_TAPS];

  always_ff @(posedge i_clk) begin
    for (int out = 0; out < HB_OUTPUTS; out++) begin
      for (int tap = 0; tap < HB_TAPS; tap++) begin
        pair_r[0][out][tap] <= HB_PAIR_W'(i_window[HB_FIRST_CENTRE+out-tap].i) +
            HB_PAIR_W'(i_window[HB_FIRST_CENTRE+out+1+tap].i);
        pair_r[1][out][tap] <= HB_PAIR_W'(i_window[HB_FIRST_CENTRE+out-tap].q) +
            HB_PAIR_W'(i_window[HB_FIRST_CENTRE+out+1+tap].q);
      end
    end
  end

  // ==========================================================================
  // Tap products by shift and add
  // ==========================================================================

  product_t product_r[COMPONENTS][HB_OUTPUTS][HB_TAPS];

  for (genvar tap = 0; tap < HB_TAPS; tap++) begin : g_tap
    localparam logic [CSD_W-1:0] PLUS = csd_mask(HB_COEF[tap], 1'b0);
    localparam logic [CSD_W-1:0] MINUS = csd_mask(HB_COEF[tap], 1'b1);
    localparam int TERMS = $countones(PLUS | MINUS);

    for (genvar comp = 0; comp < COMPONENTS; comp++) begin : g_comp
      for (genvar out = 0; out < HB_OUTPUTS; out++) begin : g_out
        product_t term[TERMS];
        product_t tree[TERMS];

        for (genvar digit = 0; digit < TERMS; digit++) begin : g_digit
          localparam int SHIFT = digit_position(PLUS | MINUS, digit);
          product_t shifted;
          assign shifted = HB_PROD_W'(pair_r[comp][out][tap]) <<< SHIFT;
          assign term[digit] = MINUS[SHIFT] ? -shifted : shifted;
        end

        // Balanced adder tree over the digits
        always_comb begin
          tree = term;
          for (int stride = 1; stride < TERMS; stride = stride * 2) begin
            for (int index = 0; index + stride < TERMS; index = index + 2 * stride) begin
              tree[index] = tree[index] + tree[index+stride];
            end
          end
        end

        always_ff @(posedge i_clk) begin
          product_r[comp][out][tap] <= tree[0];
        end
      end
    end
  end

  // ==========================================================================
  // Tap sums
  // ==========================================================================

  glj_interp_u_t odd_r[HB_OUTPUTS];

  function automatic logic signed [U_W-1:0] tap_sum(product_t products[HB_TAPS]);
    sum_t sum;
    sum = ROUND_HALF + HB_SUM_W'(products[0]) + HB_SUM_W'(products[1]);
    sum = sum + (HB_SUM_W'(products[2]) + HB_SUM_W'(products[3]));
    return U_W'(sum >>> (HB_COEF_FRAC_W - U_FRAC_W));
  endfunction

  always_ff @(posedge i_clk) begin
    for (int out = 0; out < HB_OUTPUTS; out++) begin
      odd_r[out].i <= tap_sum(product_r[0][out]);
      odd_r[out].q <= tap_sum(product_r[1][out]);
    end
  end

  // ==========================================================================
  // Even samples
  // ==========================================================================

  // Even grid points are the window samples x[4..7], delayed to meet the sums
  glj_sample_t even_r[EVEN_DELAY][HB_OUTPUTS-1];

  always_ff @(posedge i_clk) begin
    for (int out = 0; out < HB_OUTPUTS - 1; out++) begin
      even_r[0][out] <= i_window[HB_FIRST_CENTRE+1+out];
    end
    for (int stage = 1; stage < EVEN_DELAY; stage++) begin
      even_r[stage] <= even_r[stage-1];
    end
  end

  // ==========================================================================
  // Grid
  // ==========================================================================

  always_comb begin
    for (int out = 0; out < HB_OUTPUTS; out++) begin
      o_grid[2*out] = odd_r[out];
    end
    for (int out = 0; out < HB_OUTPUTS - 1; out++) begin
      o_grid[2*out+1].i = U_W'(even_r[EVEN_DELAY-1][out].i) <<< U_FRAC_W;
      o_grid[2*out+1].q = U_W'(even_r[EVEN_DELAY-1][out].q) <<< U_FRAC_W;
    end
  end

endmodule
