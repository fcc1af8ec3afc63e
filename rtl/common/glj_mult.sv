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

  logic [A_W-1:0] a_r;
  logic [B_W-1:0] b_r;
  logic [P_W-1:0] product;
  logic [P_W-1:0] product_r;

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
