// ============================================================================
// glj_ctrl.sv
// Channel states, starts, acquisition, records and interrupt
// ============================================================================

module glj_ctrl
  import glj_pkg::*;
  import glj_reg_pkg::*;
  import glj_ctrl_pkg::*;
#(
    parameter int NUM_CHANNELS = 32,
    parameter bit ACQ_EN = 1'b1,
    parameter bit FLL_EN = 1'b1
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                 [  APB_ADDR_W-1:0] paddr,
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic                 [  APB_DATA_W-1:0] pwdata,
    input  logic                 [  APB_STRB_W-1:0] pstrb,
    input  logic                 [  APB_PROT_W-1:0] pprot,
    output logic                 [  APB_DATA_W-1:0] prdata,
    output logic                                    pready,
    output logic                                    pslverr,
    output logic                                    o_irq,
    output glj_cfg_wr_t                             o_cfg_wr,
    output glj_loop_cfg_t                           o_loop_cfg,
    output glj_agc_cfg_t                            o_agc_cfg,
    output logic                 [NUM_CHANNELS-1:0] o_agc_enable,
    output glj_arm_t                                o_arm,
    output glj_stop_t                               o_stop,
    input  glj_start_event_t                        i_start_event,
    output logic                                    o_jump_req_valid,
    input  logic                                    i_jump_req_ready,
    output glj_jump_req_t                           o_jump_req,
    input  logic                                    i_jump_rsp_valid,
    input  glj_jump_rsp_t                           i_jump_rsp,
    output logic                                    o_acq_cmd_valid,
    input  logic                                    i_acq_cmd_ready,
    output glj_acq_cmd_t                            o_acq_cmd,
    input  logic                                    i_acq_result_valid,
    input  glj_acq_result_t                         i_acq_result,
    output glj_table_wr_t                           o_mode_wr,
    output glj_track_note_t                         o_track_note,
    input  glj_lock_t                               i_lock,
    input  glj_loop_clamp_t                         i_loop_clamp,
    input  logic                                    i_interval_valid,
    input  glj_interval_result_t                    i_interval,
    input  logic                 [     INDEX_W-1:0] i_index           [NUM_CHANNELS],
    input  glj_gain_wr_t                            i_gain_wr,
    input  logic                 [     COUNT_W-1:0] i_late_count      [NUM_CHANNELS],
    input  logic                 [     COUNT_W-1:0] i_replaced_count  [NUM_CHANNELS],
    input  logic                                    i_late_event,
    input  logic                                    i_sat_event,
    input  logic                                    i_table_error,
    output logic                 [       GEN_W-1:0] o_gen             [NUM_CHANNELS],
    output logic                                    m_axis_rec_tvalid,
    input  logic                                    m_axis_rec_tready,
    output logic                 [       REC_W-1:0] m_axis_rec_tdata,
    output logic                                    m_axis_rec_tlast
);

  localparam int DROP_W = 3;
  localparam int ROW_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  // ==========================================================================
  // Channel state
  // ==========================================================================

  logic             [                  IRQ_W-1:0] irq_raw_r;
  logic             [             APB_DATA_W-1:0] rec_dropped_r;
  glj_state_e                                     state_r          [NUM_CHANNELS];
  logic             [                  GEN_W-1:0] gen_r            [NUM_CHANNELS];
  logic             [ CH_STATUS_LOCK_COUNT_W-1:0] lock_count_r     [NUM_CHANNELS];
  logic             [           NUM_CHANNELS-1:0] stop_pending_r;
  logic             [           NUM_CHANNELS-1:0] handoff_r;
  logic             [           NUM_CHANNELS-1:0] reacquire_r;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                                           apb_write;
  logic                                           stop_due;
  logic                                           start_accept;
  logic                                           start_acq_accept;
  logic                                           stop_accept;
  logic             [                   CH_W-1:0] ch_r;
  logic             [                  IRQ_W-1:0] irq_clear;
  logic             [                  IRQ_W-1:0] irq_enable;
  glj_ctrl_cfg_wr_t                               cfg_wr;
  logic             [     INTERVAL_N_VALUE_W-1:0] interval_n;
  logic             [  LOCK_CFG_LOCK_TRACK_W-1:0] lock_track_level;
  logic             [LOCK_CFG_PULLIN_LIMIT_W-1:0] pullin_limit;
  logic             [            ACQ_SHIFT_W-1:0] capture_shift;
  logic             [  ACQ_THRESHOLD_VALUE_W-1:0] acq_threshold;
  logic             [    ACQ_TIMEOUT_VALUE_W-1:0] acq_timeout;
  logic             [      ACQ_CFG_RETRIES_W-1:0] acq_retries;
  logic                                           auto_reacquire;

  glj_ctrl_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ACQ_EN      (ACQ_EN),
      .FLL_EN      (FLL_EN)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .i_state         (state_r),
      .i_gen           (gen_r),
      .i_lock_count    (lock_count_r),
      .i_index         (i_index),
      .i_gain_wr       (i_gain_wr),
      .i_late_count    (i_late_count),
      .i_replaced_count(i_replaced_count),
      .i_irq_raw       (irq_raw_r),
      .i_rec_dropped   (rec_dropped_r),
      .o_write         (apb_write),
      .o_stop_due      (stop_due),
      .o_start_at      (start_accept),
      .o_start_acq     (start_acq_accept),
      .o_stop          (stop_accept),
      .o_ch            (ch_r),
      .o_irq_clear     (irq_clear),
      .o_irq_enable    (irq_enable),
      .o_cfg_wr        (cfg_wr),
      .o_interval_n    (interval_n),
      .o_lock_track    (lock_track_level),
      .o_pullin_limit  (pullin_limit),
      .o_loop_cfg      (o_loop_cfg),
      .o_agc_cfg       (o_agc_cfg),
      .o_agc_enable    (o_agc_enable),
      .o_acq_shift     (capture_shift),
      .o_acq_threshold (acq_threshold),
      .o_acq_timeout   (acq_timeout),
      .o_acq_retries   (acq_retries),
      .o_auto_reacquire(auto_reacquire)
  );

  // START_ACQ needs acquisition in the build and a valid window as well.
  function automatic logic acq_startable(glj_ctrl_ch_cfg_t cfg);
    return ACQ_EN && acq_cfg_valid(cfg, interval_n);
  endfunction

  // ==========================================================================
  // Start events, lock reports and interval results
  // ==========================================================================

  glj_state_e start_state;
  logic       start_live;
  logic       acq_start_live;
  glj_state_e lock_state;
  logic       lock_live;
  logic       lock_track;
  logic       lock_lost;
  logic       interval_live;

  // A command to the same channel on the same clock wins over every report.
  // Only a STOP can meet a live report, because an accepted start needs idle
  // or lost, where no report is live, and a refused STOP leaves the channel
  // idle. The due STOP masks the reports, so the state check of the command
  // stays off the paths to the queue and the channel states.
  assign start_state = state_r[i_start_event.ch];
  assign start_live = i_start_event.valid && (i_start_event.gen == gen_r[i_start_event.ch]) &&
      (start_state == STATE_STARTING) && !(stop_due && (ch_r == i_start_event.ch));
  assign acq_start_live = i_start_event.valid && (i_start_event.gen == gen_r[i_start_event.ch]) &&
      (start_state == STATE_ACQUIRE) && !i_start_event.refused &&
      !(stop_due && (ch_r == i_start_event.ch));

  assign lock_state = state_r[i_lock.ch];
  assign lock_live = i_lock.valid && (i_lock.gen == gen_r[i_lock.ch]) &&
      ((lock_state == STATE_PULLIN) || (lock_state == STATE_TRACK)) &&
      !(stop_due && (ch_r == i_lock.ch));
  assign lock_track = lock_live && (lock_state == STATE_PULLIN) &&
      (i_lock.lock_count >= lock_track_level);
  assign lock_lost = lock_live && !lock_track &&
      (((lock_state == STATE_PULLIN) && (i_lock.seg_unit >= pullin_limit)) ||
       ((lock_state == STATE_TRACK) && (i_lock.lock_count == '0)));

  assign interval_live = i_interval_valid && (i_interval.gen == gen_r[i_interval.ch]) &&
      (state_r[i_interval.ch] == STATE_TRACK) && !(stop_due && (ch_r == i_interval.ch));

  // Run clamp: an applied loop update of the channel's current run clamped a
  // loop term (interface section 10). A report of an ended run carries an
  // older generation and is dropped, and every change of the generation
  // clears the flag. The lock-lost and stopped events take the flag with a
  // report on the same clock.
  logic                    clamp_live;
  logic [NUM_CHANNELS-1:0] run_clamp_r;
  logic [NUM_CHANNELS-1:0] run_clamp_now;
  logic [NUM_CHANNELS-1:0] run_clamp_nxt;

  assign clamp_live = i_loop_clamp.valid && (i_loop_clamp.gen == gen_r[i_loop_clamp.ch]) &&
      ((state_r[i_loop_clamp.ch] == STATE_PULLIN) || (state_r[i_loop_clamp.ch] == STATE_TRACK));

  always_comb begin
    run_clamp_now = run_clamp_r;
    if (clamp_live) begin
      run_clamp_now[i_loop_clamp.ch] = 1'b1;
    end
  end

  // ==========================================================================
  // Acquisition
  // ==========================================================================

  logic                  [NUM_CHANNELS-1:0] acquiring;
  logic                                     acq_outcome_valid;
  logic                  [        CH_W-1:0] acq_outcome_ch;
  glj_ctrl_acq_outcome_e                    acq_outcome;
  logic                                     acq_outcome_aborted;
  logic                                     acq_detected;
  logic                                     acq_failed;
  logic                                     acq_rec_valid;
  glj_ctrl_acq_rec_t                        acq_rec;
  logic                                     handoff_early;
  logic                                     handoff_offer;
  logic                                     handoff_valid;
  glj_ctrl_handoff_t                        handoff;
  logic                                     handoff_taken;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      acquiring[ch] = (state_r[ch] == STATE_ACQUIRE);
    end
  end

  if (ACQ_EN) begin : g_acq
    glj_ctrl_acq #(
        .NUM_CHANNELS(NUM_CHANNELS)
    ) u_acq (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_gen            (gen_r),
        .i_acquiring      (acquiring),
        .i_handoff_open   (handoff_r),
        .i_command_valid  (stop_due),
        .i_command_ch     (ch_r),
        .i_start_valid    (acq_start_live),
        .i_start_ch       (i_start_event.ch),
        .i_start_index    (i_start_event.index),
        .i_cfg_wr         (cfg_wr),
        .i_shift          (capture_shift),
        .i_threshold      (acq_threshold),
        .i_timeout        (acq_timeout),
        .i_retries        (acq_retries),
        .o_cmd_valid      (o_acq_cmd_valid),
        .i_cmd_ready      (i_acq_cmd_ready),
        .o_cmd            (o_acq_cmd),
        .i_result_valid   (i_acq_result_valid),
        .i_result         (i_acq_result),
        .o_outcome_valid  (acq_outcome_valid),
        .o_outcome_ch     (acq_outcome_ch),
        .o_outcome        (acq_outcome),
        .o_outcome_aborted(acq_outcome_aborted),
        .o_rec_valid      (acq_rec_valid),
        .o_rec            (acq_rec),
        .o_handoff_early  (handoff_early),
        .o_handoff_offer  (handoff_offer),
        .o_handoff_valid  (handoff_valid),
        .o_handoff        (handoff),
        .i_handoff_taken  (handoff_taken)
    );
  end else begin : g_no_acq
    assign o_acq_cmd_valid     = 1'b0;
    assign o_acq_cmd           = '0;
    assign acq_outcome_valid   = 1'b0;
    assign acq_outcome_ch      = '0;
    assign acq_outcome         = ACQ_OUT_RETRY;
    assign acq_outcome_aborted = 1'b0;
    assign acq_rec_valid       = 1'b0;
    assign acq_rec             = '0;
    assign handoff_early       = 1'b0;
    assign handoff_offer       = 1'b0;
    assign handoff_valid       = 1'b0;
    assign handoff             = '0;

    logic unused_acq;
    assign unused_acq = ^{
            i_acq_cmd_ready,
            i_acq_result_valid,
            i_acq_result,
            acquiring,
            capture_shift,
            acq_threshold,
            acq_timeout,
            acq_retries,
            handoff_taken
        };
  end

  assign acq_detected = acq_outcome_valid && (acq_outcome == ACQ_OUT_DETECTED);
  assign acq_failed   = acq_outcome_valid && (acq_outcome == ACQ_OUT_FAILED);

  // Automatic re-acquisition of lost channels, lowest channel first. The
  // chosen channel's row of the check table is read on one clock, checked
  // into a register on the next, and the channel starts on the third. No APB
  // write may be in progress on the read and check clocks, so the row checked
  // is the row the loader reads and no write completes on the start clock.
  logic                         reacquire_any;
  logic              [CH_W-1:0] reacquire_ch;
  logic                         reacquire_fire;
  logic                         reacquire_drop;
  logic                         write_busy;
  logic                         check_read;
  logic                         check_read_r;
  logic              [CH_W-1:0] check_read_ch_r;
  logic                         check_valid_r;
  logic              [CH_W-1:0] check_ch_r;
  logic                         check_ok_r;
  logic                         check_live;
  glj_ctrl_acq_cfg_t            check_cfg;

  always_comb begin
    reacquire_any = 1'b0;
    reacquire_ch  = '0;
    for (int ch = NUM_CHANNELS - 1; ch >= 0; ch--) begin
      if (reacquire_r[ch]) begin
        reacquire_any = 1'b1;
        reacquire_ch  = CH_W'(ch);
      end
    end
  end

  assign write_busy = psel && pwrite;
  assign check_read = reacquire_any && !write_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_read_r  <= 1'b0;
      check_valid_r <= 1'b0;
    end else begin
      check_read_r  <= check_read;
      check_valid_r <= check_read_r && !write_busy;
    end
  end

  always_ff @(posedge i_clk) begin
    check_read_ch_r <= reacquire_ch;
    check_ch_r      <= check_read_ch_r;
    check_ok_r      <= acq_startable(acq_cfg_unpack(check_cfg));
  end

  // Re-acquisition needs glj_acq, so the build without it has no table. The
  // table reads while any channel is marked, which keeps the APB inputs of
  // write_busy off its read enable. Only the read of a check_read clock is
  // used.
  if (ACQ_EN) begin : g_check_table
    glj_ram_1r1w #(
        .DEPTH(NUM_CHANNELS),
        .WIDTH($bits(glj_ctrl_acq_cfg_t))
    ) u_check_table (
        .i_clk    (i_clk),
        .i_wr_en  (cfg_wr.valid),
        .i_wr_addr(ROW_W'(cfg_wr.ch)),
        .i_wr_data(acq_cfg_pack(cfg_wr.data)),
        .i_wr_mask(acq_cfg_pack(cfg_wr.mask)),
        .i_rd_en  (reacquire_any),
        .i_rd_addr(ROW_W'(reacquire_ch)),
        .o_rd_data(check_cfg)
    );
  end else begin : g_no_check_table
    assign check_cfg = '0;
  end

  assign check_live = check_valid_r && reacquire_r[check_ch_r];
  assign reacquire_fire = check_live && check_ok_r;
  assign reacquire_drop = check_live && !check_ok_r;

  // ==========================================================================
  // Channel states
  // ==========================================================================

  glj_state_e                              state_nxt        [NUM_CHANNELS];
  logic       [                 GEN_W-1:0] gen_nxt          [NUM_CHANNELS];
  logic       [CH_STATUS_LOCK_COUNT_W-1:0] lock_count_nxt   [NUM_CHANNELS];
  logic       [          NUM_CHANNELS-1:0] stop_pending_nxt;
  logic       [          NUM_CHANNELS-1:0] handoff_nxt;
  logic       [          NUM_CHANNELS-1:0] reacquire_nxt;
  logic                                    stop_send;
  logic       [                  CH_W-1:0] stop_ch;

  always_comb begin
    stop_send = 1'b0;
    stop_ch   = '0;
    for (int ch = NUM_CHANNELS - 1; ch >= 0; ch--) begin
      if (stop_pending_r[ch]) begin
        stop_send = 1'b1;
        stop_ch   = CH_W'(ch);
      end
    end
  end

  always_comb begin
    state_nxt        = state_r;
    gen_nxt          = gen_r;
    lock_count_nxt   = lock_count_r;
    stop_pending_nxt = stop_pending_r;
    handoff_nxt      = handoff_r;
    reacquire_nxt    = reacquire_r;

    if (stop_send) begin
      stop_pending_nxt[stop_ch] = 1'b0;
    end

    // A refused handoff leaves the head in acquire, so it is stopped there.
    if (start_live) begin
      state_nxt[i_start_event.ch]   = i_start_event.refused ? STATE_IDLE : STATE_PULLIN;
      handoff_nxt[i_start_event.ch] = 1'b0;
      if (i_start_event.refused && handoff_r[i_start_event.ch]) begin
        stop_pending_nxt[i_start_event.ch] = 1'b1;
      end
    end

    if (acq_detected) begin
      state_nxt[acq_outcome_ch]   = STATE_STARTING;
      handoff_nxt[acq_outcome_ch] = 1'b1;
    end
    if (acq_failed) begin
      state_nxt[acq_outcome_ch]        = STATE_LOST;
      gen_nxt[acq_outcome_ch]          = gen_r[acq_outcome_ch] + 1'b1;
      stop_pending_nxt[acq_outcome_ch] = 1'b1;
      reacquire_nxt[acq_outcome_ch]    = ACQ_EN && auto_reacquire;
    end

    if (lock_live) begin
      lock_count_nxt[i_lock.ch] = i_lock.lock_count;
    end
    if (lock_track) begin
      state_nxt[i_lock.ch] = STATE_TRACK;
    end
    if (lock_lost) begin
      state_nxt[i_lock.ch]        = STATE_LOST;
      gen_nxt[i_lock.ch]          = gen_r[i_lock.ch] + 1'b1;
      stop_pending_nxt[i_lock.ch] = 1'b1;
      reacquire_nxt[i_lock.ch]    = ACQ_EN && auto_reacquire;
    end

    if (reacquire_fire) begin
      state_nxt[check_ch_r]      = STATE_ACQUIRE;
      gen_nxt[check_ch_r]        = gen_r[check_ch_r] + 1'b1;
      lock_count_nxt[check_ch_r] = '0;
    end
    if (reacquire_fire || reacquire_drop) begin
      reacquire_nxt[check_ch_r] = 1'b0;
    end

    if (start_accept || start_acq_accept) begin
      state_nxt[ch_r]      = start_accept ? STATE_STARTING : STATE_ACQUIRE;
      gen_nxt[ch_r]        = gen_r[ch_r] + 1'b1;
      lock_count_nxt[ch_r] = '0;
      reacquire_nxt[ch_r]  = 1'b0;
    end
    if (stop_accept) begin
      state_nxt[ch_r]        = STATE_IDLE;
      gen_nxt[ch_r]          = gen_r[ch_r] + 1'b1;
      stop_pending_nxt[ch_r] = 1'b1;
      handoff_nxt[ch_r]      = 1'b0;
      reacquire_nxt[ch_r]    = 1'b0;
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      run_clamp_nxt[ch] = run_clamp_now[ch] && (gen_nxt[ch] == gen_r[ch]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        state_r[ch]      <= STATE_IDLE;
        gen_r[ch]        <= '0;
        lock_count_r[ch] <= '0;
      end
      stop_pending_r <= '0;
      handoff_r      <= '0;
      reacquire_r    <= '0;
      run_clamp_r    <= '0;
    end else begin
      state_r        <= state_nxt;
      gen_r          <= gen_nxt;
      lock_count_r   <= lock_count_nxt;
      stop_pending_r <= stop_pending_nxt;
      handoff_r      <= handoff_nxt;
      reacquire_r    <= reacquire_nxt;
      run_clamp_r    <= run_clamp_nxt;
    end
  end

  assign o_gen = gen_r;

  // ==========================================================================
  // Stops, mode entries and track notes
  // ==========================================================================

  glj_stop_t       stop_r;
  glj_table_wr_t   mode_wr_r;
  glj_track_note_t track_note_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r.valid       <= 1'b0;
      mode_wr_r.valid    <= 1'b0;
      track_note_r.valid <= 1'b0;
    end else begin
      stop_r.valid       <= stop_send;
      mode_wr_r.valid    <= lock_track;
      track_note_r.valid <= lock_track;
    end
  end

  always_ff @(posedge i_clk) begin
    stop_r.ch             <= stop_ch;
    stop_r.gen            <= gen_nxt[stop_ch];

    mode_wr_r.ch          <= i_lock.ch;
    mode_wr_r.entry.gen   <= i_lock.gen;
    mode_wr_r.entry.kind  <= UNIT_SEGMENT;
    mode_wr_r.entry.unit  <= i_lock.seg_unit;
    mode_wr_r.entry.sat   <= 1'b0;
    mode_wr_r.entry.value <= TABLE_VALUE_W'(LOOP_TRACK);

    track_note_r.ch       <= i_lock.ch;
    track_note_r.gen      <= i_lock.gen;
    track_note_r.seg_unit <= i_lock.seg_unit;
  end

  assign o_stop       = stop_r;
  assign o_mode_wr    = mode_wr_r;
  assign o_track_note = track_note_r;

  // ==========================================================================
  // Start loader
  // ==========================================================================

  logic [NUM_CHANNELS-1:0] starting;
  logic                    load_start_valid;
  logic [        CH_W-1:0] load_start_ch;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      starting[ch] = (state_r[ch] == STATE_STARTING) || (state_r[ch] == STATE_ACQUIRE);
    end
  end

  assign load_start_valid = start_accept || start_acq_accept || reacquire_fire;
  assign load_start_ch    = reacquire_fire ? check_ch_r : ch_r;

  glj_ctrl_load #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_load (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start_valid   (load_start_valid),
      .i_start_ch      (load_start_ch),
      .i_interval_n    (interval_n),
      .i_acquiring     (acquiring),
      .i_handoff_offer (handoff_offer),
      .i_handoff_early (handoff_early),
      .i_handoff_valid (handoff_valid),
      .i_handoff       (handoff),
      .o_handoff_taken (handoff_taken),
      .i_gen           (gen_r),
      .i_starting      (starting),
      .i_stop_pending  (stop_pending_r),
      .i_cfg_wr        (cfg_wr),
      .o_jump_req_valid(o_jump_req_valid),
      .i_jump_req_ready(i_jump_req_ready),
      .o_jump_req      (o_jump_req),
      .i_jump_rsp_valid(i_jump_rsp_valid),
      .i_jump_rsp      (i_jump_rsp),
      .o_cfg_wr        (o_cfg_wr),
      .o_arm           (o_arm)
  );

  // ==========================================================================
  // Records
  // ==========================================================================

  logic            [EVENT_SOURCES-1:0] event_valid;
  glj_ctrl_event_t                     event_data  [EVENT_SOURCES];
  logic            [       DROP_W-1:0] rec_dropped;

  assign event_valid[SOURCE_START] = start_live || acq_start_live;
  assign event_data[SOURCE_START].ch = i_start_event.ch;
  assign event_data[SOURCE_START].gen = i_start_event.gen;
  assign event_data[SOURCE_START].code = (start_live && i_start_event.refused) ?
      EVT_START_REFUSED : EVT_STARTED;
  assign event_data[SOURCE_START].index = i_start_event.index;
  assign event_data[SOURCE_START].seg_unit = '0;
  assign event_data[SOURCE_START].run_clamp = 1'b0;

  assign event_valid[SOURCE_LOCK] = lock_track || lock_lost;
  assign event_data[SOURCE_LOCK].ch = i_lock.ch;
  assign event_data[SOURCE_LOCK].gen = i_lock.gen;
  assign event_data[SOURCE_LOCK].code = lock_track ? EVT_TRACK : EVT_LOCK_LOST;
  assign event_data[SOURCE_LOCK].index = i_lock.last_index;
  assign event_data[SOURCE_LOCK].seg_unit = i_lock.seg_unit;
  assign event_data[SOURCE_LOCK].run_clamp = lock_lost && run_clamp_now[i_lock.ch];

  assign event_valid[SOURCE_COMMAND] = stop_accept;
  assign event_data[SOURCE_COMMAND].ch = ch_r;
  assign event_data[SOURCE_COMMAND].gen = gen_r[ch_r];
  assign event_data[SOURCE_COMMAND].code = EVT_STOPPED;
  assign event_data[SOURCE_COMMAND].index = i_index[ch_r];
  assign event_data[SOURCE_COMMAND].seg_unit = '0;
  assign event_data[SOURCE_COMMAND].run_clamp = run_clamp_now[ch_r];

  glj_ctrl_rec #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rec (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_event_valid    (event_valid),
      .i_event          (event_data),
      .i_track_valid    (interval_live),
      .i_track          (i_interval),
      .i_acq_valid      (acq_rec_valid),
      .i_acq            (acq_rec),
      .i_gen            (gen_r),
      .m_axis_rec_tvalid(m_axis_rec_tvalid),
      .m_axis_rec_tready(m_axis_rec_tready),
      .m_axis_rec_tdata (m_axis_rec_tdata),
      .m_axis_rec_tlast (m_axis_rec_tlast),
      .o_dropped        (rec_dropped)
  );

  // ==========================================================================
  // Drop counter and interrupt
  // ==========================================================================

  logic [IRQ_W-1:0] irq_set;
  logic [APB_DATA_W:0] dropped_sum;

  always_comb begin
    irq_set                          = '0;
    irq_set[IRQ_START_REFUSED_BIT]   = start_live && i_start_event.refused;
    irq_set[IRQ_LOCK_LOST_BIT]       = lock_lost;
    irq_set[IRQ_REC_DROPPED_BIT]     = (rec_dropped != '0);
    irq_set[IRQ_GAIN_LATE_BIT]       = i_late_event;
    irq_set[IRQ_SATURATION_BIT]      = i_sat_event;
    irq_set[IRQ_ACQ_DONE_BIT]        = acq_detected;
    irq_set[IRQ_ACQ_FAILED_BIT]      = acq_failed;
    irq_set[IRQ_CAPTURE_ABORTED_BIT] = acq_outcome_valid && acq_outcome_aborted;
  end

  assign dropped_sum = {1'b0, rec_dropped_r} + (APB_DATA_W + 1)'(rec_dropped);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_raw_r     <= '0;
      rec_dropped_r <= '0;
    end else begin
      irq_raw_r     <= (irq_raw_r & ~irq_clear) | irq_set;
      rec_dropped_r <= dropped_sum[APB_DATA_W] ? '1 : dropped_sum[APB_DATA_W-1:0];
    end
  end

  assign o_irq = |(irq_raw_r & irq_enable);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic unused_inputs;
  assign unused_inputs = ^{pprot, i_lock.loop_mode, i_lock.code_lock, i_lock.freq_lock};

  a_no_table_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_table_error)
  else $error("loop table entry missing");

  a_start_meets_no_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_accept || start_acq_accept) |->
      !((start_live || acq_start_live) && (i_start_event.ch == ch_r)) &&
      !(lock_live && (i_lock.ch == ch_r)) && !(interval_live && (i_interval.ch == ch_r)));

  a_one_command_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {start_accept, start_acq_accept, stop_accept}
  ));

  if (!ACQ_EN) begin : g_no_acq_checks
    a_no_acquisition_without_build :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(start_acq_accept || reacquire_fire || acq_outcome_valid));
  end

  a_outcome_in_acquire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acq_outcome_valid |-> (state_r[acq_outcome_ch] == STATE_ACQUIRE));

  a_handoff_while_starting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handoff_valid |-> (state_r[handoff.ch] == STATE_STARTING));

  a_reacquire_without_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_live |-> !apb_write);

  a_reacquire_from_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reacquire_fire |-> (state_r[check_ch_r] == STATE_LOST));

  a_stop_is_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_send |-> stop_pending_r[stop_ch]);

  a_mode_write_in_pullin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_track |-> (state_r[i_lock.ch] == STATE_PULLIN));

  a_track_note_with_mode_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mode_wr.valid == o_track_note.valid);

  a_check_read_without_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_read |-> !cfg_wr.valid);

  a_check_row_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> !(cfg_wr.valid && (cfg_wr.ch == check_ch_r)));

  a_clamp_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loop_clamp.valid |-> (32'(i_loop_clamp.ch) < NUM_CHANNELS))
  else $error("loop clamp report for channel %0d", i_loop_clamp.ch);

  a_run_clamp_only_at_run_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (event_valid[SOURCE_LOCK] && event_data[SOURCE_LOCK].run_clamp) |-> lock_lost);

  // Covers
  logic generation_wrap;

  always_comb begin
    generation_wrap = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if ((gen_r[ch] == '1) && (gen_nxt[ch] == '0)) begin
        generation_wrap = 1'b1;
      end
    end
  end

  c_irq_clear_on_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (irq_clear & irq_set) != '0);

  c_generation_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) generation_wrap);

  c_lock_lost_with_run_clamp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      event_valid[SOURCE_LOCK] && event_data[SOURCE_LOCK].run_clamp);

  c_stopped_with_run_clamp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      event_valid[SOURCE_COMMAND] && event_data[SOURCE_COMMAND].run_clamp);
`endif

endmodule
