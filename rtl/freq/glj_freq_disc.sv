// ============================================================================
// glj_freq_disc.sv
// Normalised early-late discriminator for the DLL
// ============================================================================

module glj_freq_disc
  import glj_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic      [  CH_W-1:0] i_ch,
    input  logic      [ GEN_W-1:0] i_gen,
    input  logic      [UNIT_W-1:0] i_seg_unit,
    input  logic      [ MAG_W-1:0] i_mag_early,
    input  logic      [ MAG_W-1:0] i_mag_late,
    output glj_disc_t              o_disc
);

  localparam int DIVIDEND_W = 2 * MAG_W;
  localparam int DIVISOR_W = MAG_W + 1;
  localparam int QUOTIENT_W = DISC_W + 1;
  localparam int TAG_W = CH_W + GEN_W + UNIT_W + 2;
  localparam logic signed [DISC_W-1:0] DISC_MAX = {1'b0, {(DISC_W - 1) {1'b1}}};

  // ==========================================================================
  // Division
  // ==========================================================================

  logic signed [       MAG_W:0] difference;
  logic        [       MAG_W:0] sum;
  logic        [     MAG_W-1:0] difference_mag;
  logic        [     TAG_W-1:0] in_tag;
  logic                         out_valid;
  logic        [QUOTIENT_W-1:0] quotient;
  logic        [     TAG_W-1:0] out_tag;

  assign difference = $signed({1'b0, i_mag_late}) - $signed({1'b0, i_mag_early});
  assign sum = {1'b0, i_mag_late} + {1'b0, i_mag_early};
  assign difference_mag = MAG_W'((difference < 0) ? -difference : difference);
  assign in_tag = {i_ch, i_gen, i_seg_unit, difference < 0, sum == '0};

  glj_divider #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W),
      .QUOTIENT_W(QUOTIENT_W),
      .TAG_W     (TAG_W)
  ) u_divider (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid),
      .i_dividend({difference_mag, {MAG_W{1'b0}}}),
      .i_divisor (sum),
      .i_tag     (in_tag),
      .o_valid   (out_valid),
      .o_quotient(quotient),
      .o_tag     (out_tag)
  );

  // ==========================================================================
  // Rounding and sign
  // ==========================================================================

  // The quotient carries one bit below Q1.15 for rounding; +1.0 saturates
  logic      [      CH_W-1:0] out_ch;
  logic      [     GEN_W-1:0] out_gen;
  logic      [    UNIT_W-1:0] out_unit;
  logic                       out_negative;
  logic                       out_zero;
  logic      [QUOTIENT_W-1:0] rounded;
  logic                       disc_valid_r;
  glj_disc_t                  disc_r;

  assign {out_ch, out_gen, out_unit, out_negative, out_zero} = out_tag;
  assign rounded = (quotient + 1'b1) >> 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disc_valid_r <= 1'b0;
    end else begin
      disc_valid_r <= out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    disc_r.valid    <= 1'b0;
    disc_r.ch       <= out_ch;
    disc_r.gen      <= out_gen;
    disc_r.seg_unit <= out_unit;
    if (out_zero) begin
      disc_r.disc <= '0;
    end else if (out_negative) begin
      disc_r.disc <= DISC_W'(-rounded);
    end else if (rounded > QUOTIENT_W'(DISC_MAX)) begin
      disc_r.disc <= DISC_MAX;
    end else begin
      disc_r.disc <= DISC_W'(rounded);
    end
  end

  always_comb begin
    o_disc       = disc_r;
    o_disc.valid = disc_valid_r;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_magnitude_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (sum != '0)) |-> ({1'b0, difference_mag} <= sum));
`endif

endmodule
