// ============================================================================
// glj_finalise.sv
// Interval frequency, code phase and track FLL request
// ============================================================================

module glj_finalise
  import glj_pkg::*;
  import glj_freq_pkg::*;
#(
    parameter int NUM_CHANNELS = 32,
    parameter bit FLL_EN = 1'b1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                  [ GEN_W-1:0] i_gen            [NUM_CHANNELS],
    input  glj_cfg_wr_t                        i_cfg_wr,
    input  glj_loop_cfg_t                      i_loop_cfg,
    input  logic                               i_snapshot_valid,
    input  glj_freq_snapshot_t                 i_snapshot,
    output logic                               o_snapshot_full,
    output logic                               o_correction_read,
    output logic                  [  CH_W-1:0] o_correction_ch,
    input  logic                  [FREQ_W-1:0] i_correction,
    input  logic                  [FREQ_W-1:0] i_correction_prev,
    output logic                               o_fll_valid,
    input  logic                               i_fll_ready,
    output glj_freq_fll_request_t              o_fll_request,
    output logic                               o_freq_lock_valid,
    output logic                  [  CH_W-1:0] o_freq_lock_ch,
    output logic                               o_freq_lock,
    output logic                               o_interval_valid,
    output glj_interval_result_t               o_interval
);

  localparam int CH_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int QUEUE_DEPTH = 32;
  localparam int ENTRY_W = $bits(glj_fin_entry_t);
  localparam int SLOPE_W = $bits(glj_fin_slope_t);

  // Snapshot to result and to the FLL request, in clocks
  localparam int RECORD_BUDGET = 320;
  localparam int SLOPE_BUDGET = 19;

  // ==========================================================================
  // Slope lane
  // ==========================================================================

  logic                           slope_write;
  logic           [     CH_W-1:0] slope_write_ch;
  glj_fin_slope_t                 slope_write_data;
  glj_fin_tag_t                   slope_write_tag;

  glj_fin_slope #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FLL_EN      (FLL_EN)
  ) u_slope (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_gen            (i_gen),
      .i_cfg_wr         (i_cfg_wr),
      .i_loop_cfg       (i_loop_cfg),
      .i_snapshot_valid (i_snapshot_valid),
      .i_snapshot       (i_snapshot),
      .o_correction_read(o_correction_read),
      .o_correction_ch  (o_correction_ch),
      .i_correction     (i_correction),
      .i_correction_prev(i_correction_prev),
      .o_fll_valid      (o_fll_valid),
      .i_fll_ready      (i_fll_ready),
      .o_fll_request    (o_fll_request),
      .o_freq_lock_valid(o_freq_lock_valid),
      .o_freq_lock_ch   (o_freq_lock_ch),
      .o_freq_lock      (o_freq_lock),
      .o_slope_write    (slope_write),
      .o_slope_ch       (slope_write_ch),
      .o_slope          (slope_write_data),
      .o_slope_tag      (slope_write_tag)
  );

  // ==========================================================================
  // Slope table
  // ==========================================================================

  // A row is written 17 clocks after its snapshot and read by the
  // record lane at least 32 clocks after it. The channel's next snapshot
  // comes at least one segment later, after the read.
  logic                           slope_read;
  logic           [     CH_W-1:0] slope_read_ch;
  logic           [  SLOPE_W-1:0] slope_read_bits;

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(SLOPE_W)
  ) u_slope_ram (
      .i_clk    (i_clk),
      .i_wr_en  (slope_write),
      .i_wr_addr(CH_ADDR_W'(slope_write_ch)),
      .i_wr_data(slope_write_data),
      .i_wr_mask('1),
      .i_rd_en  (slope_read),
      .i_rd_addr(CH_ADDR_W'(slope_read_ch)),
      .o_rd_data(slope_read_bits)
  );

  // ==========================================================================
  // Snapshot queue
  // ==========================================================================

  glj_fin_entry_t                                  entry_in;
  logic           [                 ENTRY_W-1:0] entry_head_bits;
  logic                                          queue_empty;
  logic                                          queue_pop;
  logic           [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  assign entry_in.ch            = i_snapshot.ch;
  assign entry_in.gen           = i_snapshot.gen;
  assign entry_in.interval_unit = i_snapshot.interval_unit;
  assign entry_in.segments      = i_snapshot.segments;
  assign entry_in.sum_cross     = i_snapshot.sum_cross;
  assign entry_in.sum_power     = i_snapshot.sum_power;
  assign entry_in.sum_dt        = i_snapshot.sum_dt;
  assign entry_in.t_first       = i_snapshot.t_first;
  assign entry_in.t_mid         = i_snapshot.t_mid;
  assign entry_in.c_mid         = i_snapshot.c_mid;
  assign entry_in.sum_mag       = i_snapshot.sum_mag;
  assign entry_in.sat           = i_snapshot.sat;
  assign entry_in.code_lock     = i_snapshot.code_lock;

  glj_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_snapshot_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_snapshot_valid),
      .i_push_data(entry_in),
      .o_full     (o_snapshot_full),
      .i_pop      (queue_pop),
      .o_pop_data (entry_head_bits),
      .o_empty    (queue_empty),
      .o_count    (queue_count)
  );

  // ==========================================================================
  // Record lane
  // ==========================================================================

  logic record_retire;

  glj_fin_record #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_record (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_gen           (i_gen),
      .i_loop_cfg      (i_loop_cfg),
      .i_entry_valid   (!queue_empty),
      .i_entry         (glj_fin_entry_t'(entry_head_bits)),
      .o_entry_pop     (queue_pop),
      .o_slope_read    (slope_read),
      .o_slope_ch      (slope_read_ch),
      .i_slope         (glj_fin_slope_t'(slope_read_bits)),
      .o_retire        (record_retire),
      .o_interval_valid(o_interval_valid),
      .o_interval      (o_interval)
  );

  logic unused_fields;
  assign unused_fields = ^{i_snapshot.sum_phi, i_snapshot.sum_jphi, i_snapshot.first_interval,
                           queue_count, slope_write_tag.ch, slope_write_tag.segments,
                           slope_write_tag.first_interval};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_snapshot_queue_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snapshot_valid |-> !o_snapshot_full);

  // Budgets: every snapshot gives its result within RECORD_BUDGET clocks and
  // its FLL request within SLOPE_BUDGET, and the slope row read by the
  // record lane is the one of its own interval
  longint          cycle_r;
  longint          pushed_q              [$];
  longint          accepted_cycle        [NUM_CHANNELS];
  logic   [GEN_W-1:0] row_gen            [NUM_CHANNELS];
  logic   [UNIT_W-1:0] row_unit          [NUM_CHANNELS];
  longint          slope_issue_q         [$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
      pushed_q.delete();
      slope_issue_q.delete();
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        accepted_cycle[ch] <= -1000;
      end
    end else begin
      cycle_r <= cycle_r + 1;

      if (i_snapshot_valid) begin
        pushed_q.push_back(cycle_r);
        slope_issue_q.push_back(cycle_r);
      end

      if (record_retire) begin
        a_record_budget :
        assert (pushed_q.size() != 0 && cycle_r - pushed_q[0] <= longint'(RECORD_BUDGET))
        else $error("interval result %0d clocks after its snapshot, budget %0d",
                    cycle_r - pushed_q[0], RECORD_BUDGET);
        void'(pushed_q.pop_front());
      end

      if (slope_write) begin
        a_slope_budget :
        assert (slope_issue_q.size() != 0 && cycle_r - slope_issue_q[0] <= longint'(SLOPE_BUDGET))
        else $error("slope of channel %0d %0d clocks after its snapshot, budget %0d",
                    slope_write_ch, cycle_r - slope_issue_q[0], SLOPE_BUDGET);
        void'(slope_issue_q.pop_front());
        row_gen[CH_ADDR_W'(slope_write_ch)]  <= slope_write_tag.gen;
        row_unit[CH_ADDR_W'(slope_write_ch)] <= slope_write_tag.interval_unit;
      end

      if (slope_read) begin
        a_slope_row_own :
        assert (row_gen[CH_ADDR_W'(slope_read_ch)] == u_record.value_front.id.gen &&
                row_unit[CH_ADDR_W'(slope_read_ch)] == u_record.value_front.id.interval_unit)
        else $error("slope row of channel %0d is not the one of interval %0d", slope_read_ch,
                    u_record.value_front.id.interval_unit);
      end

      if (o_fll_valid && i_fll_ready) begin
        accepted_cycle[CH_ADDR_W'(o_fll_request.ch)] <= cycle_r;
      end

      // The FLL filter writes its row five clocks after it accepts a request
      if (o_correction_read) begin
        a_correction_settled :
        assert (cycle_r - accepted_cycle[CH_ADDR_W'(o_correction_ch)] >= 5)
        else $error("correction of channel %0d read %0d clocks after its update", o_correction_ch,
                    cycle_r - accepted_cycle[CH_ADDR_W'(o_correction_ch)]);
      end
    end
  end
`endif

endmodule
