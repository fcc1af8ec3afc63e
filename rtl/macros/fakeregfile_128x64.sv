// ============================================================================
// fakeregfile_128x64.sv
// Simulation model of the ASAP7 128x64 register file
// ============================================================================

module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input  logic [ 6:0] raddr_in,
    input  logic        ren_in,
    input  logic [63:0] wdata_in,
    input  logic [ 6:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);

  localparam int DEPTH = 128;
  localparam int WIDTH = 64;

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The library promises no hold, so an idle read port gives unknown data.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
