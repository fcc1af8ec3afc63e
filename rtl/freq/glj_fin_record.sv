// ============================================================================
// glj_fin_record.sv
// Interval code phase and record, one beat per stage
// ============================================================================

module glj_fin_record
  import glj_pkg::*;
  import glj_freq_pkg::*;
#(
    parameter int NUM_CHANNELS = 32
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                 [GEN_W-1:0] i_gen           [NUM_CHANNELS],
    input  glj_loop_cfg_t                    i_loop_cfg,
    input  logic                             i_entry_valid,
    input  glj_fin_entry_t                   i_entry,
    output logic                             o_entry_pop,
    output logic                             o_slope_read,
    output logic                 [ CH_W-1:0] o_slope_ch,
    input  glj_fin_slope_t                   i_slope,
    output logic                             o_retire,
    output logic                             o_interval_valid,
    output glj_interval_result_t             o_interval
);

  localparam int CH_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  // Stages, one beat each: load, three of ratio and means, code phase value,
  // four of the modulo, result
  localparam int ST_LOAD = 0;
  localparam int ST_VALUE = 4;
  localparam int ST_WRAP = 5;
  localparam int ST_RESULT = 9;
  localparam int STAGES = ST_RESULT + 1;
  localparam int MEAN_STAGES = ST_VALUE - ST_LOAD - 1;
  localparam int WRAP_STAGES = ST_RESULT - ST_WRAP;

  // Timing residual ratio with two integer and 22 fraction bits, saturating
  localparam int RATIO_FRAC_W = 22;
  localparam int RATIO_MAG_W = RATIO_FRAC_W + 2;
  localparam logic signed [RATIO_MAG_W:0] RATIO_MAX = {1'b0, {RATIO_MAG_W{1'b1}}};
  localparam int RATIO_LOW_W = MEAN_STAGES * FIN_BEAT;
  localparam int GAIN_OP_W = 17;
  localparam int GAIN_PROD_W = RATIO_MAG_W + 1 + GAIN_OP_W;

  // Offsets in 2^-24 chip, from rho with 34 fraction bits
  localparam int OFFSET_FRAC_W = TIME_FRAC_W;
  localparam int RHO_DROP = RATIO_FRAC_W + 12 - OFFSET_FRAC_W;
  localparam int TIME_EXTRA_W = OFFSET_FRAC_W - SEG_TIME_FRAC_W;
  localparam int DT_W = SUM_W - TIME_EXTRA_W;
  localparam int TIME_STEPS_PER_CLOCK = 2;
  localparam int TIME_LOW_W = MEAN_STAGES * FIN_BEAT * TIME_STEPS_PER_CLOCK;
  localparam int HALF_SEGMENT_CHIPS = SEG_CHIPS / 2;
  localparam int OFFSET_DROP = OFFSET_FRAC_W - PHASE_FRAC_W;

  // Code phase modulo, 32 quotient steps where 26 suffice for a period of 2
  localparam int VALUE_MAG_W = 26 + PHASE_FRAC_W + 1;
  localparam int PERIOD16_W = CHIP_W + PHASE_FRAC_W;
  localparam int WRAP_LOW_W = WRAP_STAGES * FIN_BEAT;

  // Result on this clock of the last beat
  localparam logic [FIN_BEAT_W-1:0] EMIT_CLOCK = FIN_BEAT_W'(1);

  // ==========================================================================
  // Beats
  // ==========================================================================

  logic [FIN_BEAT_W-1:0] beat_r;
  logic                  beat_end;
  logic                  load_taken_r;
  logic                  load_taken;
  logic [    STAGES-1:1] valid_r;
  logic                  lane_idle;

  assign beat_end = (beat_r == FIN_BEAT_W'(FIN_BEAT - 1));

  // The beat count waits at zero while the lane is empty, so a lone
  // interval starts its first beat on arrival and its latency does not
  // depend on the clock it arrives on
  assign lane_idle = (beat_r == '0) && !i_entry_valid && (valid_r == '0);

  // The queue only pops on a beat end, so an entry that is at the head on
  // the first clock of a beat stays there for the whole beat
  assign load_taken = (beat_r == '0) ? i_entry_valid : load_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r       <= '0;
      load_taken_r <= 1'b0;
      valid_r      <= '0;
    end else begin
      if (!lane_idle) begin
        beat_r <= beat_r + 1'b1;
      end
      load_taken_r <= load_taken;
      if (beat_end) begin
        valid_r <= {valid_r[STAGES-2:1], load_taken};
      end
    end
  end

  assign o_entry_pop = beat_end && load_taken;

  // ==========================================================================
  // Load: cross magnitude, ratio limits, time base
  // ==========================================================================

  logic        [RHO_SUM_W-1:0] cross_mag_r;
  logic                        cross_negative_r;
  logic                        ratio_zero_r;
  logic                        ratio_saturates_r;
  logic signed [    SUM_W-1:0] base_r;

  always_ff @(posedge i_clk) begin
    cross_negative_r <= i_entry.sum_cross[RHO_SUM_W-1];
    cross_mag_r <= i_entry.sum_cross[RHO_SUM_W-1] ? RHO_SUM_W'(-i_entry.sum_cross) :
        i_entry.sum_cross;
    ratio_zero_r <= (i_entry.sum_power == '0);
    ratio_saturates_r <= ((cross_mag_r >> (RATIO_MAG_W - RATIO_FRAC_W)) >= i_entry.sum_power);
    base_r <= i_entry.t_first - {i_entry.t_mid[SEG_TIME_W-1:SEG_TIME_FRAC_W],
                                 {SEG_TIME_FRAC_W{1'b0}}};
  end

  glj_fin_front_t load_front;
  glj_fin_front_t front_r    [ST_VALUE:ST_LOAD+1];

  assign load_front.id.ch            = i_entry.ch;
  assign load_front.id.gen           = i_entry.gen;
  assign load_front.id.interval_unit = i_entry.interval_unit;
  assign load_front.id.segments      = i_entry.segments;
  assign load_front.id.ref_index     = i_entry.t_mid[SEG_TIME_W-1:SEG_TIME_FRAC_W];
  assign load_front.id.sat           = i_entry.sat || (ratio_saturates_r && !ratio_zero_r);
  assign load_front.id.code_lock     = i_entry.code_lock;
  assign load_front.c_mid            = i_entry.c_mid;
  assign load_front.base             = base_r;
  assign load_front.ratio_zero       = ratio_zero_r;
  assign load_front.ratio_saturates  = ratio_saturates_r;
  assign load_front.cross_negative   = cross_negative_r;

  always_ff @(posedge i_clk) begin
    if (beat_end) begin
      front_r[ST_LOAD+1] <= load_front;
      for (int stage = ST_LOAD + 2; stage <= ST_VALUE; stage++) begin
        front_r[stage] <= front_r[stage-1];
      end
    end
  end

  // ==========================================================================
  // Ratio and means
  // ==========================================================================

  logic [ RATIO_LOW_W-1:0] ratio_quotient;
  logic [   RHO_SUM_W-1:0] ratio_remainder;
  logic [  TIME_LOW_W-1:0] time_quotient;
  logic [  INTERVAL_W-1:0] time_remainder;
  logic [   MAG_SUM_W-1:0] mag_quotient;
  logic [  INTERVAL_W-1:0] mag_remainder;
  logic                    ratio_load;

  assign ratio_load = load_taken && !ratio_zero_r && !ratio_saturates_r;

  glj_fin_divide #(
      .DIVISOR_W      (RHO_SUM_W),
      .STEPS_PER_CLOCK(1),
      .STAGES         (MEAN_STAGES)
  ) u_ratio (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_beat_end (beat_end),
      .i_load     (ratio_load),
      .i_remainder(cross_mag_r >> (RATIO_MAG_W - RATIO_FRAC_W)),
      .i_low      ({cross_mag_r[RATIO_MAG_W-RATIO_FRAC_W-1:0], {RATIO_FRAC_W{1'b0}}}),
      .i_divisor  (i_entry.sum_power),
      .o_quotient (ratio_quotient),
      .o_remainder(ratio_remainder)
  );

  glj_fin_divide #(
      .DIVISOR_W      (INTERVAL_W),
      .STEPS_PER_CLOCK(TIME_STEPS_PER_CLOCK),
      .STAGES         (MEAN_STAGES)
  ) u_time (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_beat_end (beat_end),
      .i_load     (load_taken),
      .i_remainder('0),
      .i_low      ({i_entry.sum_dt[DT_W-1:0], {TIME_EXTRA_W{1'b0}}}),
      .i_divisor  (i_entry.segments),
      .o_quotient (time_quotient),
      .o_remainder(time_remainder)
  );

  glj_fin_divide #(
      .DIVISOR_W      (INTERVAL_W),
      .STEPS_PER_CLOCK(1),
      .STAGES         (MEAN_STAGES)
  ) u_mag (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_beat_end (beat_end),
      .i_load     (load_taken),
      .i_remainder('0),
      .i_low      (i_entry.sum_mag),
      .i_divisor  (i_entry.segments),
      .o_quotient (mag_quotient),
      .o_remainder(mag_remainder)
  );

  // ==========================================================================
  // Code phase value
  // ==========================================================================

  // Each register below settles one clock after the one it reads, so the
  // value is ready on the last clock of the beat
  glj_fin_front_t                           value_front;
  logic signed    [          RATIO_MAG_W:0] ratio_r;
  logic signed    [              SUM_W-1:0] span_r;
  logic           [              MAG_W-1:0] mean_mag_r;
  logic           [       GAIN_PROD_W-1:0] rho_prod;
  logic signed    [              SUM_W-1:0] rho_r;
  logic signed    [              SUM_W-1:0] offset_r;
  logic signed    [              SUM_W-1:0] residual_r;
  logic signed    [              SUM_W-1:0] offset16_r;
  logic signed    [              SUM_W-1:0] value_r;
  logic signed    [              SUM_W-1:0] half_chip_term;
  glj_fin_slope_t                           slope_r;

  assign value_front = front_r[ST_VALUE];
  assign half_chip_term = value_front.id.segments[0] ? '0 :
      -(SUM_W'(HALF_SEGMENT_CHIPS) <<< OFFSET_FRAC_W);

  always_ff @(posedge i_clk) begin
    if (value_front.ratio_zero) begin
      ratio_r <= '0;
    end else if (value_front.ratio_saturates) begin
      ratio_r <= value_front.cross_negative ? -RATIO_MAX : RATIO_MAX;
    end else begin
      ratio_r <= value_front.cross_negative ? -$signed({1'b0, ratio_quotient[RATIO_MAG_W-1:0]}) :
          $signed({1'b0, ratio_quotient[RATIO_MAG_W-1:0]});
    end
    span_r <= (value_front.base <<< TIME_EXTRA_W) + SUM_W'(time_quotient);
    mean_mag_r <= (mag_quotient > MAG_SUM_W'({MAG_W{1'b1}})) ? '1 : MAG_W'(mag_quotient);
  end

  glj_mult #(
      .A_W   (RATIO_MAG_W + 1),
      .B_W   (GAIN_OP_W),
      .SIGNED(1'b1)
  ) u_rho_mult (
      .i_clk(i_clk),
      .i_a  (ratio_r),
      .i_b  ({1'b0, i_loop_cfg.disc_gain}),
      .o_p  (rho_prod)
  );

  always_ff @(posedge i_clk) begin
    rho_r      <= (SUM_W'($signed(rho_prod)) + SUM_W'(1 << (RHO_DROP - 1))) >>> RHO_DROP;
    offset_r   <= half_chip_term - (span_r >>> 1);
    residual_r <= offset_r - rho_r;
    offset16_r <= (residual_r + SUM_W'(1 << (OFFSET_DROP - 1))) >>> OFFSET_DROP;
    value_r    <= SUM_W'({value_front.c_mid, {PHASE_FRAC_W{1'b0}}}) + offset16_r;
    slope_r    <= i_slope;
  end

  assign o_slope_read = valid_r[ST_VALUE];
  assign o_slope_ch   = value_front.id.ch;

  // ==========================================================================
  // Modulo the period
  // ==========================================================================

  logic          [      SUM_W-1:0] value_abs;
  logic          [VALUE_MAG_W-1:0] value_mag;
  logic          [ PERIOD16_W-1:0] wrap_divisor;
  logic          [ WRAP_LOW_W-1:0] wrap_quotient;
  logic          [ PERIOD16_W-1:0] wrap_remainder;
  glj_fin_back_t                   wrap_back;
  glj_fin_back_t                   back_r        [ST_RESULT:ST_WRAP];

  assign value_abs = value_r[SUM_W-1] ? SUM_W'(-value_r) : SUM_W'(value_r);
  assign value_mag = ((value_abs >> VALUE_MAG_W) != '0) ? '1 : VALUE_MAG_W'(value_abs);
  assign wrap_divisor = {slope_r.period, {PHASE_FRAC_W{1'b0}}};

  glj_fin_divide #(
      .DIVISOR_W      (PERIOD16_W),
      .STEPS_PER_CLOCK(1),
      .STAGES         (WRAP_STAGES)
  ) u_wrap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_beat_end (beat_end),
      .i_load     (valid_r[ST_VALUE]),
      .i_remainder(PERIOD16_W'(value_mag >> WRAP_LOW_W)),
      .i_low      (value_mag[WRAP_LOW_W-1:0]),
      .i_divisor  (wrap_divisor),
      .o_quotient (wrap_quotient),
      .o_remainder(wrap_remainder)
  );

  assign wrap_back.id             = value_front.id;
  assign wrap_back.mean_mag       = mean_mag_r;
  assign wrap_back.slope          = slope_r;
  assign wrap_back.value_negative = value_r[SUM_W-1];

  always_ff @(posedge i_clk) begin
    if (beat_end) begin
      back_r[ST_WRAP] <= wrap_back;
      for (int stage = ST_WRAP + 1; stage <= ST_RESULT; stage++) begin
        back_r[stage] <= back_r[stage-1];
      end
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  glj_fin_back_t                            result_back;
  logic                [CODE_PHASE_W-1:0] code_phase_r;
  logic                [  PERIOD16_W-1:0] result_period16;
  logic                                   result_live;
  logic                                   emit;
  logic                                   interval_valid_r;
  glj_interval_result_t                   interval_r;

  assign result_back = back_r[ST_RESULT];
  assign result_period16 = {result_back.slope.period, {PHASE_FRAC_W{1'b0}}};
  assign result_live = (result_back.id.gen == i_gen[CH_ADDR_W'(result_back.id.ch)]);
  assign emit = valid_r[ST_RESULT] && (beat_r == EMIT_CLOCK);

  always_ff @(posedge i_clk) begin
    if (result_back.value_negative && (wrap_remainder != '0)) begin
      code_phase_r <= CODE_PHASE_W'(result_period16 - wrap_remainder);
    end else begin
      code_phase_r <= CODE_PHASE_W'(wrap_remainder);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_valid_r <= 1'b0;
    end else begin
      interval_valid_r <= emit && result_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      interval_r.ch            <= result_back.id.ch;
      interval_r.gen           <= result_back.id.gen;
      interval_r.interval_unit <= result_back.id.interval_unit;
      interval_r.segments      <= result_back.id.segments;
      interval_r.ref_index     <= result_back.id.ref_index;
      interval_r.freq          <= result_back.slope.freq;
      interval_r.code_phase    <= code_phase_r;
      interval_r.prompt_mag    <= result_back.mean_mag;
      interval_r.sat           <= result_back.id.sat || result_back.slope.err_limited;
      interval_r.code_lock     <= result_back.id.code_lock;
      interval_r.freq_lock     <= result_back.slope.freq_lock;
    end
  end

  assign o_retire         = emit;
  assign o_interval_valid = interval_valid_r;
  assign o_interval       = interval_r;

  logic unused_fields;
  assign unused_fields = ^{i_loop_cfg.interval_n, i_loop_cfg.dll_kp, i_loop_cfg.dll_ki,
                           i_loop_cfg.fll_kp_pullin, i_loop_cfg.fll_ki_pullin,
                           i_loop_cfg.fll_kp_track, i_loop_cfg.fll_ki_track,
                           i_loop_cfg.lock_threshold, i_loop_cfg.lock_max,
                           i_loop_cfg.freq_lock_threshold, ratio_remainder, time_remainder,
                           mag_remainder, wrap_quotient, i_entry.sum_dt[SUM_W-1:DT_W],
                           rho_prod[GAIN_PROD_W-1]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_time_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_pop |-> (i_entry.sum_dt[SUM_W-1:DT_W] == '0));

  a_pop_from_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_entry_pop |-> i_entry_valid);

  a_code_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit |-> (code_phase_r < CODE_PHASE_W'(result_period16)));

  a_one_result_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      interval_valid_r |=> !interval_valid_r);
`endif

endmodule
