// ============================================================================
// glj_freq.sv
// Segment path, FLL and interval finalisation
// ============================================================================

module glj_freq
  import glj_pkg::*;
  import glj_freq_pkg::*;
#(
    parameter int NUM_CHANNELS = 32,
    parameter bit FLL_EN = 1'b1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  glj_cfg_wr_t                      i_cfg_wr,
    input  glj_loop_cfg_t                    i_loop_cfg,
    input  logic                 [GEN_W-1:0] i_gen           [NUM_CHANNELS],
    input  logic                             i_seg_valid,
    input  glj_seg_result_t                  i_seg,
    input  glj_track_note_t                  i_track_note,
    output glj_disc_t                        o_disc,
    output glj_table_wr_t                    o_fll_wr,
    output glj_lock_t                        o_lock,
    output logic                             o_interval_valid,
    output glj_interval_result_t             o_interval,
    output logic                             o_fifo_overflow
);

  // ==========================================================================
  // Segment FIFO and CORDIC
  // ==========================================================================

  logic               measured_valid;
  glj_freq_measured_t measured;

  glj_freq_input #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_input (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_gen           (i_gen),
      .i_seg_valid     (i_seg_valid),
      .i_seg           (i_seg),
      .o_fifo_overflow (o_fifo_overflow),
      .o_measured_valid(measured_valid),
      .o_measured      (measured)
  );

  // ==========================================================================
  // Per-segment processing
  // ==========================================================================

  logic                             freq_lock_valid;
  logic                  [CH_W-1:0] freq_lock_ch;
  logic                             freq_lock;
  logic                             seg_fll_valid;
  glj_freq_fll_request_t            seg_fll_request;
  logic                             snapshot_valid;
  glj_freq_snapshot_t               snapshot;

  glj_freq_segment #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FLL_EN      (FLL_EN)
  ) u_segment (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_gen            (i_gen),
      .i_cfg_wr         (i_cfg_wr),
      .i_loop_cfg       (i_loop_cfg),
      .i_measured_valid (measured_valid),
      .i_measured       (measured),
      .i_track_note     (i_track_note),
      .i_freq_lock_valid(freq_lock_valid),
      .i_freq_lock_ch   (freq_lock_ch),
      .i_freq_lock      (freq_lock),
      .o_disc           (o_disc),
      .o_lock           (o_lock),
      .o_fll_valid      (seg_fll_valid),
      .o_fll_request    (seg_fll_request),
      .o_snapshot_valid (snapshot_valid),
      .o_snapshot       (snapshot)
  );

  // ==========================================================================
  // Interval finalisation
  // ==========================================================================

  logic                               correction_read;
  logic                  [  CH_W-1:0] correction_ch;
  logic                  [FREQ_W-1:0] correction;
  logic                  [FREQ_W-1:0] correction_prev;
  logic                               interval_fll_valid;
  logic                               interval_fll_ready;
  glj_freq_fll_request_t              interval_fll_request;
  logic                               snapshot_full;

  glj_finalise #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FLL_EN      (FLL_EN)
  ) u_finalise (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_gen            (i_gen),
      .i_cfg_wr         (i_cfg_wr),
      .i_loop_cfg       (i_loop_cfg),
      .i_snapshot_valid (snapshot_valid),
      .i_snapshot       (snapshot),
      .o_snapshot_full  (snapshot_full),
      .o_correction_read(correction_read),
      .o_correction_ch  (correction_ch),
      .i_correction     (correction),
      .i_correction_prev(correction_prev),
      .o_fll_valid      (interval_fll_valid),
      .i_fll_ready      (interval_fll_ready),
      .o_fll_request    (interval_fll_request),
      .o_freq_lock_valid(freq_lock_valid),
      .o_freq_lock_ch   (freq_lock_ch),
      .o_freq_lock      (freq_lock),
      .o_interval_valid (o_interval_valid),
      .o_interval       (o_interval)
  );

  // ==========================================================================
  // FLL
  // ==========================================================================

  if (FLL_EN) begin : g_fll
    glj_fll #(
        .NUM_CHANNELS(NUM_CHANNELS)
    ) u_fll (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_gen             (i_gen),
        .i_loop_cfg        (i_loop_cfg),
        .i_seg_valid       (seg_fll_valid),
        .i_seg_request     (seg_fll_request),
        .i_interval_valid  (interval_fll_valid),
        .o_interval_ready  (interval_fll_ready),
        .i_interval_request(interval_fll_request),
        .i_read_en         (correction_read),
        .i_read_ch         (correction_ch),
        .o_correction      (correction),
        .o_correction_prev (correction_prev),
        .o_fll_wr          (o_fll_wr)
    );
  end else begin : g_no_fll
    assign o_fll_wr           = '0;
    assign correction         = '0;
    assign correction_prev    = '0;
    assign interval_fll_ready = 1'b1;

    logic unused_fll;
    assign unused_fll = ^{seg_fll_valid, seg_fll_request, interval_fll_valid, interval_fll_request,
                          correction_read, correction_ch};
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_snapshot_queue_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snapshot_valid |-> !snapshot_full);

  a_no_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fifo_overflow);
`endif

endmodule
