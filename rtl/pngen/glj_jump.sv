// ============================================================================
// glj_jump.sv
// LFSR jump engine, seed times x^k mod g
// ============================================================================

module glj_jump
  import glj_pkg::*;
  import glj_pngen_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_req_valid,
    output logic          o_req_ready,
    input  glj_jump_req_t i_req,
    output logic          o_rsp_valid,
    output glj_jump_rsp_t o_rsp,
    output logic          o_busy
);

  localparam int NUM_CODES = 2;
  localparam int CODE_I = 0;
  localparam int CODE_Q = 1;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  glj_jump_state_e                  state_r;
  logic                             accept;
  logic            [      CH_W-1:0] req_ch_r;
  logic            [     GEN_W-1:0] req_gen_r;

  logic            [    LFSR_W-1:0] low_mask_r;
  logic            [    LFSR_W-1:0] top_mask_r;
  logic            [JUMP_ROW_W-1:0] row_pos_r;
  logic            [JUMP_ROW_W-1:0] last_row_r;
  logic            [    CHIP_W-1:0] exponent_r;
  logic            [JUMP_BIT_W-1:0] bits_left_r;

  assign o_req_ready = (state_r == JUMP_IDLE);
  assign o_busy      = (state_r != JUMP_IDLE);
  assign accept      = i_req_valid && o_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= JUMP_IDLE;
    end else begin
      case (state_r)
        JUMP_IDLE: begin
          if (accept) begin
            state_r <= JUMP_TABLE;
          end
        end
        JUMP_TABLE: begin
          if (row_pos_r == last_row_r) begin
            state_r <= JUMP_POWER;
          end
        end
        JUMP_POWER: begin
          if (bits_left_r == '0) begin
            state_r <= JUMP_PRODUCT;
          end
        end
        JUMP_PRODUCT: state_r <= JUMP_REDUCE;
        JUMP_REDUCE:  state_r <= JUMP_IDLE;
        default:      state_r <= JUMP_IDLE;
      endcase
    end
  end

  // Row and bit counters
  // These decide the state and are reset. Synthesis folds their hold path
  // into the load multiplexer, and without a reset the netlist keeps them
  // unknown after the first request when simulated from unknown state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_pos_r   <= '0;
      last_row_r  <= '0;
      bits_left_r <= '0;
    end else begin
      case (state_r)
        JUMP_IDLE: begin
          if (accept) begin
            row_pos_r  <= JUMP_ROW_W'(i_req.degree);
            last_row_r <= JUMP_ROW_W'(2 * i_req.degree - 1);
          end
        end
        JUMP_TABLE: begin
          row_pos_r   <= row_pos_r + 1'b1;
          bits_left_r <= JUMP_BIT_W'(CHIP_W - 1);
        end
        JUMP_POWER: bits_left_r <= bits_left_r - 1'b1;
        default: ;
      endcase
    end
  end

  // Request fields and masks
  always_ff @(posedge i_clk) begin
    case (state_r)
      JUMP_IDLE: begin
        if (accept) begin
          req_ch_r   <= i_req.ch;
          req_gen_r  <= i_req.gen;
          exponent_r <= i_req.chip;
          low_mask_r <= LFSR_W'((1 << i_req.degree) - 1);
          top_mask_r <= LFSR_W'(1 << (i_req.degree - 1'b1));
        end
      end
      JUMP_POWER: exponent_r <= exponent_r << 1;
      default: ;
    endcase
  end

  // ==========================================================================
  // Per-code datapath
  // ==========================================================================

  logic [LFSR_W-1:0] result[NUM_CODES];

  for (genvar code = 0; code < NUM_CODES; code++) begin : g_code

    logic [        LFSR_W-1:0] req_poly;
    logic [        LFSR_W-1:0] req_seed;
    logic [        LFSR_W-1:0] poly_r;
    logic [        LFSR_W-1:0] seed_r;

    // Row m holds x^m mod g, so rows below the degree are unit vectors
    logic [        LFSR_W-1:0] row_r       [     JUMP_ROWS];
    logic [        LFSR_W-1:0] build_r;
    logic [        LFSR_W-1:0] power_r;
    logic [JUMP_PRODUCT_W-1:0] product_r;

    logic [        LFSR_W-1:0] square_rows [        LFSR_W];
    logic [        LFSR_W-1:0] square_sum;
    logic [JUMP_PRODUCT_W-1:0] product_rows[        LFSR_W];
    logic [JUMP_PRODUCT_W-1:0] product_sum;
    logic [        LFSR_W-1:0] reduce_rows [JUMP_PRODUCT_W];

    assign req_poly = (code == CODE_I) ? i_req.poly_i : i_req.poly_q;
    assign req_seed = (code == CODE_I) ? i_req.seed_i : i_req.seed_q;

    // Reduction table
    always_ff @(posedge i_clk) begin
      case (state_r)
        JUMP_IDLE: begin
          if (accept) begin
            for (int row = 0; row < LFSR_W; row++) begin
              if (row < 32'(i_req.degree)) begin
                row_r[row] <= LFSR_W'(1) << row;
              end
            end
            poly_r  <= req_poly;
            seed_r  <= req_seed;
            build_r <= req_poly;
          end
        end
        JUMP_TABLE: begin
          row_r[row_pos_r] <= build_r;
          build_r <= ((build_r << 1) & low_mask_r) ^ (|(build_r & top_mask_r) ? poly_r : '0);
        end
        default: ;
      endcase
    end

    // Square, times x on a set exponent bit, reduce
    for (genvar bit_pos = 0; bit_pos < LFSR_W; bit_pos++) begin : g_square
      assign square_rows[bit_pos] = !power_r[bit_pos] ? '0 :
          (exponent_r[CHIP_W-1] ? row_r[2*bit_pos+1] : row_r[2*bit_pos]);
    end

    glj_xor_tree #(
        .ROWS (LFSR_W),
        .WIDTH(LFSR_W)
    ) u_square_tree (
        .i_rows(square_rows),
        .o_sum (square_sum)
    );

    always_ff @(posedge i_clk) begin
      if ((state_r == JUMP_TABLE) && (row_pos_r == last_row_r)) begin
        power_r <= LFSR_W'(1);
      end else if (state_r == JUMP_POWER) begin
        power_r <= square_sum;
      end
    end

    // Seed product
    for (genvar bit_pos = 0; bit_pos < LFSR_W; bit_pos++) begin : g_product
      assign product_rows[bit_pos] = seed_r[bit_pos] ? (JUMP_PRODUCT_W'(power_r) << bit_pos) : '0;
    end

    glj_xor_tree #(
        .ROWS (LFSR_W),
        .WIDTH(JUMP_PRODUCT_W)
    ) u_product_tree (
        .i_rows(product_rows),
        .o_sum (product_sum)
    );

    always_ff @(posedge i_clk) begin
      if (state_r == JUMP_PRODUCT) begin
        product_r <= product_sum;
      end
    end

    // Product reduction
    for (genvar row = 0; row < JUMP_PRODUCT_W; row++) begin : g_reduce
      assign reduce_rows[row] = product_r[row] ? row_r[row] : '0;
    end

    glj_xor_tree #(
        .ROWS (JUMP_PRODUCT_W),
        .WIDTH(LFSR_W)
    ) u_reduce_tree (
        .i_rows(reduce_rows),
        .o_sum (result[code])
    );

  end

  // ==========================================================================
  // Response
  // ==========================================================================

  logic          rsp_valid_r;
  glj_jump_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= (state_r == JUMP_REDUCE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == JUMP_REDUCE) begin
      rsp_r.ch      <= req_ch_r;
      rsp_r.gen     <= req_gen_r;
      rsp_r.state_i <= result[CODE_I];
      rsp_r.state_q <= result[CODE_Q];
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int CYCLE_W = $clog2(JUMP_MAX_CYCLES) + 1;

  logic [CYCLE_W-1:0] latency_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_r <= '0;
    end else if (accept) begin
      latency_r <= CYCLE_W'(1);
    end else if ((o_busy || !o_rsp_valid) && (latency_r != '0) && (latency_r != '1)) begin
      latency_r <= latency_r + 1'b1;
    end
  end

  a_degree_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |->
      ((i_req.degree >= DEGREE_W'(MIN_DEGREE)) && (i_req.degree <= DEGREE_W'(MAX_DEGREE))))
  else $error("jump request with degree %0d", i_req.degree);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |->
      (32'(latency_r) < JUMP_MAX_CYCLES))
  else $error("jump took %0d cycles", latency_r);

  a_response_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |=> !o_rsp_valid)
  else $error("response held for more than one cycle");
`endif

endmodule
