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

  function automatic logic rate_clamps(sum_t value);
    return (value > RATE_MAX) || (value < RATE_MIN);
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

  tag_t                  disc;
  logic [CH_INDEX_W-1:0] disc_index;
  logic [CH_INDEX_W-1:0] early_index;

  assign disc = tag_r[PRODUCT_DELAY-1];
  assign disc_index = CH_INDEX_W'(disc.ch);
  assign early_index = CH_INDEX_W'(tag_r[0].ch);

  // ==========================================================================
  // Integrator table
  // ==========================================================================

  // The integrator keeps the KI product's fraction bits and is floored only
  // where the rate is formed; flooring each increment made it a ratchet that
  // walked the code phase one way at low SNR.
  typedef logic signed [RATE_W+KI_SHIFT-1:0] fine_t;
  typedef logic signed [RATE_W+KI_SHIFT:0] fine_sum_t;
  localparam fine_sum_t FINE_MAX = fine_sum_t'(RATE_MAX) <<< KI_SHIFT;
  localparam fine_sum_t FINE_MIN = -FINE_MAX;

  typedef struct packed {
    logic [GEN_W-1:0]  gen;
    logic [UNIT_W-1:0] unit_next;
    fine_t             integ;
  } row_t;

  localparam int ROW_W = $bits(row_t);

  // The row is read with the discriminator, two clocks ahead of its use, and
  // written on the clock of the update. Distance 2 is forwarded into the read
  // register and distance 1 at the update.
  row_t                    ram_row;
  row_t                    row_nxt;
  row_t                    last_row_r;
  logic                    last_valid_r;
  logic [  CH_INDEX_W-1:0] last_index_r;
  row_t                    read_row_r;
  logic                    read_written_r;
  logic [NUM_CHANNELS-1:0] written_r;
  logic                    forward_far;
  logic                    forward_near;

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(ROW_W)
  ) u_integ_ram (
      .i_clk    (i_clk),
      .i_wr_en  (disc.valid),
      .i_wr_addr(disc_index),
      .i_wr_data(row_nxt),
      .i_wr_mask('1),
      .i_rd_en  (i_disc.valid),
      .i_rd_addr(CH_INDEX_W'(i_disc.ch)),
      .o_rd_data(ram_row)
  );

  assign forward_far  = last_valid_r && (last_index_r == early_index);
  assign forward_near = last_valid_r && (last_index_r == disc_index);

  always_ff @(posedge i_clk) begin
    if (forward_far) begin
      read_row_r <= last_row_r;
    end else begin
      read_row_r <= ram_row;
    end
    read_written_r <= written_r[early_index] || forward_far;
    last_row_r     <= row_nxt;
    last_index_r   <= disc_index;
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else begin
      last_valid_r <= disc.valid;
    end
  end

  // Row written since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (disc.valid) begin
      written_r[disc_index] <= 1'b1;
    end
  end

  // ==========================================================================
  // Integrator
  // ==========================================================================

  // A new run restarts the integrator: a segment 0 that does not follow the
  // channel's own segment 65535, or the first discriminator of a generation.
  row_t      row;
  logic      row_written;
  logic      same_run;
  logic      continues;
  logic      restart;
  fine_t     integ_old;
  fine_t     integ_nxt;
  fine_sum_t integ_sum;
  logic      integ_clamped;
  rate_t     integ_rate;
  sum_t      kp_term;

  assign row = forward_near ? last_row_r : read_row_r;
  assign row_written = forward_near || read_written_r;
  assign same_run = row_written && (row.gen == disc.gen);
  assign continues = same_run && (disc.seg_unit == row.unit_next);
  assign restart = !same_run || ((disc.seg_unit == '0) && !continues);
  assign integ_old = restart ? '0 : row.integ;
  assign kp_term = RATE_SUM_W'(kp_product >>> KP_SHIFT);
  assign integ_sum = fine_sum_t'(integ_old) + fine_sum_t'(ki_product);
  assign integ_nxt   = (integ_sum > FINE_MAX) ? fine_t'(FINE_MAX) :
      (integ_sum < FINE_MIN) ? fine_t'(FINE_MIN) : fine_t'(integ_sum);
  assign integ_clamped = (integ_sum > FINE_MAX) || (integ_sum < FINE_MIN);
  assign integ_rate = rate_t'(integ_nxt >>> KI_SHIFT);

  assign row_nxt = '{gen: disc.gen, unit_next: disc.seg_unit + 1'b1, integ: integ_nxt};

  // ==========================================================================
  // Rate
  // ==========================================================================

  logic               sum_valid_r;
  logic  [  CH_W-1:0] sum_ch_r;
  logic  [ GEN_W-1:0] sum_gen_r;
  logic  [UNIT_W-1:0] sum_unit_r;
  rate_t              integ_sum_r;
  logic               integ_clamped_r;
  sum_t               kp_term_r;
  sum_t               rate_sum;

  always_ff @(posedge i_clk) begin
    sum_ch_r        <= disc.ch;
    sum_gen_r       <= disc.gen;
    sum_unit_r      <= disc.seg_unit;
    integ_sum_r     <= integ_rate;
    integ_clamped_r <= integ_clamped;
    kp_term_r       <= kp_term;
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= disc.valid;
    end
  end

  assign rate_sum = RATE_SUM_W'(integ_sum_r) + kp_term_r;

  // Clamp of I or r, carried with the entry
  always_ff @(posedge i_clk) begin
    o_dll_wr.ch          <= sum_ch_r;
    o_dll_wr.entry.gen   <= sum_gen_r;
    o_dll_wr.entry.kind  <= UNIT_SEGMENT;
    o_dll_wr.entry.unit  <= sum_unit_r;
    o_dll_wr.entry.sat   <= integ_clamped_r || rate_clamps(rate_sum);
    o_dll_wr.entry.value <= TABLE_VALUE_W'(clamp_rate(rate_sum));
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

  // Shadow copy in flops: the row in use must be the channel's last update,
  // whichever of the RAM and the two forwarding paths supplies it
  row_t shadow_r        [NUM_CHANNELS];
  logic shadow_written_r[NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    if (disc.valid) begin
      shadow_r[disc_index] <= row_nxt;
    end
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        shadow_written_r[ch] <= 1'b0;
      end
    end else if (disc.valid) begin
      shadow_written_r[disc_index] <= 1'b1;
    end
  end

  a_row_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      disc.valid |-> (row_written == shadow_written_r[disc_index]))
  else $error("integrator of channel %0d: written flag wrong", disc.ch);

  a_row_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (disc.valid && row_written) |-> (row == shadow_r[disc_index]))
  else $error("integrator of channel %0d differs from its last update", disc.ch);

  a_rate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dll_wr.valid |-> ($signed(
      o_dll_wr.entry.value
  ) <= TABLE_VALUE_W'(RATE_MAX) && $signed(
      o_dll_wr.entry.value
  ) >= TABLE_VALUE_W'(RATE_MIN)))
  else $error("DLL rate out of range");
`endif

endmodule
