// ============================================================================
// glj_top.sv
// Gilleleje-PSK top level wiring
// ============================================================================

module glj_top
  import glj_pkg::*;
  import glj_reg_pkg::*;
#(
    parameter int NUM_CHANNELS = 32,
    parameter bit ACQ_EN = 1'b1,
    parameter bit FLL_EN = 1'b1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  s_axis_sample_tvalid,
    output logic                  s_axis_sample_tready,
    input  logic [          31:0] s_axis_sample_tdata,
    input  logic [      CH_W-1:0] s_axis_sample_tuser,
    output logic                  m_axis_gain_tvalid,
    input  logic                  m_axis_gain_tready,
    output logic [          31:0] m_axis_gain_tdata,
    output logic [      CH_W-1:0] m_axis_gain_tuser,
    output logic                  m_axis_rec_tvalid,
    input  logic                  m_axis_rec_tready,
    output logic [     REC_W-1:0] m_axis_rec_tdata,
    output logic                  m_axis_rec_tlast,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [APB_PROT_W-1:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  o_irq
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  glj_head_t                               head;
  glj_start_event_t                        start_event;
  logic                 [     INDEX_W-1:0] index                 [NUM_CHANNELS];
  glj_arm_t                                arm;
  glj_stop_t                               stop;
  logic                 [NUM_CHANNELS-1:0] agc_enable;

  glj_cfg_wr_t                             cfg_wr;
  glj_loop_cfg_t                           loop_cfg;
  glj_agc_cfg_t                            agc_cfg;
  logic                 [       GEN_W-1:0] gen                   [NUM_CHANNELS];

  glj_interp_out_t                         interp;
  glj_nco_out_t                            nco;
  logic                                    seg_valid;
  glj_seg_result_t                         seg;
  logic                                    table_error;
  glj_loop_clamp_t                         loop_clamp;

  glj_disc_t                               disc;
  glj_table_wr_t                           fll_wr;
  glj_table_wr_t                           mode_wr;
  glj_track_note_t                         track_note;
  glj_lock_t                               lock;
  logic                                    interval_valid;
  glj_interval_result_t                    interval;
  logic                                    segment_fifo_overflow;

  logic                                    jump_req_valid;
  logic                                    jump_req_ready;
  glj_jump_req_t                           jump_req;
  logic                                    jump_rsp_valid;
  glj_jump_rsp_t                           jump_rsp;
  logic                                    jump_busy;
  logic                                    ctrl_jump_req_valid;
  logic                                    ctrl_jump_req_ready;
  glj_jump_req_t                           ctrl_jump_req;
  logic                                    ctrl_jump_rsp_valid;
  logic                                    acq_jump_req_valid;
  logic                                    acq_jump_req_ready;
  glj_jump_req_t                           acq_jump_req;
  logic                                    acq_jump_rsp_valid;

  logic                                    acq_cmd_valid;
  logic                                    acq_cmd_ready;
  glj_acq_cmd_t                            acq_cmd;
  logic                                    acq_result_valid;
  glj_acq_result_t                         acq_result;
  logic                                    acq_busy;
  glj_gain_taken_t                         gain_taken;

  glj_gain_wr_t                            gain_wr;
  logic                 [     COUNT_W-1:0] late_count            [NUM_CHANNELS];
  logic                 [     COUNT_W-1:0] replaced_count        [NUM_CHANNELS];
  logic                                    late_event;
  logic                                    sat_event;

  // ==========================================================================
  // Sample pipeline
  // ==========================================================================

  glj_head #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_head (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tready(s_axis_sample_tready),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tuser (s_axis_sample_tuser),
      .i_arm               (arm),
      .i_stop              (stop),
      .i_agc_enable        (agc_enable),
      .o_head              (head),
      .o_start_event       (start_event),
      .o_index             (index)
  );

  glj_interp #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FLL_EN      (FLL_EN)
  ) u_interp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_head       (head),
      .i_cfg_wr     (cfg_wr),
      .i_loop_cfg   (loop_cfg),
      .i_disc       (disc),
      .i_fll_wr     (fll_wr),
      .i_mode_wr    (mode_wr),
      .o_interp     (interp),
      .o_loop_clamp (loop_clamp),
      .o_table_error(table_error)
  );

  glj_nco #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_nco (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cfg_wr(cfg_wr),
      .i_interp(interp),
      .o_nco   (nco)
  );

  glj_track #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_track (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg_wr   (cfg_wr),
      .i_nco      (nco),
      .o_seg_valid(seg_valid),
      .o_seg      (seg)
  );

  glj_agc #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_agc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_head            (head),
      .i_agc_cfg         (agc_cfg),
      .i_index           (index),
      .m_axis_gain_tvalid(m_axis_gain_tvalid),
      .m_axis_gain_tready(m_axis_gain_tready),
      .m_axis_gain_tdata (m_axis_gain_tdata),
      .m_axis_gain_tuser (m_axis_gain_tuser),
      .o_gain_wr         (gain_wr),
      .o_late_count      (late_count),
      .o_replaced_count  (replaced_count),
      .o_late_event      (late_event),
      .o_sat_event       (sat_event),
      .o_gain_taken      (gain_taken)
  );

  // ==========================================================================
  // Segment path
  // ==========================================================================

  glj_freq #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FLL_EN      (FLL_EN)
  ) u_freq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg_wr        (cfg_wr),
      .i_loop_cfg      (loop_cfg),
      .i_gen           (gen),
      .i_seg_valid     (seg_valid),
      .i_seg           (seg),
      .i_track_note    (track_note),
      .o_disc          (disc),
      .o_fll_wr        (fll_wr),
      .o_lock          (lock),
      .o_interval_valid(interval_valid),
      .o_interval      (interval),
      .o_fifo_overflow (segment_fifo_overflow)
  );

  // ==========================================================================
  // Acquisition
  // ==========================================================================

  if (ACQ_EN) begin : g_acq
    glj_acq #(
        .NUM_CHANNELS(NUM_CHANNELS)
    ) u_acq (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_tap           (nco),
        .i_cmd_valid     (acq_cmd_valid),
        .o_cmd_ready     (acq_cmd_ready),
        .i_cmd           (acq_cmd),
        .i_stop          (stop),
        .i_gain_taken    (gain_taken),
        .o_jump_req_valid(acq_jump_req_valid),
        .i_jump_req_ready(acq_jump_req_ready),
        .o_jump_req      (acq_jump_req),
        .i_jump_rsp_valid(acq_jump_rsp_valid),
        .i_jump_rsp      (jump_rsp),
        .o_result_valid  (acq_result_valid),
        .o_result        (acq_result),
        .o_busy          (acq_busy)
    );
  end else begin : g_no_acq
    assign acq_cmd_ready      = 1'b0;
    assign acq_jump_req_valid = 1'b0;
    assign acq_jump_req       = '0;
    assign acq_result_valid   = 1'b0;
    assign acq_result         = '0;
    assign acq_busy           = 1'b0;

    logic unused_acq;
    assign unused_acq = ^{acq_jump_req_ready, acq_jump_rsp_valid, acq_cmd_valid, acq_cmd, gain_taken};
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  glj_jump_arb u_jump_arb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_acq_req_valid (acq_jump_req_valid),
      .o_acq_req_ready (acq_jump_req_ready),
      .i_acq_req       (acq_jump_req),
      .o_acq_rsp_valid (acq_jump_rsp_valid),
      .i_ctrl_req_valid(ctrl_jump_req_valid),
      .o_ctrl_req_ready(ctrl_jump_req_ready),
      .i_ctrl_req      (ctrl_jump_req),
      .o_ctrl_rsp_valid(ctrl_jump_rsp_valid),
      .o_jump_req_valid(jump_req_valid),
      .i_jump_req_ready(jump_req_ready),
      .o_jump_req      (jump_req),
      .i_jump_rsp_valid(jump_rsp_valid)
  );

  glj_jump u_jump (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req_valid(jump_req_valid),
      .o_req_ready(jump_req_ready),
      .i_req      (jump_req),
      .o_rsp_valid(jump_rsp_valid),
      .o_rsp      (jump_rsp),
      .o_busy     (jump_busy)
  );

  glj_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ACQ_EN      (ACQ_EN),
      .FLL_EN      (FLL_EN)
  ) u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .o_irq             (o_irq),
      .o_cfg_wr          (cfg_wr),
      .o_loop_cfg        (loop_cfg),
      .o_agc_cfg         (agc_cfg),
      .o_agc_enable      (agc_enable),
      .o_arm             (arm),
      .o_stop            (stop),
      .i_start_event     (start_event),
      .o_jump_req_valid  (ctrl_jump_req_valid),
      .i_jump_req_ready  (ctrl_jump_req_ready),
      .o_jump_req        (ctrl_jump_req),
      .i_jump_rsp_valid  (ctrl_jump_rsp_valid),
      .i_jump_rsp        (jump_rsp),
      .o_acq_cmd_valid   (acq_cmd_valid),
      .i_acq_cmd_ready   (acq_cmd_ready),
      .o_acq_cmd         (acq_cmd),
      .i_acq_result_valid(acq_result_valid),
      .i_acq_result      (acq_result),
      .o_mode_wr         (mode_wr),
      .o_track_note      (track_note),
      .i_lock            (lock),
      .i_loop_clamp      (loop_clamp),
      .i_interval_valid  (interval_valid),
      .i_interval        (interval),
      .i_index           (index),
      .i_gain_wr         (gain_wr),
      .i_late_count      (late_count),
      .i_replaced_count  (replaced_count),
      .i_late_event      (late_event),
      .i_sat_event       (sat_event),
      .i_table_error     (table_error),
      .o_gen             (gen),
      .m_axis_rec_tvalid (m_axis_rec_tvalid),
      .m_axis_rec_tready (m_axis_rec_tready),
      .m_axis_rec_tdata  (m_axis_rec_tdata),
      .m_axis_rec_tlast  (m_axis_rec_tlast)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic unused_busy;
  assign unused_busy = ^{jump_busy, acq_busy};

  a_segment_fifo_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !segment_fifo_overflow)
  else $error("segment FIFO overflow");

  // The acquisition timeout counts port clocks at the capture tap, so every
  // sample must leave glj_nco exactly ACQ_TAP_DELAY clocks after its transfer
  localparam int TAP_DELAY = glj_acq_pkg::ACQ_TAP_DELAY;

  logic            port_valid_d[TAP_DELAY];
  logic [CH_W-1:0] port_ch_d   [TAP_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < TAP_DELAY; stage++) begin
        port_valid_d[stage] <= 1'b0;
      end
    end else begin
      port_valid_d[0] <= s_axis_sample_tvalid && s_axis_sample_tready &&
          (32'(s_axis_sample_tuser) < NUM_CHANNELS);
      for (int stage = 1; stage < TAP_DELAY; stage++) begin
        port_valid_d[stage] <= port_valid_d[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    port_ch_d[0] <= s_axis_sample_tuser;
    for (int stage = 1; stage < TAP_DELAY; stage++) begin
      port_ch_d[stage] <= port_ch_d[stage-1];
    end
  end

  a_tap_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (nco.valid == port_valid_d[TAP_DELAY-1]) &&
      (!nco.valid || (nco.sb.ch == port_ch_d[TAP_DELAY-1])))
  else $error("sample at the capture tap not %0d clocks after its transfer", TAP_DELAY);
`endif

endmodule
