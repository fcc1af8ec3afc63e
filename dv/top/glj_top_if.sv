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

  // APB responses as they stood before the edge that completes the access,
  // since the block updates its state on that same edge
  clocking response_cb @(posedge i_clk);
    input pready, pslverr, prdata, o_irq;
  endclocking

endinterface
