// ============================================================================
// glj_track.sv
// Early, prompt and late despreading and segment sums
// ============================================================================

module glj_track
  import glj_pkg::*;
  import glj_pngen_pkg::*;
  import glj_track_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  glj_cfg_wr_t     i_cfg_wr,
    input  glj_nco_out_t    i_nco,
    output logic            o_seg_valid,
    output glj_seg_result_t o_seg
);

  localparam int ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int CTX_W = $bits(glj_track_ctx_t);

  localparam int TAPS = 3;
  localparam int EARLY = 0;
  localparam int PROMPT = 1;
  localparam int LATE = 2;

  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // The code arrives two clocks after the chip, so the stages below assume it.
  if (PNGEN_LATENCY != 2) begin : g_latency_check
    $error("glj_track expects PNGEN_LATENCY 2, got %0d", PNGEN_LATENCY);
  end

  // ==========================================================================
  // Code bank
  // ==========================================================================

  logic              in_chip;
  logic              code_valid;
  logic              code_i;
  logic              code_q;
  logic [CHIP_W-1:0] code_index;

  assign in_chip = i_nco.sb.active && i_nco.chip.valid && !i_nco.sb.start;

  // The acquisition tap is taken before this unit
  logic unused_acq_sample;

  assign unused_acq_sample = ^i_nco.acq_sample;

  glj_pngen #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_pngen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg_wr    (i_cfg_wr),
      .i_valid     (i_nco.valid),
      .i_ch        (i_nco.sb.ch),
      .i_start     (i_nco.sb.start),
      .i_active    (i_nco.sb.active),
      .i_chip      (i_nco.chip.valid),
      .o_valid     (code_valid),
      .o_code_i    (code_i),
      .o_code_q    (code_q),
      .o_chip_index(code_index)
  );

  // ==========================================================================
  // Stage 1: input register
  // ==========================================================================

  logic           s1_valid_r;
  logic           s1_start_r;
  logic           s1_chip_r;
  glj_track_tag_t s1_tag_r;
  glj_iq_t        s1_tap_r   [TAPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_nco.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_start_r               <= i_nco.sb.start;
    s1_chip_r                <= in_chip;
    s1_tag_r.ch              <= i_nco.sb.ch;
    s1_tag_r.gen             <= i_nco.sb.gen;
    s1_tag_r.index           <= i_nco.sb.index;
    s1_tag_r.loop_mode       <= i_nco.chip.loop_mode;
    s1_tag_r.seg_unit        <= i_nco.chip.seg_unit;
    s1_tag_r.interval_unit   <= i_nco.chip.interval_unit;
    s1_tag_r.seg_in_interval <= i_nco.chip.seg_in_interval;
    s1_tag_r.interval_last   <= i_nco.chip.interval_last;
    s1_tag_r.seg_first       <= i_nco.chip.seg_first;
    s1_tag_r.seg_mid         <= i_nco.chip.seg_mid;
    s1_tag_r.seg_last        <= i_nco.chip.seg_last;
    s1_tag_r.seg_time        <= i_nco.chip.seg_time;
    s1_tag_r.sat             <= i_nco.chip.sat;
    s1_tap_r[EARLY]          <= i_nco.chip.early;
    s1_tap_r[PROMPT]         <= i_nco.chip.prompt;
    s1_tap_r[LATE]           <= i_nco.chip.late;
  end

  // ==========================================================================
  // Stage 2: sum and difference of I and Q, context read
  // ==========================================================================

  logic                        s2_valid_r;
  logic                        s2_start_r;
  logic                        s2_chip_r;
  glj_track_tag_t              s2_tag_r;
  logic signed    [TERM_W-1:0] s2_sum_r   [TAPS];
  logic signed    [TERM_W-1:0] s2_diff_r  [TAPS];
  logic           [ADDR_W-1:0] s2_addr;

  logic                        s3_write;
  logic           [ADDR_W-1:0] s3_addr;
  logic                        s4_write_r;
  logic           [ADDR_W-1:0] s4_addr_r;
  glj_track_ctx_t              s4_ctx_r;
  glj_track_ctx_t              s5_ctx_r;

  logic                        fwd1_hit_r;
  logic                        fwd2_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_start_r <= s1_start_r;
    s2_chip_r  <= s1_chip_r;
    s2_tag_r   <= s1_tag_r;
    for (int tap = 0; tap < TAPS; tap++) begin
      s2_sum_r[tap]  <= TERM_W'(s1_tap_r[tap].i) + TERM_W'(s1_tap_r[tap].q);
      s2_diff_r[tap] <= TERM_W'(s1_tap_r[tap].i) - TERM_W'(s1_tap_r[tap].q);
    end
  end

  assign s2_addr = ADDR_W'(s2_tag_r.ch);

  logic [CTX_W-1:0] ram_rd_data;

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .i_clk    (i_clk),
      .i_wr_en  (s4_write_r),
      .i_wr_addr(s4_addr_r),
      .i_wr_data(s4_ctx_r),
      .i_wr_mask('1),
      .i_rd_en  (s2_valid_r),
      .i_rd_addr(s2_addr),
      .o_rd_data(ram_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd1_hit_r <= 1'b0;
      fwd2_hit_r <= 1'b0;
    end else begin
      fwd1_hit_r <= s2_valid_r && s3_write && (s3_addr == s2_addr);
      fwd2_hit_r <= s2_valid_r && s4_write_r && (s4_addr_r == s2_addr);
    end
  end

  // ==========================================================================
  // Stage 3 input: despread terms
  // ==========================================================================

  // x conj(c) with c = (1 - 2 b_I) + j (1 - 2 b_Q) picks one of four terms
  logic                         s3_valid_r;
  logic                         s3_start_r;
  logic                         s3_chip_r;
  glj_track_tag_t               s3_tag_r;
  logic            [CHIP_W-1:0] s3_chip_index_r;
  glj_track_term_t              s3_term_r       [TAPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_start_r      <= s2_start_r;
    s3_chip_r       <= s2_chip_r;
    s3_tag_r        <= s2_tag_r;
    s3_chip_index_r <= code_index;
    for (int tap = 0; tap < TAPS; tap++) begin
      case ({
        code_i, code_q
      })
        2'b00: begin
          s3_term_r[tap].i <= s2_sum_r[tap];
          s3_term_r[tap].q <= -s2_diff_r[tap];
        end
        2'b01: begin
          s3_term_r[tap].i <= s2_diff_r[tap];
          s3_term_r[tap].q <= s2_sum_r[tap];
        end
        2'b10: begin
          s3_term_r[tap].i <= -s2_diff_r[tap];
          s3_term_r[tap].q <= -s2_sum_r[tap];
        end
        default: begin
          s3_term_r[tap].i <= -s2_sum_r[tap];
          s3_term_r[tap].q <= s2_diff_r[tap];
        end
      endcase
    end
  end

  // ==========================================================================
  // Stage 3: accumulate
  // ==========================================================================

  function automatic logic signed [ACC_W-1:0] saturate_add(input logic signed [ACC_W-1:0] acc,
                                                           input logic signed [TERM_W-1:0] term,
                                                           output logic overflow);
    logic signed [ACC_W:0] acc_ext;
    logic signed [ACC_W:0] term_ext;
    logic signed [ACC_W:0] sum;
    acc_ext  = {acc[ACC_W-1], acc};
    term_ext = {{(ACC_W + 1 - TERM_W) {term[TERM_W-1]}}, term};
    sum      = acc_ext + term_ext;
    overflow = (sum[ACC_W] != sum[ACC_W-1]);
    if (!overflow) begin
      return sum[ACC_W-1:0];
    end
    return sum[ACC_W] ? ACC_MIN : ACC_MAX;
  endfunction

  glj_track_ctx_t s3_ctx;
  glj_track_ctx_t s3_ctx_nxt;
  glj_acc_t       s3_acc          [TAPS];
  glj_acc_t       s3_acc_nxt      [TAPS];
  logic           s3_overflow     [TAPS];
  logic           s3_overflow_i   [TAPS];
  logic           s3_overflow_q   [TAPS];
  logic           s3_sat;
  logic           s3_result_valid;

  always_comb begin
    if (fwd1_hit_r) begin
      s3_ctx = s4_ctx_r;
    end else if (fwd2_hit_r) begin
      s3_ctx = s5_ctx_r;
    end else begin
      s3_ctx = glj_track_ctx_t'(ram_rd_data);
    end
  end

  assign s3_acc[EARLY]  = s3_ctx.early;
  assign s3_acc[PROMPT] = s3_ctx.prompt;
  assign s3_acc[LATE]   = s3_ctx.late;

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      s3_acc_nxt[tap].i = saturate_add(s3_acc[tap].i, s3_term_r[tap].i, s3_overflow_i[tap]);
      s3_acc_nxt[tap].q = saturate_add(s3_acc[tap].q, s3_term_r[tap].q, s3_overflow_q[tap]);
      s3_overflow[tap]  = s3_overflow_i[tap] || s3_overflow_q[tap];
    end
  end

  assign s3_sat = s3_ctx.sat || s3_tag_r.sat || s3_overflow[EARLY] || s3_overflow[PROMPT] ||
      s3_overflow[LATE];
  assign s3_write = s3_valid_r && (s3_start_r || s3_chip_r);
  assign s3_addr = ADDR_W'(s3_tag_r.ch);
  assign s3_result_valid = s3_valid_r && s3_chip_r && s3_tag_r.seg_last;

  always_comb begin
    s3_ctx_nxt = s3_ctx;
    if (s3_start_r || s3_tag_r.seg_last) begin
      s3_ctx_nxt.early  = '0;
      s3_ctx_nxt.prompt = '0;
      s3_ctx_nxt.late   = '0;
      s3_ctx_nxt.sat    = 1'b0;
    end else begin
      s3_ctx_nxt.early  = s3_acc_nxt[EARLY];
      s3_ctx_nxt.prompt = s3_acc_nxt[PROMPT];
      s3_ctx_nxt.late   = s3_acc_nxt[LATE];
      s3_ctx_nxt.sat    = s3_sat;
    end
    if (!s3_start_r && s3_tag_r.seg_mid) begin
      s3_ctx_nxt.mid_chip = s3_chip_index_r;
    end
  end

  // ==========================================================================
  // Stage 4: write-back, forwarding and segment result
  // ==========================================================================

  logic            seg_valid_r;
  glj_seg_result_t seg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_write_r  <= 1'b0;
      seg_valid_r <= 1'b0;
    end else begin
      s4_write_r  <= s3_write;
      seg_valid_r <= s3_result_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_addr_r <= s3_addr;
    s4_ctx_r  <= s3_ctx_nxt;
    s5_ctx_r  <= s4_ctx_r;
  end

  always_ff @(posedge i_clk) begin
    if (s3_result_valid) begin
      seg_r.ch              <= s3_tag_r.ch;
      seg_r.gen             <= s3_tag_r.gen;
      seg_r.loop_mode       <= s3_tag_r.loop_mode;
      seg_r.seg_unit        <= s3_tag_r.seg_unit;
      seg_r.interval_unit   <= s3_tag_r.interval_unit;
      seg_r.seg_in_interval <= s3_tag_r.seg_in_interval;
      seg_r.interval_last   <= s3_tag_r.interval_last;
      seg_r.last_index      <= s3_tag_r.index;
      seg_r.mid_time        <= s3_tag_r.seg_time;
      seg_r.mid_chip        <= s3_ctx.mid_chip;
      seg_r.sat             <= s3_sat;
      seg_r.early           <= s3_acc_nxt[EARLY];
      seg_r.prompt          <= s3_acc_nxt[PROMPT];
      seg_r.late            <= s3_acc_nxt[LATE];
    end
  end

  assign o_seg_valid = seg_valid_r;
  assign o_seg       = seg_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic in_write;
  logic [$clog2(TRACK_LATENCY+1)-1:0] settle_r;
  logic settled;

  assign in_write = i_nco.valid && (i_nco.sb.start || in_chip);

  // The $past checks look back TRACK_LATENCY clocks, so they wait that long
  // after a reset, which may be shorter than the pipeline.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (!settled) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  assign settled = (settle_r == ($clog2(TRACK_LATENCY + 1))'(TRACK_LATENCY));

  // The write address is the sample's own channel by construction
  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled |-> s4_write_r == $past(
      in_write, TRACK_LATENCY
  ))
  else $error("context write out of step with its chip or start");

  a_segment_starts_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3_valid_r && s3_chip_r && s3_tag_r.seg_first) |->
      ((s3_ctx.early == '0) && (s3_ctx.prompt == '0) && (s3_ctx.late == '0) && !s3_ctx.sat))
  else $error("segment of channel %0d starts on uncleared sums", s3_tag_r.ch);

  a_code_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) code_valid == (s2_valid_r && s2_chip_r))
  else $error("code bank output out of step with the chip");

  a_inactive_without_chip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_nco.valid && i_nco.chip.valid) |->
      (i_nco.sb.active && !i_nco.sb.start && !i_nco.sb.acq))
  else $error("chip on an inactive, starting or acquiring channel %0d", i_nco.sb.ch);

  a_result_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled |-> o_seg_valid == $past(
      i_nco.valid && in_chip && i_nco.chip.seg_last, TRACK_LATENCY
  ))
  else $error("segment result out of step with its last chip");
`endif

endmodule
