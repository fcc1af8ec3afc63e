// ============================================================================
// glj_freq_input.sv
// Segment FIFO, stale drop and CORDIC issue
// ============================================================================

module glj_freq_input
  import glj_pkg::*;
  import glj_freq_pkg::*;
#(
    parameter int NUM_CHANNELS = 32
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic               [GEN_W-1:0] i_gen           [NUM_CHANNELS],
    input  logic                           i_seg_valid,
    input  glj_seg_result_t                i_seg,
    output logic                           o_fifo_overflow,
    output logic                           o_measured_valid,
    output glj_freq_measured_t             o_measured
);

  localparam int CH_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int SEG_FIFO_DEPTH = 32;
  // A segment's fields wait about 26 clocks for its late vector, so at most
  // nine segments are in flight at one issue every three clocks
  localparam int META_FIFO_DEPTH = 12;
  localparam int META_W = $bits(glj_freq_meta_t);
  localparam int VEC_W = $bits(glj_freq_vec_e);
  localparam int DIFF_W = ACC_W + 1;

  // ==========================================================================
  // Segment FIFO
  // ==========================================================================

  logic                                           seg_full;
  logic                                           seg_empty;
  logic                                           seg_push;
  logic                                           seg_pop;
  logic            [            SEG_RESULT_W-1:0] seg_head_bits;
  glj_seg_result_t                                seg_head;
  logic                                           overflow_r;
  logic            [$clog2(SEG_FIFO_DEPTH+1)-1:0] seg_count;

  assign seg_push = i_seg_valid && !seg_full;

  glj_fifo #(
      .WIDTH(SEG_RESULT_W),
      .DEPTH(SEG_FIFO_DEPTH)
  ) u_seg_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (seg_push),
      .i_push_data(i_seg),
      .o_full     (seg_full),
      .i_pop      (seg_pop),
      .o_pop_data (seg_head_bits),
      .o_empty    (seg_empty),
      .o_count    (seg_count)
  );

  assign seg_head = glj_seg_result_t'(seg_head_bits);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
    end else begin
      overflow_r <= i_seg_valid && seg_full;
    end
  end

  assign o_fifo_overflow = overflow_r;

  // ==========================================================================
  // Issue
  // ==========================================================================

  // A live segment issues prompt, early and late on three clocks. A stale
  // one is popped and dropped in one clock.
  glj_freq_vec_e                phase_r;
  logic                         head_live;
  logic                         issue_prompt;
  glj_seg_result_t              issued_r;
  logic signed     [DIFF_W-1:0] diff_i_r;
  logic signed     [DIFF_W-1:0] diff_q_r;

  assign head_live = !seg_empty && (seg_head.gen == i_gen[CH_ADDR_W'(seg_head.ch)]);
  assign seg_pop = !seg_empty && (phase_r == VEC_PROMPT);
  assign issue_prompt = seg_pop && head_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= VEC_PROMPT;
    end else begin
      case (phase_r)
        VEC_PROMPT: phase_r <= issue_prompt ? VEC_EARLY : VEC_PROMPT;
        VEC_EARLY:  phase_r <= VEC_LATE;
        default:    phase_r <= VEC_PROMPT;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_prompt) begin
      issued_r <= seg_head;
      diff_i_r <= DIFF_W'(seg_head.late.i) - DIFF_W'(seg_head.early.i);
      diff_q_r <= DIFF_W'(seg_head.late.q) - DIFF_W'(seg_head.early.q);
    end
  end

  logic                      cordic_in_valid;
  logic signed   [ACC_W-1:0] cordic_in_x;
  logic signed   [ACC_W-1:0] cordic_in_y;
  glj_freq_vec_e             cordic_in_tag;

  always_comb begin
    cordic_in_valid = 1'b1;
    cordic_in_tag   = phase_r;
    case (phase_r)
      VEC_EARLY: begin
        cordic_in_x = issued_r.early.i;
        cordic_in_y = issued_r.early.q;
      end
      VEC_LATE: begin
        cordic_in_x = issued_r.late.i;
        cordic_in_y = issued_r.late.q;
      end
      default: begin
        cordic_in_valid = issue_prompt;
        cordic_in_x     = seg_head.prompt.i;
        cordic_in_y     = seg_head.prompt.q;
      end
    endcase
  end

  // ==========================================================================
  // Timing residual operands
  // ==========================================================================

  glj_freq_meta_t meta_in;

  always_comb begin
    meta_in.ch              = issued_r.ch;
    meta_in.gen             = issued_r.gen;
    meta_in.loop_mode       = issued_r.loop_mode;
    meta_in.seg_unit        = issued_r.seg_unit;
    meta_in.interval_unit   = issued_r.interval_unit;
    meta_in.seg_in_interval = issued_r.seg_in_interval;
    meta_in.interval_last   = issued_r.interval_last;
    meta_in.last_index      = issued_r.last_index;
    meta_in.mid_time        = issued_r.mid_time;
    meta_in.mid_chip        = issued_r.mid_chip;
    meta_in.sat             = issued_r.sat;
    meta_in.prompt_i        = RHO_OP_W'(issued_r.prompt.i);
    meta_in.prompt_q        = RHO_OP_W'(issued_r.prompt.q);
    meta_in.diff_i          = diff_i_r;
    meta_in.diff_q          = diff_q_r;
  end

  // ==========================================================================
  // CORDIC
  // ==========================================================================

  logic               cordic_out_valid;
  logic [  VEC_W-1:0] cordic_out_tag;
  logic [ANGLE_W-1:0] cordic_angle;
  logic [  MAG_W-1:0] cordic_mag;

  glj_cordic #(
      .IN_W (ACC_W),
      .TAG_W(VEC_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cordic_in_valid),
      .i_x    (cordic_in_x),
      .i_y    (cordic_in_y),
      .i_tag  (cordic_in_tag),
      .o_valid(cordic_out_valid),
      .o_tag  (cordic_out_tag),
      .o_angle(cordic_angle),
      .o_mag  (cordic_mag)
  );

  // ==========================================================================
  // Segment fields across the CORDIC
  // ==========================================================================

  logic                                 meta_push;
  logic                                 meta_pop;
  logic                                 meta_full;
  logic                                 meta_empty;
  logic [                   META_W-1:0] meta_head_bits;
  logic [$clog2(META_FIFO_DEPTH+1)-1:0] meta_count;

  assign meta_push = (phase_r == VEC_EARLY);
  assign meta_pop  = cordic_out_valid && (glj_freq_vec_e'(cordic_out_tag) == VEC_LATE);

  glj_fifo #(
      .WIDTH(META_W),
      .DEPTH(META_FIFO_DEPTH)
  ) u_meta_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (meta_push),
      .i_push_data(meta_in),
      .o_full     (meta_full),
      .i_pop      (meta_pop),
      .o_pop_data (meta_head_bits),
      .o_empty    (meta_empty),
      .o_count    (meta_count)
  );

  // ==========================================================================
  // Result capture
  // ==========================================================================

  logic               [ANGLE_W-1:0] angle_r;
  logic               [  MAG_W-1:0] mag_prompt_r;
  logic               [  MAG_W-1:0] mag_early_r;
  logic                             measured_valid_r;
  glj_freq_measured_t               measured_r;

  always_ff @(posedge i_clk) begin
    if (cordic_out_valid) begin
      case (glj_freq_vec_e'(cordic_out_tag))
        VEC_PROMPT: begin
          angle_r      <= cordic_angle;
          mag_prompt_r <= cordic_mag;
        end
        VEC_EARLY: mag_early_r <= cordic_mag;
        default:   ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      measured_valid_r <= 1'b0;
    end else begin
      measured_valid_r <= meta_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (meta_pop) begin
      measured_r.meta       <= glj_freq_meta_t'(meta_head_bits);
      measured_r.angle      <= angle_r;
      measured_r.mag_prompt <= mag_prompt_r;
      measured_r.mag_early  <= mag_early_r;
      measured_r.mag_late   <= cordic_mag;
    end
  end

  assign o_measured_valid = measured_valid_r;
  assign o_measured       = measured_r;

  logic unused_fields;
  assign unused_fields = ^{seg_count, meta_count};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_segment_fifo_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seg_valid |-> !seg_full)
  else $error("segment FIFO full, segment of channel %0d lost", i_seg.ch);

  a_meta_fifo_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_push |-> !meta_full);

  a_meta_ready_at_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_pop |-> !meta_empty);

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_valid |-> (32'(i_seg.ch) < NUM_CHANNELS));
`endif

endmodule
