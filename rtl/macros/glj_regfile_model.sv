// ============================================================================
// glj_regfile_model.sv
// Behaviour shared by the register file models
// ============================================================================

module glj_regfile_model #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 46,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    output logic [     WIDTH-1:0] rdata_out,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    input  logic                  ren_in,
    input  logic [     WIDTH-1:0] wdata_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic                  wen_in,
    input  logic [     WIDTH-1:0] wmask_in,
    input  logic                  rclk,
    input  logic                  wclk
);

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
