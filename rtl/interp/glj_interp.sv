// ============================================================================
// glj_interp.sv
// Chip timing, loop tables and E/P/L interpolation
// ============================================================================

module glj_interp
  import glj_pkg::*;
  import glj_interp_pkg::*;
#(
    parameter int NUM_CHANNELS = 32,
    parameter bit FLL_EN = 1'b1
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  glj_head_t       i_head,
    input  glj_cfg_wr_t     i_cfg_wr,
    input  glj_loop_cfg_t   i_loop_cfg,
    input  glj_disc_t       i_disc,
    input  glj_table_wr_t   i_fll_wr,
    input  glj_table_wr_t   i_mode_wr,
    output glj_interp_out_t o_interp,
    output glj_loop_clamp_t o_loop_clamp,
    output logic            o_table_error
);

  // Lookup stage, update stage, then the interpolation datapath
  localparam int UPDATE_LATENCY = 2;
  localparam int DATAPATH_LATENCY = HB_LATENCY + FARROW_LATENCY;
  localparam int INTERP_LATENCY = UPDATE_LATENCY + DATAPATH_LATENCY;

  localparam int CH_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int OFFSET_W = TIME_FRAC_W + 1;
  localparam int POINTS = 3;
  localparam int EARLY = 0;
  localparam int PROMPT = 1;
  localparam int LATE = 2;

  localparam logic signed [TIME_INT_W-1:0] CHIP_DELTA_INT = -TIME_INT_W'(CHIP_EVAL_DELAY);
  localparam logic signed [TIME_W-1:0] ONE_SAMPLE = TIME_W'(1) <<< TIME_FRAC_W;
  localparam logic signed [TIME_W-1:0] DELTA_MIN = -(TIME_W'(CHIP_EVAL_DELAY) <<< TIME_FRAC_W);
  localparam logic signed [TIME_W-1:0] DELTA_MAX = TIME_W'(DELTA_MAX_SAMPLES) <<< TIME_FRAC_W;
  localparam logic signed [RATE_W-1:0] RATE_LIMIT = RATE_W'(1) <<< RATE_LIMIT_LOG2;
  localparam int TIME_TRUNC = TIME_FRAC_W - SEG_TIME_FRAC_W;
  localparam logic [POS_W-1:0] EARLY_BASE = POS_W'(PROMPT_GRID - EARLY_GRID) << TIME_FRAC_W;

  typedef logic [CH_INDEX_W-1:0] index_t;

  index_t head_index;

  assign head_index = index_t'(i_head.sb.ch);

  // ==========================================================================
  // Lookup stage
  // ==========================================================================

  // Table reads issued here return on the update stage
  glj_head_t            head_r;
  logic                 forward_near_r;
  logic                 forward_far_r;

  logic                 lookup_en;
  logic                 update_en;
  logic                 update_start;
  logic                 ctx_wr_en_r;
  logic      [CH_W-1:0] ctx_wr_ch_r;

  assign lookup_en = i_head.valid && i_head.sb.active && !i_head.sb.acq;
  assign update_en = head_r.valid && head_r.sb.active && !head_r.sb.acq;

  always_ff @(posedge i_clk) begin
    head_r <= i_head;
    if (!i_rst_n) begin
      head_r.valid   <= 1'b0;
      forward_near_r <= 1'b0;
      forward_far_r  <= 1'b0;
    end else begin
      forward_near_r <= lookup_en && update_en && (i_head.sb.ch == head_r.sb.ch);
      forward_far_r  <= lookup_en && ctx_wr_en_r && (i_head.sb.ch == ctx_wr_ch_r);
    end
  end

  // ==========================================================================
  // Configuration copy
  // ==========================================================================

  typedef struct packed {
    logic [OFFSET_W-1:0]   start_offset;
    logic [SPACING_W-1:0]  spacing;
    logic [INTERVAL_W-1:0] last_segment;
  } cfg_row_t;

  localparam int CFG_ROW_W = $bits(cfg_row_t);

  index_t   cfg_index;
  logic     cfg_wr_offset;
  logic     cfg_wr_spacing;
  logic     cfg_wr_interval;
  logic     cfg_wr_en;
  cfg_row_t cfg_wr_row;
  cfg_row_t cfg_wr_mask;
  cfg_row_t cfg_row;

  assign cfg_index = index_t'(i_cfg_wr.ch);
  assign cfg_wr_offset = i_cfg_wr.valid && (i_cfg_wr.field == CFG_START_OFFSET);
  assign cfg_wr_spacing = i_cfg_wr.valid && (i_cfg_wr.field == CFG_SPACING);
  assign cfg_wr_interval = i_cfg_wr.valid && (i_cfg_wr.field == CFG_INTERVAL_N);
  assign cfg_wr_en = cfg_wr_offset || cfg_wr_spacing || cfg_wr_interval;

  // The run's INTERVAL_N is kept as its last segment number, so the update
  // stage compares without a decrement.
  assign cfg_wr_row = '{
          start_offset: i_cfg_wr.data[OFFSET_W-1:0],
          spacing: i_cfg_wr.data[SPACING_W-1:0],
          last_segment: i_cfg_wr.data[INTERVAL_W-1:0] - 1'b1
      };

  assign cfg_wr_mask = '{
          start_offset: {OFFSET_W{cfg_wr_offset}},
          spacing: {SPACING_W{cfg_wr_spacing}},
          last_segment: {INTERVAL_W{cfg_wr_interval}}
      };

  // Read for every sample, so the spacing of a sample that is not tracked is
  // still its own channel's
  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CFG_ROW_W)
  ) u_cfg_ram (
      .i_clk    (i_clk),
      .i_wr_en  (cfg_wr_en),
      .i_wr_addr(cfg_index),
      .i_wr_data(cfg_wr_row),
      .i_wr_mask(cfg_wr_mask),
      .i_rd_en  (i_head.valid),
      .i_rd_addr(head_index),
      .o_rd_data(cfg_row)
  );

  // ==========================================================================
  // Loop tables
  // ==========================================================================

  glj_table_wr_t      dll_wr;
  glj_interp_lookup_t dll_lookup;
  glj_interp_lookup_t mode_lookup;
  glj_interp_lookup_t fll_lookup;

  glj_dll #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dll (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_dll_kp(i_loop_cfg.dll_kp),
      .i_dll_ki(i_loop_cfg.dll_ki),
      .i_disc  (i_disc),
      .o_dll_wr(dll_wr)
  );

  // Loop settings used elsewhere in the pipeline
  logic unused_loop_cfg;

  assign unused_loop_cfg = ^{
    i_loop_cfg.interval_n,
    i_loop_cfg.fll_kp_pullin,
    i_loop_cfg.fll_ki_pullin,
    i_loop_cfg.fll_kp_track,
    i_loop_cfg.fll_ki_track,
    i_loop_cfg.disc_gain,
    i_loop_cfg.lock_threshold,
    i_loop_cfg.lock_max,
    i_loop_cfg.freq_lock_threshold
  };

  glj_interp_table #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .VALUE_W     (RATE_W)
  ) u_dll_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr         (dll_wr),
      .i_clear      (update_start),
      .i_clear_index(index_t'(head_r.sb.ch)),
      .i_rd_en      (lookup_en),
      .i_rd_index   (head_index),
      .i_rd_gen     (head_r.sb.gen),
      .o_lookup     (dll_lookup)
  );

  glj_interp_table #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .VALUE_W     ($bits(glj_loop_e))
  ) u_mode_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr         (i_mode_wr),
      .i_clear      (update_start),
      .i_clear_index(index_t'(head_r.sb.ch)),
      .i_rd_en      (lookup_en),
      .i_rd_index   (head_index),
      .i_rd_gen     (head_r.sb.gen),
      .o_lookup     (mode_lookup)
  );

  if (FLL_EN) begin : g_fll_table
    glj_interp_table #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .VALUE_W     (FREQ_W)
    ) u_fll_table (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_wr         (i_fll_wr),
        .i_clear      (update_start),
        .i_clear_index(index_t'(head_r.sb.ch)),
        .i_rd_en      (lookup_en),
        .i_rd_index   (head_index),
        .i_rd_gen     (head_r.sb.gen),
        .o_lookup     (fll_lookup)
    );
  end else begin : g_no_fll_table
    logic unused_fll_wr;
    assign unused_fll_wr = ^i_fll_wr;
    assign fll_lookup = '0;
  end

  // ==========================================================================
  // Context RAM and forwarding
  // ==========================================================================

  // A write becomes visible to reads issued on the next clock, so samples of
  // the same channel at distance 1 and 2 take the context from the registers.
  glj_interp_ctx_t ctx_r;
  glj_interp_ctx_t ctx_far_r;
  glj_interp_ctx_t ctx_ram;
  glj_interp_ctx_t ctx_in;
  glj_interp_ctx_t ctx_nxt;

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ctx_wr_en_r),
      .i_wr_addr(index_t'(ctx_wr_ch_r)),
      .i_wr_data(ctx_r),
      .i_wr_mask('1),
      .i_rd_en  (lookup_en),
      .i_rd_addr(head_index),
      .o_rd_data(ctx_ram)
  );

  always_comb begin
    if (forward_near_r) begin
      ctx_in = ctx_r;
    end else if (forward_far_r) begin
      ctx_in = ctx_far_r;
    end else begin
      ctx_in = ctx_ram;
    end
  end

  // ==========================================================================
  // Update stage
  // ==========================================================================

  logic update_run;
  logic chip;
  logic seg_first;
  logic seg_mid;
  logic seg_last;
  logic track;
  logic interval_last;
  logic interval_end;

  assign update_start = update_en && head_r.sb.start;
  assign update_run = update_en && !head_r.sb.start;
  assign chip = update_run && (ctx_in.delta[TIME_W-1-:TIME_INT_W] == CHIP_DELTA_INT);
  assign seg_first = chip && (ctx_in.chip_count == SEG_CHIP_W'(0));
  assign seg_mid = chip && (ctx_in.chip_count == SEG_CHIP_W'(SEG_MID_CHIP));
  assign seg_last = chip && (ctx_in.chip_count == SEG_CHIP_W'(SEG_CHIPS - 1));
  assign track = (ctx_in.loop_mode == LOOP_TRACK);
  assign interval_last = track && (ctx_in.seg_in_interval == cfg_row.last_segment);
  assign interval_end = seg_last && interval_last;

  // Table application on the last chip of a segment
  logic      dll_expected;
  logic      dll_hit;
  logic      mode_hit;
  glj_loop_e mode_value;
  logic      to_track;
  logic      fll_segment_expected;
  logic      fll_interval_expected;
  logic      fll_hit;
  logic      loop_sat_nxt;
  logic      table_error;
  logic      unused_lookup;

  assign unused_lookup = dll_lookup.interval_ok ^ mode_lookup.interval_ok ^ mode_lookup.sat;

  assign dll_expected = seg_last && ctx_in.seg_seen;
  assign dll_hit = dll_expected && dll_lookup.segment_ok &&
      (dll_lookup.unit_next == ctx_in.seg_unit);
  assign mode_hit = dll_expected && mode_lookup.segment_ok &&
      (mode_lookup.unit_next == ctx_in.seg_unit);
  assign mode_value = glj_loop_e'(mode_lookup.value[0]);
  assign to_track = mode_hit && !track && (mode_value == LOOP_TRACK);
  assign fll_segment_expected = FLL_EN && dll_expected && !track;
  assign fll_interval_expected = FLL_EN && interval_end && ctx_in.interval_seen;
  assign fll_hit = (fll_segment_expected && fll_lookup.segment_ok &&
                    (fll_lookup.unit_next == ctx_in.seg_unit)) ||
      (fll_interval_expected && fll_lookup.interval_ok &&
       (fll_lookup.unit_next == ctx_in.interval_unit));
  assign table_error = (dll_expected && !dll_hit) ||
      ((fll_segment_expected || fll_interval_expected) && !fll_hit);

  // Loop clamp mark of the next segment. A pull-in mark is held through
  // pull-in and the first track segment, because pull-in segments make no
  // record. An applied update that clamped is also reported to glj_ctrl for
  // the run-clamp bit of the run's last event.
  logic clamp_applied;

  assign clamp_applied = (dll_hit && dll_lookup.sat) || (fll_hit && fll_lookup.sat);
  assign loop_sat_nxt = clamp_applied || (ctx_in.loop_sat && !track);

  // Start offset less the start sample itself
  logic signed [TIME_W-1:0] start_delta;

  assign start_delta = TIME_W'(cfg_row.start_offset) - ONE_SAMPLE;

  // Timing recurrence
  logic signed [RATE_W-1:0] rate_nxt;
  logic signed [TIME_W-1:0] chip_step;
  logic signed [TIME_W-1:0] delta_step;

  // rate + 1 sample is formed by wiring, because |rate| < 1/2 sample keeps bit
  // TIME_FRAC_W equal to the inverted rate sign. This keeps one adder in the loop.
  assign rate_nxt   = dll_hit ? dll_lookup.value[RATE_W-1:0] : ctx_in.rate;
  assign chip_step  = {{(TIME_W - RATE_W - 1) {1'b0}}, ~rate_nxt[RATE_W-1], rate_nxt};
  assign delta_step = ctx_in.delta + (chip ? chip_step : -ONE_SAMPLE);

  // Chip centre time, delta truncated to the segment time fraction
  logic [SEG_TIME_W-1:0] chip_time;

  assign chip_time = {head_r.sb.index, {SEG_TIME_FRAC_W{1'b0}}} +
      SEG_TIME_W'(ctx_in.delta >>> TIME_TRUNC);

  always_comb begin
    ctx_nxt = ctx_in;
    ctx_nxt.hist = {head_r.sample, ctx_in.hist[HIST_LEN-1:1]};

    if (update_start) begin
      ctx_nxt.hist             = '0;
      ctx_nxt.hist[HIST_LEN-1] = head_r.sample;
      ctx_nxt.delta            = start_delta;
      ctx_nxt.rate             = '0;
      ctx_nxt.fll_corr         = '0;
      ctx_nxt.loop_mode        = LOOP_PULLIN;
      ctx_nxt.chip_count       = '0;
      ctx_nxt.seg_unit         = '0;
      ctx_nxt.interval_unit    = '0;
      ctx_nxt.seg_in_interval  = '0;
      ctx_nxt.seg_time         = '0;
      ctx_nxt.seg_seen         = 1'b0;
      ctx_nxt.interval_seen    = 1'b0;
      ctx_nxt.loop_sat         = 1'b0;
    end else begin
      ctx_nxt.delta = delta_step;
      ctx_nxt.rate  = rate_nxt;

      if (chip) begin
        ctx_nxt.chip_count = ctx_in.chip_count + 1'b1;
      end

      if (seg_mid) begin
        ctx_nxt.seg_time = chip_time;
      end

      if (seg_last) begin
        ctx_nxt.seg_unit = ctx_in.seg_unit + 1'b1;
        ctx_nxt.seg_seen = 1'b1;
        ctx_nxt.loop_sat = loop_sat_nxt;
      end

      if (fll_hit) begin
        ctx_nxt.fll_corr = fll_lookup.value;
      end

      if (mode_hit) begin
        ctx_nxt.loop_mode = mode_value;
      end

      // Interval counting
      if (to_track) begin
        ctx_nxt.interval_unit   = '0;
        ctx_nxt.seg_in_interval = '0;
        ctx_nxt.interval_seen   = 1'b0;
      end else if (interval_end) begin
        ctx_nxt.interval_unit   = ctx_in.interval_unit + 1'b1;
        ctx_nxt.seg_in_interval = '0;
        ctx_nxt.interval_seen   = 1'b1;
      end else if (seg_last && track) begin
        ctx_nxt.seg_in_interval = ctx_in.seg_in_interval + 1'b1;
      end
    end
  end

  // Oldest window sample, dropped from the history by this update
  glj_sample_t window_oldest;

  assign window_oldest = update_start ? '0 : ctx_in.hist[0];

  // ==========================================================================
  // Context write and datapath entry
  // ==========================================================================

  glj_sample_t                        window_oldest_r;
  logic             [TIME_FRAC_W-1:0] phase_r;
  logic             [  SPACING_W-1:0] spacing_point_r;
  glj_interp_meta_t                   meta_r;
  logic                               meta_valid_r;

  always_ff @(posedge i_clk) begin
    ctx_r     <= ctx_nxt;
    ctx_far_r <= ctx_r;
    if (!i_rst_n) begin
      ctx_wr_en_r <= 1'b0;
    end else begin
      ctx_wr_en_r <= update_en;
    end
    ctx_wr_ch_r <= head_r.sb.ch;
  end

  always_ff @(posedge i_clk) begin
    window_oldest_r        <= window_oldest;
    phase_r                <= ctx_in.delta[TIME_FRAC_W-1:0];
    spacing_point_r        <= cfg_row.spacing;

    meta_r.sb              <= head_r.sb;
    meta_r.sample          <= head_r.sample;
    meta_r.fll_corr        <= update_run ? ctx_in.fll_corr : '0;
    meta_r.table_error     <= table_error;
    meta_r.chip            <= chip;
    meta_r.seg_first       <= seg_first;
    meta_r.seg_mid         <= seg_mid;
    meta_r.seg_last        <= seg_last;
    meta_r.interval_last   <= interval_last;
    meta_r.loop_mode       <= ctx_in.loop_mode;
    meta_r.seg_unit        <= ctx_in.seg_unit;
    meta_r.interval_unit   <= ctx_in.interval_unit;
    meta_r.seg_in_interval <= ctx_in.seg_in_interval;
    meta_r.seg_time        <= ctx_nxt.seg_time;
    meta_r.loop_sat        <= update_run && ctx_in.loop_sat;

    if (!i_rst_n) begin
      meta_valid_r <= 1'b0;
    end else begin
      meta_valid_r <= head_r.valid;
    end
  end

  glj_loop_clamp_t loop_clamp_r;

  always_ff @(posedge i_clk) begin
    loop_clamp_r.ch  <= head_r.sb.ch;
    loop_clamp_r.gen <= head_r.sb.gen;
    if (!i_rst_n) begin
      loop_clamp_r.valid <= 1'b0;
    end else begin
      loop_clamp_r.valid <= clamp_applied;
    end
  end

  assign o_loop_clamp = loop_clamp_r;

  // ==========================================================================
  // Evaluation points
  // ==========================================================================

  // Positions on the grid relative to each point's first window start: the
  // prompt at 2 phase, early and late moved by 2d = spacing/16 grid steps.
  glj_interp_point_t             point_r       [HB_LATENCY] [POINTS];
  logic              [POS_W-1:0] twice_phase;
  logic              [POS_W-1:0] spacing_shift;
  logic              [POS_W-1:0] position      [    POINTS];

  assign twice_phase = POS_W'(phase_r) << 1;
  assign spacing_shift = POS_W'(spacing_point_r) << SPACING_GRID_SHIFT;
  assign position[EARLY] = EARLY_BASE + twice_phase - spacing_shift;
  assign position[PROMPT] = twice_phase;
  assign position[LATE] = twice_phase + spacing_shift;

  always_ff @(posedge i_clk) begin
    for (int point = 0; point < POINTS; point++) begin
      point_r[0][point].select <= position[point][POS_W-1-:POS_INT_W];
      point_r[0][point].mu     <= position[point][TIME_FRAC_W-1-:MU_W];
    end
    for (int stage = 1; stage < HB_LATENCY; stage++) begin
      point_r[stage] <= point_r[stage-1];
    end
  end

  // ==========================================================================
  // Interpolation
  // ==========================================================================

  glj_sample_t   window[WINDOW_LEN];
  glj_interp_u_t grid  [  GRID_LEN];
  glj_iq_t       value [    POINTS];
  logic          sat   [    POINTS];

  always_comb begin
    window[0] = window_oldest_r;
    for (int pos = 1; pos < WINDOW_LEN; pos++) begin
      window[pos] = ctx_r.hist[pos-1];
    end
  end

  glj_interp_halfband u_halfband (
      .i_clk   (i_clk),
      .i_window(window),
      .o_grid  (grid)
  );

  // Early windows may start two grid steps before the prompt and late ones
  for (genvar point = 0; point < POINTS; point++) begin : g_point
    localparam int FIRST = ((point == EARLY) ? EARLY_GRID : PROMPT_GRID) - 1 - GRID_FIRST;

    glj_interp_farrow #(
        .FIRST(FIRST)
    ) u_farrow (
        .i_clk  (i_clk),
        .i_grid (grid),
        .i_point(point_r[HB_LATENCY-1][point]),
        .o_value(value[point]),
        .o_sat  (sat[point])
    );
  end

  // ==========================================================================
  // Sideband alignment and output
  // ==========================================================================

  glj_interp_meta_t meta_d      [DATAPATH_LATENCY];
  logic             meta_valid_d[DATAPATH_LATENCY];

  always_ff @(posedge i_clk) begin
    meta_d[0] <= meta_r;
    for (int stage = 1; stage < DATAPATH_LATENCY; stage++) begin
      meta_d[stage] <= meta_d[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < DATAPATH_LATENCY; stage++) begin
        meta_valid_d[stage] <= 1'b0;
      end
    end else begin
      meta_valid_d[0] <= meta_valid_r;
      for (int stage = 1; stage < DATAPATH_LATENCY; stage++) begin
        meta_valid_d[stage] <= meta_valid_d[stage-1];
      end
    end
  end

  glj_interp_meta_t meta_out;
  logic             valid_out;

  assign meta_out  = meta_d[DATAPATH_LATENCY-1];
  assign valid_out = meta_valid_d[DATAPATH_LATENCY-1];

  // The sideband pipeline is not reset, so the mark is taken only with a valid output
  logic loop_sat_out;

  assign loop_sat_out = valid_out && meta_out.loop_sat;

  always_comb begin
    o_interp.valid                = valid_out;
    o_interp.sb                   = meta_out.sb;
    o_interp.sample               = meta_out.sample;
    o_interp.fll_corr             = meta_out.fll_corr;
    o_interp.chip.valid           = valid_out && meta_out.chip;
    o_interp.chip.seg_first       = meta_out.seg_first;
    o_interp.chip.seg_mid         = meta_out.seg_mid;
    o_interp.chip.seg_last        = meta_out.seg_last;
    o_interp.chip.interval_last   = meta_out.interval_last;
    o_interp.chip.loop_mode       = meta_out.loop_mode;
    o_interp.chip.seg_unit        = meta_out.seg_unit;
    o_interp.chip.interval_unit   = meta_out.interval_unit;
    o_interp.chip.seg_in_interval = meta_out.seg_in_interval;
    o_interp.chip.seg_time        = meta_out.seg_time;
    o_interp.chip.sat             = sat[EARLY] || sat[PROMPT] || sat[LATE] || loop_sat_out;
    o_interp.chip.early           = value[EARLY];
    o_interp.chip.prompt          = value[PROMPT];
    o_interp.chip.late            = value[LATE];
  end

  assign o_table_error = valid_out && meta_out.table_error;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (RATE_W == TIME_FRAC_W)
    else $error("chip step wiring needs RATE_W == TIME_FRAC_W");
  end

  a_head_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head.valid |-> (32'(i_head.sb.ch) < NUM_CHANNELS))
  else $error("sample for channel %0d", i_head.sb.ch);

  a_cfg_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg_wr.valid |-> (32'(i_cfg_wr.ch) < NUM_CHANNELS))
  else $error("configuration write for channel %0d", i_cfg_wr.ch);

  // Every tracked sample writes its own channel's context once, nothing else writes
  a_context_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_en |=> (ctx_wr_en_r && (ctx_wr_ch_r == $past(
      head_r.sb.ch
  ))))
  else $error("context of channel %0d not written", $past(head_r.sb.ch));

  a_context_write_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !update_en |=> !ctx_wr_en_r)
  else $error("context written without a tracked sample");

  a_delta_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_run |-> (ctx_in.delta >= DELTA_MIN && ctx_in.delta < DELTA_MAX))
  else $error("chip offset out of range on channel %0d", head_r.sb.ch);

  a_rate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_run |-> (rate_nxt <= RATE_LIMIT && rate_nxt >= -RATE_LIMIT))
  else $error("rate out of range on channel %0d", head_r.sb.ch);

  a_dll_entry_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dll_expected |-> dll_hit)
  else
    $error("DLL entry of segment %0d missing on channel %0d", ctx_in.seg_unit - 1'b1, head_r.sb.ch);

  a_fll_entry_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fll_segment_expected || fll_interval_expected) |-> fll_hit)
  else
    $error(
        "FLL entry missing on channel %0d, segment %0d, interval %0d",
        head_r.sb.ch,
        ctx_in.seg_unit,
        ctx_in.interval_unit
    );

  // Input valid history since reset, a one marks a clock not yet filled
  logic [INTERP_LATENCY-1:0] valid_history_r;
  logic [INTERP_LATENCY-1:0] unfilled_r;

  always_ff @(posedge i_clk) begin
    valid_history_r <= {valid_history_r[INTERP_LATENCY-2:0], i_head.valid};
    if (!i_rst_n) begin
      unfilled_r <= '1;
    end else begin
      unfilled_r <= {unfilled_r[INTERP_LATENCY-2:0], 1'b0};
    end
  end

  a_output_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !unfilled_r[INTERP_LATENCY-1] |-> (o_interp.valid == valid_history_r[INTERP_LATENCY-1]))
  else $error("output valid does not follow the input");

  // Shadow copies in flops, for comparison with the RAM reads
  glj_interp_ctx_t ctx_shadow_r       [NUM_CHANNELS];
  logic            ctx_started_r      [NUM_CHANNELS];
  cfg_row_t        cfg_shadow_r       [NUM_CHANNELS];
  cfg_row_t        cfg_written_r      [NUM_CHANNELS];
  cfg_row_t        cfg_expect_r;
  cfg_row_t        cfg_expect_mask_r;
  logic            cfg_expect_valid_r;

  always_ff @(posedge i_clk) begin
    if (update_en) begin
      ctx_shadow_r[index_t'(head_r.sb.ch)] <= ctx_nxt;
    end
    if (cfg_wr_en) begin
      cfg_shadow_r[cfg_index] <= (cfg_shadow_r[cfg_index] & ~cfg_wr_mask) |
          (cfg_wr_row & cfg_wr_mask);
    end
    cfg_expect_r      <= cfg_shadow_r[head_index];
    cfg_expect_mask_r <= cfg_written_r[head_index];
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        ctx_started_r[ch] <= 1'b0;
        cfg_written_r[ch] <= '0;
      end
      cfg_expect_valid_r <= 1'b0;
    end else begin
      if (update_start) begin
        ctx_started_r[index_t'(head_r.sb.ch)] <= 1'b1;
      end
      if (cfg_wr_en) begin
        cfg_written_r[cfg_index] <= cfg_written_r[cfg_index] | cfg_wr_mask;
      end
      cfg_expect_valid_r <= i_head.valid;
    end
  end

  // The context in use is the last one written for the channel, from the
  // RAM or from one of the two forwarding registers
  a_context_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (update_run && ctx_started_r[index_t'(head_r.sb.ch)]) |->
      (ctx_in == ctx_shadow_r[index_t'(head_r.sb.ch)]))
  else $error("context of channel %0d differs from its last write", head_r.sb.ch);

  // A configuration write on the clock of the read is seen by later samples only
  a_config_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cfg_expect_valid_r |->
      (((cfg_row ^ cfg_expect_r) & cfg_expect_mask_r) == '0))
  else $error("configuration of channel %0d differs from its last write", head_r.sb.ch);

  a_interval_n_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (update_run && track) |-> (32'(cfg_row.last_segment) < MAX_INTERVAL))
  else
    $error("INTERVAL_N %0d of channel %0d out of range", cfg_row.last_segment + 1'b1, head_r.sb.ch);

  a_interval_n_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cfg_wr_interval |-> (i_cfg_wr.data[INTERVAL_W-1:0] != '0 &&
                           32'(i_cfg_wr.data[INTERVAL_W-1:0]) <= MAX_INTERVAL))
  else $error("INTERVAL_N %0d loaded for channel %0d", i_cfg_wr.data, i_cfg_wr.ch);
`endif

endmodule
