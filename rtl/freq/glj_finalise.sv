// ============================================================================
// glj_finalise.sv
// Interval frequency, code phase and track FLL request
// ============================================================================

module glj_finalise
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
    output logic                               o_snapshot_full,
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
    output logic                               o_interval_valid,
    output glj_interval_result_t               o_interval
);

  localparam int CH_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int SNAPSHOT_DEPTH = 32;
  localparam int SNAPSHOT_W = $bits(glj_freq_snapshot_t);
  localparam int MULT_A_W = SUM_W;
  localparam int MULT_B_W = RECIP_MANT_W;
  localparam int MULT_P_W = MULT_A_W + MULT_B_W;
  localparam int DIV_W = RHO_SUM_W;
  localparam int STEP_W = $clog2(DIV_W + 1);
  localparam int HALF_W = SUM_W + 1;

  // Timing residual ratio with two integer and 22 fraction bits, saturating
  localparam int RATIO_FRAC_W = 22;
  localparam int RATIO_MAG_W = RATIO_FRAC_W + 2;
  localparam int RATIO_STEPS = RATIO_MAG_W;
  localparam logic signed [RATIO_MAG_W:0] RATIO_MAX = {1'b0, {RATIO_MAG_W{1'b1}}};

  // Offsets in 2^-24 chip, from rho with 34 fraction bits
  localparam int OFFSET_FRAC_W = TIME_FRAC_W;
  localparam int RHO_DROP = RATIO_FRAC_W + 12 - OFFSET_FRAC_W;
  localparam int TIME_EXTRA_W = OFFSET_FRAC_W - SEG_TIME_FRAC_W;
  localparam int DT_W = SUM_W - TIME_EXTRA_W;
  localparam int HALF_SEGMENT_CHIPS = SEG_CHIPS / 2;
  localparam int OFFSET_DROP = OFFSET_FRAC_W - PHASE_FRAC_W;

  // Code phase wrap, quotient below 2^26 for any period from 2
  localparam int WRAP_STEPS = 26;
  localparam int VALUE_MAG_W = WRAP_STEPS + PHASE_FRAC_W + 1;
  localparam int PERIOD16_W = CHIP_W + PHASE_FRAC_W;

  // ==========================================================================
  // Snapshot queue
  // ==========================================================================

  glj_freq_fin_state_e                                state_r;
  logic                                               queue_empty;
  logic                                               queue_pop;
  logic                [              SNAPSHOT_W-1:0] queue_head_bits;
  glj_freq_snapshot_t                                 queue_head;
  logic                [$clog2(SNAPSHOT_DEPTH+1)-1:0] queue_count;

  glj_fifo #(
      .WIDTH(SNAPSHOT_W),
      .DEPTH(SNAPSHOT_DEPTH)
  ) u_snapshot_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_snapshot_valid),
      .i_push_data(i_snapshot),
      .o_full     (o_snapshot_full),
      .i_pop      (queue_pop),
      .o_pop_data (queue_head_bits),
      .o_empty    (queue_empty),
      .o_count    (queue_count)
  );

  assign queue_head = glj_freq_snapshot_t'(queue_head_bits);
  assign queue_pop  = (state_r == FIN_IDLE) && !queue_empty;

  // ==========================================================================
  // Configuration table
  // ==========================================================================

  localparam int CFG_W = $bits(glj_freq_fin_cfg_t);

  logic                              cfg_write;
  glj_freq_fin_cfg_t                 cfg_write_data;
  glj_freq_fin_cfg_t                 cfg_write_mask;
  logic              [    CFG_W-1:0] cfg_read_bits;
  glj_freq_fin_cfg_t                 cfg_read;
  logic                              cfg_write_period;
  logic                              cfg_write_nco;
  logic              [CH_ADDR_W-1:0] cfg_write_addr;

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

  // Read on the pop, used on FIN_LOAD
  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .i_clk    (i_clk),
      .i_wr_en  (cfg_write),
      .i_wr_addr(cfg_write_addr),
      .i_wr_data(cfg_write_data),
      .i_wr_mask(cfg_write_mask),
      .i_rd_en  (queue_pop),
      .i_rd_addr(CH_ADDR_W'(queue_head.ch)),
      .o_rd_data(cfg_read_bits)
  );

  // A field written on the clock of the read is missing from the row, so
  // the write is kept and replaces that field on FIN_LOAD.
  logic              period_hit_r;
  logic              nco_hit_r;
  glj_freq_fin_cfg_t cfg_forward_r;
  logic              cfg_same_row;

  assign cfg_same_row = (cfg_write_addr == CH_ADDR_W'(queue_head.ch));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_hit_r <= 1'b0;
      nco_hit_r    <= 1'b0;
    end else if (queue_pop) begin
      period_hit_r <= cfg_write_period && cfg_same_row;
      nco_hit_r    <= cfg_write_nco && cfg_same_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      cfg_forward_r <= cfg_write_data;
    end
  end

  always_comb begin
    cfg_read = glj_freq_fin_cfg_t'(cfg_read_bits);
    if (period_hit_r) begin
      cfg_read.period = cfg_forward_r.period;
    end
    if (nco_hit_r) begin
      cfg_read.nco_freq = cfg_forward_r.nco_freq;
    end
  end

  // ==========================================================================
  // Working registers
  // ==========================================================================

  glj_freq_snapshot_t                    snapshot_r;
  logic                                  op_started_r;
  logic               [      FREQ_W-1:0] correction_force_r;
  logic               [      CHIP_W-1:0] period_r;
  logic               [      FREQ_W-1:0] nco_r;
  logic               [RECIP_MANT_W-1:0] mantissa_r;
  logic               [ RECIP_EXP_W-1:0] slope_shift_r;
  logic               [   RHO_SUM_W-1:0] cross_mag_r;
  logic                                  cross_negative_r;
  logic signed        [       SUM_W-1:0] scaled_r;
  logic signed        [       SUM_W-1:0] numerator_r;
  logic signed        [      HALF_W-1:0] fine_half_r;
  logic signed        [       SUM_W-1:0] fine_r;
  logic signed        [   RATIO_MAG_W:0] ratio_r;
  logic signed        [       SUM_W-1:0] rho_r;
  logic               [       SUM_W-1:0] mean_span_r;
  logic               [       MAG_W-1:0] mean_mag_r;
  logic signed        [       SUM_W-1:0] base_r;
  logic signed        [       SUM_W-1:0] span_r;
  logic signed        [       SUM_W-1:0] offset_r;
  logic signed        [       SUM_W-1:0] offset16_r;
  logic signed        [       SUM_W-1:0] value_r;
  logic               [ VALUE_MAG_W-1:0] value_mag_r;
  logic                                  value_negative_r;
  logic               [  PERIOD16_W-1:0] wrapped_r;
  logic               [CODE_PHASE_W-1:0] code_phase_r;
  logic               [      FREQ_W-1:0] base_freq_r;
  logic signed        [  REC_FREQ_W-1:0] nco_err_r;
  logic signed        [  REC_FREQ_W-1:0] freq_r;
  logic                                  freq_lock_r;
  logic signed        [   FLL_ERR_W-1:0] fll_err_r;

  logic                                  snapshot_live;
  logic                                  head_live;

  assign snapshot_live = (snapshot_r.gen == i_gen[CH_ADDR_W'(snapshot_r.ch)]);
  assign head_live = (queue_head.gen == i_gen[CH_ADDR_W'(queue_head.ch)]);
  assign o_correction_ch = snapshot_r.ch;

  // The correction row is read on every clock of FIN_WRAP and used on
  // FIN_PHASE, which always follows it
  assign o_correction_read = (state_r == FIN_WRAP);

  // ==========================================================================
  // Shared arithmetic
  // ==========================================================================

  logic                       mult_start;
  logic signed [MULT_A_W-1:0] mult_a;
  logic        [MULT_B_W-1:0] mult_b;
  logic                       mult_busy;
  logic                       mult_done;
  logic signed [MULT_P_W-1:0] mult_product;

  glj_wide_mult #(
      .A_W(MULT_A_W),
      .B_W(MULT_B_W)
  ) u_wide_mult (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (mult_start),
      .i_a      (mult_a),
      .i_b      (mult_b),
      .o_busy   (mult_busy),
      .o_done   (mult_done),
      .o_product(mult_product)
  );

  logic              div_start;
  logic [ DIV_W-1:0] div_remainder_in;
  logic [ DIV_W-1:0] div_low;
  logic [ DIV_W-1:0] div_divisor;
  logic [STEP_W-1:0] div_steps;
  logic              div_busy;
  logic              div_done;
  logic [ DIV_W-1:0] div_quotient;
  logic [ DIV_W-1:0] div_remainder;

  glj_serial_divider #(
      .DIVISOR_W(DIV_W),
      .LOW_W    (DIV_W)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (div_start),
      .i_remainder(div_remainder_in),
      .i_low      (div_low),
      .i_divisor  (div_divisor),
      .i_steps    (div_steps),
      .o_busy     (div_busy),
      .o_done     (div_done),
      .o_quotient (div_quotient),
      .o_remainder(div_remainder)
  );

  logic [RECIP_MANT_W-1:0] table_mantissa;
  logic [ RECIP_EXP_W-1:0] table_exponent;

  glj_recip_table u_recip_table (
      .i_segments(snapshot_r.segments),
      .o_mantissa(table_mantissa),
      .o_exponent(table_exponent)
  );

  // ==========================================================================
  // Operand choice
  // ==========================================================================

  logic [INTERVAL_W-1:0] segments;
  logic [PERIOD16_W-1:0] period16;
  logic                  ratio_saturates;
  logic                  ratio_zero;

  assign segments = snapshot_r.segments;
  assign period16 = {period_r, {PHASE_FRAC_W{1'b0}}};
  assign ratio_zero = (snapshot_r.sum_power == '0);
  assign ratio_saturates = ((cross_mag_r >> (RATIO_MAG_W - RATIO_FRAC_W)) >= snapshot_r.sum_power);

  always_comb begin
    mult_start       = 1'b0;
    mult_a           = snapshot_r.sum_phi;
    mult_b           = MULT_B_W'(segments - 1'b1);
    div_start        = 1'b0;
    div_remainder_in = '0;
    div_low          = '0;
    div_divisor      = DIV_W'(segments);
    div_steps        = STEP_W'(DIV_W);

    case (state_r)
      FIN_SCALE_SUM: begin
        mult_start = !op_started_r;
      end
      FIN_SLOPE: begin
        mult_start = !op_started_r;
        mult_a     = numerator_r;
        mult_b     = mantissa_r;
      end
      FIN_RATIO: begin
        div_start        = !op_started_r && !ratio_zero && !ratio_saturates;
        div_remainder_in = cross_mag_r >> (RATIO_MAG_W - RATIO_FRAC_W);
        div_low          = {cross_mag_r[RATIO_MAG_W-RATIO_FRAC_W-1:0], {(DIV_W - 2) {1'b0}}};
        div_divisor      = snapshot_r.sum_power;
        div_steps        = STEP_W'(RATIO_STEPS);
      end
      FIN_RHO: begin
        mult_start = !op_started_r;
        mult_a     = MULT_A_W'(ratio_r);
        mult_b     = MULT_B_W'(i_loop_cfg.disc_gain);
      end
      FIN_TIME: begin
        div_start = !op_started_r;
        div_low   = {snapshot_r.sum_dt[DT_W-1:0], {(DIV_W - DT_W) {1'b0}}};
        div_steps = STEP_W'(DT_W + TIME_EXTRA_W);
      end
      FIN_MEAN: begin
        div_start = !op_started_r;
        div_low   = {snapshot_r.sum_mag, {(DIV_W - MAG_SUM_W) {1'b0}}};
        div_steps = STEP_W'(MAG_SUM_W);
      end
      FIN_WRAP: begin
        div_start        = !op_started_r && (period_r > CHIP_W'(1));
        div_remainder_in = DIV_W'(value_mag_r >> WRAP_STEPS);
        div_low          = {value_mag_r[WRAP_STEPS-1:0], {(DIV_W - WRAP_STEPS) {1'b0}}};
        div_divisor      = DIV_W'(period16);
        div_steps        = STEP_W'(WRAP_STEPS);
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Step arithmetic
  // ==========================================================================

  logic signed [  MULT_P_W-1:0] slope_shifted;
  logic signed [     SUM_W-1:0] value_wide;
  logic        [     SUM_W-1:0] value_abs;
  logic signed [     SUM_W-1:0] half_chip_term;
  logic signed [REC_FREQ_W-1:0] nco_err_abs;

  assign slope_shifted = mult_product >>> slope_shift_r;
  assign value_abs = value_r[SUM_W-1] ? SUM_W'(-value_r) : SUM_W'(value_r);
  assign half_chip_term = segments[0] ? '0 : -(SUM_W'(HALF_SEGMENT_CHIPS) <<< OFFSET_FRAC_W);
  assign value_wide = SUM_W'({snapshot_r.c_mid, {PHASE_FRAC_W{1'b0}}}) + offset16_r;
  assign nco_err_abs = nco_err_r[REC_FREQ_W-1] ? -nco_err_r : nco_err_r;

  function automatic logic signed [HALF_W-1:0] clamp_half(logic signed [MULT_P_W-1:0] value);
    logic signed [MULT_P_W-1:0] limit;
    limit = MULT_P_W'({1'b0, {(HALF_W - 1) {1'b1}}});
    if (value > limit) begin
      return HALF_W'(limit);
    end else if (value < -limit - 1) begin
      return HALF_W'(-limit - 1);
    end
    return HALF_W'(value);
  endfunction

  function automatic logic signed [FLL_ERR_W-1:0] clamp_err(logic signed [REC_FREQ_W-1:0] value);
    logic signed [REC_FREQ_W-1:0] limit;
    limit = REC_FREQ_W'({1'b0, {(FLL_ERR_W - 1) {1'b1}}});
    if (value > limit) begin
      return FLL_ERR_W'(limit);
    end else if (value < -limit - 1) begin
      return FLL_ERR_W'(-limit - 1);
    end
    return FLL_ERR_W'(value);
  endfunction

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= FIN_IDLE;
      op_started_r <= 1'b0;
    end else begin
      op_started_r <= (mult_start || div_start || op_started_r) && !(mult_done || div_done);
      case (state_r)
        FIN_IDLE:        state_r <= (queue_pop && head_live) ? FIN_LOAD : FIN_IDLE;
        FIN_LOAD:        state_r <= FIN_SCALE_SUM;
        FIN_SCALE_SUM:   state_r <= mult_done ? FIN_NUMERATOR : FIN_SCALE_SUM;
        FIN_NUMERATOR:   state_r <= FIN_SLOPE;
        FIN_SLOPE:       state_r <= mult_done ? FIN_SLOPE_SHIFT : FIN_SLOPE;
        FIN_SLOPE_SHIFT: state_r <= FIN_SLOPE_ROUND;
        FIN_SLOPE_ROUND: state_r <= FIN_RATIO;
        FIN_RATIO: begin
          if (ratio_zero || ratio_saturates || div_done) begin
            state_r <= FIN_RHO;
          end
        end
        FIN_RHO:         state_r <= mult_done ? FIN_TIME : FIN_RHO;
        FIN_TIME:        state_r <= div_done ? FIN_MEAN : FIN_TIME;
        FIN_MEAN:        state_r <= div_done ? FIN_BASE : FIN_MEAN;
        FIN_BASE:        state_r <= FIN_SPAN;
        FIN_SPAN:        state_r <= FIN_OFFSET;
        FIN_OFFSET:      state_r <= FIN_RESIDUAL;
        FIN_RESIDUAL:    state_r <= FIN_ROUND;
        FIN_ROUND:       state_r <= FIN_VALUE;
        FIN_VALUE:       state_r <= FIN_MAGNITUDE;
        FIN_MAGNITUDE:   state_r <= FIN_WRAP;
        FIN_WRAP: begin
          if (div_done || (period_r <= CHIP_W'(1))) begin
            state_r <= FIN_PHASE;
          end
        end
        FIN_PHASE:       state_r <= FIN_FREQ_BASE;
        FIN_FREQ_BASE:   state_r <= FIN_FREQ;
        FIN_FREQ:        state_r <= FIN_FLL;
        FIN_FLL: begin
          if (!o_fll_valid || i_fll_ready) begin
            state_r <= FIN_EMIT;
          end
        end
        default:         state_r <= FIN_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Datapath
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    case (state_r)
      FIN_IDLE: begin
        snapshot_r <= queue_head;
      end
      FIN_LOAD: begin
        period_r <= cfg_read.period;
        nco_r <= cfg_read.nco_freq;
        mantissa_r <= table_mantissa;
        slope_shift_r <= table_exponent - RECIP_EXP_W'(FREQ_FINE_SHIFT + 1);
        cross_negative_r <= snapshot_r.sum_cross[RHO_SUM_W-1];
        cross_mag_r <= snapshot_r.sum_cross[RHO_SUM_W-1] ? RHO_SUM_W'(-snapshot_r.sum_cross) :
            snapshot_r.sum_cross;
      end
      FIN_SCALE_SUM: begin
        scaled_r <= SUM_W'(mult_product);
      end
      FIN_NUMERATOR: begin
        numerator_r <= (snapshot_r.sum_jphi <<< 1) - scaled_r;
      end
      FIN_SLOPE_SHIFT: begin
        fine_half_r <= (mantissa_r == '0) ? '0 : clamp_half(slope_shifted);
      end
      FIN_SLOPE_ROUND: begin
        fine_r <= SUM_W'((fine_half_r + 1'b1) >>> 1);
      end
      FIN_RATIO: begin
        if (ratio_zero) begin
          ratio_r <= '0;
        end else if (ratio_saturates) begin
          ratio_r <= cross_negative_r ? -RATIO_MAX : RATIO_MAX;
        end else begin
          ratio_r <= cross_negative_r ? -$signed({1'b0, div_quotient[RATIO_MAG_W-1:0]}) :
              $signed({1'b0, div_quotient[RATIO_MAG_W-1:0]});
        end
      end
      FIN_RHO: begin
        rho_r <= (SUM_W'(mult_product) + SUM_W'(1 << (RHO_DROP - 1))) >>> RHO_DROP;
      end
      FIN_TIME: begin
        mean_span_r <= SUM_W'(div_quotient);
      end
      FIN_MEAN: begin
        mean_mag_r <= (div_quotient > DIV_W'({MAG_W{1'b1}})) ? '1 : MAG_W'(div_quotient);
      end
      FIN_BASE: begin
        base_r <= snapshot_r.t_first - {snapshot_r.t_mid[SEG_TIME_W-1:SEG_TIME_FRAC_W],
                                    {SEG_TIME_FRAC_W{1'b0}}};
      end
      FIN_SPAN: begin
        span_r <= (base_r <<< TIME_EXTRA_W) + mean_span_r;
      end
      FIN_OFFSET: begin
        offset_r <= half_chip_term - (span_r >>> 1);
      end
      FIN_RESIDUAL: begin
        offset_r <= offset_r - rho_r;
      end
      FIN_ROUND: begin
        offset16_r <= (offset_r + SUM_W'(1 << (OFFSET_DROP - 1))) >>> OFFSET_DROP;
      end
      FIN_VALUE: begin
        value_r <= value_wide;
      end
      FIN_MAGNITUDE: begin
        value_negative_r <= value_r[SUM_W-1];
        value_mag_r      <= ((value_abs >> VALUE_MAG_W) != '0) ? '1 : VALUE_MAG_W'(value_abs);
      end
      FIN_WRAP: begin
        wrapped_r <= (period_r > CHIP_W'(1)) ? PERIOD16_W'(div_remainder) :
            PERIOD16_W'(value_mag_r);
      end
      FIN_PHASE: begin
        // Read here rather than at load, because the previous update of the
        // channel can still be in the FLL pipeline when a queued snapshot loads
        correction_force_r <= snapshot_r.first_interval ? i_correction : i_correction_prev;
        if (value_negative_r && (wrapped_r != '0) && (period_r > CHIP_W'(1))) begin
          code_phase_r <= CODE_PHASE_W'(period16 - wrapped_r);
        end else begin
          code_phase_r <= CODE_PHASE_W'(wrapped_r);
        end
      end
      FIN_FREQ_BASE: begin
        base_freq_r <= nco_r + (FLL_EN ? correction_force_r : '0);
        nco_err_r   <= REC_FREQ_W'((fine_r + SUM_W'(1 << (REC_EXTRA_W - 1))) >>> REC_EXTRA_W);
      end
      FIN_FREQ: begin
        freq_r      <= ({REC_FREQ_W'($signed(base_freq_r))} <<< REC_EXTRA_W) + REC_FREQ_W'(fine_r);
        freq_lock_r <= (nco_err_abs < REC_FREQ_W'(i_loop_cfg.freq_lock_threshold));
        fll_err_r   <= clamp_err(nco_err_r);
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Track FLL request
  // ==========================================================================

  assign o_fll_valid         = FLL_EN && (state_r == FIN_FLL) && snapshot_live;
  assign o_fll_request.ch    = snapshot_r.ch;
  assign o_fll_request.gen   = snapshot_r.gen;
  assign o_fll_request.kind  = UNIT_INTERVAL;
  assign o_fll_request.unit  = snapshot_r.interval_unit;
  assign o_fll_request.err   = fll_err_r;
  assign o_fll_request.clear = 1'b0;

  // ==========================================================================
  // Result
  // ==========================================================================

  logic                 interval_valid_r;
  glj_interval_result_t interval_r;
  logic                 freq_lock_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_valid_r  <= 1'b0;
      freq_lock_valid_r <= 1'b0;
    end else begin
      interval_valid_r  <= (state_r == FIN_EMIT) && snapshot_live;
      freq_lock_valid_r <= (state_r == FIN_EMIT) && snapshot_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == FIN_EMIT) begin
      interval_r.ch            <= snapshot_r.ch;
      interval_r.gen           <= snapshot_r.gen;
      interval_r.interval_unit <= snapshot_r.interval_unit;
      interval_r.segments      <= snapshot_r.segments;
      interval_r.ref_index     <= snapshot_r.t_mid[SEG_TIME_W-1:SEG_TIME_FRAC_W];
      interval_r.freq          <= freq_r;
      interval_r.code_phase    <= code_phase_r;
      interval_r.prompt_mag    <= mean_mag_r;
      interval_r.sat           <= snapshot_r.sat;
      interval_r.code_lock     <= snapshot_r.code_lock;
      interval_r.freq_lock     <= freq_lock_r;
    end
  end

  assign o_interval_valid  = interval_valid_r;
  assign o_interval        = interval_r;
  assign o_freq_lock_valid = freq_lock_valid_r;
  assign o_freq_lock_ch    = interval_r.ch;
  assign o_freq_lock       = interval_r.freq_lock;

  logic unused_cfg;
  assign unused_cfg = ^{i_loop_cfg.interval_n, i_loop_cfg.dll_kp, i_loop_cfg.dll_ki,
                        i_loop_cfg.fll_kp_pullin, i_loop_cfg.fll_ki_pullin,
                        i_loop_cfg.fll_kp_track, i_loop_cfg.fll_ki_track,
                        i_loop_cfg.lock_threshold, i_loop_cfg.lock_max, mult_product[MULT_P_W-1:SUM_W],
                        div_remainder[DIV_W-1:PERIOD16_W], queue_count, mult_busy, div_busy};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_snapshot_queue_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snapshot_valid |-> !o_snapshot_full);

  a_interval_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == FIN_LOAD) |-> ((snapshot_r.segments != '0) && (32'(snapshot_r.segments) <= MAX_INTERVAL)));

  a_time_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == FIN_LOAD) |-> (snapshot_r.sum_dt[SUM_W-1:DT_W] == '0));

  a_period_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == FIN_LOAD) |-> (cfg_read.period > CHIP_W'(1)));

  a_correction_read_before_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == FIN_PHASE) |-> $past(
      o_correction_read
  ));

  c_period_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == FIN_LOAD) && period_hit_r);

  c_nco_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == FIN_LOAD) && nco_hit_r);

  a_code_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == FIN_FREQ_BASE) |-> (code_phase_r < CODE_PHASE_W'(period16)));
`endif

endmodule
