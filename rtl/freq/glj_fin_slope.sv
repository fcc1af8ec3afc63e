// ============================================================================
// glj_fin_slope.sv
// Interval slope, record frequency and track FLL request
// ============================================================================

module glj_fin_slope
  import glj_pkg::*;
  import glj_freq_pkg::*;
#(
    parameter int NUM_CHANNELS = 32,
    parameter bit FLL_EN = 1'b1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                  [ GEN_W-1:0] i_gen            [NUM_CHANNELS],
    input  glj_cfg_wr_t                        i_cfg_wr,
    input  glj_loop_cfg_t                      i_loop_cfg,
    input  logic                               i_snapshot_valid,
    input  glj_freq_snapshot_t                 i_snapshot,
    output logic                               o_correction_read,
    output logic                  [  CH_W-1:0] o_correction_ch,
    input  logic                  [FREQ_W-1:0] i_correction,
    input  logic                  [FREQ_W-1:0] i_correction_prev,
    output logic                               o_fll_valid,
    input  logic                               i_fll_ready,
    output glj_freq_fll_request_t              o_fll_request,
    output logic                               o_freq_lock_valid,
    output logic                  [  CH_W-1:0] o_freq_lock_ch,
    output logic                               o_freq_lock,
    output logic                               o_slope_write,
    output logic                  [  CH_W-1:0] o_slope_ch,
    output glj_fin_slope_t                     o_slope,
    output glj_fin_tag_t                       o_slope_tag
);

  localparam int CH_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int LIMB_W = 16;
  localparam int LIMB_OP_W = LIMB_W + 1;
  localparam int COUNT_OP_W = INTERVAL_W + 1;
  localparam int SCALE_PROD_W = LIMB_OP_W + COUNT_OP_W;
  localparam int LIMB_PROD_W = 2 * LIMB_OP_W;
  localparam int PRODUCT_W = SUM_W + RECIP_MANT_W;
  localparam int HALF_W = SUM_W + 1;
  localparam int A_LIMBS = SUM_W / LIMB_W;
  localparam int B_LIMBS = RECIP_MANT_W / LIMB_W;

  // Stages of one clock each. A snapshot uses each multiplier on three
  // stages, from ST_SCALE and from ST_SLOPE.
  localparam int STAGES = 17;
  localparam int ST_SCALE = 0;
  localparam int ST_NUMERATOR = 4;
  localparam int ST_SLOPE = 5;
  localparam int ST_SHIFT = 10;
  localparam int ST_NCO_ERR = ST_SHIFT + 2;
  localparam int ST_LIMIT = ST_NCO_ERR + 1;
  localparam int ST_BASE = ST_LIMIT + 1;
  localparam int ST_FREQ = ST_BASE + 1;
  localparam int ST_OUT = ST_FREQ + 1;
  localparam int A_LIMB_IDX_W = 2;

  // ==========================================================================
  // Stage tags
  // ==========================================================================

  logic         [STAGES-1:0] valid_r;
  glj_fin_tag_t              tag_r   [STAGES];
  glj_fin_tag_t              tag_in;

  assign tag_in.ch             = i_snapshot.ch;
  assign tag_in.gen            = i_snapshot.gen;
  assign tag_in.interval_unit  = i_snapshot.interval_unit;
  assign tag_in.segments       = i_snapshot.segments;
  assign tag_in.first_interval = i_snapshot.first_interval;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_snapshot_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= tag_in;
    for (int stage = 1; stage < STAGES; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  // ==========================================================================
  // Numerator, 2 sum jphi - (N - 1) sum phi
  // ==========================================================================

  // Snapshots are at least three clocks apart, so a register loaded on one
  // stage holds its value for the next two, and the limb products of one
  // snapshot share a multiplier over three clocks
  logic signed [       SUM_W-1:0] phi_r;
  logic signed [       SUM_W-1:0] jphi_r;
  logic        [  INTERVAL_W-1:0] count_less_one_r;
  logic        [ A_LIMB_IDX_W-1:0] scale_limb;
  logic        [   LIMB_OP_W-1:0] scale_operand;
  logic        [SCALE_PROD_W-1:0] scale_prod;
  logic signed [       SUM_W-1:0] numerator_acc_r;
  logic signed [       SUM_W-1:0] numerator_r;
  logic signed [       SUM_W-1:0] scale_term;

  always_ff @(posedge i_clk) begin
    if (i_snapshot_valid) begin
      phi_r            <= i_snapshot.sum_phi;
      jphi_r           <= i_snapshot.sum_jphi;
      count_less_one_r <= i_snapshot.segments - 1'b1;
    end
  end

  assign scale_limb = valid_r[ST_SCALE] ? A_LIMB_IDX_W'(0) :
      valid_r[ST_SCALE+1] ? A_LIMB_IDX_W'(1) : A_LIMB_IDX_W'(2);
  assign scale_operand = (scale_limb == A_LIMB_IDX_W'(A_LIMBS - 1)) ?
      {phi_r[LIMB_W*scale_limb+LIMB_W-1], phi_r[LIMB_W*scale_limb+:LIMB_W]} :
      {1'b0, phi_r[LIMB_W*scale_limb+:LIMB_W]};

  glj_mult #(
      .A_W   (LIMB_OP_W),
      .B_W   (COUNT_OP_W),
      .SIGNED(1'b1)
  ) u_scale_mult (
      .i_clk(i_clk),
      .i_a  (scale_operand),
      .i_b  ({1'b0, count_less_one_r}),
      .o_p  (scale_prod)
  );

  assign scale_term = SUM_W'($signed(scale_prod));

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_SCALE+2]) begin
      numerator_acc_r <= (jphi_r <<< 1) - scale_term;
    end else if (valid_r[ST_SCALE+3]) begin
      numerator_acc_r <= numerator_acc_r - (scale_term <<< LIMB_W);
    end
    if (valid_r[ST_NUMERATOR]) begin
      numerator_r <= numerator_acc_r - (scale_term <<< (2 * LIMB_W));
    end
  end

  // ==========================================================================
  // Reciprocal of the regression denominator
  // ==========================================================================

  logic [RECIP_MANT_W-1:0] table_mantissa;
  logic [ RECIP_EXP_W-1:0] table_exponent;
  logic [RECIP_MANT_W-1:0] mantissa_r;
  logic [ RECIP_EXP_W-1:0] shift_r        [ST_SHIFT:ST_NUMERATOR+1];
  logic                    slope_zero_r   [ST_SHIFT:ST_NUMERATOR+1];

  glj_recip_table u_recip_table (
      .i_segments(tag_r[ST_NUMERATOR].segments),
      .o_mantissa(table_mantissa),
      .o_exponent(table_exponent)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_NUMERATOR]) begin
      mantissa_r <= table_mantissa;
    end
    shift_r[ST_NUMERATOR+1]      <= table_exponent - RECIP_EXP_W'(FREQ_FINE_SHIFT + 1);
    slope_zero_r[ST_NUMERATOR+1] <= (table_mantissa == '0);
    for (int stage = ST_NUMERATOR + 2; stage <= ST_SHIFT; stage++) begin
      shift_r[stage]      <= shift_r[stage-1];
      slope_zero_r[stage] <= slope_zero_r[stage-1];
    end
  end

  // ==========================================================================
  // Slope product, numerator times mantissa
  // ==========================================================================

  // Limb k of the signed numerator times both limbs of the unsigned
  // mantissa on the k-th clock, accumulated two clocks later
  logic [ A_LIMB_IDX_W-1:0] slope_limb;
  logic [   LIMB_OP_W-1:0] slope_operand;
  logic [ LIMB_PROD_W-1:0] slope_prod     [B_LIMBS];
  logic signed [PRODUCT_W-1:0] slope_term;
  logic signed [PRODUCT_W-1:0] product_acc_r;
  logic signed [PRODUCT_W-1:0] product_r;

  assign slope_limb = valid_r[ST_SLOPE] ? A_LIMB_IDX_W'(0) :
      valid_r[ST_SLOPE+1] ? A_LIMB_IDX_W'(1) : A_LIMB_IDX_W'(2);
  assign slope_operand = (slope_limb == A_LIMB_IDX_W'(A_LIMBS - 1)) ?
      {numerator_r[LIMB_W*slope_limb+LIMB_W-1], numerator_r[LIMB_W*slope_limb+:LIMB_W]} :
      {1'b0, numerator_r[LIMB_W*slope_limb+:LIMB_W]};

  for (genvar b_limb = 0; b_limb < B_LIMBS; b_limb++) begin : g_slope
    glj_mult #(
        .A_W   (LIMB_OP_W),
        .B_W   (LIMB_OP_W),
        .SIGNED(1'b1)
    ) u_mult (
        .i_clk(i_clk),
        .i_a  (slope_operand),
        .i_b  ({1'b0, mantissa_r[LIMB_W*b_limb+:LIMB_W]}),
        .o_p  (slope_prod[b_limb])
    );
  end

  assign slope_term = PRODUCT_W'($signed(slope_prod[0])) +
      (PRODUCT_W'($signed(slope_prod[1])) <<< LIMB_W);

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_SLOPE+2]) begin
      product_acc_r <= slope_term;
    end else if (valid_r[ST_SLOPE+3]) begin
      product_acc_r <= product_acc_r + (slope_term <<< LIMB_W);
    end
    if (valid_r[ST_SHIFT-1]) begin
      product_r <= product_acc_r + (slope_term <<< (2 * LIMB_W));
    end
  end

  // ==========================================================================
  // Configuration table
  // ==========================================================================

  localparam int CFG_W = $bits(glj_freq_fin_cfg_t);

  logic                              cfg_write;
  glj_freq_fin_cfg_t                 cfg_write_data;
  glj_freq_fin_cfg_t                 cfg_write_mask;
  logic              [    CFG_W-1:0] cfg_read_bits;
  glj_freq_fin_cfg_t                 cfg_read;
  glj_freq_fin_cfg_t                 cfg_r;
  glj_freq_fin_cfg_t                 cfg_hold_r;
  logic                              cfg_write_period;
  logic                              cfg_write_nco;
  logic              [CH_ADDR_W-1:0] cfg_write_addr;
  logic              [CH_ADDR_W-1:0] cfg_read_addr;
  logic                              cfg_read_en;

  assign cfg_write_addr = CH_ADDR_W'(i_cfg_wr.ch);
  assign cfg_write_period = i_cfg_wr.valid && (i_cfg_wr.field == CFG_PERIOD) &&
      (32'(cfg_write_addr) < NUM_CHANNELS);
  assign cfg_write_nco = i_cfg_wr.valid && (i_cfg_wr.field == CFG_NCO_FREQ) &&
      (32'(cfg_write_addr) < NUM_CHANNELS);
  assign cfg_write = cfg_write_period || cfg_write_nco;

  assign cfg_write_data.period = CHIP_W'(i_cfg_wr.data);
  assign cfg_write_data.nco_freq = i_cfg_wr.data;
  assign cfg_write_mask.period = {CHIP_W{cfg_write_period}};
  assign cfg_write_mask.nco_freq = {FREQ_W{cfg_write_nco}};

  assign cfg_read_en = valid_r[ST_NCO_ERR];
  assign cfg_read_addr = CH_ADDR_W'(tag_r[ST_NCO_ERR].ch);

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .i_clk    (i_clk),
      .i_wr_en  (cfg_write),
      .i_wr_addr(cfg_write_addr),
      .i_wr_data(cfg_write_data),
      .i_wr_mask(cfg_write_mask),
      .i_rd_en  (cfg_read_en),
      .i_rd_addr(cfg_read_addr),
      .o_rd_data(cfg_read_bits)
  );

  // A field written on the clock of the read is missing from the row, so
  // the write is kept and replaces that field on the next clock
  logic period_hit_r;
  logic nco_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_hit_r <= 1'b0;
      nco_hit_r    <= 1'b0;
    end else if (cfg_read_en) begin
      period_hit_r <= cfg_write_period && (cfg_write_addr == cfg_read_addr);
      nco_hit_r    <= cfg_write_nco && (cfg_write_addr == cfg_read_addr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cfg_read_en) begin
      cfg_hold_r <= cfg_write_data;
    end
  end

  always_comb begin
    cfg_read = glj_freq_fin_cfg_t'(cfg_read_bits);
    if (period_hit_r) begin
      cfg_read.period = cfg_hold_r.period;
    end
    if (nco_hit_r) begin
      cfg_read.nco_freq = cfg_hold_r.nco_freq;
    end
  end

  logic [CHIP_W-1:0] period_r[ST_OUT:ST_FREQ];

  always_ff @(posedge i_clk) begin
    cfg_r               <= cfg_read;
    period_r[ST_FREQ]   <= cfg_r.period;
    period_r[ST_OUT]    <= period_r[ST_FREQ];
  end

  // ==========================================================================
  // Fine residual and FLL error
  // ==========================================================================

  function automatic logic signed [HALF_W-1:0] clamp_half(logic signed [PRODUCT_W-1:0] value);
    logic signed [PRODUCT_W-1:0] limit;
    limit = PRODUCT_W'({1'b0, {(HALF_W - 1) {1'b1}}});
    if (value > limit) begin
      return HALF_W'(limit);
    end else if (value < -limit - 1) begin
      return HALF_W'(-limit - 1);
    end
    return HALF_W'(value);
  endfunction

  // The error is limited symmetrically, so -2^23 is limited as well
  localparam logic signed [REC_FREQ_W-1:0] ERR_LIMIT = REC_FREQ_W'({1'b0, {(FLL_ERR_W - 1) {1'b1}}});

  function automatic logic signed [FLL_ERR_W-1:0] clamp_err(logic signed [REC_FREQ_W-1:0] value);
    if (value > ERR_LIMIT) begin
      return FLL_ERR_W'(ERR_LIMIT);
    end else if (value < -ERR_LIMIT) begin
      return FLL_ERR_W'(-ERR_LIMIT);
    end
    return FLL_ERR_W'(value);
  endfunction

  function automatic logic err_limited(logic signed [REC_FREQ_W-1:0] value);
    return (value > ERR_LIMIT) || (value < -ERR_LIMIT);
  endfunction

  logic signed [    HALF_W-1:0] fine_half_r;
  logic signed [     SUM_W-1:0] fine_r          [ST_FREQ:ST_NCO_ERR];
  logic signed [REC_FREQ_W-1:0] nco_err_r;
  logic signed [REC_FREQ_W-1:0] nco_err_abs_r;
  logic signed [ FLL_ERR_W-1:0] fll_err_r       [ ST_OUT:ST_BASE];
  logic                         err_limited_r   [ ST_OUT:ST_BASE];
  logic        [    FREQ_W-1:0] correction_force_r;
  logic        [    FREQ_W-1:0] base_freq_r;
  logic                         freq_lock_r     [ ST_OUT:ST_FREQ];
  logic signed [REC_FREQ_W-1:0] freq_r;
  logic                         live_r;

  always_ff @(posedge i_clk) begin
    fine_half_r <= slope_zero_r[ST_SHIFT] ? '0 : clamp_half(product_r >>> shift_r[ST_SHIFT]);
    fine_r[ST_NCO_ERR] <= SUM_W'((fine_half_r + 1'b1) >>> 1);
    for (int stage = ST_NCO_ERR + 1; stage <= ST_FREQ; stage++) begin
      fine_r[stage] <= fine_r[stage-1];
    end

    nco_err_r <= REC_FREQ_W'((fine_r[ST_NCO_ERR] + SUM_W'(1 << (REC_EXTRA_W - 1))) >>> REC_EXTRA_W);

    nco_err_abs_r <= nco_err_r[REC_FREQ_W-1] ? -nco_err_r : nco_err_r;
    correction_force_r <= tag_r[ST_LIMIT].first_interval ? i_correction : i_correction_prev;
    fll_err_r[ST_BASE] <= clamp_err(nco_err_r);
    err_limited_r[ST_BASE] <= err_limited(nco_err_r);
    for (int stage = ST_BASE + 1; stage <= ST_OUT; stage++) begin
      fll_err_r[stage]     <= fll_err_r[stage-1];
      err_limited_r[stage] <= err_limited_r[stage-1];
    end

    base_freq_r <= cfg_r.nco_freq + (FLL_EN ? correction_force_r : '0);
    freq_lock_r[ST_FREQ] <= (nco_err_abs_r < REC_FREQ_W'(i_loop_cfg.freq_lock_threshold));

    freq_r <= ({REC_FREQ_W'($signed(base_freq_r))} <<< REC_EXTRA_W) + REC_FREQ_W'(fine_r[ST_FREQ]);
    freq_lock_r[ST_OUT] <= freq_lock_r[ST_FREQ];
    live_r <= (tag_r[ST_FREQ].gen == i_gen[CH_ADDR_W'(tag_r[ST_FREQ].ch)]);
  end

  // The channel's previous update left this lane at least one segment
  // before the correction read and its own update leaves after it, so the
  // row holds C after interval k - 1 and the previous C after interval k - 2
  assign o_correction_read = valid_r[ST_NCO_ERR];
  assign o_correction_ch   = tag_r[ST_NCO_ERR].ch;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic                  out_live;
  logic                  request_push;
  logic                  request_full;
  logic                  request_empty;
  logic                  request_pop;
  glj_freq_fll_request_t request_in;
  logic [$bits(glj_freq_fll_request_t)-1:0] request_head_bits;
  logic [                            1:0] request_count;

  assign out_live = valid_r[ST_OUT] && live_r;

  assign request_in.ch    = tag_r[ST_OUT].ch;
  assign request_in.gen   = tag_r[ST_OUT].gen;
  assign request_in.kind  = UNIT_INTERVAL;
  assign request_in.unit  = tag_r[ST_OUT].interval_unit;
  assign request_in.err   = fll_err_r[ST_OUT];
  assign request_in.clear = 1'b0;

  assign request_push = FLL_EN && out_live;
  assign request_pop  = i_fll_ready && !request_empty;

  // A track request waits at most one clock behind a segment request,
  // because segment requests are at least three clocks apart
  glj_fifo #(
      .WIDTH($bits(glj_freq_fll_request_t)),
      .DEPTH(2)
  ) u_request_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (request_push),
      .i_push_data(request_in),
      .o_full     (request_full),
      .i_pop      (request_pop),
      .o_pop_data (request_head_bits),
      .o_empty    (request_empty),
      .o_count    (request_count)
  );

  assign o_fll_valid   = !request_empty;
  assign o_fll_request = glj_freq_fll_request_t'(request_head_bits);

  assign o_freq_lock_valid = out_live;
  assign o_freq_lock_ch    = tag_r[ST_OUT].ch;
  assign o_freq_lock       = freq_lock_r[ST_OUT];

  assign o_slope_write       = valid_r[ST_OUT];
  assign o_slope_ch          = tag_r[ST_OUT].ch;
  assign o_slope.freq        = freq_r;
  assign o_slope.freq_lock   = freq_lock_r[ST_OUT];
  assign o_slope.err_limited = err_limited_r[ST_OUT];
  assign o_slope.period      = period_r[ST_OUT];
  assign o_slope_tag         = tag_r[ST_OUT];

  logic unused_cfg;
  assign unused_cfg = ^{i_loop_cfg.interval_n, i_loop_cfg.dll_kp, i_loop_cfg.dll_ki,
                        i_loop_cfg.fll_kp_pullin, i_loop_cfg.fll_ki_pullin,
                        i_loop_cfg.fll_kp_track, i_loop_cfg.fll_ki_track,
                        i_loop_cfg.disc_gain, i_loop_cfg.lock_threshold, i_loop_cfg.lock_max,
                        i_snapshot.sum_cross, i_snapshot.sum_power, i_snapshot.sum_dt,
                        i_snapshot.t_first, i_snapshot.t_mid, i_snapshot.c_mid,
                        i_snapshot.sum_mag, i_snapshot.sat, i_snapshot.code_lock,
                        request_count, product_r[PRODUCT_W-1:PRODUCT_W-1]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_request_fifo_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_push |-> !request_full);

  // The track request is accepted within two clocks of leaving the lane
  a_request_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fll_valid && !i_fll_ready) |=> (request_pop || request_empty));

  a_interval_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[0] |-> ((tag_r[0].segments != '0) &&
                      (32'(tag_r[0].segments) <= MAX_INTERVAL)));

  a_period_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[ST_BASE] |-> (cfg_r.period > CHIP_W'(1)));

  a_snapshots_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snapshot_valid |-> !(valid_r[0] || valid_r[1]));

  c_period_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[ST_LIMIT] && period_hit_r);

  c_nco_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[ST_LIMIT] && nco_hit_r);

  c_request_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_fll_valid && !i_fll_ready);
`endif

endmodule
