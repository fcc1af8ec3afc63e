// ============================================================================
// glj_freq_segment.sv
// Unwrap, lock, discriminator and regression sums per segment
// ============================================================================

module glj_freq_segment
  import glj_pkg::*;
  import glj_freq_pkg::*;
#(
    parameter int NUM_CHANNELS = 32,
    parameter bit FLL_EN = 1'b1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                  [GEN_W-1:0] i_gen            [NUM_CHANNELS],
    input  glj_cfg_wr_t                       i_cfg_wr,
    input  glj_loop_cfg_t                     i_loop_cfg,
    input  logic                              i_measured_valid,
    input  glj_freq_measured_t                i_measured,
    input  glj_track_note_t                   i_track_note,
    input  logic                              i_freq_lock_valid,
    input  logic                  [ CH_W-1:0] i_freq_lock_ch,
    input  logic                              i_freq_lock,
    output glj_disc_t                         o_disc,
    output glj_lock_t                         o_lock,
    output logic                              o_fll_valid,
    output glj_freq_fll_request_t             o_fll_request,
    output logic                              o_snapshot_valid,
    output glj_freq_snapshot_t                o_snapshot
);

  localparam int CH_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int CONTEXT_W = $bits(glj_freq_context_t);
  localparam int ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int LOCK_W = LOCK_COUNT_W;
  localparam int J_W = INTERVAL_W + 1;
  localparam int JPHI_W = J_W + UPHASE_W;

  // ==========================================================================
  // Context RAM
  // ==========================================================================

  logic                              write_valid;
  logic              [     CH_W-1:0] write_ch;
  glj_freq_context_t                 write_context;
  logic              [CONTEXT_W-1:0] context_bits;

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CONTEXT_W)
  ) u_context_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write_valid),
      .i_wr_addr(ADDR_W'(write_ch)),
      .i_wr_data(write_context),
      .i_wr_mask('1),
      .i_rd_en  (i_measured_valid),
      .i_rd_addr(ADDR_W'(i_measured.meta.ch)),
      .o_rd_data(context_bits)
  );

  // ==========================================================================
  // Segment state table
  // ==========================================================================

  glj_freq_seg_state_t            state_old;
  logic                           state_write;
  glj_freq_seg_state_t            state_write_data;
  logic                           state_write_hold;
  logic                           state_write_lock;
  logic                [CH_W-1:0] state_write_ch;

  glj_freq_seg_state #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_state (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_gen            (i_gen),
      .i_read_en        (i_measured_valid),
      .i_read_ch        (i_measured.meta.ch),
      .o_state          (state_old),
      .i_write_en       (state_write),
      .i_write_ch       (state_write_ch),
      .i_write_state    (state_write_data),
      .i_write_hold     (state_write_hold),
      .i_write_lock     (state_write_lock),
      .i_freq_lock_valid(i_freq_lock_valid),
      .i_freq_lock_ch   (i_freq_lock_ch),
      .i_freq_lock      (i_freq_lock),
      .i_track_note     (i_track_note)
  );

  // ==========================================================================
  // Interval length table
  // ==========================================================================

  // The run's INTERVAL_N, loaded by the start. Only stale segments can meet a
  // write of their own row, because a start loads it before its arm.
  logic                  interval_write;
  logic [INTERVAL_W-1:0] interval_n;

  assign interval_write = i_cfg_wr.valid && (i_cfg_wr.field == CFG_INTERVAL_N) &&
      (32'(i_cfg_wr.ch) < NUM_CHANNELS);

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(INTERVAL_W)
  ) u_interval_ram (
      .i_clk    (i_clk),
      .i_wr_en  (interval_write),
      .i_wr_addr(ADDR_W'(i_cfg_wr.ch)),
      .i_wr_data(i_cfg_wr.data[INTERVAL_W-1:0]),
      .i_wr_mask('1),
      .i_rd_en  (i_measured_valid),
      .i_rd_addr(ADDR_W'(i_measured.meta.ch)),
      .o_rd_data(interval_n)
  );

  // ==========================================================================
  // Stage 1: tracker prediction, lock count, FLL error
  // ==========================================================================

  logic               s1_valid_r;
  glj_freq_measured_t s1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_measured_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r <= i_measured;
  end

  glj_freq_context_t                 context_old;
  logic                              run_first;
  logic                              track;
  logic                              sums_first;
  logic                              mid_segment;
  logic              [     CH_W-1:0] s1_ch;
  logic              [  TRACK_W-1:0] w_old;
  logic              [  TRACK_W-1:0] pred;
  logic              [  ANGLE_W-1:0] angle_prev;
  logic signed       [  ANGLE_W-1:0] angle_step;
  logic signed       [FLL_ERR_W-1:0] pullin_err;
  logic                              interval_seen_new;

  assign context_old = glj_freq_context_t'(context_bits);
  assign s1_ch = s1_r.meta.ch;

  // A run starts at unit 0, except where unit 65535 of the same run wrapped
  assign run_first = (s1_r.meta.seg_unit == '0) &&
      !(state_old.unit_wraps && (state_old.last_gen == s1_r.meta.gen));

  always_comb begin
    if (run_first) begin
      interval_seen_new = 1'b0;
    end else if (track && s1_r.meta.interval_last) begin
      interval_seen_new = 1'b1;
    end else begin
      interval_seen_new = state_old.interval_seen;
    end
  end

  assign track = (s1_r.meta.loop_mode == LOOP_TRACK);
  assign sums_first = !track || (s1_r.meta.seg_in_interval == '0);
  assign mid_segment = (s1_r.meta.seg_in_interval == (interval_n >> 1));

  // The run start clears the sum rather than its operands, so the state
  // table read does not sit in front of the 48-bit adder
  assign w_old = run_first ? '0 : context_old.track_w;
  assign pred = run_first ? '0 : context_old.track_a + context_old.track_w;
  assign angle_prev = run_first ? s1_r.angle : context_old.angle_prev;
  assign angle_step = s1_r.angle - angle_prev;
  assign pullin_err = FLL_ERR_W'(angle_step) <<< PULLIN_ERR_SHIFT;

  // Lock indicators
  logic [LOCK_W-1:0] count_old;
  logic [LOCK_W-1:0] count_new;
  logic              good;
  logic              flag_old;

  assign count_old = run_first ? '0 : state_old.lock_count;
  assign good = (s1_r.mag_prompt >= i_loop_cfg.lock_threshold);
  assign flag_old = run_first ? 1'b0 : state_old.freq_lock;

  always_comb begin
    if (good) begin
      count_new = (count_old >= i_loop_cfg.lock_max) ? i_loop_cfg.lock_max : count_old + 1'b1;
    end else begin
      count_new = (count_old == '0) ? '0 : count_old - 1'b1;
    end
  end

  // Pull-in FLL request
  logic                  fll_valid_r;
  glj_freq_fll_request_t fll_request_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fll_valid_r <= 1'b0;
    end else begin
      fll_valid_r <= FLL_EN && s1_valid_r && !track && (run_first || !state_old.fll_hold);
    end
  end

  always_ff @(posedge i_clk) begin
    fll_request_r.ch    <= s1_ch;
    fll_request_r.gen   <= s1_r.meta.gen;
    fll_request_r.kind  <= UNIT_SEGMENT;
    fll_request_r.unit  <= s1_r.meta.seg_unit;
    fll_request_r.err   <= pullin_err;
    fll_request_r.clear <= run_first;
  end

  assign o_fll_valid   = fll_valid_r;
  assign o_fll_request = fll_request_r;

  // ==========================================================================
  // DLL discriminator
  // ==========================================================================

  glj_freq_disc u_disc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (s1_valid_r),
      .i_ch       (s1_ch),
      .i_gen      (s1_r.meta.gen),
      .i_seg_unit (s1_r.meta.seg_unit),
      .i_mag_early(s1_r.mag_early),
      .i_mag_late (s1_r.mag_late),
      .o_disc     (o_disc)
  );

  // ==========================================================================
  // Timing residual products
  // ==========================================================================

  // Cross terms go in on stage 1 and squares on stage 2. Segments are at
  // least three clocks apart, so one pair of multipliers serves both.
  logic signed [  RHO_OP_W-1:0] rho_a_i;
  logic signed [  RHO_OP_W-1:0] rho_a_q;
  logic signed [  RHO_OP_W-1:0] rho_b_i;
  logic signed [  RHO_OP_W-1:0] rho_b_q;
  logic        [RHO_PROD_W-1:0] rho_prod_i;
  logic        [RHO_PROD_W-1:0] rho_prod_q;
  logic                         s2_valid_r;
  logic signed [  RHO_OP_W-1:0] s2_prompt_i_r;
  logic signed [  RHO_OP_W-1:0] s2_prompt_q_r;

  always_comb begin
    if (s2_valid_r) begin
      rho_a_i = s2_prompt_i_r;
      rho_a_q = s2_prompt_q_r;
    end else begin
      rho_a_i = s1_r.meta.diff_i;
      rho_a_q = s1_r.meta.diff_q;
    end
  end

  assign rho_b_i = s2_valid_r ? s2_prompt_i_r : s1_r.meta.prompt_i;
  assign rho_b_q = s2_valid_r ? s2_prompt_q_r : s1_r.meta.prompt_q;

  glj_mult #(
      .A_W   (RHO_OP_W),
      .B_W   (RHO_OP_W),
      .SIGNED(1'b1)
  ) u_rho_mult_i (
      .i_clk(i_clk),
      .i_a  (rho_a_i),
      .i_b  (rho_b_i),
      .o_p  (rho_prod_i)
  );

  glj_mult #(
      .A_W   (RHO_OP_W),
      .B_W   (RHO_OP_W),
      .SIGNED(1'b1)
  ) u_rho_mult_q (
      .i_clk(i_clk),
      .i_a  (rho_a_q),
      .i_b  (rho_b_q),
      .o_p  (rho_prod_q)
  );

  logic signed [RHO_SUM_W-1:0] rho_pair;

  assign rho_pair = RHO_SUM_W'($signed(rho_prod_i)) + RHO_SUM_W'($signed(rho_prod_q));

  // ==========================================================================
  // Stage 2: phase error, lock report
  // ==========================================================================

  glj_freq_seg_tag_t                  s1_tag;
  glj_freq_context_t                  s1_work;
  logic signed       [SEG_TIME_W-1:0] s1_dt;

  always_comb begin
    s1_tag.ch              = s1_ch;
    s1_tag.gen             = s1_r.meta.gen;
    s1_tag.loop_mode       = s1_r.meta.loop_mode;
    s1_tag.interval_unit   = s1_r.meta.interval_unit;
    s1_tag.seg_in_interval = s1_r.meta.seg_in_interval;
    s1_tag.interval_last   = s1_r.meta.interval_last;
    s1_tag.sums_first      = sums_first;
    s1_tag.code_lock       = (count_new != '0);
    s1_tag.first_interval  = run_first || !state_old.interval_seen;

    s1_work                = context_old;
    s1_work.angle_prev     = s1_r.angle;
    if (sums_first) begin
      s1_work.t_first = s1_r.meta.mid_time;
      s1_work.sum_mag = MAG_SUM_W'(s1_r.mag_prompt);
      s1_work.sat     = s1_r.meta.sat;
    end else begin
      s1_work.sum_mag = context_old.sum_mag + MAG_SUM_W'(s1_r.mag_prompt);
      s1_work.sat     = context_old.sat || s1_r.meta.sat;
    end
    if (mid_segment) begin
      s1_work.t_mid = s1_r.meta.mid_time;
      s1_work.c_mid = s1_r.meta.mid_chip;
    end
  end

  assign s1_dt = sums_first ? '0 : s1_r.meta.mid_time - context_old.t_first;

  glj_freq_seg_tag_t                    s2_tag_r;
  glj_freq_context_t                    s2_work_r;
  logic                [   TRACK_W-1:0] s2_pred_r;
  logic                [   TRACK_W-1:0] s2_w_old_r;
  logic                [SEG_TIME_W-1:0] s2_dt_r;
  logic                [   ANGLE_W-1:0] s2_angle_r;
  logic                [    UNIT_W-1:0] s2_seg_unit_r;
  logic                [   INDEX_W-1:0] s2_last_index_r;
  logic                                 s2_flag_old_r;
  glj_freq_seg_state_t                  s2_state_r;
  logic                                 s2_run_first_r;
  logic signed         [   ANGLE_W-1:0] s2_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_prompt_i_r <= s1_r.meta.prompt_i;
    s2_prompt_q_r <= s1_r.meta.prompt_q;
    s2_tag_r <= s1_tag;
    s2_work_r <= s1_work;
    s2_pred_r <= pred;
    s2_w_old_r <= w_old;
    s2_dt_r <= s1_dt;
    s2_angle_r <= s1_r.angle;
    s2_seg_unit_r <= s1_r.meta.seg_unit;
    s2_last_index_r <= s1_r.meta.last_index;
    s2_flag_old_r <= flag_old;
    s2_run_first_r <= run_first;
    s2_state_r <= '{
        last_gen: s1_r.meta.gen,
        unit_wraps: (s1_r.meta.seg_unit == '1),
        interval_seen: interval_seen_new,
        lock_count: count_new,
        freq_lock: 1'b0,
        fll_hold: 1'b0
    };
    s2_step_r <= angle_step;
  end

  // FLL lock flag from the pull-in error, |step| * 2^7 against the threshold
  logic [ANGLE_W:0] step_mag;
  logic             flag_new;

  assign step_mag = (s2_step_r < 0) ? -(ANGLE_W + 1)'(s2_step_r) : (ANGLE_W + 1)'(s2_step_r);
  assign flag_new = (s2_tag_r.loop_mode == LOOP_TRACK) ? s2_flag_old_r :
      ((FREQ_W'(step_mag) << PULLIN_ERR_SHIFT) < i_loop_cfg.freq_lock_threshold);

  // Row write, the FLL hold field only on a run start and the lock flag
  // only where this segment sets it
  always_comb begin
    state_write                = s2_valid_r;
    state_write_ch             = s2_tag_r.ch;
    state_write_data           = s2_state_r;
    state_write_data.freq_lock = flag_new;
    state_write_hold           = s2_run_first_r;
    state_write_lock           = (s2_tag_r.loop_mode != LOOP_TRACK) || s2_run_first_r;
  end

  logic      lock_valid_r;
  glj_lock_t lock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_valid_r <= 1'b0;
    end else begin
      lock_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lock_r.valid      <= 1'b0;
    lock_r.ch         <= s2_tag_r.ch;
    lock_r.gen        <= s2_tag_r.gen;
    lock_r.loop_mode  <= s2_tag_r.loop_mode;
    lock_r.seg_unit   <= s2_seg_unit_r;
    lock_r.last_index <= s2_last_index_r;
    lock_r.code_lock  <= s2_tag_r.code_lock;
    lock_r.freq_lock  <= flag_new;
    lock_r.lock_count <= s2_state_r.lock_count;
  end

  always_comb begin
    o_lock       = lock_r;
    o_lock.valid = lock_valid_r;
  end

  // Phase error against the prediction, wrapped to half a turn
  logic signed       [TRACK_FRAC_W-1:0] phase_error;
  glj_freq_context_t                    s2_work;

  assign phase_error = {s2_angle_r, {(TRACK_FRAC_W - ANGLE_W) {1'b0}}} -
      s2_pred_r[TRACK_FRAC_W-1:0];

  always_comb begin
    s2_work = s2_work_r;
    if (s2_tag_r.sums_first) begin
      s2_work.sum_dt = '0;
    end else begin
      s2_work.sum_dt = s2_work_r.sum_dt + SUM_W'(s2_dt_r);
    end
  end

  // ==========================================================================
  // Stage 3: tracker update
  // ==========================================================================

  logic                                 s3_valid_r;
  glj_freq_seg_tag_t                    s3_tag_r;
  glj_freq_context_t                    s3_work_r;
  logic              [     TRACK_W-1:0] s3_pred_r;
  logic              [     TRACK_W-1:0] s3_w_old_r;
  logic signed       [TRACK_FRAC_W-1:0] s3_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_tag_r   <= s2_tag_r;
    s3_work_r  <= s2_work;
    s3_pred_r  <= s2_pred_r;
    s3_w_old_r <= s2_w_old_r;
    s3_error_r <= phase_error;
  end

  logic              [TRACK_W-1:0] phi_full;
  glj_freq_context_t               s3_work;

  assign phi_full = s3_pred_r + TRACK_W'(s3_error_r);

  always_comb begin
    s3_work         = s3_work_r;
    s3_work.track_a = s3_pred_r + TRACK_W'(s3_error_r >>> 1);
    s3_work.track_w = s3_w_old_r + TRACK_W'(s3_error_r >>> 3);
  end

  // ==========================================================================
  // Stage 4: phase relative to the interval start, cross sum
  // ==========================================================================

  logic                              s4_valid_r;
  glj_freq_seg_tag_t                 s4_tag_r;
  glj_freq_context_t                 s4_work_r;
  logic              [ UPHASE_W-1:0] s4_phi_r;
  logic              [RHO_SUM_W-1:0] s4_cross_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_tag_r   <= s3_tag_r;
    s4_work_r  <= s3_work;
    s4_phi_r   <= phi_full[TRACK_W-1:TRACK_FRAC_W-UPHASE_FRAC_W];
    s4_cross_r <= rho_pair;
  end

  logic signed       [UPHASE_W-1:0] phi_relative;
  glj_freq_context_t                s4_work;

  always_comb begin
    s4_work = s4_work_r;
    if (s4_tag_r.sums_first) begin
      s4_work.phi_first = s4_phi_r;
      s4_work.sum_cross = s4_cross_r;
    end else begin
      s4_work.sum_cross = s4_work_r.sum_cross + s4_cross_r;
    end
  end

  assign phi_relative = s4_phi_r - s4_work.phi_first;

  logic [JPHI_W-1:0] jphi_prod;

  glj_mult #(
      .A_W   (J_W),
      .B_W   (UPHASE_W),
      .SIGNED(1'b1)
  ) u_jphi_mult (
      .i_clk(i_clk),
      .i_a  ({1'b0, s4_tag_r.seg_in_interval}),
      .i_b  (phi_relative),
      .o_p  (jphi_prod)
  );

  // ==========================================================================
  // Stage 5: phase and power sums
  // ==========================================================================

  logic                              s5_valid_r;
  glj_freq_seg_tag_t                 s5_tag_r;
  glj_freq_context_t                 s5_work_r;
  logic signed       [ UPHASE_W-1:0] s5_phi_rel_r;
  logic              [RHO_SUM_W-1:0] s5_power_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_tag_r     <= s4_tag_r;
    s5_work_r    <= s4_work;
    s5_phi_rel_r <= phi_relative;
    s5_power_r   <= rho_pair;
  end

  glj_freq_context_t s5_work;

  always_comb begin
    s5_work = s5_work_r;
    if (s5_tag_r.sums_first) begin
      s5_work.sum_phi   = SUM_W'(s5_phi_rel_r);
      s5_work.sum_power = s5_power_r;
    end else begin
      s5_work.sum_phi   = s5_work_r.sum_phi + SUM_W'(s5_phi_rel_r);
      s5_work.sum_power = s5_work_r.sum_power + s5_power_r;
    end
  end

  // ==========================================================================
  // Stage 6: weighted phase sum
  // ==========================================================================

  logic              s6_valid_r;
  glj_freq_seg_tag_t s6_tag_r;
  glj_freq_context_t s6_work_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s6_tag_r  <= s5_tag_r;
    s6_work_r <= s5_work;
  end

  glj_freq_context_t s6_work;

  always_comb begin
    s6_work = s6_work_r;
    if (s6_tag_r.sums_first) begin
      s6_work.sum_jphi = SUM_W'($signed(jphi_prod));
    end else begin
      s6_work.sum_jphi = s6_work_r.sum_jphi + SUM_W'($signed(jphi_prod));
    end
  end

  // ==========================================================================
  // Stage 7: write back and interval snapshot
  // ==========================================================================

  logic              s7_valid_r;
  glj_freq_seg_tag_t s7_tag_r;
  glj_freq_context_t s7_work_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s7_valid_r <= 1'b0;
    end else begin
      s7_valid_r <= s6_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s7_tag_r  <= s6_tag_r;
    s7_work_r <= s6_work;
  end

  assign write_valid = s7_valid_r;
  assign write_ch    = s7_tag_r.ch;
  assign write_context   = s7_work_r;

  always_comb begin
    o_snapshot.ch             = s7_tag_r.ch;
    o_snapshot.gen            = s7_tag_r.gen;
    o_snapshot.interval_unit  = s7_tag_r.interval_unit;
    o_snapshot.segments       = s7_tag_r.seg_in_interval + 1'b1;
    o_snapshot.sum_phi        = s7_work_r.sum_phi;
    o_snapshot.sum_jphi       = s7_work_r.sum_jphi;
    o_snapshot.sum_cross      = s7_work_r.sum_cross;
    o_snapshot.sum_power      = s7_work_r.sum_power;
    o_snapshot.sum_dt         = s7_work_r.sum_dt;
    o_snapshot.t_first        = s7_work_r.t_first;
    o_snapshot.t_mid          = s7_work_r.t_mid;
    o_snapshot.c_mid          = s7_work_r.c_mid;
    o_snapshot.sum_mag        = s7_work_r.sum_mag;
    o_snapshot.sat            = s7_work_r.sat;
    o_snapshot.code_lock      = s7_tag_r.code_lock;
    o_snapshot.first_interval = s7_tag_r.first_interval;
  end

  assign o_snapshot_valid = s7_valid_r && (s7_tag_r.loop_mode == LOOP_TRACK) && s7_tag_r.interval_last;

  logic unused_fields;
  assign unused_fields = ^{i_loop_cfg.interval_n, i_cfg_wr.data, i_loop_cfg.dll_kp,
                           i_loop_cfg.dll_ki, i_loop_cfg.fll_kp_pullin, i_loop_cfg.fll_ki_pullin,
                           i_loop_cfg.fll_kp_track, i_loop_cfg.fll_ki_track, i_loop_cfg.disc_gain,
                           i_track_note.seg_unit,
                           phi_full[TRACK_FRAC_W-UPHASE_FRAC_W-1:0], s7_tag_r.sums_first,
                           write_ch};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A channel's next segment only arrives once this one is written back
  logic [6:0] stage_valid;
  logic [CH_W-1:0] stage_ch[7];

  assign stage_valid = {
    s7_valid_r, s6_valid_r, s5_valid_r, s4_valid_r, s3_valid_r, s2_valid_r, s1_valid_r
  };
  assign stage_ch[0] = s1_ch;
  assign stage_ch[1] = s2_tag_r.ch;
  assign stage_ch[2] = s3_tag_r.ch;
  assign stage_ch[3] = s4_tag_r.ch;
  assign stage_ch[4] = s5_tag_r.ch;
  assign stage_ch[5] = s6_tag_r.ch;
  assign stage_ch[6] = s7_tag_r.ch;

  for (genvar stage = 0; stage < 7; stage++) begin : g_one_in_flight
    a_one_per_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_measured_valid && stage_valid[stage]) |-> (stage_ch[stage] != i_measured.meta.ch));
  end

  a_segments_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> !(s2_valid_r || s3_valid_r));

  a_interval_last_matches_n :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && track && s1_r.meta.interval_last &&
       (s1_r.meta.gen == i_gen[CH_ADDR_W'(s1_ch)])) |->
      (s1_r.meta.seg_in_interval + 1'b1 == interval_n));

  a_interval_row_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_measured_valid && interval_write && (i_cfg_wr.ch == i_measured.meta.ch)) |->
      (i_measured.meta.gen != i_gen[CH_ADDR_W'(i_measured.meta.ch)]));

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_measured_valid |-> (32'(i_measured.meta.ch) < NUM_CHANNELS));

  // A track note lands after the row write of its own segment, and after
  // the clear of a run start
  a_note_after_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_track_note.valid && (i_track_note.gen == i_gen[CH_ADDR_W'(i_track_note.ch)])) |->
      !((s1_valid_r && (s1_ch == i_track_note.ch)) ||
        (s2_valid_r && (s2_tag_r.ch == i_track_note.ch))));
`endif

endmodule
