// ============================================================================
// glj_ctrl_acq.sv
// Acquisition queue, commands, results and handoff arithmetic
// ============================================================================

module glj_ctrl_acq
  import glj_pkg::*;
  import glj_ctrl_pkg::*;
#(
    parameter int NUM_CHANNELS = 32
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                  [          GEN_W-1:0] i_gen            [NUM_CHANNELS],
    input  logic                  [   NUM_CHANNELS-1:0] i_acquiring,
    input  logic                  [   NUM_CHANNELS-1:0] i_handoff_open,
    input  logic                                        i_command_valid,
    input  logic                  [           CH_W-1:0] i_command_ch,
    input  logic                                        i_start_valid,
    input  logic                  [           CH_W-1:0] i_start_ch,
    input  logic                  [        INDEX_W-1:0] i_start_index,
    input  glj_ctrl_cfg_wr_t                            i_cfg_wr,
    input  logic                  [    ACQ_SHIFT_W-1:0] i_shift,
    input  logic                  [ACQ_THRESHOLD_W-1:0] i_threshold,
    input  logic                  [  ACQ_TIMEOUT_W-1:0] i_timeout,
    input  logic                  [  ACQ_ATTEMPT_W-1:0] i_retries,
    output logic                                        o_cmd_valid,
    input  logic                                        i_cmd_ready,
    output glj_acq_cmd_t                                o_cmd,
    input  logic                                        i_result_valid,
    input  glj_acq_result_t                             i_result,
    output logic                                        o_outcome_valid,
    output logic                  [           CH_W-1:0] o_outcome_ch,
    output glj_ctrl_acq_outcome_e                       o_outcome,
    output logic                                        o_outcome_aborted,
    output logic                                        o_rec_valid,
    output glj_ctrl_acq_rec_t                           o_rec,
    output logic                                        o_handoff_early,
    output logic                                        o_handoff_offer,
    output logic                                        o_handoff_valid,
    output glj_ctrl_handoff_t                           o_handoff,
    input  logic                                        i_handoff_taken
);

  localparam int QUEUE_COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam int DIVIDEND_W = ACQ_HANDOFF_W + 1;
  localparam int BIT_COUNT_W = $clog2(DIVIDEND_W);
  localparam int QUARTER_W = ACQ_POS_W - CHIP_W;
  localparam int ROW_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  // ==========================================================================
  // Per-channel acquisition state
  // ==========================================================================

  logic [ NUM_CHANNELS-1:0] searching_r;
  logic [ACQ_ATTEMPT_W-1:0] search_attempt_r;
  logic [ACQ_ATTEMPT_W-1:0] retry_attempt_r;

  logic                     result_live;
  logic                     result_retry;
  logic [         CH_W-1:0] result_ch;

  assign result_ch = i_result.ch;
  assign result_live = i_result_valid && (int'(result_ch) < NUM_CHANNELS) &&
      i_acquiring[result_ch] && searching_r[result_ch] && (i_result.gen == i_gen[result_ch]) &&
      !(i_command_valid && (i_command_ch == result_ch));
  assign result_retry = search_attempt_r < i_retries;

  // ==========================================================================
  // Queue
  // ==========================================================================

  // Channels queue in the order their acquisitions start, and a retry joins
  // at the tail. As in the start queue, an entry left by a STOP is reused.
  glj_ctrl_queue_marks_t                     marks_r;
  glj_ctrl_queue_marks_t                     marks_nxt;
  logic                  [ MAX_CHANNELS-1:0] active;

  logic                                      retry_pending_r;
  logic                  [         CH_W-1:0] retry_ch_r;
  logic                                      push_valid;
  logic                  [         CH_W-1:0] push_ch;
  logic                                      queue_push;
  logic                                      queue_pop;
  logic                                      queue_full;
  logic                                      queue_empty;
  logic                  [         CH_W-1:0] queue_head;
  logic                  [QUEUE_COUNT_W-1:0] queue_count;
  logic                                      head_discard;
  logic                                      head_issue;
  logic                                      cmd_valid_r;
  logic                                      cmd_live;
  logic                                      cmd_accept;
  logic                                      fetch_ready;

  // The start event is registered on entry, so that the channel state
  // look-up in glj_ctrl and the queue update fall on separate clocks. A STOP
  // of the channel on the clock after its start event drops the start, as
  // it would have removed the queued channel.
  logic                                      start_valid_r;
  logic                  [         CH_W-1:0] start_ch_r;
  logic                  [      INDEX_W-1:0] start_index_r;
  logic                                      start_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_valid_r <= 1'b0;
    end else begin
      start_valid_r <= i_start_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_valid) begin
      start_ch_r    <= i_start_ch;
      start_index_r <= i_start_index;
    end
  end

  assign start_valid = start_valid_r && !(i_command_valid && (i_command_ch == start_ch_r));

  // A retry waits for a clock without a start.
  assign push_valid = start_valid || retry_pending_r;
  assign push_ch = start_valid ? start_ch_r : retry_ch_r;
  assign active = MAX_CHANNELS'(i_acquiring);
  assign queue_push = push_valid && queue_takes(marks_r, push_ch, queue_pop, queue_head);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_pending_r <= 1'b0;
    end else if (result_live && !i_result.detected && result_retry) begin
      retry_pending_r <= 1'b1;
    end else if (!start_valid) begin
      retry_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_live && !i_result.detected && result_retry) begin
      retry_ch_r      <= result_ch;
      retry_attempt_r <= search_attempt_r + 1'b1;
    end
  end

  glj_fifo #(
      .WIDTH(CH_W),
      .DEPTH(NUM_CHANNELS)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (queue_push),
      .i_push_data(push_ch),
      .o_full     (queue_full),
      .i_pop      (queue_pop),
      .o_pop_data (queue_head),
      .o_empty    (queue_empty),
      .o_count    (queue_count)
  );

  assign head_discard = !queue_empty && queue_head_void(marks_r, active, queue_head);
  assign head_issue = !queue_empty && !head_discard && !cmd_valid_r && fetch_ready;
  assign queue_pop = head_discard || head_issue;

  assign marks_nxt = queue_marks_next(
      marks_r, active, queue_head, queue_pop, head_issue, push_valid, push_ch, queue_push
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marks_r <= '0;
    end else begin
      marks_r <= marks_nxt;
    end
  end

  // ==========================================================================
  // Configuration and state tables
  // ==========================================================================

  // Both tables are read ahead at the queue head, or at the channel being
  // queued while the queue is empty. The state table is written by the
  // registered start (whole row) and by a retry (attempt only) when it joins
  // the queue. A state write to the row being read is merged into the read
  // data on the next clock, so a command can issue on the clock after the
  // registered start. A configuration write to the row being read costs one
  // clock.
  glj_ctrl_acq_cfg_t              cfg;
  glj_ctrl_acq_state_t            state_rd_data;
  glj_ctrl_acq_state_t            state;
  logic                           state_wr_en;
  glj_ctrl_acq_state_t            state_wr_data;
  glj_ctrl_acq_state_t            state_wr_mask;
  logic                [CH_W-1:0] state_wr_ch;
  logic                [CH_W-1:0] fetch_ch;
  logic                           fetch_ok_r;
  logic                [CH_W-1:0] fetch_ch_r;
  logic                           forward_r;
  glj_ctrl_acq_state_t            forward_data_r;
  glj_ctrl_acq_state_t            forward_mask_r;

  assign fetch_ch = queue_empty ? push_ch : queue_head;

  always_comb begin
    state_wr_data = '0;
    state_wr_mask = '0;
    if (start_valid) begin
      state_wr_ch               = start_ch_r;
      state_wr_data.start_index = start_index_r;
      state_wr_mask             = '1;
    end else begin
      state_wr_ch           = retry_ch_r;
      state_wr_data.attempt = retry_attempt_r;
      state_wr_mask.attempt = '1;
    end
  end

  assign state_wr_en = start_valid || retry_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ok_r <= 1'b0;
      forward_r  <= 1'b0;
    end else begin
      fetch_ok_r <= !(i_cfg_wr.valid && (i_cfg_wr.ch == fetch_ch));
      forward_r  <= state_wr_en && (state_wr_ch == fetch_ch);
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_ch_r     <= fetch_ch;
    forward_data_r <= state_wr_data;
    forward_mask_r <= state_wr_mask;
  end

  assign state = forward_r ?
      ((state_rd_data & ~forward_mask_r) | (forward_data_r & forward_mask_r)) : state_rd_data;
  assign fetch_ready = fetch_ok_r && (fetch_ch_r == queue_head);

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(glj_ctrl_acq_cfg_t))
  ) u_cfg_table (
      .i_clk    (i_clk),
      .i_wr_en  (i_cfg_wr.valid),
      .i_wr_addr(ROW_W'(i_cfg_wr.ch)),
      .i_wr_data(acq_cfg_pack(i_cfg_wr.data)),
      .i_wr_mask(acq_cfg_pack(i_cfg_wr.mask)),
      .i_rd_en  (1'b1),
      .i_rd_addr(ROW_W'(fetch_ch)),
      .o_rd_data(cfg)
  );

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(glj_ctrl_acq_state_t))
  ) u_state_table (
      .i_clk    (i_clk),
      .i_wr_en  (state_wr_en && (int'(state_wr_ch) < NUM_CHANNELS)),
      .i_wr_addr(ROW_W'(state_wr_ch)),
      .i_wr_data(state_wr_data),
      .i_wr_mask(state_wr_mask),
      .i_rd_en  (1'b1),
      .i_rd_addr(ROW_W'(fetch_ch)),
      .o_rd_data(state_rd_data)
  );

  // ==========================================================================
  // Command
  // ==========================================================================

  glj_acq_cmd_t                     cmd_r;
  logic         [ACQ_ATTEMPT_W-1:0] cmd_attempt_r;
  logic         [       CHIP_W-1:0] search_period_r;
  logic         [ ACQ_WINDOW_W-1:0] search_window_r;

  // A command whose channel was stopped before glj_acq took it is withdrawn,
  // so a search never waits for samples of a channel that has gone.
  assign cmd_live = i_acquiring[cmd_r.ch] && (cmd_r.gen == i_gen[cmd_r.ch]);
  assign o_cmd_valid = cmd_valid_r && cmd_live;
  assign o_cmd = cmd_r;
  assign cmd_accept = o_cmd_valid && i_cmd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
    end else if (head_issue) begin
      cmd_valid_r <= 1'b1;
    end else if (cmd_accept || !cmd_live) begin
      cmd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_issue) begin
      cmd_r.ch          <= queue_head;
      cmd_r.gen         <= i_gen[queue_head];
      cmd_r.start_index <= state.start_index;
      cmd_r.window      <= cfg.acq_window;
      cmd_r.offset      <= cfg.start_chip;
      cmd_r.period      <= cfg.period;
      cmd_r.degree      <= cfg.degree;
      cmd_r.poly_i      <= cfg.poly_i;
      cmd_r.poly_q      <= cfg.poly_q;
      cmd_r.seed_i      <= cfg.seed_i;
      cmd_r.seed_q      <= cfg.seed_q;
      cmd_r.shift       <= i_shift;
      cmd_r.threshold   <= i_threshold;
      cmd_r.timeout     <= i_timeout;
      cmd_attempt_r     <= state.attempt;
    end
  end

  // One search runs at a time, so the period, window and attempt of the
  // accepted command serve its result.
  always_ff @(posedge i_clk) begin
    if (cmd_accept) begin
      search_period_r  <= cmd_r.period;
      search_window_r  <= cmd_r.window;
      search_attempt_r <= cmd_attempt_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      searching_r <= '0;
    end else begin
      searching_r <= searching_r & i_acquiring;
      if (cmd_accept) begin
        searching_r[cmd_r.ch] <= 1'b1;
      end
      if (result_live) begin
        searching_r[result_ch] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Outcome and record
  // ==========================================================================

  glj_ctrl_acq_outcome_e outcome;

  always_comb begin
    if (i_result.detected) begin
      outcome = ACQ_OUT_DETECTED;
    end else if (result_retry) begin
      outcome = ACQ_OUT_RETRY;
    end else begin
      outcome = ACQ_OUT_FAILED;
    end
  end

  assign o_outcome_valid   = result_live;
  assign o_outcome_ch      = result_ch;
  assign o_outcome         = outcome;
  assign o_outcome_aborted = i_result.aborted;

  assign o_rec_valid       = result_live;
  assign o_rec.result      = i_result;
  assign o_rec.attempt     = search_attempt_r;
  assign o_rec.ends_run    = (outcome == ACQ_OUT_FAILED);

  // ==========================================================================
  // Handoff arithmetic
  // ==========================================================================

  // S = s0 + L_H(W) and phi_S = (position + 2 L_H(W)) mod 4P quarter-chips.
  // The remainder of 2 L_H(W) by 4P comes from a restoring shift-subtract,
  // one dividend bit per clock, and the sum needs one conditional
  // subtraction.
  typedef logic [ACQ_HANDOFF_W-1:0] distance_t;

  glj_ctrl_handoff_e                         state_r;
  logic              [             CH_W-1:0] handoff_ch_r;
  logic              [            GEN_W-1:0] handoff_gen_r;
  logic              [          INDEX_W-1:0] s0_r;
  logic              [        ACQ_POS_W-1:0] position_r;
  logic              [        ACQ_POS_W-1:0] modulus_r;
  distance_t                                 distance_r;
  logic              [       DIVIDEND_W-1:0] dividend_r;
  logic              [      BIT_COUNT_W-1:0] bit_r;
  logic              [    ACQ_QUARTER_W-1:0] remainder_r;
  logic              [    ACQ_QUARTER_W-1:0] remainder_shift;
  logic              [    ACQ_QUARTER_W-1:0] phase_sum;
  logic              [        ACQ_POS_W-1:0] phase_r;
  logic              [          INDEX_W-1:0] index_r;
  logic                                      handoff_live;
  distance_t                                 distance;
  logic              [ACQ_BATCH_COUNT_W-1:0] batches;

  assign batches = acq_batches(search_window_r);

  always_comb begin
    distance = acq_handoff_distance(0);
    for (int count = 1; count <= ACQ_MAX_BATCHES; count++) begin
      if (batches == ACQ_BATCH_COUNT_W'(count)) begin
        distance = acq_handoff_distance(count);
      end
    end
  end

  assign remainder_shift = {remainder_r[ACQ_QUARTER_W-2:0], dividend_r[bit_r]};
  assign phase_sum = ACQ_QUARTER_W'(position_r) + remainder_r;
  assign handoff_live = (handoff_gen_r == i_gen[handoff_ch_r]) && i_handoff_open[handoff_ch_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= HANDOFF_IDLE;
    end else begin
      case (state_r)
        HANDOFF_IDLE: begin
          if (result_live && i_result.detected) begin
            state_r <= HANDOFF_REMAINDER;
          end
        end
        HANDOFF_REMAINDER: begin
          if (bit_r == '0) begin
            state_r <= HANDOFF_SUM;
          end
        end
        HANDOFF_SUM: state_r <= HANDOFF_OFFER;
        HANDOFF_OFFER: begin
          if (i_handoff_taken || !handoff_live) begin
            state_r <= HANDOFF_IDLE;
          end
        end
        default: state_r <= HANDOFF_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      HANDOFF_IDLE: begin
        handoff_ch_r  <= result_ch;
        handoff_gen_r <= i_result.gen;
        s0_r          <= i_result.s0;
        position_r    <= i_result.peaks[0].position;
        modulus_r     <= {search_period_r, QUARTER_W'(0)};
        distance_r    <= distance;
        dividend_r    <= {distance, 1'b0};
        bit_r         <= BIT_COUNT_W'(DIVIDEND_W - 1);
        remainder_r   <= '0;
      end
      HANDOFF_REMAINDER: begin
        remainder_r <= (remainder_shift >= ACQ_QUARTER_W'(modulus_r)) ?
            remainder_shift - ACQ_QUARTER_W'(modulus_r) : remainder_shift;
        bit_r <= bit_r - 1'b1;
      end
      HANDOFF_SUM: begin
        phase_r <= (phase_sum >= ACQ_QUARTER_W'(modulus_r)) ?
            ACQ_POS_W'(phase_sum - ACQ_QUARTER_W'(modulus_r)) : ACQ_POS_W'(phase_sum);
        index_r <= s0_r + INDEX_W'(distance_r);
      end
      default: ;
    endcase
  end

  assign o_handoff_early = (state_r == HANDOFF_SUM);
  assign o_handoff_offer = (state_r == HANDOFF_OFFER);
  assign o_handoff_valid = o_handoff_offer && handoff_live;
  assign o_handoff.ch    = handoff_ch_r;
  assign o_handoff.gen   = handoff_gen_r;
  assign o_handoff.index = index_r;
  assign o_handoff.chip  = phase_r[ACQ_POS_W-1:QUARTER_W];
  assign o_handoff.frac  = {phase_r[QUARTER_W-1:0], (PHASE_FRAC_W - QUARTER_W)'(0)};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic unused;
  assign unused = ^{queue_count, cfg.spacing};

  a_queue_never_full_on_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full);

  a_queue_holds_each_channel_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count == QUEUE_COUNT_W'($countones(
      marks_r.queued
  )));

  a_command_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cmd_valid && !i_cmd_ready) |=> ($stable(
      o_cmd
  ) && (o_cmd_valid || !cmd_live)));

  a_one_search_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(searching_r) <= 1);

  a_detection_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (result_live && i_result.detected) |-> (state_r == HANDOFF_IDLE));

  a_retry_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (result_live && !i_result.detected) |-> !retry_pending_r);

  a_position_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (result_live && i_result.detected) |->
      (i_result.peaks[0].position < {search_period_r, QUARTER_W'(0)}));

  // The result belongs to the last accepted command
  a_result_of_last_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_live |-> (searching_r == (NUM_CHANNELS'(1) << result_ch)));

  // Early in a run only a STOP leaves acquire, and one that completes with
  // the registered start changes the state on the next clock.
  a_start_in_acquire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_valid_r |-> i_acquiring[start_ch_r]);

  c_start_dropped_by_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start_valid_r && !start_valid);

  a_issue_on_fetched_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_issue |-> (fetch_ok_r && (fetch_ch_r == queue_head)));

  c_state_forward_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      head_issue && forward_r && (forward_mask_r == '1));

  c_state_forward_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      head_issue && forward_r && (forward_mask_r != '1));

  c_fetch_meets_cfg_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg_wr.valid && (i_cfg_wr.ch == fetch_ch));

  a_remainder_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == HANDOFF_SUM) |-> (remainder_r < ACQ_QUARTER_W'(modulus_r)));
`endif

endmodule
