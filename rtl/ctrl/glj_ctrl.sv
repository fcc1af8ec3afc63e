// ============================================================================
// glj_ctrl.sv
// APB registers, channel states, records and interrupt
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
    output glj_table_wr_t                           o_mode_wr,
    output glj_track_note_t                         o_track_note,
    input  glj_lock_t                               i_lock,
    input  logic                                    i_interval_valid,
    input  glj_interval_result_t                    i_interval,
    input  logic                 [     INDEX_W-1:0] i_index          [NUM_CHANNELS],
    input  logic signed          [      GAIN_W-1:0] i_gain           [NUM_CHANNELS],
    input  logic                 [     COUNT_W-1:0] i_late_count     [NUM_CHANNELS],
    input  logic                 [     COUNT_W-1:0] i_replaced_count [NUM_CHANNELS],
    input  logic                                    i_late_event,
    input  logic                                    i_sat_event,
    input  logic                                    i_table_error,
    output logic                 [       GEN_W-1:0] o_gen            [NUM_CHANNELS],
    output logic                                    m_axis_rec_tvalid,
    input  logic                                    m_axis_rec_tready,
    output logic                 [       REC_W-1:0] m_axis_rec_tdata,
    output logic                                    m_axis_rec_tlast
);

  localparam int DROP_W = 3;
  localparam logic [APB_DATA_W-1:0] CMD_START_AT = 1 << CH_COMMAND_START_AT_BIT;
  localparam logic [APB_DATA_W-1:0] CMD_STOP = 1 << CH_COMMAND_STOP_BIT;

  // ==========================================================================
  // Register storage
  // ==========================================================================

  logic             [                 IRQ_W-1:0] irq_raw_r;
  logic             [                 IRQ_W-1:0] irq_enable_r;
  logic             [            APB_DATA_W-1:0] rec_dropped_r;
  logic             [    INTERVAL_N_VALUE_W-1:0] interval_n_r;
  logic             [          GAIN_VALUE_W-1:0] dll_kp_r;
  logic             [          GAIN_VALUE_W-1:0] dll_ki_r;
  logic             [          GAIN_VALUE_W-1:0] fll_kp_pullin_r;
  logic             [          GAIN_VALUE_W-1:0] fll_ki_pullin_r;
  logic             [          GAIN_VALUE_W-1:0] fll_kp_track_r;
  logic             [          GAIN_VALUE_W-1:0] fll_ki_track_r;
  logic             [          GAIN_VALUE_W-1:0] disc_gain_r;
  logic             [          GAIN_VALUE_W-1:0] lock_threshold_r;
  logic             [            APB_DATA_W-1:0] lock_cfg_r;
  logic             [            APB_DATA_W-1:0] freq_lock_threshold_r;
  logic             [          NUM_CHANNELS-1:0] agc_enable_r;
  logic             [  AGC_SETPOINT_VALUE_W-1:0] agc_setpoint_r;
  logic             [  AGC_CFG_BLOCK_LOG2_W-1:0] agc_cfg_r;
  logic             [            APB_DATA_W-1:0] agc_gains_r;
  logic             [            APB_DATA_W-1:0] agc_sat_r;
  logic             [            APB_DATA_W-1:0] agc_limits_r;
  glj_ctrl_ch_cfg_t                              ch_cfg_r              [NUM_CHANNELS];

  glj_state_e                                    state_r               [NUM_CHANNELS];
  logic             [                 GEN_W-1:0] gen_r                 [NUM_CHANNELS];
  logic             [CH_STATUS_LOCK_COUNT_W-1:0] lock_count_r          [NUM_CHANNELS];
  logic             [          NUM_CHANNELS-1:0] stop_pending_r;

  // ==========================================================================
  // APB setup phase: decode, static checks and read data
  // ==========================================================================

  logic                                          setup;
  logic                                          access;
  logic             [                  CH_W-1:0] addr_ch;
  logic                                          addr_ch_ok;
  glj_ctrl_sel_e                                 sel;
  logic                                          cmd_start_at;
  logic                                          cmd_stop;
  logic                                          static_error;
  logic             [            APB_DATA_W-1:0] read_data;
  glj_ctrl_ch_cfg_t                              addr_cfg;

  glj_ctrl_sel_e                                 sel_r;
  logic             [                  CH_W-1:0] ch_r;
  logic                                          cmd_start_at_r;
  logic                                          cmd_stop_r;
  logic                                          static_error_r;
  logic             [            APB_DATA_W-1:0] prdata_r;

  assign setup      = psel && !penable;
  assign access     = psel && penable;
  assign addr_ch    = paddr[CH_BANK_CH_LSB+:CH_W];
  assign addr_ch_ok = (int'(addr_ch) < NUM_CHANNELS);
  assign addr_cfg   = ch_cfg_r[addr_ch];

  always_comb begin
    if (paddr[REG_WORD_LSB-1:0] != '0) begin
      sel = SEL_NONE;
    end else if (paddr[CH_BANK_SEL_BIT]) begin
      sel = addr_ch_ok ? decode_channel(paddr[CH_BANK_OFFSET_W-1:0]) : SEL_NONE;
    end else begin
      sel = decode_global(paddr);
    end
  end

  // START_ACQ is refused in every build until acquisition is integrated.
  assign cmd_start_at = (pwdata == CMD_START_AT);
  assign cmd_stop = (pwdata == CMD_STOP);

  assign static_error = (sel == SEL_NONE) ||
      (pwrite && (pstrb != APB_STRB_FULL)) ||
      (pwrite && sel_read_only(
      sel
  )) || (pwrite && (sel == SEL_CH_COMMAND) && !((cmd_start_at && cfg_valid(
      addr_cfg, interval_n_r
  )) || cmd_stop));

  always_comb begin
    read_data = '0;
    case (sel)
      SEL_ID:                  read_data = ID_VALUE;
      SEL_VERSION:             read_data = VERSION_VALUE;
      SEL_BUILD: begin
        read_data[BUILD_NUM_CHANNELS_LSB+:BUILD_NUM_CHANNELS_W] = BUILD_NUM_CHANNELS_W'(NUM_CHANNELS);
        read_data[BUILD_ACQ_EN_LSB] = ACQ_EN;
        read_data[BUILD_FLL_EN_LSB] = FLL_EN;
      end
      SEL_IRQ_STATUS:          read_data = APB_DATA_W'(irq_raw_r & irq_enable_r);
      SEL_IRQ_ENABLE:          read_data = APB_DATA_W'(irq_enable_r);
      SEL_IRQ_RAW:             read_data = APB_DATA_W'(irq_raw_r);
      SEL_REC_DROPPED:         read_data = rec_dropped_r;
      SEL_INTERVAL_N:          read_data = APB_DATA_W'(interval_n_r);
      SEL_DLL_KP:              read_data = APB_DATA_W'(dll_kp_r);
      SEL_DLL_KI:              read_data = APB_DATA_W'(dll_ki_r);
      SEL_FLL_KP_PULLIN:       read_data = APB_DATA_W'(fll_kp_pullin_r);
      SEL_FLL_KI_PULLIN:       read_data = APB_DATA_W'(fll_ki_pullin_r);
      SEL_FLL_KP_TRACK:        read_data = APB_DATA_W'(fll_kp_track_r);
      SEL_FLL_KI_TRACK:        read_data = APB_DATA_W'(fll_ki_track_r);
      SEL_DISC_GAIN:           read_data = APB_DATA_W'(disc_gain_r);
      SEL_LOCK_THRESHOLD:      read_data = APB_DATA_W'(lock_threshold_r);
      SEL_LOCK_CFG:            read_data = lock_cfg_r;
      SEL_FREQ_LOCK_THRESHOLD: read_data = freq_lock_threshold_r;
      SEL_AGC_ENABLE:          read_data = APB_DATA_W'(agc_enable_r);
      SEL_AGC_SETPOINT:        read_data = APB_DATA_W'(agc_setpoint_r);
      SEL_AGC_CFG:             read_data = APB_DATA_W'(agc_cfg_r);
      SEL_AGC_GAINS:           read_data = agc_gains_r;
      SEL_AGC_SAT:             read_data = agc_sat_r;
      SEL_AGC_LIMITS:          read_data = agc_limits_r;
      SEL_CH_STATUS: begin
        read_data[CH_STATUS_STATE_LSB+:CH_STATUS_STATE_W] = state_r[addr_ch];
        read_data[CH_STATUS_GENERATION_LSB+:CH_STATUS_GENERATION_W] = gen_r[addr_ch];
        read_data[CH_STATUS_LOCK_COUNT_LSB+:CH_STATUS_LOCK_COUNT_W] = lock_count_r[addr_ch];
      end
      SEL_CH_POLY_I:           read_data = APB_DATA_W'(addr_cfg.poly_i);
      SEL_CH_POLY_Q:           read_data = APB_DATA_W'(addr_cfg.poly_q);
      SEL_CH_SEED_I:           read_data = APB_DATA_W'(addr_cfg.seed_i);
      SEL_CH_SEED_Q:           read_data = APB_DATA_W'(addr_cfg.seed_q);
      SEL_CH_CODE: begin
        read_data[CH_CODE_DEGREE_LSB+:CH_CODE_DEGREE_W]   = addr_cfg.degree;
        read_data[CH_CODE_SPACING_LSB+:CH_CODE_SPACING_W] = addr_cfg.spacing;
      end
      SEL_CH_PERIOD:           read_data = APB_DATA_W'(addr_cfg.period);
      SEL_CH_NCO_FREQ:         read_data = addr_cfg.nco_freq;
      SEL_CH_START_INDEX:      read_data = addr_cfg.start_index;
      SEL_CH_START_CHIP:       read_data = APB_DATA_W'(addr_cfg.start_chip);
      SEL_CH_START_FRAC:       read_data = APB_DATA_W'(addr_cfg.start_frac);
      SEL_CH_SAMPLE_INDEX:     read_data = i_index[addr_ch];
      SEL_CH_AGC_GAIN: begin
        read_data[CH_AGC_GAIN_VALUE_LSB+:CH_AGC_GAIN_VALUE_W] = i_gain[addr_ch];
      end
      SEL_CH_AGC_COUNTS: begin
        read_data[CH_AGC_COUNTS_LATE_LSB+:CH_AGC_COUNTS_LATE_W] = i_late_count[addr_ch];
        read_data[CH_AGC_COUNTS_REPLACED_LSB+:CH_AGC_COUNTS_REPLACED_W] = i_replaced_count[addr_ch];
      end
      default:                 read_data = '0;
    endcase
    if (pwrite) begin
      read_data = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r          <= SEL_NONE;
      ch_r           <= '0;
      cmd_start_at_r <= 1'b0;
      cmd_stop_r     <= 1'b0;
      static_error_r <= 1'b0;
      prdata_r       <= '0;
    end else if (setup) begin
      sel_r          <= sel;
      ch_r           <= addr_ch;
      cmd_start_at_r <= cmd_start_at;
      cmd_stop_r     <= cmd_stop;
      static_error_r <= static_error;
      prdata_r       <= read_data;
    end
  end

  // ==========================================================================
  // APB access phase: state checks and write strobes
  // ==========================================================================

  glj_state_e access_state;
  logic       access_startable;
  logic       state_error;
  logic       apb_write;
  logic       cmd_write;
  logic       start_accept;
  logic       stop_accept;

  assign access_state = state_r[ch_r];
  assign access_startable = (access_state == STATE_IDLE) || (access_state == STATE_LOST);

  assign state_error = pwrite && ((sel_channel_cfg(
      sel_r
  ) && !access_startable) || ((sel_r == SEL_CH_COMMAND) && cmd_start_at_r && !access_startable) ||
      ((sel_r == SEL_CH_COMMAND) && cmd_stop_r && (access_state == STATE_IDLE)));

  assign apb_write = access && pwrite && !static_error_r && !state_error;
  assign cmd_write = apb_write && (sel_r == SEL_CH_COMMAND);
  assign start_accept = cmd_write && cmd_start_at_r;
  assign stop_accept = cmd_write && cmd_stop_r;

  assign prdata = prdata_r;
  assign pready = i_rst_n;
  assign pslverr = access && (static_error_r || state_error);

  // ==========================================================================
  // Global registers
  // ==========================================================================

  logic [IRQ_W-1:0] irq_clear;

  assign irq_clear = (apb_write && (sel_r == SEL_IRQ_STATUS)) ? pwdata[IRQ_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r          <= '0;
      interval_n_r          <= INTERVAL_N_VALUE_W'(INTERVAL_N_RESET);
      dll_kp_r              <= GAIN_VALUE_W'(DLL_KP_RESET);
      dll_ki_r              <= GAIN_VALUE_W'(DLL_KI_RESET);
      fll_kp_pullin_r       <= GAIN_VALUE_W'(FLL_KP_PULLIN_RESET);
      fll_ki_pullin_r       <= GAIN_VALUE_W'(FLL_KI_PULLIN_RESET);
      fll_kp_track_r        <= GAIN_VALUE_W'(FLL_KP_TRACK_RESET);
      fll_ki_track_r        <= GAIN_VALUE_W'(FLL_KI_TRACK_RESET);
      disc_gain_r           <= GAIN_VALUE_W'(DISC_GAIN_RESET);
      lock_threshold_r      <= GAIN_VALUE_W'(LOCK_THRESHOLD_RESET);
      lock_cfg_r            <= LOCK_CFG_RESET;
      freq_lock_threshold_r <= FREQ_LOCK_THRESHOLD_RESET;
      agc_enable_r          <= NUM_CHANNELS'(AGC_ENABLE_RESET);
      agc_setpoint_r        <= AGC_SETPOINT_VALUE_W'(AGC_SETPOINT_RESET);
      agc_cfg_r             <= AGC_CFG_BLOCK_LOG2_W'(AGC_CFG_RESET);
      agc_gains_r           <= AGC_GAINS_RESET;
      agc_sat_r             <= AGC_SAT_RESET;
      agc_limits_r          <= AGC_LIMITS_RESET;
    end else if (apb_write) begin
      case (sel_r)
        SEL_IRQ_ENABLE:          irq_enable_r <= pwdata[IRQ_W-1:0];
        SEL_INTERVAL_N:          interval_n_r <= pwdata[INTERVAL_N_VALUE_W-1:0];
        SEL_DLL_KP:              dll_kp_r <= pwdata[GAIN_VALUE_W-1:0];
        SEL_DLL_KI:              dll_ki_r <= pwdata[GAIN_VALUE_W-1:0];
        SEL_FLL_KP_PULLIN:       fll_kp_pullin_r <= pwdata[GAIN_VALUE_W-1:0];
        SEL_FLL_KI_PULLIN:       fll_ki_pullin_r <= pwdata[GAIN_VALUE_W-1:0];
        SEL_FLL_KP_TRACK:        fll_kp_track_r <= pwdata[GAIN_VALUE_W-1:0];
        SEL_FLL_KI_TRACK:        fll_ki_track_r <= pwdata[GAIN_VALUE_W-1:0];
        SEL_DISC_GAIN:           disc_gain_r <= pwdata[GAIN_VALUE_W-1:0];
        SEL_LOCK_THRESHOLD:      lock_threshold_r <= pwdata[GAIN_VALUE_W-1:0];
        SEL_LOCK_CFG:            lock_cfg_r <= pwdata;
        SEL_FREQ_LOCK_THRESHOLD: freq_lock_threshold_r <= pwdata;
        SEL_AGC_ENABLE:          agc_enable_r <= pwdata[NUM_CHANNELS-1:0];
        SEL_AGC_SETPOINT:        agc_setpoint_r <= pwdata[AGC_SETPOINT_VALUE_W-1:0];
        SEL_AGC_CFG:             agc_cfg_r <= pwdata[AGC_CFG_BLOCK_LOG2_W-1:0];
        SEL_AGC_GAINS:           agc_gains_r <= pwdata;
        SEL_AGC_SAT:             agc_sat_r <= pwdata;
        SEL_AGC_LIMITS:          agc_limits_r <= pwdata;
        default:                 ;
      endcase
    end
  end

  // ==========================================================================
  // Channel control copy
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        ch_cfg_r[ch] <= CH_CFG_RESET;
      end
    end else if (apb_write) begin
      case (sel_r)
        SEL_CH_POLY_I:      ch_cfg_r[ch_r].poly_i <= pwdata[LFSR_W-1:0];
        SEL_CH_POLY_Q:      ch_cfg_r[ch_r].poly_q <= pwdata[LFSR_W-1:0];
        SEL_CH_SEED_I:      ch_cfg_r[ch_r].seed_i <= pwdata[LFSR_W-1:0];
        SEL_CH_SEED_Q:      ch_cfg_r[ch_r].seed_q <= pwdata[LFSR_W-1:0];
        SEL_CH_CODE: begin
          ch_cfg_r[ch_r].degree  <= pwdata[CH_CODE_DEGREE_LSB+:CH_CODE_DEGREE_W];
          ch_cfg_r[ch_r].spacing <= pwdata[CH_CODE_SPACING_LSB+:CH_CODE_SPACING_W];
        end
        SEL_CH_PERIOD:      ch_cfg_r[ch_r].period <= pwdata[CHIP_W-1:0];
        SEL_CH_NCO_FREQ:    ch_cfg_r[ch_r].nco_freq <= pwdata;
        SEL_CH_START_INDEX: ch_cfg_r[ch_r].start_index <= pwdata;
        SEL_CH_START_CHIP:  ch_cfg_r[ch_r].start_chip <= pwdata[CHIP_W-1:0];
        SEL_CH_START_FRAC:  ch_cfg_r[ch_r].start_frac <= pwdata[PHASE_FRAC_W-1:0];
        default:            ;
      endcase
    end
  end

  // ==========================================================================
  // Start events, lock reports and interval results
  // ==========================================================================

  glj_state_e                               start_state;
  logic                                     start_live;
  glj_state_e                               lock_state;
  logic                                     lock_live;
  logic                                     lock_track;
  logic                                     lock_lost;
  logic       [  LOCK_CFG_LOCK_TRACK_W-1:0] lock_track_level;
  logic       [LOCK_CFG_PULLIN_LIMIT_W-1:0] pullin_limit;
  logic                                     interval_live;

  assign lock_track_level = lock_cfg_r[LOCK_CFG_LOCK_TRACK_LSB+:LOCK_CFG_LOCK_TRACK_W];
  assign pullin_limit = lock_cfg_r[LOCK_CFG_PULLIN_LIMIT_LSB+:LOCK_CFG_PULLIN_LIMIT_W];

  // A command to the same channel on the same clock wins over every report.
  assign start_state = state_r[i_start_event.ch];
  assign start_live = i_start_event.valid && (i_start_event.gen == gen_r[i_start_event.ch]) &&
      (start_state == STATE_STARTING) && !(cmd_write && (ch_r == i_start_event.ch));

  assign lock_state = state_r[i_lock.ch];
  assign lock_live = i_lock.valid && (i_lock.gen == gen_r[i_lock.ch]) &&
      ((lock_state == STATE_PULLIN) || (lock_state == STATE_TRACK)) &&
      !(cmd_write && (ch_r == i_lock.ch));
  assign lock_track = lock_live && (lock_state == STATE_PULLIN) &&
      (i_lock.lock_count >= lock_track_level);
  assign lock_lost = lock_live && !lock_track &&
      (((lock_state == STATE_PULLIN) && (i_lock.seg_unit >= pullin_limit)) ||
       ((lock_state == STATE_TRACK) && (i_lock.lock_count == '0)));

  assign interval_live = i_interval_valid && (i_interval.gen == gen_r[i_interval.ch]) &&
      (state_r[i_interval.ch] == STATE_TRACK) && !(cmd_write && (ch_r == i_interval.ch));

  // ==========================================================================
  // Channel states
  // ==========================================================================

  glj_state_e                              state_nxt        [NUM_CHANNELS];
  logic       [                 GEN_W-1:0] gen_nxt          [NUM_CHANNELS];
  logic       [CH_STATUS_LOCK_COUNT_W-1:0] lock_count_nxt   [NUM_CHANNELS];
  logic       [          NUM_CHANNELS-1:0] stop_pending_nxt;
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

    if (stop_send) begin
      stop_pending_nxt[stop_ch] = 1'b0;
    end

    if (start_live) begin
      state_nxt[i_start_event.ch] = i_start_event.refused ? STATE_IDLE : STATE_PULLIN;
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
    end

    if (start_accept) begin
      state_nxt[ch_r]      = STATE_STARTING;
      gen_nxt[ch_r]        = gen_r[ch_r] + 1'b1;
      lock_count_nxt[ch_r] = '0;
    end
    if (stop_accept) begin
      state_nxt[ch_r]        = STATE_IDLE;
      gen_nxt[ch_r]          = gen_r[ch_r] + 1'b1;
      stop_pending_nxt[ch_r] = 1'b1;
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
    end else begin
      state_r        <= state_nxt;
      gen_r          <= gen_nxt;
      lock_count_r   <= lock_count_nxt;
      stop_pending_r <= stop_pending_nxt;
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

  logic [        CH_W-1:0] load_cfg_ch;
  logic [NUM_CHANNELS-1:0] starting;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      starting[ch] = (state_r[ch] == STATE_STARTING);
    end
  end

  glj_ctrl_load #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_load (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start_valid   (start_accept),
      .i_start_ch      (ch_r),
      .i_gen           (gen_r),
      .i_starting      (starting),
      .i_stop_pending  (stop_pending_r),
      .o_cfg_ch        (load_cfg_ch),
      .i_cfg           (ch_cfg_r[load_cfg_ch]),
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

  assign event_valid[SOURCE_START] = start_live;
  assign event_data[SOURCE_START].ch = i_start_event.ch;
  assign event_data[SOURCE_START].gen = i_start_event.gen;
  assign event_data[SOURCE_START].code = i_start_event.refused ? EVT_START_REFUSED : EVT_STARTED;
  assign event_data[SOURCE_START].index = i_start_event.index;
  assign event_data[SOURCE_START].seg_unit = '0;

  // The lock report carries no sample index, so these events report zero.
  assign event_valid[SOURCE_LOCK] = lock_track || lock_lost;
  assign event_data[SOURCE_LOCK].ch = i_lock.ch;
  assign event_data[SOURCE_LOCK].gen = i_lock.gen;
  assign event_data[SOURCE_LOCK].code = lock_track ? EVT_TRACK : EVT_LOCK_LOST;
  assign event_data[SOURCE_LOCK].index = '0;
  assign event_data[SOURCE_LOCK].seg_unit = i_lock.seg_unit;

  assign event_valid[SOURCE_COMMAND] = stop_accept;
  assign event_data[SOURCE_COMMAND].ch = ch_r;
  assign event_data[SOURCE_COMMAND].gen = gen_r[ch_r];
  assign event_data[SOURCE_COMMAND].code = EVT_STOPPED;
  assign event_data[SOURCE_COMMAND].index = i_index[ch_r];
  assign event_data[SOURCE_COMMAND].seg_unit = '0;

  glj_ctrl_rec #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rec (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_event_valid    (event_valid),
      .i_event          (event_data),
      .i_track_valid    (interval_live),
      .i_track          (i_interval),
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
    irq_set                        = '0;
    irq_set[IRQ_START_REFUSED_BIT] = start_live && i_start_event.refused;
    irq_set[IRQ_LOCK_LOST_BIT]     = lock_lost;
    irq_set[IRQ_REC_DROPPED_BIT]   = (rec_dropped != '0);
    irq_set[IRQ_GAIN_LATE_BIT]     = i_late_event;
    irq_set[IRQ_SATURATION_BIT]    = i_sat_event;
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

  assign o_irq = |(irq_raw_r & irq_enable_r);

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================

  assign o_loop_cfg.interval_n = interval_n_r;
  assign o_loop_cfg.dll_kp = dll_kp_r;
  assign o_loop_cfg.dll_ki = dll_ki_r;
  assign o_loop_cfg.fll_kp_pullin = fll_kp_pullin_r;
  assign o_loop_cfg.fll_ki_pullin = fll_ki_pullin_r;
  assign o_loop_cfg.fll_kp_track = fll_kp_track_r;
  assign o_loop_cfg.fll_ki_track = fll_ki_track_r;
  assign o_loop_cfg.disc_gain = disc_gain_r;
  assign o_loop_cfg.lock_threshold = lock_threshold_r;
  assign o_loop_cfg.lock_max = lock_cfg_r[LOCK_CFG_LOCK_MAX_LSB+:LOCK_CFG_LOCK_MAX_W];
  assign o_loop_cfg.freq_lock_threshold = freq_lock_threshold_r;

  assign o_agc_cfg.setpoint = agc_setpoint_r;
  assign o_agc_cfg.block_log2 = agc_cfg_r;
  assign o_agc_cfg.kp = agc_gains_r[AGC_GAINS_KP_LSB+:AGC_GAINS_KP_W];
  assign o_agc_cfg.ki = agc_gains_r[AGC_GAINS_KI_LSB+:AGC_GAINS_KI_W];
  assign o_agc_cfg.sat_limit = agc_sat_r[AGC_SAT_LIMIT_LSB+:AGC_SAT_LIMIT_W];
  assign o_agc_cfg.attack_step = agc_sat_r[AGC_SAT_ATTACK_STEP_LSB+:AGC_SAT_ATTACK_STEP_W];
  assign o_agc_cfg.gain_min = agc_limits_r[AGC_LIMITS_GAIN_MIN_LSB+:AGC_LIMITS_GAIN_MIN_W];
  assign o_agc_cfg.gain_max = agc_limits_r[AGC_LIMITS_GAIN_MAX_LSB+:AGC_LIMITS_GAIN_MAX_W];

  assign o_agc_enable = agc_enable_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic unused_inputs;
  assign unused_inputs = ^{pprot, i_lock.loop_mode, i_lock.code_lock, i_lock.freq_lock};

  a_pready_outside_reset :
  assert property (@(posedge i_clk) i_rst_n |-> pready);

  a_pready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !pready);

  a_pslverr_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pslverr |-> access);

  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(setup));

  a_no_table_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_table_error)
  else $error("loop table entry missing");

  a_one_command_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(start_accept && stop_accept));

  a_stop_is_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_send |-> stop_pending_r[stop_ch]);

  a_mode_write_in_pullin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_track |-> (state_r[i_lock.ch] == STATE_PULLIN));

  a_track_note_with_mode_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mode_wr.valid == o_track_note.valid);
`endif

endmodule
