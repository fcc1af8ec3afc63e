// ============================================================================
// glj_ram_1p.sv
// Single-port RAM with ASAP7 macro mapping
// ============================================================================

module glj_ram_1p #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    output logic [     WIDTH-1:0] o_rd_data
);

  // ==========================================================================
  // Mapping choice
  // ==========================================================================

  localparam int FLOP_MAX_BITS = 4096;

  localparam int RAM2K_DEPTH = 2048;
  localparam int RAM2K_WIDTH = 39;

`ifdef GLJ_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif

  localparam bit USE_MACROS = MACROS_ENABLED && ((DEPTH * WIDTH) > FLOP_MAX_BITS);

  localparam bit USE_RAM2K = USE_MACROS && (DEPTH == RAM2K_DEPTH) && (WIDTH <= RAM2K_WIDTH);

  logic rd_en;

  assign rd_en = i_en && !i_wr_en;

  if (!USE_MACROS) begin : g_array

    // ========================================================================
    // Behavioural array
    // ========================================================================

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_wr_en) begin
        mem[i_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd_en) begin
        rd_data_r <= mem[i_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else if (USE_RAM2K) begin : g_macro

    // ========================================================================
    // SRAM macro
    // ========================================================================

    logic [RAM2K_WIDTH-1:0] wr_data_padded;
    logic [RAM2K_WIDTH-1:0] rd_data_padded;

    assign wr_data_padded = RAM2K_WIDTH'(i_wr_data);

    fakeram7_2048x39 u_ram (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr_en),
        .addr_in(i_addr),
        .wd_in  (wr_data_padded),
        .rd_out (rd_data_padded)
    );

    glj_ram_hold #(
        .WIDTH       (WIDTH),
        .PADDED_WIDTH(RAM2K_WIDTH)
    ) u_hold (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_data(rd_data_padded),
        .o_rd_data(o_rd_data)
    );

  end else begin : g_unmapped
    $error("glj_ram_1p: no macro for DEPTH %0d WIDTH %0d", DEPTH, WIDTH);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("address %0d out of range", i_addr);
`endif

endmodule
