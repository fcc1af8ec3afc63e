// ============================================================================
// glj_nco.sv
// Per-channel NCO and chip derotation
// ============================================================================

module glj_nco
  import glj_pkg::*;
  import glj_nco_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  glj_cfg_wr_t     i_cfg_wr,
    input  glj_interp_out_t i_interp,
    output glj_nco_out_t    o_nco
);

  localparam int ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  localparam int LANES = 3;
  localparam int LANE_EARLY = 0;
  localparam int LANE_PROMPT = 1;
  localparam int LANE_LATE = 2;

  localparam int PHASE_STAGES = 2;
  localparam int MULT_LATENCY = 2;
  localparam int DEROT_STAGES = MULT_LATENCY + 2;
  localparam int LATENCY = PHASE_STAGES + SINCOS_LATENCY + DEROT_STAGES;

  localparam logic signed [DEROT_SUM_W-1:0] DEROT_ROUND = DEROT_SUM_W'(1) << (DEROT_SHIFT - 1);
  localparam logic signed [IQ_W-1:0] IQ_MAX = {1'b0, {(IQ_W - 1) {1'b1}}};
  localparam logic signed [IQ_W-1:0] IQ_MIN = {1'b1, {(IQ_W - 1) {1'b0}}};

  // Sideband and chip ride along the phase and table stages. On acquire
  // samples the early lane carries the input sample instead of a chip value.
  typedef struct packed {
    glj_head_sb_t sb;
    glj_chip_t    chip;
  } nco_tag_t;

  localparam int TAG_W = $bits(nco_tag_t);

  // ==========================================================================
  // Input stage: phase and frequency reads, forwarding match
  // ==========================================================================

  logic     [ADDR_W-1:0] in_addr;
  logic                  in_write;
  nco_tag_t              in_tag;

  assign in_addr  = ADDR_W'(i_interp.sb.ch);
  assign in_write = i_interp.valid && i_interp.sb.active;

  always_comb begin
    in_tag = '{sb: i_interp.sb, chip: i_interp.chip};
    if (i_interp.sb.acq) begin
      in_tag.chip.early.i = IQ_W'(i_interp.sample.i);
      in_tag.chip.early.q = IQ_W'(i_interp.sample.q);
    end
  end

  logic                   update_valid_r;
  logic                   update_write_r;
  logic                   update_start_r;
  logic                   update_near_r;
  logic                   update_far_r;
  logic     [ ADDR_W-1:0] update_addr_r;
  logic     [ FREQ_W-1:0] update_fll_r;
  logic                   update_freq_ok_r;
  nco_tag_t               update_tag_r;

  logic                   write_valid_r;
  logic     [ ADDR_W-1:0] write_addr_r;
  logic     [PHASE_W-1:0] write_phase_r;
  logic     [PHASE_W-1:0] retire_phase_r;

  logic     [PHASE_W-1:0] ram_phase;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_valid_r <= 1'b0;
      update_write_r <= 1'b0;
      update_start_r <= 1'b0;
      update_near_r  <= 1'b0;
      update_far_r   <= 1'b0;
    end else begin
      update_valid_r <= i_interp.valid;
      update_write_r <= in_write;
      update_start_r <= i_interp.valid && i_interp.sb.start;
      update_near_r  <= update_write_r && (update_addr_r == in_addr);
      update_far_r   <= write_valid_r && (write_addr_r == in_addr);
    end
  end

  always_ff @(posedge i_clk) begin
    update_addr_r <= in_addr;
    update_fll_r  <= i_interp.fll_corr;
    update_tag_r  <= in_tag;
  end

  // ==========================================================================
  // Frequency copy
  // ==========================================================================

  logic                    freq_wr_en;
  logic [      ADDR_W-1:0] freq_wr_addr;
  logic [      FREQ_W-1:0] ram_freq;
  logic [NUM_CHANNELS-1:0] freq_written_r;

  assign freq_wr_en = i_cfg_wr.valid && (i_cfg_wr.field == CFG_NCO_FREQ) &&
      (32'(i_cfg_wr.ch) < NUM_CHANNELS);
  assign freq_wr_addr = ADDR_W'(i_cfg_wr.ch);

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(FREQ_W)
  ) u_freq_ram (
      .i_clk    (i_clk),
      .i_wr_en  (freq_wr_en),
      .i_wr_addr(freq_wr_addr),
      .i_wr_data(i_cfg_wr.data),
      .i_wr_mask('1),
      .i_rd_en  (i_interp.valid),
      .i_rd_addr(in_addr),
      .o_rd_data(ram_freq)
  );

  // A row not written since reset reads as zero, the reset value of CH_NCO_FREQ
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_written_r   <= '0;
      update_freq_ok_r <= 1'b0;
    end else begin
      if (freq_wr_en) begin
        freq_written_r[freq_wr_addr] <= 1'b1;
      end
      update_freq_ok_r <= freq_written_r[in_addr];
    end
  end

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(PHASE_W)
  ) u_phase_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write_valid_r),
      .i_wr_addr(write_addr_r),
      .i_wr_data(write_phase_r),
      .i_wr_mask('1),
      .i_rd_en  (i_interp.valid),
      .i_rd_addr(in_addr),
      .o_rd_data(ram_phase)
  );

  // ==========================================================================
  // Phase update
  // ==========================================================================

  logic [ FREQ_W-1:0] update_freq;
  logic [PHASE_W-1:0] phase_now;
  logic [PHASE_W-1:0] phase_nxt;

  assign update_freq = update_freq_ok_r ? ram_freq : '0;

  // The previous sample's phase is still in write_phase_r and the one before
  // in retire_phase_r, because the RAM returns old data on the clock of the
  // write.
  always_comb begin
    phase_now = ram_phase;
    if (update_far_r) begin
      phase_now = retire_phase_r;
    end
    if (update_near_r) begin
      phase_now = write_phase_r;
    end
    if (update_start_r) begin
      phase_now = '0;
    end
    phase_nxt = phase_now + update_freq + update_fll_r;
  end

  logic                   lookup_valid_r;
  logic     [PHASE_W-1:0] lookup_phase_r;
  nco_tag_t               lookup_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r  <= 1'b0;
      lookup_valid_r <= 1'b0;
    end else begin
      write_valid_r  <= update_write_r;
      lookup_valid_r <= update_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    write_addr_r   <= update_addr_r;
    write_phase_r  <= phase_nxt;
    retire_phase_r <= write_phase_r;
    lookup_phase_r <= phase_now;
    lookup_tag_r   <= update_tag_r;
  end

  // ==========================================================================
  // Cosine and sine
  // ==========================================================================

  logic                       wave_valid;
  logic signed [SINCOS_W-1:0] wave_cos;
  logic signed [SINCOS_W-1:0] wave_sin;
  logic        [   TAG_W-1:0] wave_tag_bits;
  nco_tag_t                   wave_tag;

  glj_nco_sincos #(
      .TAG_W(TAG_W)
  ) u_sincos (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lookup_valid_r),
      .i_phase(lookup_phase_r),
      .i_tag  (lookup_tag_r),
      .o_valid(wave_valid),
      .o_cos  (wave_cos),
      .o_sin  (wave_sin),
      .o_tag  (wave_tag_bits)
  );

  assign wave_tag = nco_tag_t'(wave_tag_bits);

  // ==========================================================================
  // Derotation by e^{-j theta}
  // ==========================================================================

  glj_iq_t                           lane_in      [LANES];
  logic signed [DEROT_PRODUCT_W-1:0] i_cos_product[LANES];
  logic signed [DEROT_PRODUCT_W-1:0] q_sin_product[LANES];
  logic signed [DEROT_PRODUCT_W-1:0] q_cos_product[LANES];
  logic signed [DEROT_PRODUCT_W-1:0] i_sin_product[LANES];

  assign lane_in[LANE_EARLY]  = wave_tag.chip.early;
  assign lane_in[LANE_PROMPT] = wave_tag.chip.prompt;
  assign lane_in[LANE_LATE]   = wave_tag.chip.late;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    glj_mult #(
        .A_W(IQ_W),
        .B_W(SINCOS_W)
    ) u_i_cos (
        .i_clk(i_clk),
        .i_a  (lane_in[lane].i),
        .i_b  (wave_cos),
        .o_p  (i_cos_product[lane])
    );

    glj_mult #(
        .A_W(IQ_W),
        .B_W(SINCOS_W)
    ) u_q_sin (
        .i_clk(i_clk),
        .i_a  (lane_in[lane].q),
        .i_b  (wave_sin),
        .o_p  (q_sin_product[lane])
    );

    glj_mult #(
        .A_W(IQ_W),
        .B_W(SINCOS_W)
    ) u_q_cos (
        .i_clk(i_clk),
        .i_a  (lane_in[lane].q),
        .i_b  (wave_cos),
        .o_p  (q_cos_product[lane])
    );

    glj_mult #(
        .A_W(IQ_W),
        .B_W(SINCOS_W)
    ) u_i_sin (
        .i_clk(i_clk),
        .i_a  (lane_in[lane].i),
        .i_b  (wave_sin),
        .o_p  (i_sin_product[lane])
    );
  end

  logic     product_valid_r[MULT_LATENCY];
  nco_tag_t product_tag_r  [MULT_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < MULT_LATENCY; stage++) begin
        product_valid_r[stage] <= 1'b0;
      end
    end else begin
      product_valid_r[0] <= wave_valid;
      for (int stage = 1; stage < MULT_LATENCY; stage++) begin
        product_valid_r[stage] <= product_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    product_tag_r[0] <= wave_tag;
    for (int stage = 1; stage < MULT_LATENCY; stage++) begin
      product_tag_r[stage] <= product_tag_r[stage-1];
    end
  end

  // Real and imaginary sums, rounding bias included
  logic                          sum_valid_r;
  nco_tag_t                      sum_tag_r;
  logic signed [DEROT_SUM_W-1:0] sum_i_r     [LANES];
  logic signed [DEROT_SUM_W-1:0] sum_q_r     [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= product_valid_r[MULT_LATENCY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    sum_tag_r <= product_tag_r[MULT_LATENCY-1];
    for (int lane = 0; lane < LANES; lane++) begin
      sum_i_r[lane] <= DEROT_SUM_W'(i_cos_product[lane]) + DEROT_SUM_W'(q_sin_product[lane]) +
          DEROT_ROUND;
      sum_q_r[lane] <= DEROT_SUM_W'(q_cos_product[lane]) - DEROT_SUM_W'(i_sin_product[lane]) +
          DEROT_ROUND;
    end
  end

  // ==========================================================================
  // Scaling and saturation
  // ==========================================================================

  function automatic logic signed [IQ_W-1:0] saturate(logic signed [DEROT_SCALED_W-1:0] value);
    if (value > DEROT_SCALED_W'(IQ_MAX)) begin
      return IQ_MAX;
    end else if (value < DEROT_SCALED_W'(IQ_MIN)) begin
      return IQ_MIN;
    end
    return IQ_W'(value);
  endfunction

  logic signed [DEROT_SCALED_W-1:0] scaled_i [LANES];
  logic signed [DEROT_SCALED_W-1:0] scaled_q [LANES];
  glj_iq_t                          lane_out [LANES];
  logic        [         LANES-1:0] lane_sat;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      scaled_i[lane] = DEROT_SCALED_W'(sum_i_r[lane] >>> DEROT_SHIFT);
      scaled_q[lane] = DEROT_SCALED_W'(sum_q_r[lane] >>> DEROT_SHIFT);
      lane_out[lane].i = saturate(scaled_i[lane]);
      lane_out[lane].q = saturate(scaled_q[lane]);
      lane_sat[lane]   = (lane_out[lane].i != IQ_W'(scaled_i[lane])) ||
          (lane_out[lane].q != IQ_W'(scaled_q[lane]));
    end
  end

  glj_nco_out_t out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r.valid <= 1'b0;
    end else begin
      out_r.valid <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r.sb          <= sum_tag_r.sb;
    out_r.acq_sample  <= lane_out[LANE_EARLY];
    out_r.chip        <= sum_tag_r.chip;
    out_r.chip.early  <= lane_out[LANE_EARLY];
    out_r.chip.prompt <= lane_out[LANE_PROMPT];
    out_r.chip.late   <= lane_out[LANE_LATE];
    out_r.chip.sat    <= sum_tag_r.chip.sat || (sum_tag_r.chip.valid && (lane_sat != '0));
  end

  assign o_nco = out_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  int unsigned settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 0;
    end else if (settled_r < LATENCY) begin
      settled_r <= settled_r + 1;
    end
  end

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_interp.valid |-> (32'(i_interp.sb.ch) < NUM_CHANNELS));

  a_no_chip_in_acquire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_interp.valid && i_interp.sb.acq) |-> !i_interp.chip.valid);

  a_start_is_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_interp.valid && i_interp.sb.start) |-> i_interp.sb.active);

  a_write_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_write_r |-> update_valid_r);

  a_acquire_never_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sum_valid_r && sum_tag_r.sb.acq) |-> !lane_sat[LANE_EARLY]);

  // Shadow copy in flops, for comparison with the frequency read
  logic [FREQ_W-1:0] freq_shadow_r [NUM_CHANNELS];
  logic [FREQ_W-1:0] freq_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        freq_shadow_r[ch] <= '0;
      end
    end else if (freq_wr_en) begin
      freq_shadow_r[freq_wr_addr] <= i_cfg_wr.data;
    end
    freq_expect_r <= freq_shadow_r[in_addr];
  end

  // A write on the clock of the read is seen by later samples only
  a_freq_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_write_r |-> (update_freq == freq_expect_r))
  else $error("frequency of channel %0d differs from its last write", update_addr_r);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (settled_r == LATENCY) |-> (o_nco.valid == $past(
      i_interp.valid, LATENCY
  )));
`endif

endmodule
