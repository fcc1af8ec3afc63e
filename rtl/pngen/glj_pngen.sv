// ============================================================================
// glj_pngen.sv
// Per-channel I and Q code LFSR bank
// ============================================================================

module glj_pngen
  import glj_pkg::*;
  import glj_pngen_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  glj_cfg_wr_t              i_cfg_wr,
    input  logic                     i_valid,
    input  logic        [  CH_W-1:0] i_ch,
    input  logic                     i_start,
    input  logic                     i_active,
    input  logic                     i_chip,
    output logic                     o_valid,
    output logic                     o_code_i,
    output logic                     o_code_q,
    output logic        [CHIP_W-1:0] o_chip_index
);

  localparam int ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int CTX_W = $bits(glj_pngen_ctx_t);
  localparam int SHIFT_W = $clog2(LFSR_W);

  // ==========================================================================
  // Pipeline copy of the code configuration
  // ==========================================================================

  logic [  LFSR_W-1:0] poly_i_r    [NUM_CHANNELS];
  logic [  LFSR_W-1:0] poly_q_r    [NUM_CHANNELS];
  logic [  LFSR_W-1:0] seed_i_r    [NUM_CHANNELS];
  logic [  LFSR_W-1:0] seed_q_r    [NUM_CHANNELS];
  logic [  LFSR_W-1:0] start_i_r   [NUM_CHANNELS];
  logic [  LFSR_W-1:0] start_q_r   [NUM_CHANNELS];
  logic [  CHIP_W-1:0] start_chip_r[NUM_CHANNELS];
  logic [  CHIP_W-1:0] period_r    [NUM_CHANNELS];
  logic [DEGREE_W-1:0] degree_r    [NUM_CHANNELS];

  logic                cfg_hit;
  logic [  ADDR_W-1:0] cfg_ch;

  assign cfg_hit = i_cfg_wr.valid && (32'(i_cfg_wr.ch) < NUM_CHANNELS);
  assign cfg_ch  = ADDR_W'(i_cfg_wr.ch);

  // Only the polynomials are reset, because zero is a legal polynomial that
  // software may leave unwritten. A start is refused until the seeds, degree
  // and period are written, and the start fields are written for every start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        poly_i_r[ch] <= '0;
        poly_q_r[ch] <= '0;
      end
    end else if (cfg_hit) begin
      case (i_cfg_wr.field)
        CFG_POLY_I: poly_i_r[cfg_ch] <= i_cfg_wr.data[LFSR_W-1:0];
        CFG_POLY_Q: poly_q_r[cfg_ch] <= i_cfg_wr.data[LFSR_W-1:0];
        default:    ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (cfg_hit) begin
      case (i_cfg_wr.field)
        CFG_SEED_I:       seed_i_r[cfg_ch] <= i_cfg_wr.data[LFSR_W-1:0];
        CFG_SEED_Q:       seed_q_r[cfg_ch] <= i_cfg_wr.data[LFSR_W-1:0];
        CFG_START_LFSR_I: start_i_r[cfg_ch] <= i_cfg_wr.data[LFSR_W-1:0];
        CFG_START_LFSR_Q: start_q_r[cfg_ch] <= i_cfg_wr.data[LFSR_W-1:0];
        CFG_START_CHIP:   start_chip_r[cfg_ch] <= i_cfg_wr.data[CHIP_W-1:0];
        CFG_PERIOD:       period_r[cfg_ch] <= i_cfg_wr.data[CHIP_W-1:0];
        CFG_DEGREE:       degree_r[cfg_ch] <= i_cfg_wr.data[DEGREE_W-1:0];
        default:          ;
      endcase
    end
  end

  // ==========================================================================
  // Stage 0: context read and aligned configuration
  // ==========================================================================

  // States, seeds and polynomials are kept shifted up by MAX_DEGREE - d, so
  // the chip bit is always the top bit and a step needs no degree mask.
  logic           [ ADDR_W-1:0] s0_addr;
  logic           [SHIFT_W-1:0] s0_shift;

  logic                         s1_valid_r;
  logic           [ ADDR_W-1:0] s1_addr_r;
  logic                         s1_start_r;
  logic                         s1_chip_r;
  logic                         s1_write;
  logic           [ LFSR_W-1:0] s1_poly_i_r;
  logic           [ LFSR_W-1:0] s1_poly_q_r;
  logic           [ LFSR_W-1:0] s1_seed_i_r;
  logic           [ LFSR_W-1:0] s1_seed_q_r;
  logic           [ LFSR_W-1:0] s1_start_i_r;
  logic           [ LFSR_W-1:0] s1_start_q_r;
  logic           [ CHIP_W-1:0] s1_start_chip_r;
  logic           [ CHIP_W-1:0] s1_last_chip_r;

  logic                         s2_write_r;
  logic           [ ADDR_W-1:0] s2_addr_r;
  glj_pngen_ctx_t               s2_ctx_r;
  glj_pngen_ctx_t               s3_ctx_r;

  logic                         fwd1_hit_r;
  logic                         fwd2_hit_r;

  assign s0_addr  = ADDR_W'(i_ch);
  assign s0_shift = SHIFT_W'(MAX_DEGREE - 32'(degree_r[s0_addr]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      fwd1_hit_r <= 1'b0;
      fwd2_hit_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      fwd1_hit_r <= i_valid && s1_write && (s1_addr_r == s0_addr);
      fwd2_hit_r <= i_valid && s2_write_r && (s2_addr_r == s0_addr);
    end
  end

  always_ff @(posedge i_clk) begin
    s1_addr_r       <= s0_addr;
    s1_start_r      <= i_start;
    s1_chip_r       <= i_active && i_chip && !i_start;
    s1_poly_i_r     <= poly_i_r[s0_addr] << s0_shift;
    s1_poly_q_r     <= poly_q_r[s0_addr] << s0_shift;
    s1_seed_i_r     <= seed_i_r[s0_addr] << s0_shift;
    s1_seed_q_r     <= seed_q_r[s0_addr] << s0_shift;
    s1_start_i_r    <= start_i_r[s0_addr] << s0_shift;
    s1_start_q_r    <= start_q_r[s0_addr] << s0_shift;
    s1_start_chip_r <= start_chip_r[s0_addr];
    s1_last_chip_r  <= period_r[s0_addr] - 1'b1;
  end

  logic [CTX_W-1:0] ram_rd_data;

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .i_clk    (i_clk),
      .i_wr_en  (s2_write_r),
      .i_wr_addr(s2_addr_r),
      .i_wr_data(s2_ctx_r),
      .i_wr_mask('1),
      .i_rd_en  (i_valid),
      .i_rd_addr(s0_addr),
      .o_rd_data(ram_rd_data)
  );

  // ==========================================================================
  // Stage 1: chip output and LFSR step
  // ==========================================================================

  glj_pngen_ctx_t s1_ctx;
  glj_pngen_ctx_t s1_ctx_nxt;

  always_comb begin
    if (fwd1_hit_r) begin
      s1_ctx = s2_ctx_r;
    end else if (fwd2_hit_r) begin
      s1_ctx = s3_ctx_r;
    end else begin
      s1_ctx = glj_pngen_ctx_t'(ram_rd_data);
    end
  end

  assign s1_write = s1_valid_r && (s1_start_r || s1_chip_r);

  always_comb begin
    s1_ctx_nxt = s1_ctx;
    if (s1_start_r) begin
      s1_ctx_nxt.state_i = s1_start_i_r;
      s1_ctx_nxt.state_q = s1_start_q_r;
      s1_ctx_nxt.index   = s1_start_chip_r;
    end else if (s1_ctx.index == s1_last_chip_r) begin
      s1_ctx_nxt.state_i = s1_seed_i_r;
      s1_ctx_nxt.state_q = s1_seed_q_r;
      s1_ctx_nxt.index   = '0;
    end else begin
      s1_ctx_nxt.state_i = (s1_ctx.state_i << 1) ^ (s1_ctx.state_i[LFSR_W-1] ? s1_poly_i_r : '0);
      s1_ctx_nxt.state_q = (s1_ctx.state_q << 1) ^ (s1_ctx.state_q[LFSR_W-1] ? s1_poly_q_r : '0);
      s1_ctx_nxt.index   = s1_ctx.index + 1'b1;
    end
  end

  // ==========================================================================
  // Stage 2: write-back, forwarding and outputs
  // ==========================================================================

  logic              out_valid_r;
  logic              out_code_i_r;
  logic              out_code_q_r;
  logic [CHIP_W-1:0] out_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_write_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      s2_write_r  <= s1_write;
      out_valid_r <= s1_valid_r && s1_chip_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_addr_r    <= s1_addr_r;
    s2_ctx_r     <= s1_ctx_nxt;
    s3_ctx_r     <= s2_ctx_r;
    out_code_i_r <= s1_ctx.state_i[LFSR_W-1];
    out_code_q_r <= s1_ctx.state_q[LFSR_W-1];
    out_index_r  <= s1_ctx.index;
  end

  assign o_valid      = out_valid_r;
  assign o_code_i     = out_code_i_r;
  assign o_code_q     = out_code_q_r;
  assign o_chip_index = out_index_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_chip_needs_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_chip) |-> i_active)
  else $error("chip on an inactive channel %0d", i_ch);

  a_start_without_chip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_start) |-> !i_chip)
  else $error("start sample of channel %0d carries a chip", i_ch);

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (32'(i_ch) < NUM_CHANNELS))
  else $error("channel %0d out of range", i_ch);

  a_index_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s1_valid_r && s1_chip_r) |->
      (s1_ctx.index <= s1_last_chip_r))
  else $error("chip index %0d past the period of channel %0d", s1_ctx.index, s1_addr_r);

  logic in_write;

  assign in_write = i_valid && (i_start || (i_active && i_chip));

  // The write address is the sample's own channel by construction
  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ($past(i_rst_n) && $past(i_rst_n, 2)) |-> (s2_write_r == $past(in_write, 2)))
  else $error("context write out of step with its sample");
`endif

endmodule
