// ============================================================================
// fakeram7_2048x39.sv
// Simulation model of the ASAP7 2048x39 SRAM
// ============================================================================

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int DEPTH = 2048;
  localparam int WIDTH = 39;

  logic [WIDTH-1:0] mem[DEPTH];

  // A write also reads the old word, and an idle cycle leaves rd_out unknown.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
