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
  localparam int CFG_W = $bits(glj_pngen_cfg_t);

  // ==========================================================================
  // Configuration table
  // ==========================================================================

  logic                        cfg_hit;
  logic           [ADDR_W-1:0] cfg_ch;
  glj_pngen_cfg_t              cfg_row;
  glj_pngen_cfg_t              cfg_mask;
  logic                        cfg_write;

  assign cfg_hit = i_cfg_wr.valid && (32'(i_cfg_wr.ch) < NUM_CHANNELS);
  assign cfg_ch  = ADDR_W'(i_cfg_wr.ch);

  // Field writes
  always_comb begin
    cfg_row  = '0;
    cfg_mask = '0;
    case (i_cfg_wr.field)
      CFG_POLY_I: begin
        cfg_row.poly_i  = i_cfg_wr.data[LFSR_W-1:0];
        cfg_mask.poly_i = '1;
      end
      CFG_POLY_Q: begin
        cfg_row.poly_q  = i_cfg_wr.data[LFSR_W-1:0];
        cfg_mask.poly_q = '1;
      end
      CFG_SEED_I: begin
        cfg_row.seed_i  = i_cfg_wr.data[LFSR_W-1:0];
        cfg_mask.seed_i = '1;
      end
      CFG_SEED_Q: begin
        cfg_row.seed_q  = i_cfg_wr.data[LFSR_W-1:0];
        cfg_mask.seed_q = '1;
      end
      CFG_START_LFSR_I: begin
        cfg_row.start_i  = i_cfg_wr.data[LFSR_W-1:0];
        cfg_mask.start_i = '1;
      end
      CFG_START_LFSR_Q: begin
        cfg_row.start_q  = i_cfg_wr.data[LFSR_W-1:0];
        cfg_mask.start_q = '1;
      end
      CFG_START_CHIP: begin
        cfg_row.start_chip  = i_cfg_wr.data[CHIP_W-1:0];
        cfg_mask.start_chip = '1;
      end
      CFG_PERIOD: begin
        cfg_row.last_chip  = i_cfg_wr.data[CHIP_W-1:0] - 1'b1;
        cfg_mask.last_chip = '1;
      end
      CFG_DEGREE: begin
        cfg_row.shift  = ALIGN_SHIFT_W'(MAX_DEGREE - 32'(i_cfg_wr.data[DEGREE_W-1:0]));
        cfg_mask.shift = '1;
      end
      default: ;
    endcase
  end

  assign cfg_write = cfg_hit && (cfg_mask != '0);

  // ==========================================================================
  // Stage 0: context and configuration read
  // ==========================================================================

  logic           [ADDR_W-1:0] s0_addr;

  logic                        s1_valid_r;
  logic           [ADDR_W-1:0] s1_addr_r;
  logic                        s1_start_r;
  logic                        s1_chip_r;
  logic                        s1_write;

  logic                        s2_write_r;
  logic           [ADDR_W-1:0] s2_addr_r;
  glj_pngen_ctx_t              s2_ctx_r;
  glj_pngen_ctx_t              s3_ctx_r;

  logic                        fwd1_hit_r;
  logic                        fwd2_hit_r;

  assign s0_addr = ADDR_W'(i_ch);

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
    s1_addr_r  <= s0_addr;
    s1_start_r <= i_start;
    s1_chip_r  <= i_active && i_chip && !i_start;
  end

  logic [CTX_W-1:0] ram_rd_data;
  logic [CFG_W-1:0] cfg_rd_data;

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

  // A configuration write is seen from the next clock's read, as it was by
  // the flop copy, so the table needs no forwarding.
  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CFG_W)
  ) u_cfg_table (
      .i_clk    (i_clk),
      .i_wr_en  (cfg_write),
      .i_wr_addr(cfg_ch),
      .i_wr_data(cfg_row),
      .i_wr_mask(cfg_mask),
      .i_rd_en  (i_valid),
      .i_rd_addr(s0_addr),
      .o_rd_data(cfg_rd_data)
  );

  // ==========================================================================
  // Stage 1: chip output and LFSR step
  // ==========================================================================

  glj_pngen_ctx_t              s1_ctx;
  glj_pngen_ctx_t              s1_ctx_nxt;
  glj_pngen_cfg_t              s1_cfg;
  logic           [LFSR_W-1:0] s1_poly_i;
  logic           [LFSR_W-1:0] s1_poly_q;
  logic           [LFSR_W-1:0] s1_seed_i;
  logic           [LFSR_W-1:0] s1_seed_q;
  logic           [LFSR_W-1:0] s1_start_i;
  logic           [LFSR_W-1:0] s1_start_q;

  // States, seeds and polynomials are kept shifted up by MAX_DEGREE - d, so
  // the chip bit is always the top bit and a step needs no degree mask.
  assign s1_cfg     = glj_pngen_cfg_t'(cfg_rd_data);
  assign s1_poly_i  = s1_cfg.poly_i << s1_cfg.shift;
  assign s1_poly_q  = s1_cfg.poly_q << s1_cfg.shift;
  assign s1_seed_i  = s1_cfg.seed_i << s1_cfg.shift;
  assign s1_seed_q  = s1_cfg.seed_q << s1_cfg.shift;
  assign s1_start_i = s1_cfg.start_i << s1_cfg.shift;
  assign s1_start_q = s1_cfg.start_q << s1_cfg.shift;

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
      s1_ctx_nxt.state_i = s1_start_i;
      s1_ctx_nxt.state_q = s1_start_q;
      s1_ctx_nxt.index   = s1_cfg.start_chip;
    end else if (s1_ctx.index == s1_cfg.last_chip) begin
      s1_ctx_nxt.state_i = s1_seed_i;
      s1_ctx_nxt.state_q = s1_seed_q;
      s1_ctx_nxt.index   = '0;
    end else begin
      s1_ctx_nxt.state_i = (s1_ctx.state_i << 1) ^ (s1_ctx.state_i[LFSR_W-1] ? s1_poly_i : '0);
      s1_ctx_nxt.state_q = (s1_ctx.state_q << 1) ^ (s1_ctx.state_q[LFSR_W-1] ? s1_poly_q : '0);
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
      (s1_ctx.index <= s1_cfg.last_chip))
  else $error("chip index %0d past the period of channel %0d", s1_ctx.index, s1_addr_r);

  // Reference copy of the configuration, one field per write as the flop
  // copy held it, sampled on the read clock
  glj_pngen_cfg_t cfg_reference_r   [NUM_CHANNELS];
  glj_pngen_cfg_t cfg_reference_s1_r;

  always_ff @(posedge i_clk) begin
    if (cfg_hit) begin
      case (i_cfg_wr.field)
        CFG_POLY_I:       cfg_reference_r[cfg_ch].poly_i <= i_cfg_wr.data[LFSR_W-1:0];
        CFG_POLY_Q:       cfg_reference_r[cfg_ch].poly_q <= i_cfg_wr.data[LFSR_W-1:0];
        CFG_SEED_I:       cfg_reference_r[cfg_ch].seed_i <= i_cfg_wr.data[LFSR_W-1:0];
        CFG_SEED_Q:       cfg_reference_r[cfg_ch].seed_q <= i_cfg_wr.data[LFSR_W-1:0];
        CFG_START_LFSR_I: cfg_reference_r[cfg_ch].start_i <= i_cfg_wr.data[LFSR_W-1:0];
        CFG_START_LFSR_Q: cfg_reference_r[cfg_ch].start_q <= i_cfg_wr.data[LFSR_W-1:0];
        CFG_START_CHIP:   cfg_reference_r[cfg_ch].start_chip <= i_cfg_wr.data[CHIP_W-1:0];
        CFG_PERIOD:       cfg_reference_r[cfg_ch].last_chip <= i_cfg_wr.data[CHIP_W-1:0] - 1'b1;
        CFG_DEGREE: begin
          cfg_reference_r[cfg_ch].shift <= ALIGN_SHIFT_W'(MAX_DEGREE - 32'(i_cfg_wr.data[DEGREE_W-1:0]));
        end
        default:          ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_reference_s1_r <= cfg_reference_r[s0_addr];
  end

  a_cfg_row_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_write |-> (s1_cfg == cfg_reference_s1_r))
  else $error("configuration row of channel %0d differs from its writes", s1_addr_r);

  c_cfg_write_on_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && cfg_write && (cfg_ch == s0_addr));

  logic in_write;

  assign in_write = i_valid && (i_start || (i_active && i_chip));

  // The write address is the sample's own channel by construction
  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  )) |-> (s2_write_r == $past(
      in_write, 2
  )))
  else $error("context write out of step with its sample");
`endif

endmodule
