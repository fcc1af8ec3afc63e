// ============================================================================
// glj_top_if.sv
// Reset, APB4 and interrupt of glj_top for the top-level testbench
// ============================================================================

interface glj_top_if (
    input logic i_clk
);

  logic i_rst_n;

  // APB4
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic o_irq;

endinterface
