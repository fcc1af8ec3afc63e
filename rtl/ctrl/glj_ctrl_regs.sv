// ============================================================================
// glj_ctrl_regs.sv
// APB decode, register file and control copy tables
// ============================================================================

module glj_ctrl_regs
  import glj_pkg::*;
  import glj_reg_pkg::*;
  import glj_ctrl_pkg::*;
#(
    parameter int NUM_CHANNELS = 32,
    parameter bit ACQ_EN = 1'b1,
    parameter bit FLL_EN = 1'b1
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic             [             APB_ADDR_W-1:0] paddr,
    input  logic                                           psel,
    input  logic                                           penable,
    input  logic                                           pwrite,
    input  logic             [             APB_DATA_W-1:0] pwdata,
    input  logic             [             APB_STRB_W-1:0] pstrb,
    output logic             [             APB_DATA_W-1:0] prdata,
    output logic                                           pready,
    output logic                                           pslverr,
    input  glj_state_e                                     i_state         [NUM_CHANNELS],
    input  logic             [                  GEN_W-1:0] i_gen           [NUM_CHANNELS],
    input  logic             [ CH_STATUS_LOCK_COUNT_W-1:0] i_lock_count    [NUM_CHANNELS],
    input  logic             [                INDEX_W-1:0] i_index         [NUM_CHANNELS],
    input  glj_gain_wr_t                                   i_gain_wr,
    input  logic             [                COUNT_W-1:0] i_late_count    [NUM_CHANNELS],
    input  logic             [                COUNT_W-1:0] i_replaced_count[NUM_CHANNELS],
    input  logic             [                  IRQ_W-1:0] i_irq_raw,
    input  logic             [             APB_DATA_W-1:0] i_rec_dropped,
    output logic                                           o_write,
    output logic                                           o_stop_due,
    output logic                                           o_start_at,
    output logic                                           o_start_acq,
    output logic                                           o_stop,
    output logic             [                   CH_W-1:0] o_ch,
    output logic             [                  IRQ_W-1:0] o_irq_clear,
    output logic             [                  IRQ_W-1:0] o_irq_enable,
    output glj_ctrl_cfg_wr_t                               o_cfg_wr,
    output logic             [     INTERVAL_N_VALUE_W-1:0] o_interval_n,
    output logic             [  LOCK_CFG_LOCK_TRACK_W-1:0] o_lock_track,
    output logic             [LOCK_CFG_PULLIN_LIMIT_W-1:0] o_pullin_limit,
    output glj_loop_cfg_t                                  o_loop_cfg,
    output glj_agc_cfg_t                                   o_agc_cfg,
    output logic             [           NUM_CHANNELS-1:0] o_agc_enable,
    output logic             [            ACQ_SHIFT_W-1:0] o_acq_shift,
    output logic             [  ACQ_THRESHOLD_VALUE_W-1:0] o_acq_threshold,
    output logic             [    ACQ_TIMEOUT_VALUE_W-1:0] o_acq_timeout,
    output logic             [      ACQ_CFG_RETRIES_W-1:0] o_acq_retries,
    output logic                                           o_auto_reacquire
);

  localparam logic [APB_DATA_W-1:0] CMD_START_AT = 1 << CH_COMMAND_START_AT_BIT;
  localparam logic [APB_DATA_W-1:0] CMD_START_ACQ = 1 << CH_COMMAND_START_ACQ_BIT;
  localparam logic [APB_DATA_W-1:0] CMD_STOP = 1 << CH_COMMAND_STOP_BIT;
  localparam int ROW_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  // ==========================================================================
  // Register storage
  // ==========================================================================

  logic             [                IRQ_W-1:0] irq_enable_r;
  logic             [   INTERVAL_N_VALUE_W-1:0] interval_n_r;
  logic             [         GAIN_VALUE_W-1:0] dll_kp_r;
  logic             [         GAIN_VALUE_W-1:0] dll_ki_r;
  logic             [         GAIN_VALUE_W-1:0] fll_kp_pullin_r;
  logic             [         GAIN_VALUE_W-1:0] fll_ki_pullin_r;
  logic             [         GAIN_VALUE_W-1:0] fll_kp_track_r;
  logic             [         GAIN_VALUE_W-1:0] fll_ki_track_r;
  logic             [         GAIN_VALUE_W-1:0] disc_gain_r;
  logic             [         GAIN_VALUE_W-1:0] lock_threshold_r;
  logic             [           APB_DATA_W-1:0] lock_cfg_r;
  logic             [           APB_DATA_W-1:0] freq_lock_threshold_r;
  logic             [         NUM_CHANNELS-1:0] agc_enable_r;
  logic             [ AGC_SETPOINT_VALUE_W-1:0] agc_setpoint_r;
  logic             [ AGC_CFG_BLOCK_LOG2_W-1:0] agc_cfg_r;
  logic             [           APB_DATA_W-1:0] agc_gains_r;
  logic             [           APB_DATA_W-1:0] agc_sat_r;
  logic             [           APB_DATA_W-1:0] agc_limits_r;
  logic             [    ACQ_CFG_RETRIES_W-1:0] acq_retries_r;
  logic                                         auto_reacquire_r;
  logic             [ACQ_THRESHOLD_VALUE_W-1:0] acq_threshold_r;
  logic             [  ACQ_TIMEOUT_VALUE_W-1:0] acq_timeout_r;
  logic             [          ACQ_SHIFT_W-1:0] acq_shift_r;
  logic             [         NUM_CHANNELS-1:0] cfg_written_r;
  logic             [         NUM_CHANNELS-1:0] gain_written_r;

  // ==========================================================================
  // APB setup phase: decode, static checks and read data
  // ==========================================================================

  logic                                         setup;
  logic                                         access;
  logic             [                 CH_W-1:0] addr_ch;
  logic                                         addr_ch_ok;
  glj_ctrl_sel_e                                sel;
  logic                                         cmd_start_at;
  logic                                         cmd_start_acq;
  logic                                         cmd_stop;
  logic                                         static_error;
  logic                                         write_ok;
  logic             [           APB_DATA_W-1:0] read_data;
  logic                                         table_wait;
  logic                                         cfg_read;
  logic                                         gain_read;

  glj_ctrl_sel_e                                sel_r;
  logic             [                 CH_W-1:0] ch_r;
  logic                                         write_r;
  logic             [           APB_DATA_W-1:0] wdata_r;
  logic                                         cmd_start_at_r;
  logic                                         cmd_start_acq_r;
  logic                                         static_error_r;
  logic             [           APB_DATA_W-1:0] prdata_r;
  logic                                         wait_r;
  logic                                         complete_r;
  logic                                         reg_write_due_r;
  logic                                         cfg_write_due_r;
  logic                                         stop_due_r;
  logic                                         start_at_due_r;
  logic                                         start_acq_due_r;
  glj_ctrl_ch_cfg_t                             table_cfg;
  logic             [         GAIN_VALUE_W-1:0] table_gain;
  logic                                         table_j_sat;
  logic                                         start_write;
  logic                                         start_cfg_error;
  logic             [           APB_DATA_W-1:0] table_data;

  assign setup      = psel && !penable;
  assign access     = psel && penable;
  assign addr_ch    = paddr[CH_BANK_CH_LSB+:CH_W];
  assign addr_ch_ok = (int'(addr_ch) < NUM_CHANNELS);

  always_comb begin
    if (paddr[REG_WORD_LSB-1:0] != '0) begin
      sel = SEL_NONE;
    end else if (paddr[CH_BANK_SEL_BIT]) begin
      sel = addr_ch_ok ? decode_channel(paddr[CH_BANK_OFFSET_W-1:0]) : SEL_NONE;
    end else begin
      sel = decode_global(paddr);
    end
  end

  assign cmd_start_at = (pwdata == CMD_START_AT);
  assign cmd_start_acq = (pwdata == CMD_START_ACQ);
  assign cmd_stop = (pwdata == CMD_STOP);

  // The configuration checks of START_AT and START_ACQ follow on the wait
  // clock, once the row has been read.
  assign static_error = (sel == SEL_NONE) ||
      (pwrite && (pstrb != APB_STRB_FULL)) ||
      (pwrite && sel_read_only(
      sel
  )) || (pwrite && (sel == SEL_CH_COMMAND) &&
         !(cmd_start_at || (cmd_start_acq && ACQ_EN) || cmd_stop));

  assign write_ok = pwrite && !static_error;

  // Table reads and start commands
  assign cfg_read = !pwrite && sel_channel_cfg(sel);
  assign gain_read = !pwrite && (sel == SEL_CH_AGC_GAIN);
  assign table_wait = cfg_read || gain_read ||
      (pwrite && (sel == SEL_CH_COMMAND) && (cmd_start_at || cmd_start_acq));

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
      SEL_IRQ_STATUS:          read_data = APB_DATA_W'(i_irq_raw & irq_enable_r);
      SEL_IRQ_ENABLE:          read_data = APB_DATA_W'(irq_enable_r);
      SEL_IRQ_RAW:             read_data = APB_DATA_W'(i_irq_raw);
      SEL_REC_DROPPED:         read_data = i_rec_dropped;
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
      SEL_ACQ_CFG: begin
        read_data[ACQ_CFG_RETRIES_LSB+:ACQ_CFG_RETRIES_W] = acq_retries_r;
        read_data[ACQ_CFG_AUTO_REACQUIRE_BIT] = auto_reacquire_r;
      end
      SEL_ACQ_THRESHOLD:       read_data = APB_DATA_W'(acq_threshold_r);
      SEL_ACQ_TIMEOUT:         read_data = APB_DATA_W'(acq_timeout_r);
      SEL_CH_STATUS: begin
        read_data[CH_STATUS_STATE_LSB+:CH_STATUS_STATE_W] = i_state[addr_ch];
        read_data[CH_STATUS_GENERATION_LSB+:CH_STATUS_GENERATION_W] = i_gen[addr_ch];
        read_data[CH_STATUS_LOCK_COUNT_LSB+:CH_STATUS_LOCK_COUNT_W] = i_lock_count[addr_ch];
      end
      SEL_CH_SAMPLE_INDEX:     read_data = i_index[addr_ch];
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

  // Every effect of an access is decided from these registers. APB holds the
  // address, direction and data from the setup clock to the completion, and
  // the access clock always follows the setup clock, so the completion clock
  // is known one clock ahead and no APB input reaches the tables, the queues
  // or the channel states.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r           <= SEL_NONE;
      ch_r            <= '0;
      write_r         <= 1'b0;
      cmd_start_at_r  <= 1'b0;
      cmd_start_acq_r <= 1'b0;
      static_error_r  <= 1'b0;
      prdata_r        <= '0;
      wait_r          <= 1'b0;
      complete_r      <= 1'b0;
      reg_write_due_r <= 1'b0;
      cfg_write_due_r <= 1'b0;
      stop_due_r      <= 1'b0;
      start_at_due_r  <= 1'b0;
      start_acq_due_r <= 1'b0;
    end else if (setup) begin
      sel_r           <= sel;
      ch_r            <= addr_ch;
      write_r         <= pwrite;
      cmd_start_at_r  <= cmd_start_at;
      cmd_start_acq_r <= cmd_start_acq;
      static_error_r  <= static_error;
      prdata_r        <= read_data;
      wait_r          <= table_wait;
      complete_r      <= !table_wait;
      reg_write_due_r <= write_ok && (sel != SEL_CH_COMMAND) && !sel_channel_cfg(sel);
      cfg_write_due_r <= write_ok && sel_channel_cfg(sel);
      stop_due_r      <= write_ok && (sel == SEL_CH_COMMAND) && cmd_stop;
      start_at_due_r  <= 1'b0;
      start_acq_due_r <= 1'b0;
    end else if (wait_r) begin
      static_error_r  <= static_error_r || start_cfg_error;
      prdata_r        <= table_data;
      wait_r          <= 1'b0;
      complete_r      <= 1'b1;
      start_at_due_r  <= start_write && cmd_start_at_r && !start_cfg_error;
      start_acq_due_r <= start_write && cmd_start_acq_r && !start_cfg_error;
    end else begin
      complete_r      <= 1'b0;
      reg_write_due_r <= 1'b0;
      cfg_write_due_r <= 1'b0;
      stop_due_r      <= 1'b0;
      start_at_due_r  <= 1'b0;
      start_acq_due_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) begin
      wdata_r <= pwdata;
    end
  end

  // ==========================================================================
  // APB wait clock: table read data and start checks
  // ==========================================================================

  assign start_write = write_r && (sel_r == SEL_CH_COMMAND) && !static_error_r;
  assign start_cfg_error = write_r && (sel_r == SEL_CH_COMMAND) && ((cmd_start_at_r && !cfg_valid(
      table_cfg, interval_n_r
  )) || (cmd_start_acq_r && !acq_cfg_valid(
      table_cfg, interval_n_r
  )));

  always_comb begin
    table_data = '0;
    case (sel_r)
      SEL_CH_POLY_I:      table_data = APB_DATA_W'(table_cfg.poly_i);
      SEL_CH_POLY_Q:      table_data = APB_DATA_W'(table_cfg.poly_q);
      SEL_CH_SEED_I:      table_data = APB_DATA_W'(table_cfg.seed_i);
      SEL_CH_SEED_Q:      table_data = APB_DATA_W'(table_cfg.seed_q);
      SEL_CH_CODE: begin
        table_data[CH_CODE_DEGREE_LSB+:CH_CODE_DEGREE_W]   = table_cfg.degree;
        table_data[CH_CODE_SPACING_LSB+:CH_CODE_SPACING_W] = table_cfg.spacing;
      end
      SEL_CH_PERIOD:      table_data = APB_DATA_W'(table_cfg.period);
      SEL_CH_NCO_FREQ:    table_data = table_cfg.nco_freq;
      SEL_CH_START_INDEX: table_data = table_cfg.start_index;
      SEL_CH_START_CHIP:  table_data = APB_DATA_W'(table_cfg.start_chip);
      SEL_CH_START_FRAC:  table_data = APB_DATA_W'(table_cfg.start_frac);
      SEL_CH_ACQ_WINDOW:  table_data = APB_DATA_W'(table_cfg.acq_window);
      SEL_CH_AGC_GAIN: begin
        table_data[CH_AGC_GAIN_VALUE_LSB+:CH_AGC_GAIN_VALUE_W] = table_gain;
        table_data[CH_AGC_GAIN_J_SAT_BIT]                     = table_j_sat;
      end
      default:            table_data = '0;
    endcase
    if (write_r) begin
      table_data = '0;
    end
  end

  // ==========================================================================
  // APB completion: state checks and write strobes
  // ==========================================================================

  // The state check is the one check left for the completion clock, because
  // a report on the wait clock can still move the channel to idle or lost.
  // It reads the state flops only.
  glj_state_e access_state;
  logic       access_startable;
  logic       state_error;
  logic       apb_write;
  logic       cfg_write;
  logic       cmd_write;
  logic       start_accept;
  logic       start_acq_accept;
  logic       stop_accept;
  logic       stray_access;

  assign access_state = i_state[ch_r];
  assign access_startable = (access_state == STATE_IDLE) || (access_state == STATE_LOST);

  assign state_error = ((cfg_write_due_r || start_at_due_r || start_acq_due_r) &&
      !access_startable) || (stop_due_r && (access_state == STATE_IDLE));

  assign cfg_write = cfg_write_due_r && access_startable;
  assign start_accept = start_at_due_r && access_startable;
  assign start_acq_accept = start_acq_due_r && access_startable;
  assign stop_accept = stop_due_r && (access_state != STATE_IDLE);
  assign cmd_write = start_accept || start_acq_accept || stop_accept;
  assign apb_write = reg_write_due_r || cfg_write || cmd_write;

  // An access clock with nothing registered for it follows a reset that met
  // an access the master held through it. No register holds its decode, so
  // it is refused at once, with the read data still zero from the reset.
  assign stray_access = access && !wait_r && !complete_r;

  assign prdata = prdata_r;
  assign pready = i_rst_n && !wait_r;
  assign pslverr = (complete_r && (static_error_r || state_error)) || stray_access;

  // ==========================================================================
  // Global registers
  // ==========================================================================

  logic [IRQ_W-1:0] irq_clear;

  assign irq_clear = (reg_write_due_r && (sel_r == SEL_IRQ_STATUS)) ? wdata_r[IRQ_W-1:0] : '0;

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
      acq_retries_r         <= ACQ_CFG_RETRIES_W'(ACQ_CFG_RESET >> ACQ_CFG_RETRIES_LSB);
      auto_reacquire_r      <= ACQ_CFG_RESET[ACQ_CFG_AUTO_REACQUIRE_BIT];
      acq_threshold_r       <= ACQ_THRESHOLD_VALUE_W'(ACQ_THRESHOLD_RESET);
      acq_timeout_r         <= ACQ_TIMEOUT_VALUE_W'(ACQ_TIMEOUT_RESET);
    end else if (reg_write_due_r) begin
      case (sel_r)
        SEL_IRQ_ENABLE:          irq_enable_r <= wdata_r[IRQ_W-1:0];
        SEL_INTERVAL_N:          interval_n_r <= wdata_r[INTERVAL_N_VALUE_W-1:0];
        SEL_DLL_KP:              dll_kp_r <= wdata_r[GAIN_VALUE_W-1:0];
        SEL_DLL_KI:              dll_ki_r <= wdata_r[GAIN_VALUE_W-1:0];
        SEL_FLL_KP_PULLIN:       fll_kp_pullin_r <= wdata_r[GAIN_VALUE_W-1:0];
        SEL_FLL_KI_PULLIN:       fll_ki_pullin_r <= wdata_r[GAIN_VALUE_W-1:0];
        SEL_FLL_KP_TRACK:        fll_kp_track_r <= wdata_r[GAIN_VALUE_W-1:0];
        SEL_FLL_KI_TRACK:        fll_ki_track_r <= wdata_r[GAIN_VALUE_W-1:0];
        SEL_DISC_GAIN:           disc_gain_r <= wdata_r[GAIN_VALUE_W-1:0];
        SEL_LOCK_THRESHOLD:      lock_threshold_r <= wdata_r[GAIN_VALUE_W-1:0];
        SEL_LOCK_CFG:            lock_cfg_r <= wdata_r;
        SEL_FREQ_LOCK_THRESHOLD: freq_lock_threshold_r <= wdata_r;
        SEL_AGC_ENABLE:          agc_enable_r <= wdata_r[NUM_CHANNELS-1:0];
        SEL_AGC_SETPOINT:        agc_setpoint_r <= wdata_r[AGC_SETPOINT_VALUE_W-1:0];
        SEL_AGC_CFG:             agc_cfg_r <= wdata_r[AGC_CFG_BLOCK_LOG2_W-1:0];
        SEL_AGC_GAINS:           agc_gains_r <= wdata_r;
        SEL_AGC_SAT:             agc_sat_r <= wdata_r;
        SEL_AGC_LIMITS:          agc_limits_r <= wdata_r;
        SEL_ACQ_CFG: begin
          acq_retries_r    <= wdata_r[ACQ_CFG_RETRIES_LSB+:ACQ_CFG_RETRIES_W];
          auto_reacquire_r <= wdata_r[ACQ_CFG_AUTO_REACQUIRE_BIT];
        end
        SEL_ACQ_THRESHOLD:       acq_threshold_r <= wdata_r[ACQ_THRESHOLD_VALUE_W-1:0];
        SEL_ACQ_TIMEOUT:         acq_timeout_r <= wdata_r[ACQ_TIMEOUT_VALUE_W-1:0];
        default:                 ;
      endcase
    end
  end

  // ==========================================================================
  // Control copy
  // ==========================================================================

  // The first write to a row after reset writes the whole row, with the reset
  // value in every other field, so no field of a written row is unknown.
  // Reads of an unwritten row return the reset values.
  glj_ctrl_cfg_wr_t cfg_wr;
  glj_ctrl_ch_cfg_t field_data;
  glj_ctrl_ch_cfg_t field_mask;
  glj_ctrl_ch_cfg_t cfg_rd_data;
  logic             cfg_rd_written_r;

  always_comb begin
    field_data = cfg_written_r[ROW_W'(ch_r)] ? '0 : CH_CFG_RESET;
    field_mask = '0;
    case (sel_r)
      SEL_CH_POLY_I: begin
        field_data.poly_i = wdata_r[LFSR_W-1:0];
        field_mask.poly_i = '1;
      end
      SEL_CH_POLY_Q: begin
        field_data.poly_q = wdata_r[LFSR_W-1:0];
        field_mask.poly_q = '1;
      end
      SEL_CH_SEED_I: begin
        field_data.seed_i = wdata_r[LFSR_W-1:0];
        field_mask.seed_i = '1;
      end
      SEL_CH_SEED_Q: begin
        field_data.seed_q = wdata_r[LFSR_W-1:0];
        field_mask.seed_q = '1;
      end
      SEL_CH_CODE: begin
        field_data.degree  = wdata_r[CH_CODE_DEGREE_LSB+:CH_CODE_DEGREE_W];
        field_data.spacing = wdata_r[CH_CODE_SPACING_LSB+:CH_CODE_SPACING_W];
        field_mask.degree  = '1;
        field_mask.spacing = '1;
      end
      SEL_CH_PERIOD: begin
        field_data.period = wdata_r[CHIP_W-1:0];
        field_mask.period = '1;
      end
      SEL_CH_NCO_FREQ: begin
        field_data.nco_freq = wdata_r;
        field_mask.nco_freq = '1;
      end
      SEL_CH_START_INDEX: begin
        field_data.start_index = wdata_r;
        field_mask.start_index = '1;
      end
      SEL_CH_START_CHIP: begin
        field_data.start_chip = wdata_r[CHIP_W-1:0];
        field_mask.start_chip = '1;
      end
      SEL_CH_START_FRAC: begin
        field_data.start_frac = wdata_r[PHASE_FRAC_W-1:0];
        field_mask.start_frac = '1;
      end
      SEL_CH_ACQ_WINDOW: begin
        field_data.acq_window = wdata_r[ACQ_WINDOW_W-1:0];
        field_mask.acq_window = '1;
      end
      default: ;
    endcase
  end

  assign cfg_wr.valid = cfg_write;
  assign cfg_wr.ch    = ch_r;
  assign cfg_wr.data  = field_data;
  assign cfg_wr.mask  = cfg_written_r[ROW_W'(ch_r)] ? field_mask : '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_written_r <= '0;
    end else if (cfg_wr.valid) begin
      cfg_written_r[ROW_W'(ch_r)] <= 1'b1;
    end
  end

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(glj_ctrl_ch_cfg_t))
  ) u_cfg_table (
      .i_clk    (i_clk),
      .i_wr_en  (cfg_wr.valid),
      .i_wr_addr(ROW_W'(cfg_wr.ch)),
      .i_wr_data(cfg_wr.data),
      .i_wr_mask(cfg_wr.mask),
      .i_rd_en  (setup && (cfg_read || (table_wait && pwrite))),
      .i_rd_addr(ROW_W'(addr_ch)),
      .o_rd_data(cfg_rd_data)
  );

  // ==========================================================================
  // AGC gain copy
  // ==========================================================================

  glj_ctrl_gain_row_t gain_wr_data;
  glj_ctrl_gain_row_t gain_rd_data;
  logic               gain_rd_written_r;
  logic               gain_write;

  assign gain_write = i_gain_wr.valid && (int'(i_gain_wr.ch) < NUM_CHANNELS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_written_r <= '0;
    end else if (gain_write) begin
      gain_written_r[ROW_W'(i_gain_wr.ch)] <= 1'b1;
    end
  end

  assign gain_wr_data = '{j_sat: i_gain_wr.integrator_sat, gain: GAIN_VALUE_W'(i_gain_wr.gain)};

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(glj_ctrl_gain_row_t))
  ) u_gain_table (
      .i_clk    (i_clk),
      .i_wr_en  (gain_write),
      .i_wr_addr(ROW_W'(i_gain_wr.ch)),
      .i_wr_data(gain_wr_data),
      .i_wr_mask('1),
      .i_rd_en  (setup && gain_read),
      .i_rd_addr(ROW_W'(addr_ch)),
      .o_rd_data(gain_rd_data)
  );

  // Written flags, sampled with the read
  always_ff @(posedge i_clk) begin
    if (setup) begin
      cfg_rd_written_r  <= cfg_written_r[ROW_W'(addr_ch)];
      gain_rd_written_r <= gain_written_r[ROW_W'(addr_ch)];
    end
  end

  assign table_cfg = cfg_rd_written_r ? cfg_rd_data : CH_CFG_RESET;
  assign table_gain = gain_rd_written_r ? gain_rd_data.gain : '0;
  assign table_j_sat = gain_rd_written_r && gain_rd_data.j_sat;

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

  // The capture shift follows the setpoint through a register, because the
  // compare against fifteen limits is too deep for the command path.
  always_ff @(posedge i_clk) begin
    acq_shift_r <= acq_shift(agc_setpoint_r);
  end

  assign o_acq_shift      = acq_shift_r;
  assign o_acq_threshold  = acq_threshold_r;
  assign o_acq_timeout    = acq_timeout_r;
  assign o_acq_retries    = acq_retries_r;
  assign o_auto_reacquire = auto_reacquire_r;

  assign o_cfg_wr         = cfg_wr;
  assign o_interval_n     = interval_n_r;
  assign o_lock_track     = lock_cfg_r[LOCK_CFG_LOCK_TRACK_LSB+:LOCK_CFG_LOCK_TRACK_W];
  assign o_pullin_limit   = lock_cfg_r[LOCK_CFG_PULLIN_LIMIT_LSB+:LOCK_CFG_PULLIN_LIMIT_W];
  assign o_irq_enable     = irq_enable_r;
  assign o_irq_clear      = irq_clear;

  assign o_write          = apb_write;
  assign o_stop_due       = stop_due_r;
  assign o_start_at       = start_accept;
  assign o_start_acq      = start_acq_accept;
  assign o_stop           = stop_accept;
  assign o_ch             = ch_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pready_outside_wait :
  assert property (@(posedge i_clk) (i_rst_n && !wait_r) |-> pready);

  a_pready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !pready);

  a_pslverr_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pslverr |-> access);

  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> ($past(
      setup
  ) || $past(
      access && !pready
  )));

  a_one_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (access && !pready) |=> pready);

  a_wait_for_table_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (access && !pready) |-> $past(
      setup && table_wait
  ));

  // APB writes the control copy on access clocks and reads it on setup clocks
  a_cfg_table_no_write_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(cfg_wr.valid && setup && (cfg_read || (table_wait && pwrite))));

  // Completion predicted from the setup and wait clocks
  a_complete_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete_r |-> (access && pready));

  // Setups seen since the reset, for the stray access rule
  logic setup_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_seen_r <= 1'b0;
    end else if (setup) begin
      setup_seen_r <= 1'b1;
    end
  end

  a_access_completes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (access && pready && setup_seen_r) |-> complete_r);

  a_stray_only_before_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stray_access |-> !setup_seen_r);

  a_stray_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stray_access |-> (pready && pslverr && (prdata == '0)));

  a_stray_no_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stray_access |-> !(apb_write || cfg_wr.valid || cmd_write || (irq_clear != '0)));

  c_stray_access :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stray_access);

  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      complete_r |-> ((pwrite == write_r) && (!write_r || (pwdata == wdata_r))));

  a_due_on_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (reg_write_due_r || cfg_write_due_r || stop_due_r || start_at_due_r || start_acq_due_r) |->
      complete_r);

  a_one_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {reg_write_due_r, cfg_write_due_r, stop_due_r, start_at_due_r, start_acq_due_r}
  ));

  a_start_after_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_at_due_r || start_acq_due_r) |-> ($past(
      wait_r
  ) && !static_error_r));

  a_strobes_from_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (apb_write || cfg_wr.valid || cmd_write) |-> (complete_r && !pslverr));

  c_pslverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pslverr);

  c_start_after_state_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_at_due_r || start_acq_due_r) && (access_state != $past(
      access_state
  )));

  c_gain_read_meets_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      setup && gain_read && gain_write && (i_gain_wr.ch == addr_ch));

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {start_accept, start_acq_accept, stop_accept}
  ));
`endif

endmodule
