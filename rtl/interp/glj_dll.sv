// ============================================================================
// glj_dll.sv
// Second-order DLL filter writing the rate table
// ============================================================================

module glj_dll
  import glj_pkg::*;
  import glj_interp_pkg::*;
#(
    parameter  int NUM_CHANNELS = 32,
    localparam int DLL_GAIN_W   = 16,
    localparam int CH_INDEX_W   = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic          [DLL_GAIN_W-1:0] i_dll_kp,
    input  logic          [DLL_GAIN_W-1:0] i_dll_ki,
    input  glj_disc_t                      i_disc,
    output glj_table_wr_t                  o_dll_wr
);

  localparam int SIGNED_DLL_GAIN_W = DLL_GAIN_W + 1;
  localparam int PRODUCT_W = SIGNED_DLL_GAIN_W + DISC_W;
  localparam int PRODUCT_DELAY = 2;

  // I += KI D 2^-20 and r = I + KP D 2^-12, in 2^-24 sample per chip with D in Q1.15
  localparam int KI_SHIFT = 20;
  localparam int KP_SHIFT = 12;

  // Rate and integrator are both held within +-2^-3 sample per chip
  localparam int RATE_SUM_W = RATE_W + 1;
  localparam logic signed [RATE_SUM_W-1:0] RATE_MAX = RATE_SUM_W'(1) <<< RATE_LIMIT_LOG2;
  localparam logic signed [RATE_SUM_W-1:0] RATE_MIN = -RATE_MAX;

  typedef logic signed [RATE_W-1:0] rate_t;
  typedef logic signed [RATE_SUM_W-1:0] sum_t;

  function automatic rate_t clamp_rate(sum_t value);
    if (value > RATE_MAX) begin
      return RATE_W'(RATE_MAX);
    end else if (value < RATE_MIN) begin
      return RATE_W'(RATE_MIN);
    end
    return RATE_W'(value);
  endfunction

  // ==========================================================================
  // Gain products
  // ==========================================================================

  logic signed [PRODUCT_W-1:0] ki_product;
  logic signed [PRODUCT_W-1:0] kp_product;

  glj_mult #(
      .A_W   (SIGNED_DLL_GAIN_W),
      .B_W   (DISC_W),
      .SIGNED(1'b1)
  ) u_mult_ki (
      .i_clk(i_clk),
      .i_a  ({1'b0, i_dll_ki}),
      .i_b  (i_disc.disc),
      .o_p  (ki_product)
  );

  glj_mult #(
      .A_W   (SIGNED_DLL_GAIN_W),
      .B_W   (DISC_W),
      .SIGNED(1'b1)
  ) u_mult_kp (
      .i_clk(i_clk),
      .i_a  ({1'b0, i_dll_kp}),
      .i_b  (i_disc.disc),
      .o_p  (kp_product)
  );

  // Discriminator tag, delayed to meet the products
  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [UNIT_W-1:0] seg_unit;
  } tag_t;

  tag_t tag_r[PRODUCT_DELAY];

  always_ff @(posedge i_clk) begin
    tag_r[0] <= '{
        valid: i_disc.valid,
        ch: i_disc.ch,
        gen: i_disc.gen,
        seg_unit: i_disc.seg_unit
    };
    for (int stage = 1; stage < PRODUCT_DELAY; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
    if (!i_rst_n) begin
      for (int stage = 0; stage < PRODUCT_DELAY; stage++) begin
        tag_r[stage].valid <= 1'b0;
      end
    end
  end

  tag_t disc;
  logic [CH_INDEX_W-1:0] disc_index;

  assign disc = tag_r[PRODUCT_DELAY-1];
  assign disc_index = CH_INDEX_W'(disc.ch);

  // ==========================================================================
  // Integrator
  // ==========================================================================

  // A new run restarts the integrator: a segment 0 that does not follow the
  // channel's own segment 65535, or the first discriminator of a generation.
  // The integrator keeps the KI product's fraction bits and is floored only
  // where the rate is formed; flooring each increment made it a ratchet that
  // walked the code phase one way at low SNR.
  typedef logic signed [RATE_W+KI_SHIFT-1:0] fine_t;
  typedef logic signed [RATE_W+KI_SHIFT:0] fine_sum_t;
  localparam fine_sum_t FINE_MAX = fine_sum_t'(RATE_MAX) <<< KI_SHIFT;
  localparam fine_sum_t FINE_MIN = -FINE_MAX;
  fine_t integ_r[NUM_CHANNELS];
  logic tag_valid_r[NUM_CHANNELS];
  logic [GEN_W-1:0] tag_gen_r[NUM_CHANNELS];
  logic [UNIT_W-1:0] tag_unit_r[NUM_CHANNELS];

  logic same_run;
  logic continues;
  logic restart;
  fine_t integ_old;
  fine_t integ_nxt;
  fine_sum_t integ_sum;
  rate_t integ_rate;
  sum_t kp_term;

  assign same_run  = tag_valid_r[disc_index] && (tag_gen_r[disc_index] == disc.gen);
  assign continues = same_run && (disc.seg_unit == tag_unit_r[disc_index] + 1'b1);
  assign restart   = !same_run || ((disc.seg_unit == '0) && !continues);
  assign integ_old = restart ? '0 : integ_r[disc_index];
  assign kp_term   = RATE_SUM_W'(kp_product >>> KP_SHIFT);
  assign integ_sum = fine_sum_t'(integ_old) + fine_sum_t'(ki_product);
  assign integ_nxt = (integ_sum > FINE_MAX) ? fine_t'(FINE_MAX) :
      (integ_sum < FINE_MIN) ? fine_t'(FINE_MIN) : fine_t'(integ_sum);
  assign integ_rate = rate_t'(integ_nxt >>> KI_SHIFT);

  always_ff @(posedge i_clk) begin
    if (disc.valid) begin
      integ_r[disc_index]    <= integ_nxt;
      tag_gen_r[disc_index]  <= disc.gen;
      tag_unit_r[disc_index] <= disc.seg_unit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        tag_valid_r[ch] <= 1'b0;
      end
    end else if (disc.valid) begin
      tag_valid_r[disc_index] <= 1'b1;
    end
  end

  // ==========================================================================
  // Rate
  // ==========================================================================

  logic               sum_valid_r;
  logic  [  CH_W-1:0] sum_ch_r;
  logic  [ GEN_W-1:0] sum_gen_r;
  logic  [UNIT_W-1:0] sum_unit_r;
  rate_t              integ_sum_r;
  sum_t               kp_term_r;

  always_ff @(posedge i_clk) begin
    sum_ch_r    <= disc.ch;
    sum_gen_r   <= disc.gen;
    sum_unit_r  <= disc.seg_unit;
    integ_sum_r <= integ_rate;
    kp_term_r   <= kp_term;
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= disc.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_dll_wr.ch          <= sum_ch_r;
    o_dll_wr.entry.gen   <= sum_gen_r;
    o_dll_wr.entry.kind  <= UNIT_SEGMENT;
    o_dll_wr.entry.unit  <= sum_unit_r;
    o_dll_wr.entry.value <= TABLE_VALUE_W'(clamp_rate(RATE_SUM_W'(integ_sum_r) + kp_term_r));
    if (!i_rst_n) begin
      o_dll_wr.valid <= 1'b0;
    end else begin
      o_dll_wr.valid <= sum_valid_r;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_disc_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_disc.valid |-> (32'(i_disc.ch) < NUM_CHANNELS))
  else $error("DLL discriminator for channel %0d", i_disc.ch);

  a_rate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dll_wr.valid |-> ($signed(
      o_dll_wr.entry.value
  ) <= TABLE_VALUE_W'(RATE_MAX) && $signed(
      o_dll_wr.entry.value
  ) >= TABLE_VALUE_W'(RATE_MIN)))
  else $error("DLL rate out of range");
`endif

endmodule
