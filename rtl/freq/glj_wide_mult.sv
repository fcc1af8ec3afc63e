// ============================================================================
// glj_wide_mult.sv
// Sequential wide multiply from 16-bit limb products
// ============================================================================

module glj_wide_mult #(
    parameter  int A_W = 48,
    parameter  int B_W = 32,
    localparam int P_W = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic signed [A_W-1:0] i_a,
    input  logic        [B_W-1:0] i_b,
    output logic                  o_busy,
    output logic                  o_done,
    output logic signed [P_W-1:0] o_product
);

  // ==========================================================================
  // Limbs
  // ==========================================================================

  // A is signed and B unsigned. Limb products are issued column by column,
  // so the accumulator only ever holds one column plus the carry.
  localparam int LIMB_W = 16;
  localparam int A_LIMBS = A_W / LIMB_W;
  localparam int B_LIMBS = B_W / LIMB_W;
  localparam int COLUMNS = A_LIMBS + B_LIMBS - 1;
  localparam int LOW_W = COLUMNS * LIMB_W;
  localparam int HIGH_W = P_W - LOW_W;
  localparam int OPERAND_W = LIMB_W + 1;
  localparam int PROD_W = 2 * OPERAND_W;
  localparam int ACC_W = PROD_W + 4;
  localparam int A_IDX_W = $clog2(A_LIMBS + 1);
  localparam int B_IDX_W = $clog2(B_LIMBS + 1);
  localparam int COL_W = $clog2(COLUMNS + 1);
  localparam int MULT_LATENCY = 2;

  logic                      issuing_r;
  logic        [A_IDX_W-1:0] a_index_r;
  logic        [B_IDX_W-1:0] b_index_r;
  logic        [  COL_W-1:0] column_r;
  logic signed [    A_W-1:0] a_r;
  logic        [    B_W-1:0] b_r;

  logic                      column_end;
  logic                      last_issue;
  logic        [  COL_W-1:0] next_column;
  logic        [A_IDX_W-1:0] next_column_a;

  assign column_end = (a_index_r == '0) || (b_index_r == B_IDX_W'(B_LIMBS - 1));
  assign last_issue = column_end && (column_r == COL_W'(COLUMNS - 1));
  assign next_column = column_r + 1'b1;
  assign next_column_a = (next_column > COL_W'(A_LIMBS - 1)) ? A_IDX_W'(A_LIMBS - 1) :
      A_IDX_W'(next_column);

  // ==========================================================================
  // Issue order
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r <= 1'b0;
      a_index_r <= '0;
      b_index_r <= '0;
      column_r  <= '0;
    end else if (i_start) begin
      issuing_r <= 1'b1;
      a_index_r <= '0;
      b_index_r <= '0;
      column_r  <= '0;
    end else if (issuing_r) begin
      if (last_issue) begin
        issuing_r <= 1'b0;
      end else if (column_end) begin
        column_r  <= next_column;
        a_index_r <= next_column_a;
        b_index_r <= B_IDX_W'(next_column - COL_W'(next_column_a));
      end else begin
        a_index_r <= a_index_r - 1'b1;
        b_index_r <= b_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      a_r <= i_a;
      b_r <= i_b;
    end
  end

  logic [   LIMB_W-1:0] a_limb;
  logic [   LIMB_W-1:0] b_limb;
  logic [OPERAND_W-1:0] a_operand;
  logic [OPERAND_W-1:0] b_operand;
  logic [   PROD_W-1:0] limb_product;

  assign a_limb = a_r[LIMB_W*a_index_r+:LIMB_W];
  assign b_limb = b_r[LIMB_W*b_index_r+:LIMB_W];
  assign a_operand = (a_index_r == A_IDX_W'(A_LIMBS - 1)) ? {a_limb[LIMB_W-1], a_limb} :
      {1'b0, a_limb};
  assign b_operand = {1'b0, b_limb};

  glj_mult #(
      .A_W   (OPERAND_W),
      .B_W   (OPERAND_W),
      .SIGNED(1'b1)
  ) u_limb_mult (
      .i_clk(i_clk),
      .i_a  (a_operand),
      .i_b  (b_operand),
      .o_p  (limb_product)
  );

  // ==========================================================================
  // Column accumulation
  // ==========================================================================

  logic [MULT_LATENCY-1:0] valid_pipe_r;
  logic [MULT_LATENCY-1:0] column_end_pipe_r;
  logic [MULT_LATENCY-1:0] last_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r      <= '0;
      column_end_pipe_r <= '0;
      last_pipe_r       <= '0;
    end else begin
      valid_pipe_r      <= {valid_pipe_r[MULT_LATENCY-2:0], issuing_r};
      column_end_pipe_r <= {column_end_pipe_r[MULT_LATENCY-2:0], issuing_r && column_end};
      last_pipe_r       <= {last_pipe_r[MULT_LATENCY-2:0], issuing_r && last_issue};
    end
  end

  logic signed [ ACC_W-1:0] accumulator_r;
  logic signed [ ACC_W-1:0] column_sum;
  logic        [ LOW_W-1:0] low_r;
  logic        [HIGH_W-1:0] high_r;
  logic                     done_r;

  assign column_sum = accumulator_r + ACC_W'($signed(limb_product));

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      accumulator_r <= '0;
    end else if (valid_pipe_r[MULT_LATENCY-1]) begin
      if (column_end_pipe_r[MULT_LATENCY-1]) begin
        accumulator_r <= column_sum >>> LIMB_W;
        low_r         <= {column_sum[LIMB_W-1:0], low_r[LOW_W-1:LIMB_W]};
      end else begin
        accumulator_r <= column_sum;
      end
      if (last_pipe_r[MULT_LATENCY-1]) begin
        high_r <= HIGH_W'(column_sum >>> LIMB_W);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= valid_pipe_r[MULT_LATENCY-1] && last_pipe_r[MULT_LATENCY-1];
    end
  end

  assign o_busy    = issuing_r || (valid_pipe_r != '0);
  assign o_done    = done_r;
  assign o_product = {high_r, low_r};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if ((A_W % LIMB_W != 0) || (B_W % LIMB_W != 0) || (B_LIMBS > A_LIMBS)) begin
      $error("glj_wide_mult: widths %0d x %0d are not whole limbs", A_W, B_W);
    end
  end

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule
