// ============================================================================
// glj_agc.sv
// Per-channel block power, level loop and gain words
// ============================================================================

module glj_agc
  import glj_pkg::*;
  import glj_agc_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  glj_head_t                     i_head,
    input  glj_agc_cfg_t                  i_agc_cfg,
    input  logic            [INDEX_W-1:0] i_index           [NUM_CHANNELS],
    output logic                          m_axis_gain_tvalid,
    input  logic                          m_axis_gain_tready,
    output logic            [       31:0] m_axis_gain_tdata,
    output logic            [   CH_W-1:0] m_axis_gain_tuser,
    output glj_gain_wr_t                  o_gain_wr,
    output logic            [COUNT_W-1:0] o_late_count      [NUM_CHANNELS],
    output logic            [COUNT_W-1:0] o_replaced_count  [NUM_CHANNELS],
    output logic                          o_late_event,
    output logic                          o_sat_event,
    output glj_gain_taken_t               o_gain_taken
);

  localparam int ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int MULT_LATENCY = 2;

  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam logic signed [INTEGRATOR_FULL_W-1:0] INTEGRATOR_MAX = {
    1'b0, {(INTEGRATOR_FULL_W - 1) {1'b1}}
  };
  localparam logic signed [INTEGRATOR_FULL_W-1:0] INTEGRATOR_MIN = {
    1'b1, {(INTEGRATOR_FULL_W - 1) {1'b0}}
  };

  // ==========================================================================
  // Enable tracking
  // ==========================================================================

  // A channel runs from the first sample that carries agc_en and stops at the
  // first sample without it. That first sample starts a block and clears the
  // loop state, the gain and the counters.
  logic [NUM_CHANNELS-1:0] running_r;
  logic [      ADDR_W-1:0] in_addr;
  logic                    in_enabled;
  logic                    in_first;

  assign in_addr    = ADDR_W'(i_head.sb.ch);
  assign in_enabled = i_head.valid && i_head.sb.agc_en;
  assign in_first   = in_enabled && !running_r[in_addr];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= '0;
    end else if (i_head.valid) begin
      running_r[in_addr] <= i_head.sb.agc_en;
    end
  end

  // ==========================================================================
  // Power and full-scale components
  // ==========================================================================

  logic [SQUARE_W-1:0] square_i;
  logic [SQUARE_W-1:0] square_q;

  glj_mult #(
      .A_W(SAMPLE_W),
      .B_W(SAMPLE_W)
  ) u_square_i (
      .i_clk(i_clk),
      .i_a  (i_head.sample.i),
      .i_b  (i_head.sample.i),
      .o_p  (square_i)
  );

  glj_mult #(
      .A_W(SAMPLE_W),
      .B_W(SAMPLE_W)
  ) u_square_q (
      .i_clk(i_clk),
      .i_a  (i_head.sample.q),
      .i_b  (i_head.sample.q),
      .o_p  (square_q)
  );

  function automatic logic full_scale(logic signed [SAMPLE_W-1:0] value);
    return (value == SAMPLE_MAX) || (value == SAMPLE_MIN);
  endfunction

  typedef struct packed {
    logic                        enabled;
    logic                        first;
    logic [ADDR_W-1:0]           addr;
    logic [GAIN_INDEX_W-1:0]     index;
    logic [SAT_PER_SAMPLE_W-1:0] sat;
  } sample_info_t;

  logic                                in_full_i;
  logic                                in_full_q;
  logic         [SAT_PER_SAMPLE_W-1:0] in_sat;
  sample_info_t                        in_info;
  sample_info_t                        square_info_r[MULT_LATENCY];
  logic         [    BLOCK_LOG2_W-1:0] block_log2;

  assign in_full_i = full_scale(i_head.sample.i);
  assign in_full_q = full_scale(i_head.sample.q);
  assign in_sat = SAT_PER_SAMPLE_W'(in_full_i) + SAT_PER_SAMPLE_W'(in_full_q);

  assign in_info = '{
          enabled: in_enabled,
          first: in_first,
          addr: in_addr,
          index: GAIN_INDEX_W'(i_head.sb.index),
          sat: in_sat
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < MULT_LATENCY; stage++) begin
        square_info_r[stage].enabled <= 1'b0;
      end
    end else begin
      square_info_r[0].enabled <= in_info.enabled;
      for (int stage = 1; stage < MULT_LATENCY; stage++) begin
        square_info_r[stage].enabled <= square_info_r[stage-1].enabled;
      end
    end
  end

  // ==========================================================================
  // Block realignment
  // ==========================================================================

  // After an attack or step block the channel drops its samples up to the
  // word's apply index A, and the first sample at or after A starts a block.
  // The epoch bit toggles on every run start, so a request made by the last
  // block of an earlier run is ignored.
  logic         [NUM_CHANNELS-1:0] realign_pending_r;
  logic         [NUM_CHANNELS-1:0] epoch_r;

  logic         [GAIN_INDEX_W-1:0] realign_ram_index;
  logic                            realign_forward_r;
  logic         [GAIN_INDEX_W-1:0] realign_forward_index_r;

  sample_info_t                    decide_info;
  logic         [GAIN_INDEX_W-1:0] decide_realign_index;
  logic         [GAIN_INDEX_W-1:0] decide_distance;
  logic                            decide_due;
  logic                            decide_pending;
  logic                            decide_realign;
  logic                            decide_hold;
  logic                            decide_epoch;

  logic                            read_realign_r;
  logic                            read_hold_r;
  logic                            read_epoch_r;

  logic                            realign_request;
  logic         [      ADDR_W-1:0] realign_request_addr;
  logic         [GAIN_INDEX_W-1:0] realign_request_index;

  // Apply index table, read at the head for the realignment test
  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(GAIN_INDEX_W)
  ) u_realign_ram (
      .i_clk    (i_clk),
      .i_wr_en  (realign_request),
      .i_wr_addr(realign_request_addr),
      .i_wr_data(realign_request_index),
      .i_wr_mask('1),
      .i_rd_en  (in_enabled),
      .i_rd_addr(in_addr),
      .o_rd_data(realign_ram_index)
  );

  // A request written on the clock of the read is not in the RAM's answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      realign_forward_r <= 1'b0;
    end else begin
      realign_forward_r <= realign_request && (realign_request_addr == in_addr);
    end
  end

  always_ff @(posedge i_clk) begin
    realign_forward_index_r <= realign_request_index;
  end

  assign decide_info = square_info_r[MULT_LATENCY-2];
  assign decide_realign_index = realign_forward_r ? realign_forward_index_r : realign_ram_index;
  assign decide_distance = decide_info.index - decide_realign_index;
  assign decide_due = !decide_distance[GAIN_INDEX_W-1];
  assign decide_pending = decide_info.enabled && !decide_info.first &&
      realign_pending_r[decide_info.addr];

  assign decide_realign = decide_pending && decide_due;
  assign decide_hold = decide_pending && !decide_due;
  assign decide_epoch = epoch_r[decide_info.addr] ^ decide_info.first;

  // A run start on the same clock wins over a request of the run before it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      realign_pending_r <= '0;
      epoch_r           <= '0;
    end else begin
      if (realign_request) begin
        realign_pending_r[realign_request_addr] <= 1'b1;
      end
      if (decide_info.enabled && decide_info.first) begin
        realign_pending_r[decide_info.addr] <= 1'b0;
        epoch_r[decide_info.addr]           <= !epoch_r[decide_info.addr];
      end else if (decide_realign) begin
        realign_pending_r[decide_info.addr] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    square_info_r[0].first              <= in_info.first;
    square_info_r[0].addr               <= in_info.addr;
    square_info_r[0].index              <= in_info.index;
    square_info_r[0].sat                <= in_info.sat;
    square_info_r[MULT_LATENCY-1].first <= decide_info.first;
    square_info_r[MULT_LATENCY-1].addr  <= decide_info.addr;
    square_info_r[MULT_LATENCY-1].index <= decide_info.index;
    square_info_r[MULT_LATENCY-1].sat   <= decide_info.sat;
    read_realign_r                      <= decide_realign;
    read_hold_r                         <= decide_hold;
    read_epoch_r                        <= decide_epoch;
  end

  // Block length held inside the supported range
  always_comb begin
    block_log2 = i_agc_cfg.block_log2;
    if (block_log2 < BLOCK_LOG2_W'(BLOCK_LOG2_MIN)) begin
      block_log2 = BLOCK_LOG2_W'(BLOCK_LOG2_MIN);
    end else if (block_log2 > BLOCK_LOG2_W'(BLOCK_LOG2_MAX)) begin
      block_log2 = BLOCK_LOG2_W'(BLOCK_LOG2_MAX);
    end
  end

  // ==========================================================================
  // Context read and forwarding match
  // ==========================================================================

  sample_info_t                         read_info;
  sample_info_t                         update_info_r;
  logic             [      POWER_W-1:0] update_power_r;
  logic                                 update_near_r;
  logic                                 update_far_r;
  logic             [ BLOCK_LOG2_W-1:0] update_block_log2_r;
  logic             [BLOCK_COUNT_W-1:0] update_last_count_r;
  logic                                 update_realign_r;
  logic                                 update_hold_r;
  logic                                 update_epoch_r;

  logic                                 write_valid_r;
  logic             [       ADDR_W-1:0] write_addr_r;
  glj_agc_context_t                     write_context_r;
  glj_agc_context_t                     retire_context_r;

  glj_agc_context_t                     ram_context;

  assign read_info = square_info_r[MULT_LATENCY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_info_r.enabled <= 1'b0;
      update_near_r         <= 1'b0;
      update_far_r          <= 1'b0;
    end else begin
      update_info_r.enabled <= read_info.enabled;
      update_near_r <= update_info_r.enabled && (update_info_r.addr == read_info.addr);
      update_far_r <= write_valid_r && (write_addr_r == read_info.addr);
    end
  end

  always_ff @(posedge i_clk) begin
    update_info_r.first <= read_info.first;
    update_realign_r    <= read_realign_r;
    update_hold_r       <= read_hold_r;
    update_epoch_r      <= read_epoch_r;
    update_info_r.addr  <= read_info.addr;
    update_info_r.index <= read_info.index;
    update_info_r.sat   <= read_info.sat;
    update_power_r      <= square_i + square_q;
    update_block_log2_r <= block_log2;
    update_last_count_r <= BLOCK_COUNT_W'((1 << block_log2) - 1);
  end

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(glj_agc_context_t))
  ) u_context_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write_valid_r),
      .i_wr_addr(write_addr_r),
      .i_wr_data(write_context_r),
      .i_wr_mask('1),
      .i_rd_en  (read_info.enabled),
      .i_rd_addr(read_info.addr),
      .o_rd_data(ram_context)
  );

  // ==========================================================================
  // Context update
  // ==========================================================================

  glj_agc_context_t context_now;
  glj_agc_context_t context_sum;
  glj_agc_context_t context_nxt;
  logic             block_end;

  // The two previous samples' contexts are still in the write and retire
  // registers, because the RAM returns old data on the clock of the write.
  always_comb begin
    context_now = ram_context;
    if (update_far_r) begin
      context_now = retire_context_r;
    end
    if (update_near_r) begin
      context_now = write_context_r;
    end
    if (update_info_r.first || update_realign_r) begin
      context_now = '0;
    end

    context_sum.sum = context_now.sum + POWER_SUM_W'(update_power_r);
    context_sum.count = context_now.count + 1'b1;
    context_sum.sat = context_now.sat + SAT_COUNT_W'(update_info_r.sat);

    block_end = !update_hold_r && (context_now.count >= update_last_count_r);
    context_nxt = (block_end || update_hold_r) ? '0 : context_sum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= update_info_r.enabled;
    end
  end

  always_ff @(posedge i_clk) begin
    write_addr_r     <= update_info_r.addr;
    write_context_r  <= context_nxt;
    retire_context_r <= write_context_r;
  end

  // ==========================================================================
  // Block-end events
  // ==========================================================================

  // One event per clock at most: the first sample of a run (clear) or the
  // last sample of a block. Both travel the same pipeline, so a clear never
  // overtakes a block end of the run before it.
  typedef struct packed {
    logic                    clear;
    logic                    attack;
    logic                    epoch;
    logic [CLIP_W-1:0]       clip;
    logic [ADDR_W-1:0]       addr;
    logic [GAIN_INDEX_W-1:0] apply_index;
  } block_event_t;

  logic                    event_valid_r;
  logic                    event_clear_r;
  logic [      ADDR_W-1:0] event_addr_r;
  logic [ POWER_SUM_W-1:0] event_sum_r;
  logic [ SAT_COUNT_W-1:0] event_sat_r;
  logic [GAIN_INDEX_W-1:0] event_index_r;
  logic [BLOCK_LOG2_W-1:0] event_block_log2_r;
  logic                    event_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= update_info_r.enabled && (update_info_r.first || block_end);
    end
  end

  always_ff @(posedge i_clk) begin
    event_clear_r      <= update_info_r.first;
    event_addr_r       <= update_info_r.addr;
    event_sum_r        <= context_sum.sum;
    event_sat_r        <= context_sum.sat;
    event_index_r      <= update_info_r.index;
    event_block_log2_r <= update_block_log2_r;
    event_epoch_r      <= update_epoch_r;
  end

  block_event_t                      event_tag;
  logic                              event_attack;
  logic         [CLIP_PRODUCT_W-1:0] event_clip_product;
  logic         [        CLIP_W-1:0] event_clip;

  assign event_attack = 16'(event_sat_r) > i_agc_cfg.sat_limit;
  assign event_clip_product = (CLIP_PRODUCT_W'(event_sat_r) << CLIP_SHIFT_HIGH) +
      (CLIP_PRODUCT_W'(event_sat_r) << CLIP_SHIFT_LOW);
  assign event_clip = CLIP_W'(event_clip_product >> event_block_log2_r);

  assign event_tag = '{
          clear: event_clear_r,
          attack: event_attack,
          epoch: event_epoch_r,
          clip: event_clip,
          addr: event_addr_r,
          apply_index: event_index_r + GAIN_INDEX_W'(GAIN_LEAD)
      };

  // ==========================================================================
  // Level and error
  // ==========================================================================

  logic                                    level_valid;
  logic signed  [              GAIN_W-1:0] level;
  logic         [$bits(block_event_t)-1:0] level_tag_bits;
  block_event_t                            level_tag;

  glj_agc_level #(
      .TAG_W($bits(block_event_t))
  ) u_level (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (event_valid_r),
      .i_sum       (event_sum_r),
      .i_block_log2(event_block_log2_r),
      .i_tag       (event_tag),
      .o_valid     (level_valid),
      .o_level     (level),
      .o_tag       (level_tag_bits)
  );

  assign level_tag = block_event_t'(level_tag_bits);

  logic signed [       ERROR_W-1:0] error;
  logic        [LOOP_PRODUCT_W-1:0] kp_product;
  logic        [LOOP_PRODUCT_W-1:0] ki_product;

  assign error = ERROR_W'(i_agc_cfg.setpoint) - ERROR_W'(level);

  glj_mult #(
      .A_W(ERROR_W),
      .B_W(COEF_W)
  ) u_kp (
      .i_clk(i_clk),
      .i_a  (error),
      .i_b  (COEF_W'(i_agc_cfg.kp)),
      .o_p  (kp_product)
  );

  glj_mult #(
      .A_W(ERROR_W),
      .B_W(COEF_W)
  ) u_ki (
      .i_clk(i_clk),
      .i_a  (error),
      .i_b  (COEF_W'(i_agc_cfg.ki)),
      .o_p  (ki_product)
  );

  logic         loop_valid_r[MULT_LATENCY];
  block_event_t loop_tag_r  [MULT_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < MULT_LATENCY; stage++) begin
        loop_valid_r[stage] <= 1'b0;
      end
    end else begin
      loop_valid_r[0] <= level_valid;
      for (int stage = 1; stage < MULT_LATENCY; stage++) begin
        loop_valid_r[stage] <= loop_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    loop_tag_r[0] <= level_tag;
    for (int stage = 1; stage < MULT_LATENCY; stage++) begin
      loop_tag_r[stage] <= loop_tag_r[stage-1];
    end
  end

  // Step detection and the attack change, beside the products
  logic signed [ ERROR_W-1:0] error_r;
  logic signed [ ERROR_W-1:0] step_error_r;
  logic signed [ATTACK_W-1:0] attack_error;
  logic signed [ATTACK_W-1:0] attack_limit;
  logic signed [ATTACK_W-1:0] attack_change_r;
  logic                       step_r;

  assign attack_error = ATTACK_W'(error_r) - ATTACK_W'(loop_tag_r[0].clip);
  assign attack_limit = -ATTACK_W'(i_agc_cfg.attack_step);

  always_ff @(posedge i_clk) begin
    error_r         <= error;
    step_error_r    <= error_r;
    attack_change_r <= (attack_error < attack_limit) ? attack_error : attack_limit;
    step_r          <= (error_r > ERROR_W'(STEP_LIMIT)) || (error_r < -ERROR_W'(STEP_LIMIT));
  end

  // ==========================================================================
  // Loop update
  // ==========================================================================

  // The loop state table is written only by the apply stage below. Block
  // ends of one channel are at least 128 samples apart, so a read never meets
  // a write of its row in flight and the table needs no forwarding.
  logic                                        loop_read;
  logic                [           ADDR_W-1:0] loop_read_addr;
  glj_agc_loop_state_t                         loop_state;
  logic                                        loop_write;
  logic                                        loop_write_integrator;
  glj_agc_loop_state_t                         loop_write_state;
  glj_agc_loop_state_t                         loop_write_mask;

  block_event_t                                loop_tag;
  logic signed         [           GAIN_W-1:0] gain_old;
  logic signed         [INTEGRATOR_FULL_W-1:0] integrator_old;
  logic signed         [  INTEGRATOR_FULL_W:0] integrator_sum;
  logic signed         [INTEGRATOR_FULL_W-1:0] integrator_nxt;
  logic                                        integrator_clamp;

  assign loop_read      = loop_valid_r[MULT_LATENCY-2] && !loop_tag_r[MULT_LATENCY-2].clear;
  assign loop_read_addr = loop_tag_r[MULT_LATENCY-2].addr;

  assign loop_tag       = loop_tag_r[MULT_LATENCY-1];
  assign gain_old       = loop_state.gain;
  assign integrator_old = loop_state.integrator;

  always_comb begin
    integrator_sum = (INTEGRATOR_FULL_W + 1)'(integrator_old) +
        (INTEGRATOR_FULL_W + 1)'($signed(ki_product));
    integrator_clamp = 1'b1;
    if (integrator_sum > (INTEGRATOR_FULL_W + 1)'(INTEGRATOR_MAX)) begin
      integrator_nxt = INTEGRATOR_MAX;
    end else if (integrator_sum < (INTEGRATOR_FULL_W + 1)'(INTEGRATOR_MIN)) begin
      integrator_nxt = INTEGRATOR_MIN;
    end else begin
      integrator_nxt   = INTEGRATOR_FULL_W'(integrator_sum);
      integrator_clamp = 1'b0;
    end
  end

  logic                                 apply_valid_r;
  block_event_t                         apply_tag_r;
  logic signed  [       GAIN_SUM_W-1:0] apply_partial_r;
  logic signed  [       GAIN_SUM_W-1:0] apply_attack_r;
  logic signed  [       GAIN_SUM_W-1:0] apply_step_r;
  logic                                 apply_is_step_r;
  logic signed  [INTEGRATOR_FULL_W-1:0] apply_integrator_r;
  logic                                 apply_integrator_clamp_r;
  logic                                 apply_integrator_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_valid_r <= 1'b0;
    end else begin
      apply_valid_r <= loop_valid_r[MULT_LATENCY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    apply_tag_r              <= loop_tag;
    apply_partial_r          <= GAIN_SUM_W'(gain_old) +
        GAIN_SUM_W'($signed(kp_product) >>> KP_SHIFT);
    apply_attack_r           <= GAIN_SUM_W'(gain_old) + GAIN_SUM_W'(attack_change_r);
    apply_step_r             <= GAIN_SUM_W'(gain_old) + GAIN_SUM_W'(step_error_r);
    apply_is_step_r          <= step_r;
    apply_integrator_r       <= integrator_nxt;
    apply_integrator_clamp_r <= integrator_clamp;
    apply_integrator_sat_r   <= loop_state.integrator_sat;
  end

  logic signed [GAIN_SUM_W-1:0] gain_sum;
  logic signed [    GAIN_W-1:0] gain_nxt;

  always_comb begin
    if (apply_tag_r.attack) begin
      gain_sum = apply_attack_r;
    end else if (apply_is_step_r) begin
      gain_sum = apply_step_r;
    end else begin
      gain_sum = apply_partial_r + GAIN_SUM_W'(apply_integrator_r >>> KI_SHIFT);
    end
    if (gain_sum > GAIN_SUM_W'(i_agc_cfg.gain_max)) begin
      gain_nxt = i_agc_cfg.gain_max;
    end else if (gain_sum < GAIN_SUM_W'(i_agc_cfg.gain_min)) begin
      gain_nxt = i_agc_cfg.gain_min;
    end else begin
      gain_nxt = GAIN_W'(gain_sum);
    end
  end

  // Sticky J clamp, set by loop blocks only
  logic loop_block;
  logic loop_clamp;
  logic integrator_sat_nxt;

  assign loop_block         = !apply_tag_r.clear && !apply_tag_r.attack && !apply_is_step_r;
  assign loop_clamp         = loop_block && apply_integrator_clamp_r;
  assign integrator_sat_nxt = !apply_tag_r.clear && (apply_integrator_sat_r || loop_clamp);

  // Loop state write, integrator kept by attack and step blocks
  assign loop_write = apply_valid_r;
  assign loop_write_integrator = apply_tag_r.clear || (!apply_tag_r.attack && !apply_is_step_r);

  always_comb begin
    loop_write_state = '{
        integrator_sat: integrator_sat_nxt,
        integrator: apply_integrator_r,
        gain: gain_nxt
    };
    if (apply_tag_r.clear) begin
      loop_write_state = '0;
    end
  end

  assign loop_write_mask = '{
          integrator_sat: 1'b1,
          integrator: {INTEGRATOR_FULL_W{loop_write_integrator}},
          gain: '1
      };

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(glj_agc_loop_state_t))
  ) u_loop_ram (
      .i_clk    (i_clk),
      .i_wr_en  (loop_write),
      .i_wr_addr(apply_tag_r.addr),
      .i_wr_data(loop_write_state),
      .i_wr_mask(loop_write_mask),
      .i_rd_en  (loop_read),
      .i_rd_addr(loop_read_addr),
      .o_rd_data(loop_state)
  );

  logic sat_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_event_r <= 1'b0;
    end else begin
      sat_event_r <= apply_valid_r && ((!apply_tag_r.clear && apply_tag_r.attack) || loop_clamp);
    end
  end

  glj_gain_wr_t gain_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_wr_r.valid <= 1'b0;
    end else begin
      gain_wr_r.valid <= apply_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    gain_wr_r.ch             <= CH_W'(apply_tag_r.addr);
    gain_wr_r.gain           <= apply_tag_r.clear ? '0 : gain_nxt;
    gain_wr_r.integrator_sat <= integrator_sat_nxt;
  end

  assign o_gain_wr = gain_wr_r;
  assign o_sat_event = sat_event_r;

  assign realign_request = apply_valid_r && !apply_tag_r.clear &&
      (apply_tag_r.attack || apply_is_step_r) && (apply_tag_r.epoch == epoch_r[apply_tag_r.addr]);
  assign realign_request_addr = apply_tag_r.addr;
  assign realign_request_index = apply_tag_r.apply_index;

  // ==========================================================================
  // Gain words
  // ==========================================================================

  glj_agc_words #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_words (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_word_valid      (apply_valid_r && !apply_tag_r.clear),
      .i_clear           (apply_valid_r && apply_tag_r.clear),
      .i_ch              (apply_tag_r.addr),
      .i_gain            (gain_nxt),
      .i_apply_index     (apply_tag_r.apply_index),
      .i_index           (i_index),
      .m_axis_gain_tvalid(m_axis_gain_tvalid),
      .m_axis_gain_tready(m_axis_gain_tready),
      .m_axis_gain_tdata (m_axis_gain_tdata),
      .m_axis_gain_tuser (m_axis_gain_tuser),
      .o_late_count      (o_late_count),
      .o_replaced_count  (o_replaced_count),
      .o_late_event      (o_late_event)
  );

  // Word taken by the channelizer, one clock after the handshake
  glj_gain_taken_t gain_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_taken_r.valid <= 1'b0;
    end else begin
      gain_taken_r.valid <= m_axis_gain_tvalid && m_axis_gain_tready;
    end
  end

  always_ff @(posedge i_clk) begin
    gain_taken_r.ch    <= m_axis_gain_tuser;
    gain_taken_r.index <= m_axis_gain_tdata[GAIN_W+:GAIN_INDEX_W];
  end

  assign o_gain_taken = gain_taken_r;

  logic unused_clip;

  assign unused_clip = ^apply_tag_r.clip;

  logic unused_sideband;

  assign unused_sideband = ^{
          i_head.sb.index[INDEX_W-1:GAIN_INDEX_W],
          i_head.sb.gen,
          i_head.sb.active,
          i_head.sb.start,
          i_head.sb.acq
      };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_gain_taken_after_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gain_taken.valid == $past(
      m_axis_gain_tvalid && m_axis_gain_tready
  ));

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head.valid |-> (32'(i_head.sb.ch) < NUM_CHANNELS));

  a_hold_not_block_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (update_info_r.enabled && update_hold_r) |-> !block_end);

  a_first_not_block_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (update_info_r.enabled && update_info_r.first) |-> !block_end);

  // A loop state read never meets a write of its row in flight
  a_loop_read_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loop_read |->
      !(loop_valid_r[MULT_LATENCY-1] && (loop_tag.addr == loop_read_addr)) &&
      !(loop_write && (apply_tag_r.addr == loop_read_addr)));

  a_loop_clear_writes_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (apply_valid_r && apply_tag_r.clear) |->
      (loop_write && (loop_write_state == '0) && (loop_write_mask == '1)));

  a_integrator_clamp_at_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (apply_valid_r && loop_clamp) |->
      ((apply_integrator_r == INTEGRATOR_MAX) || (apply_integrator_r == INTEGRATOR_MIN)));

  c_integrator_clamp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apply_valid_r && loop_clamp);

  // A realignment request meets a read of its row issued on the same clock
  a_realign_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (realign_request && in_enabled && (realign_request_addr == in_addr)) |=>
      (realign_forward_r && (decide_realign_index == $past(
      realign_request_index
  ))));

  c_realign_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      realign_request && in_enabled && (realign_request_addr == in_addr));

  c_context_near :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) update_info_r.enabled && update_near_r);

  c_context_far :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      update_info_r.enabled && update_far_r && !update_near_r);
`endif

endmodule
