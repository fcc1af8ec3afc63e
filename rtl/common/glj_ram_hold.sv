// ============================================================================
// glj_ram_hold.sv
// Read data hold behind a RAM macro
// ============================================================================

module glj_ram_hold #(
    parameter int WIDTH = 32,
    parameter int PADDED_WIDTH = 39
) (
    input  logic                    i_clk,
    input  logic                    i_rd_en,
    input  logic [PADDED_WIDTH-1:0] i_rd_data,
    output logic [       WIDTH-1:0] o_rd_data
);

  // The macros drive their read port on every clock, valid only after a read,
  // so the last read word is kept here to hold o_rd_data between reads.
  logic             rd_valid_r;
  logic [WIDTH-1:0] rd_hold_r;

  always_ff @(posedge i_clk) begin
    rd_valid_r <= i_rd_en;
    if (rd_valid_r) begin
      rd_hold_r <= i_rd_data[WIDTH-1:0];
    end
  end

  assign o_rd_data = rd_valid_r ? i_rd_data[WIDTH-1:0] : rd_hold_r;

  if (PADDED_WIDTH > WIDTH) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^i_rd_data[PADDED_WIDTH-1:WIDTH];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    a_width :
    assert (PADDED_WIDTH >= WIDTH)
    else $error("padded width %0d below width %0d", PADDED_WIDTH, WIDTH);
  end
`endif

endmodule
