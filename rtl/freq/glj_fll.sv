// ============================================================================
// glj_fll.sv
// FLL filter state and correction table writes
// ============================================================================

module glj_fll
  import glj_pkg::*;
  import glj_freq_pkg::*;
#(
    parameter int NUM_CHANNELS = 32
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                  [ GEN_W-1:0] i_gen             [NUM_CHANNELS],
    input  glj_loop_cfg_t                      i_loop_cfg,
    input  logic                               i_seg_valid,
    input  glj_freq_fll_request_t              i_seg_request,
    input  logic                               i_interval_valid,
    output logic                               o_interval_ready,
    input  glj_freq_fll_request_t              i_interval_request,
    input  logic                               i_read_en,
    input  logic                  [  CH_W-1:0] i_read_ch,
    output logic                  [FREQ_W-1:0] o_correction,
    output logic                  [FREQ_W-1:0] o_correction_prev,
    output glj_table_wr_t                      o_fll_wr
);

  localparam int CH_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int GAIN_OP_W = FLL_GAIN_W + 1;
  localparam int PROD_W = FLL_ERR_W + GAIN_OP_W;
  localparam int KI_TERM_W = PROD_W - FLL_KI_SHIFT;
  localparam int KP_TERM_W = PROD_W - FLL_KP_SHIFT;
  localparam int SUM_W_WIDE = FREQ_W + 2;
  localparam int STAGES = 5;
  localparam logic signed [SUM_W_WIDE-1:0] CORRECTION_MAX = SUM_W_WIDE'({
    1'b0, {(FREQ_W - 1) {1'b1}}
  });
  localparam logic signed [SUM_W_WIDE-1:0] CORRECTION_MIN = -CORRECTION_MAX - 1'b1;

  function automatic logic [FREQ_W-1:0] saturate(logic signed [SUM_W_WIDE-1:0] value);
    if (value > CORRECTION_MAX) begin
      return FREQ_W'(CORRECTION_MAX);
    end else if (value < CORRECTION_MIN) begin
      return FREQ_W'(CORRECTION_MIN);
    end
    return FREQ_W'(value);
  endfunction

  function automatic logic saturates(logic signed [SUM_W_WIDE-1:0] value);
    return (value > CORRECTION_MAX) || (value < CORRECTION_MIN);
  endfunction

  // ==========================================================================
  // Request choice
  // ==========================================================================

  // Segment requests come at most once per segment slot and always win. An
  // interval request waits, because it has a whole interval to land.
  glj_freq_fll_request_t request;
  logic                  request_valid;
  logic                  request_live;

  assign o_interval_ready = !i_seg_valid;
  assign request = i_seg_valid ? i_seg_request : i_interval_request;
  assign request_valid = i_seg_valid || i_interval_valid;
  assign request_live = request_valid && (request.gen == i_gen[CH_ADDR_W'(request.ch)]);

  logic                  [    STAGES-1:0] valid_r;
  glj_freq_fll_request_t                  request_r[STAGES];
  logic                  [FLL_GAIN_W-1:0] kp_r;
  logic                  [FLL_GAIN_W-1:0] ki_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], request_live};
    end
  end

  always_ff @(posedge i_clk) begin
    request_r[0] <= request;
    for (int stage = 1; stage < STAGES; stage++) begin
      request_r[stage] <= request_r[stage-1];
    end
    if (request.kind == UNIT_INTERVAL) begin
      kp_r <= i_loop_cfg.fll_kp_track;
      ki_r <= i_loop_cfg.fll_ki_track;
    end else begin
      kp_r <= i_loop_cfg.fll_kp_pullin;
      ki_r <= i_loop_cfg.fll_ki_pullin;
    end
  end

  // ==========================================================================
  // Gain products
  // ==========================================================================

  logic [PROD_W-1:0] kp_prod;
  logic [PROD_W-1:0] ki_prod;

  glj_mult #(
      .A_W   (FLL_ERR_W),
      .B_W   (GAIN_OP_W),
      .SIGNED(1'b1)
  ) u_kp_mult (
      .i_clk(i_clk),
      .i_a  (request_r[0].err),
      .i_b  ({1'b0, kp_r}),
      .o_p  (kp_prod)
  );

  glj_mult #(
      .A_W   (FLL_ERR_W),
      .B_W   (GAIN_OP_W),
      .SIGNED(1'b1)
  ) u_ki_mult (
      .i_clk(i_clk),
      .i_a  (request_r[0].err),
      .i_b  ({1'b0, ki_r}),
      .o_p  (ki_prod)
  );

  // ==========================================================================
  // Filter state table
  // ==========================================================================

  localparam int STATE_W = $bits(glj_freq_fll_state_t);
  localparam int FORCE_W = $bits(glj_freq_fll_force_t);

  logic                                state_write;
  logic                [CH_ADDR_W-1:0] state_write_addr;
  glj_freq_fll_state_t                 state_write_data;
  logic                [  STATE_W-1:0] state_read_bits;
  glj_freq_fll_state_t                 state_read_r;

  // The read goes out on stage 0 and is registered on stage 1, so the adders
  // of stage 2 start from a flop rather than from the macro output.
  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk    (i_clk),
      .i_wr_en  (state_write),
      .i_wr_addr(state_write_addr),
      .i_wr_data(state_write_data),
      .i_wr_mask('1),
      .i_rd_en  (valid_r[0]),
      .i_rd_addr(CH_ADDR_W'(request_r[0].ch)),
      .o_rd_data(state_read_bits)
  );

  always_ff @(posedge i_clk) begin
    state_read_r <= glj_freq_fll_state_t'(state_read_bits);
  end

  // ==========================================================================
  // Drift and correction update
  // ==========================================================================

  logic signed [ KI_TERM_W-1:0] ki_term;
  logic signed [ KP_TERM_W-1:0] kp_term_r;
  logic signed [    FREQ_W-1:0] drift_old;
  logic signed [    FREQ_W-1:0] drift_new_r;
  logic signed [    FREQ_W-1:0] drift_new_hold_r;
  logic signed [SUM_W_WIDE-1:0] drift_sum;
  logic                         drift_sat_r;
  logic                         drift_sat_hold_r;
  logic signed [    FREQ_W-1:0] correction_old_r;
  logic signed [    FREQ_W-1:0] correction_old_hold_r;
  logic signed [SUM_W_WIDE-1:0] correction_partial_r;
  logic signed [SUM_W_WIDE-1:0] correction_sum;
  logic        [    FREQ_W-1:0] correction_new;
  logic                         update_sat;

  assign ki_term   = KI_TERM_W'($signed(ki_prod) >>> FLL_KI_SHIFT);
  assign drift_old = request_r[2].clear ? '0 : state_read_r.drift;
  assign drift_sum = SUM_W_WIDE'(drift_old) + SUM_W_WIDE'(ki_term);

  always_ff @(posedge i_clk) begin
    drift_new_r      <= saturate(drift_sum);
    drift_sat_r      <= saturates(drift_sum);
    kp_term_r        <= KP_TERM_W'($signed(kp_prod) >>> FLL_KP_SHIFT);
    correction_old_r <= request_r[2].clear ? '0 : state_read_r.correction;
  end

  always_ff @(posedge i_clk) begin
    correction_partial_r  <= SUM_W_WIDE'(correction_old_r) + SUM_W_WIDE'(kp_term_r);
    drift_new_hold_r      <= drift_new_r;
    drift_sat_hold_r      <= drift_sat_r;
    correction_old_hold_r <= correction_old_r;
  end

  assign correction_sum = correction_partial_r + SUM_W_WIDE'(drift_new_hold_r);
  assign correction_new = saturate(correction_sum);
  assign update_sat     = drift_sat_hold_r || saturates(correction_sum);

  assign state_write = valid_r[STAGES-1];
  assign state_write_addr = CH_ADDR_W'(request_r[STAGES-1].ch);
  assign state_write_data.correction = correction_new;
  assign state_write_data.drift = drift_new_hold_r;

  // ==========================================================================
  // Correction table of the finaliser
  // ==========================================================================

  glj_freq_fll_force_t               force_write_data;
  logic                [FORCE_W-1:0] force_read_bits;
  glj_freq_fll_force_t               force_read;
  logic                              force_hit_r;
  glj_freq_fll_force_t               force_forward_r;

  assign force_write_data.correction      = correction_new;
  assign force_write_data.correction_prev = correction_old_hold_r;

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(FORCE_W)
  ) u_force_ram (
      .i_clk    (i_clk),
      .i_wr_en  (state_write),
      .i_wr_addr(state_write_addr),
      .i_wr_data(force_write_data),
      .i_wr_mask('1),
      .i_rd_en  (i_read_en),
      .i_rd_addr(CH_ADDR_W'(i_read_ch)),
      .o_rd_data(force_read_bits)
  );

  // A write on the clock of the read is not in the returned row, so it is
  // kept and replaces the row on the next clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_hit_r <= 1'b0;
    end else if (i_read_en) begin
      force_hit_r <= state_write && (state_write_addr == CH_ADDR_W'(i_read_ch));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_en) begin
      force_forward_r <= force_write_data;
    end
  end

  assign force_read        = force_hit_r ? force_forward_r : glj_freq_fll_force_t'(force_read_bits);
  assign o_correction      = force_read.correction;
  assign o_correction_prev = force_read.correction_prev;

  // ==========================================================================
  // Table write
  // ==========================================================================

  logic                        write_valid_r;
  logic             [CH_W-1:0] write_ch_r;
  glj_table_entry_t            write_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= valid_r[STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    write_ch_r          <= request_r[STAGES-1].ch;
    write_entry_r.gen   <= request_r[STAGES-1].gen;
    write_entry_r.kind  <= request_r[STAGES-1].kind;
    write_entry_r.unit  <= request_r[STAGES-1].unit;
    write_entry_r.sat   <= update_sat;
    write_entry_r.value <= correction_new;
  end

  assign o_fll_wr.valid = write_valid_r;
  assign o_fll_wr.ch    = write_ch_r;
  assign o_fll_wr.entry = write_entry_r;

  logic unused_cfg;
  assign unused_cfg = ^{i_loop_cfg.interval_n, i_loop_cfg.dll_kp, i_loop_cfg.dll_ki,
                        i_loop_cfg.disc_gain, i_loop_cfg.lock_threshold, i_loop_cfg.lock_max,
                        i_loop_cfg.freq_lock_threshold};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A channel has at most one update in flight
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_one_in_flight
    a_one_per_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (request_live && valid_r[stage]) |-> (request_r[stage].ch != request.ch));
  end

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_valid |-> (32'(request.ch) < NUM_CHANNELS));

  // A row is read on stage 0 and written on stage 4, so no request may meet
  // a request of its own channel in stages 1 to 4
  for (genvar stage = 1; stage < STAGES; stage++) begin : g_state_row
    a_state_read_after_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (valid_r[0] && valid_r[stage]) |-> (request_r[stage].ch != request_r[0].ch));
  end

  a_read_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_en |-> (32'(i_read_ch) < NUM_CHANNELS));

  c_force_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_en && state_write && (state_write_addr == CH_ADDR_W'(i_read_ch)));
`endif

endmodule
