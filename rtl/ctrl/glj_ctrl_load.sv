// ============================================================================
// glj_ctrl_load.sv
// Start queue, configuration table, jumps, load and arm
// ============================================================================

module glj_ctrl_load
  import glj_pkg::*;
  import glj_reg_pkg::*;
  import glj_ctrl_pkg::*;
#(
    parameter int NUM_CHANNELS = 32
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_start_valid,
    input  logic              [              CH_W-1:0] i_start_ch,
    input  logic              [INTERVAL_N_VALUE_W-1:0] i_interval_n,
    input  logic              [      NUM_CHANNELS-1:0] i_acquiring,
    input  logic                                       i_handoff_offer,
    input  logic                                       i_handoff_early,
    input  logic                                       i_handoff_valid,
    input  glj_ctrl_handoff_t                          i_handoff,
    output logic                                       o_handoff_taken,
    input  logic              [             GEN_W-1:0] i_gen           [NUM_CHANNELS],
    input  logic              [      NUM_CHANNELS-1:0] i_starting,
    input  logic              [      NUM_CHANNELS-1:0] i_stop_pending,
    input  glj_ctrl_cfg_wr_t                           i_cfg_wr,
    output logic                                       o_jump_req_valid,
    input  logic                                       i_jump_req_ready,
    output glj_jump_req_t                              o_jump_req,
    input  logic                                       i_jump_rsp_valid,
    input  glj_jump_rsp_t                              i_jump_rsp,
    output glj_cfg_wr_t                                o_cfg_wr,
    output glj_arm_t                                   o_arm
);

  localparam int QUEUE_COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam int ROW_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int STEP_LAST_CFG = 7;

  // ==========================================================================
  // Start queue
  // ==========================================================================

  // A channel sits in the queue at most once, so the queue can never
  // overflow.
  glj_ctrl_queue_marks_t                     marks_r;
  glj_ctrl_queue_marks_t                     marks_nxt;
  logic                  [ MAX_CHANNELS-1:0] active;

  logic                                      queue_push;
  logic                                      queue_pop;
  logic                                      queue_full;
  logic                                      queue_empty;
  logic                  [         CH_W-1:0] queue_head;
  logic                  [QUEUE_COUNT_W-1:0] queue_count;

  glj_ctrl_load_e                            state_r;
  logic                  [         CH_W-1:0] load_ch_r;
  logic                  [        GEN_W-1:0] load_gen_r;
  logic                                      head_issue;
  logic                                      handoff_issue;
  logic                                      issue;
  logic                                      head_discard;
  logic                                      engine_free;
  logic                                      load_live;
  logic                                      fetch_ready;
  logic                  [         CH_W-1:0] issue_ch;
  logic                  [  LOAD_STEP_W-1:0] step_r;

  assign active = MAX_CHANNELS'(i_starting);
  assign queue_push = i_start_valid && queue_takes(marks_r, i_start_ch, queue_pop, queue_head);

  glj_fifo #(
      .WIDTH(CH_W),
      .DEPTH(NUM_CHANNELS)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (queue_push),
      .i_push_data(i_start_ch),
      .o_full     (queue_full),
      .i_pop      (queue_pop),
      .o_pop_data (queue_head),
      .o_empty    (queue_empty),
      .o_count    (queue_count)
  );

  // A handoff goes ahead of queued starts, because its start index is fixed.
  // The queue gives way to any handoff on offer, live or not, so the
  // configuration select comes from flops and not from the liveness check. A
  // withdrawn handoff costs the queue two clocks, one of them to fetch the
  // row of the queue head.
  assign head_discard = !queue_empty && queue_head_void(marks_r, active, queue_head);
  assign handoff_issue = i_handoff_valid && (state_r == LOAD_IDLE) && engine_free && fetch_ready;
  assign head_issue = !queue_empty && !head_discard && (state_r == LOAD_IDLE) && engine_free &&
      !i_handoff_offer && fetch_ready;
  assign issue = head_issue || handoff_issue;
  assign queue_pop = head_discard || head_issue;
  assign o_handoff_taken = handoff_issue;

  assign marks_nxt = queue_marks_next(
      marks_r, active, queue_head, queue_pop, head_issue, i_start_valid, i_start_ch, queue_push
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marks_r <= '0;
    end else begin
      marks_r <= marks_nxt;
    end
  end

  // ==========================================================================
  // Configuration table
  // ==========================================================================

  // The row of the next channel to issue is read ahead: the handoff from the
  // clock before its offer, else the queue head, else the channel being
  // queued. A start issues only on a row fetched on the clock before for
  // its channel and not written on that clock. The read output then holds
  // the row through the field writes, so no read is issued until the last
  // field that needs it.
  glj_ctrl_load_row_t                          row;
  glj_ctrl_ch_cfg_t                            cfg;
  logic                                        fetch_en;
  logic               [              CH_W-1:0] fetch_ch;
  logic                                        fetch_ok_r;
  logic               [              CH_W-1:0] fetch_ch_r;
  logic                                        fetch_hit;
  logic                                        run_hit;
  logic                                        run_hit_r;
  logic               [INTERVAL_N_VALUE_W-1:0] run_interval_n_r;
  logic               [INTERVAL_N_VALUE_W-1:0] fetched_interval_n;
  logic                                        table_write;
  glj_ctrl_load_row_t                          table_data;
  glj_ctrl_load_row_t                          table_mask;

  always_comb begin
    if (i_handoff_offer || i_handoff_early) begin
      fetch_ch = i_handoff.ch;
    end else if (queue_empty) begin
      fetch_ch = i_start_ch;
    end else begin
      fetch_ch = queue_head;
    end
  end

  assign fetch_en = ((state_r == LOAD_IDLE) && !issue) ||
      ((state_r == LOAD_CONFIG) && (step_r >= LOAD_STEP_W'(STEP_LAST_CFG))) ||
      (state_r == LOAD_WAIT) || (state_r == LOAD_LFSR_I) || (state_r == LOAD_LFSR_Q) ||
      (state_r == LOAD_ARM);
  assign fetch_hit = i_cfg_wr.valid && (i_cfg_wr.ch == fetch_ch);
  assign fetch_ready = fetch_ok_r && (fetch_ch_r == issue_ch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ok_r <= 1'b0;
    end else begin
      fetch_ok_r <= fetch_en && !fetch_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_en) begin
      fetch_ch_r <= fetch_ch;
    end
  end

  // Configuration writes and the run's INTERVAL_N share the write port. They
  // never meet, because both complete an APB write and a re-acquisition is
  // decided only on a clock without one.
  assign table_write = i_cfg_wr.valid || i_start_valid;

  always_comb begin
    table_data = '{cfg: i_cfg_wr.data, interval_n: i_interval_n};
    table_mask = '0;
    if (i_start_valid) begin
      table_mask.interval_n = '1;
    end else begin
      table_mask.cfg = i_cfg_wr.mask;
    end
  end

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(glj_ctrl_load_row_t))
  ) u_cfg_table (
      .i_clk    (i_clk),
      .i_wr_en  (table_write),
      .i_wr_addr(ROW_W'(i_start_valid ? i_start_ch : i_cfg_wr.ch)),
      .i_wr_data(table_data),
      .i_wr_mask(table_mask),
      .i_rd_en  (fetch_en),
      .i_rd_addr(ROW_W'(fetch_ch)),
      .o_rd_data(row)
  );

  assign cfg = row.cfg;

  // A start accepted on the clock of its own fetch is not in the row yet, so
  // its INTERVAL_N is forwarded. This keeps a start into an empty queue from
  // waiting a clock.
  assign run_hit = i_start_valid && (i_start_ch == fetch_ch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_hit_r <= 1'b0;
    end else if (fetch_en) begin
      run_hit_r <= run_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_en) begin
      run_interval_n_r <= i_interval_n;
    end
  end

  assign fetched_interval_n = run_hit_r ? run_interval_n_r : row.interval_n;

  // ==========================================================================
  // Jump request and response
  // ==========================================================================

  logic                           req_pending_r;
  logic                           inflight_r;
  glj_jump_req_t                  req_r;
  logic                           rsp_match;
  logic                           rsp_seen_r;
  logic             [ LFSR_W-1:0] rsp_state_i_r;
  logic             [ LFSR_W-1:0] rsp_state_q_r;
  logic             [ CHIP_W-1:0] first_chip_r;
  logic             [       31:0] offset_r;
  logic             [INDEX_W-1:0] arm_index_r;
  logic                           load_acq_r;
  logic             [  GEN_W-1:0] issue_gen;
  logic                           issue_acq;
  glj_ctrl_ch_cfg_t               issue_cfg;

  assign engine_free = !req_pending_r && !inflight_r;
  assign issue_ch = i_handoff_offer ? i_handoff.ch : queue_head;
  assign issue_gen = i_handoff_offer ? i_handoff.gen : i_gen[queue_head];
  // A queued start of a channel in the acquire state is its acquisition
  // start, because a start is accepted only from idle or lost.
  assign issue_acq = !i_handoff_offer && i_acquiring[queue_head];

  // A handoff starts at the index and code phase found by the search, and an
  // acquisition start at code phase 0.
  always_comb begin
    issue_cfg = cfg;
    if (i_handoff_offer) begin
      issue_cfg.start_index = i_handoff.index;
      issue_cfg.start_chip  = i_handoff.chip;
      issue_cfg.start_frac  = i_handoff.frac;
    end else if (issue_acq) begin
      issue_cfg.start_chip = '0;
      issue_cfg.start_frac = '0;
    end
  end

  assign load_live = (i_gen[load_ch_r] == load_gen_r) && i_starting[load_ch_r];
  assign rsp_match   = i_jump_rsp_valid && inflight_r && (state_r != LOAD_IDLE) &&
      (i_jump_rsp.ch == load_ch_r) && (i_jump_rsp.gen == load_gen_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pending_r <= 1'b0;
      inflight_r    <= 1'b0;
    end else begin
      if (issue && !issue_acq) begin
        req_pending_r <= 1'b1;
      end else if (i_jump_req_ready) begin
        req_pending_r <= 1'b0;
      end
      if (req_pending_r && i_jump_req_ready) begin
        inflight_r <= 1'b1;
      end else if (i_jump_rsp_valid) begin
        inflight_r <= 1'b0;
      end
    end
  end

  // The request is built on the clock it is issued. An acquisition start
  // needs no jump, because the states of chip 0 are the seeds.
  always_ff @(posedge i_clk) begin
    if (issue) begin
      req_r.ch      <= issue_ch;
      req_r.gen     <= issue_gen;
      req_r.degree  <= issue_cfg.degree;
      req_r.poly_i  <= issue_cfg.poly_i;
      req_r.poly_q  <= issue_cfg.poly_q;
      req_r.seed_i  <= issue_cfg.seed_i;
      req_r.seed_q  <= issue_cfg.seed_q;
      req_r.chip    <= first_chip(issue_cfg);
      load_ch_r     <= issue_ch;
      load_gen_r    <= issue_gen;
      load_acq_r    <= issue_acq;
      first_chip_r  <= first_chip(issue_cfg);
      offset_r      <= start_offset(issue_cfg.start_frac);
      arm_index_r   <= issue_cfg.start_index;
      rsp_state_i_r <= issue_cfg.seed_i;
      rsp_state_q_r <= issue_cfg.seed_q;
    end
    if (rsp_match) begin
      rsp_state_i_r <= i_jump_rsp.state_i;
      rsp_state_q_r <= i_jump_rsp.state_q;
    end
  end

  assign o_jump_req_valid = req_pending_r;
  assign o_jump_req       = req_r;

  // ==========================================================================
  // Load sequence
  // ==========================================================================

  glj_ctrl_load_e state_nxt;
  logic           last_step;
  logic           rsp_ready;

  assign last_step = (step_r == LOAD_STEP_W'(LOAD_STEPS - 1));
  assign rsp_ready = rsp_seen_r || rsp_match || load_acq_r;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      LOAD_IDLE: begin
        if (issue) begin
          state_nxt = LOAD_CONFIG;
        end
      end
      LOAD_CONFIG: begin
        if (last_step) begin
          state_nxt = rsp_ready ? LOAD_LFSR_I : LOAD_WAIT;
        end
      end
      LOAD_WAIT: begin
        if (rsp_ready) begin
          state_nxt = LOAD_LFSR_I;
        end
      end
      LOAD_LFSR_I: state_nxt = LOAD_LFSR_Q;
      LOAD_LFSR_Q: state_nxt = LOAD_ARM;
      LOAD_ARM: begin
        if (!i_stop_pending[load_ch_r]) begin
          state_nxt = LOAD_IDLE;
        end
      end
      default: state_nxt = LOAD_IDLE;
    endcase

    // STOP or a newer start of the channel cancels the load.
    if ((state_r != LOAD_IDLE) && !load_live) begin
      state_nxt = LOAD_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= LOAD_IDLE;
      step_r     <= '0;
      rsp_seen_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (state_r == LOAD_CONFIG) begin
        step_r <= last_step ? '0 : step_r + 1'b1;
      end else begin
        step_r <= '0;
      end
      if (state_r == LOAD_IDLE) begin
        rsp_seen_r <= 1'b0;
      end else if (rsp_match) begin
        rsp_seen_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pipeline copy writes and arm
  // ==========================================================================

  glj_cfg_wr_t cfg_wr_nxt;
  glj_cfg_wr_t cfg_wr_r;
  glj_arm_t    arm_r;
  logic        arm_nxt;

  // The run's INTERVAL_N goes out on the issue clock, where the port is free,
  // so the sequence keeps its length.
  always_comb begin
    cfg_wr_nxt       = '0;
    cfg_wr_nxt.ch    = load_ch_r;
    cfg_wr_nxt.field = CFG_POLY_I;

    if (issue) begin
      cfg_wr_nxt.valid = 1'b1;
      cfg_wr_nxt.ch    = issue_ch;
      cfg_wr_nxt.field = CFG_INTERVAL_N;
      cfg_wr_nxt.data  = 32'(fetched_interval_n);
    end else if (load_live) begin
      case (state_r)
        LOAD_CONFIG: begin
          cfg_wr_nxt.valid = 1'b1;
          case (step_r)
            4'd0: begin
              cfg_wr_nxt.field = CFG_POLY_I;
              cfg_wr_nxt.data  = 32'(cfg.poly_i);
            end
            4'd1: begin
              cfg_wr_nxt.field = CFG_POLY_Q;
              cfg_wr_nxt.data  = 32'(cfg.poly_q);
            end
            4'd2: begin
              cfg_wr_nxt.field = CFG_SEED_I;
              cfg_wr_nxt.data  = 32'(cfg.seed_i);
            end
            4'd3: begin
              cfg_wr_nxt.field = CFG_SEED_Q;
              cfg_wr_nxt.data  = 32'(cfg.seed_q);
            end
            4'd4: begin
              cfg_wr_nxt.field = CFG_DEGREE;
              cfg_wr_nxt.data  = 32'(cfg.degree);
            end
            4'd5: begin
              cfg_wr_nxt.field = CFG_SPACING;
              cfg_wr_nxt.data  = 32'(cfg.spacing);
            end
            4'd6: begin
              cfg_wr_nxt.field = CFG_PERIOD;
              cfg_wr_nxt.data  = 32'(cfg.period);
            end
            4'd7: begin
              cfg_wr_nxt.field = CFG_NCO_FREQ;
              cfg_wr_nxt.data  = cfg.nco_freq;
            end
            4'd8: begin
              cfg_wr_nxt.field = CFG_START_CHIP;
              cfg_wr_nxt.data  = 32'(first_chip_r);
            end
            default: begin
              cfg_wr_nxt.field = CFG_START_OFFSET;
              cfg_wr_nxt.data  = offset_r;
            end
          endcase
        end
        LOAD_LFSR_I: begin
          cfg_wr_nxt.valid = 1'b1;
          cfg_wr_nxt.field = CFG_START_LFSR_I;
          cfg_wr_nxt.data  = 32'(rsp_state_i_r);
        end
        LOAD_LFSR_Q: begin
          cfg_wr_nxt.valid = 1'b1;
          cfg_wr_nxt.field = CFG_START_LFSR_Q;
          cfg_wr_nxt.data  = 32'(rsp_state_q_r);
        end
        default: ;
      endcase
    end
  end

  // The arm follows the last field by one clock, so every unit holds the new
  // pipeline copy before the start sample can leave the head.
  assign arm_nxt = (state_r == LOAD_ARM) && load_live && !i_stop_pending[load_ch_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_wr_r.valid <= 1'b0;
      arm_r.valid    <= 1'b0;
    end else begin
      cfg_wr_r.valid <= cfg_wr_nxt.valid;
      arm_r.valid    <= arm_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_wr_r.ch       <= cfg_wr_nxt.ch;
    cfg_wr_r.field    <= cfg_wr_nxt.field;
    cfg_wr_r.data     <= cfg_wr_nxt.data;
    arm_r.ch          <= load_ch_r;
    arm_r.gen         <= load_gen_r;
    arm_r.run         <= load_acq_r ? RUN_ACQ : RUN_TRACK;
    arm_r.next_sample <= load_acq_r;
    arm_r.index       <= load_acq_r ? '0 : arm_index_r;
  end

  assign o_cfg_wr = cfg_wr_r;
  assign o_arm    = arm_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_queue_never_full_on_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full);

  a_queue_holds_each_channel_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count == QUEUE_COUNT_W'($countones(
      marks_r.queued
  )));

  a_request_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_jump_req_valid && !i_jump_req_ready) |=> (o_jump_req_valid && $stable(
      o_jump_req
  )));

  a_one_jump_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(req_pending_r && inflight_r));

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_jump_rsp_valid |-> inflight_r);

  a_arm_for_live_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arm_nxt |-> ((rsp_seen_r || load_acq_r) && i_starting[load_ch_r]));

  a_handoff_valid_on_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_handoff_valid |-> i_handoff_offer);

  a_handoff_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(head_issue && handoff_issue));

  // The row of a channel being started is never written, so the held read
  // output stays the row of the load
  a_load_row_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r != LOAD_IDLE) && load_live) |-> !(i_cfg_wr.valid && (i_cfg_wr.ch == load_ch_r)) &&
      !(i_start_valid && (i_start_ch == load_ch_r)));

  a_one_table_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_cfg_wr.valid && i_start_valid));

  a_run_interval_n_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> ((i_interval_n >= INTERVAL_N_VALUE_W'(INTERVAL_N_MIN)) &&
                         (i_interval_n <= INTERVAL_N_VALUE_W'(INTERVAL_N_MAX))));

  a_issue_on_fetched_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (fetch_ok_r && (fetch_ch_r ==
      issue_ch)));

  a_no_read_during_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == LOAD_CONFIG) && (step_r < LOAD_STEP_W'(STEP_LAST_CFG))) |-> !fetch_en);

  c_fetch_meets_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fetch_en && fetch_hit);

  c_fetch_meets_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fetch_en && run_hit);

  c_fetch_ahead_of_handoff :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff_issue && $past(i_handoff_early));
`endif

endmodule
