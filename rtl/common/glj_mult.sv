// ============================================================================
// glj_mult.sv
// Two-stage pipelined multiplier
// ============================================================================

module glj_mult #(
    parameter int A_W = 16,
    parameter int B_W = 16,
    parameter bit SIGNED = 1'b1,
    localparam int P_W = A_W + B_W
) (
    input  logic           i_clk,
    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    output logic [P_W-1:0] o_p
);

  // Operands of 25 bits or more on both sides are split into halves, whose
  // four products are formed straight from the inputs in the first stage
  // and summed in the second. The input path then holds one half-width
  // multiply, so the caller drives such an instance from flops through at
  // most a multiplexer.
  localparam int SPLIT_MIN_W = 25;
  localparam bit SPLIT = (A_W >= SPLIT_MIN_W) && (B_W >= SPLIT_MIN_W);

  logic [P_W-1:0] product_r;

  if (!SPLIT) begin : g_whole
    logic [A_W-1:0] a_r;
    logic [B_W-1:0] b_r;
    logic [P_W-1:0] product;

    // Operand stage
    always_ff @(posedge i_clk) begin
      a_r <= i_a;
      b_r <= i_b;
    end

    // Product stage
    if (SIGNED) begin : g_signed
      assign product = $signed(a_r) * $signed(b_r);
    end else begin : g_unsigned
      assign product = a_r * b_r;
    end

    always_ff @(posedge i_clk) begin
      product_r <= product;
    end

  end else begin : g_split
    localparam int A_LOW_W = (A_W + 1) / 2;
    localparam int A_HIGH_W = A_W - A_LOW_W;
    localparam int B_LOW_W = (B_W + 1) / 2;
    localparam int B_HIGH_W = B_W - B_LOW_W;

    logic signed [           A_LOW_W:0] a_low;
    logic signed [          A_HIGH_W:0] a_high;
    logic signed [           B_LOW_W:0] b_low;
    logic signed [          B_HIGH_W:0] b_high;
    logic signed [ A_LOW_W+B_LOW_W+1:0] low_low_r;
    logic signed [A_LOW_W+B_HIGH_W+1:0] low_high_r;
    logic signed [A_HIGH_W+B_LOW_W+1:0] high_low_r;
    logic signed [A_HIGH_W+B_HIGH_W+1:0] high_high_r;

    assign a_low  = {1'b0, i_a[A_LOW_W-1:0]};
    assign b_low  = {1'b0, i_b[B_LOW_W-1:0]};
    assign a_high = {SIGNED && i_a[A_W-1], i_a[A_W-1:A_LOW_W]};
    assign b_high = {SIGNED && i_b[B_W-1], i_b[B_W-1:B_LOW_W]};

    // Partial product stage
    always_ff @(posedge i_clk) begin
      low_low_r   <= a_low * b_low;
      low_high_r  <= a_low * b_high;
      high_low_r  <= a_high * b_low;
      high_high_r <= a_high * b_high;
    end

    // Sum stage
    always_ff @(posedge i_clk) begin
      product_r <= P_W'(low_low_r) + (P_W'(low_high_r) << B_LOW_W) +
          (P_W'(high_low_r) << A_LOW_W) + (P_W'(high_high_r) << (A_LOW_W + B_LOW_W));
    end
  end

  assign o_p = product_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  function automatic logic [P_W-1:0] expected_product(logic [A_W-1:0] a, logic [B_W-1:0] b);
    logic [P_W-1:0] a_ext;
    logic [P_W-1:0] b_ext;
    a_ext = {{B_W{SIGNED && a[A_W-1]}}, a};
    b_ext = {{A_W{SIGNED && b[B_W-1]}}, b};
    return a_ext * b_ext;
  endfunction

  logic [1:0] filled_r;

  initial filled_r = '0;

  always @(posedge i_clk) begin
    if (filled_r != 2'd2) begin
      filled_r <= filled_r + 1'b1;
    end
  end

  a_latency :
  assert property (@(posedge i_clk) (filled_r == 2'd2) |-> (o_p == expected_product(
      $past(i_a, 2), $past(i_b, 2)
  )));
`endif

endmodule
