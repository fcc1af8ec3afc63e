// ============================================================================
// glj_ram_1r1w.sv
// One-read one-write RAM with ASAP7 macro mapping
// ============================================================================

module glj_ram_1r1w #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    input  logic [     WIDTH-1:0] i_wr_mask,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data
);

  // ==========================================================================
  // Mapping choice
  // ==========================================================================

  localparam int FLOP_MAX_BITS = 4096;

  localparam int RF32_WIDTH = 46;
  localparam int RF32_ADDR_WIDTH = 5;

  localparam int RF128_WIDTH = 64;
  localparam int RF128_ADDR_WIDTH = 7;

`ifdef GLJ_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif

  // A per-channel table of 32 entries takes register file tiles whatever its
  // width, because its flop copy would need a 32-way read multiplexer.
  localparam int RF32_DEPTH = 32;

  localparam bit USE_MACROS = MACROS_ENABLED &&
      (((DEPTH * WIDTH) > FLOP_MAX_BITS) || (DEPTH == RF32_DEPTH));
  localparam bit USE_RF32 = USE_MACROS && (ADDR_WIDTH <= RF32_ADDR_WIDTH);
  localparam bit USE_RF128 = USE_MACROS && (ADDR_WIDTH > RF32_ADDR_WIDTH) &&
      (ADDR_WIDTH <= RF128_ADDR_WIDTH);

  localparam int TILE_WIDTH = USE_RF32 ? RF32_WIDTH : RF128_WIDTH;
  localparam int SLICES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int PADDED_WIDTH = SLICES * TILE_WIDTH;

  if (!USE_MACROS) begin : g_array

    // ========================================================================
    // Behavioural array
    // ========================================================================

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= (mem[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else if (USE_RF32 || USE_RF128) begin : g_macro

    // ========================================================================
    // Register file tiles
    // ========================================================================

    logic [PADDED_WIDTH-1:0] wr_data_padded;
    logic [PADDED_WIDTH-1:0] rd_data_padded;
    logic [PADDED_WIDTH-1:0] wr_mask_padded;

    assign wr_data_padded = PADDED_WIDTH'(i_wr_data);
    assign wr_mask_padded = PADDED_WIDTH'(i_wr_mask);

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      if (USE_RF32) begin : g_rf32
        fakeregfile_32x46 u_tile (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .rdata_out(rd_data_padded[slice*TILE_WIDTH+:TILE_WIDTH]),
            .raddr_in (RF32_ADDR_WIDTH'(i_rd_addr)),
            .ren_in   (i_rd_en),
            .waddr_in (RF32_ADDR_WIDTH'(i_wr_addr)),
            .wen_in   (i_wr_en),
            .wdata_in (wr_data_padded[slice*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in (wr_mask_padded[slice*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_rf128
        fakeregfile_128x64 u_tile (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .rdata_out(rd_data_padded[slice*TILE_WIDTH+:TILE_WIDTH]),
            .raddr_in (RF128_ADDR_WIDTH'(i_rd_addr)),
            .ren_in   (i_rd_en),
            .waddr_in (RF128_ADDR_WIDTH'(i_wr_addr)),
            .wen_in   (i_wr_en),
            .wdata_in (wr_data_padded[slice*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in (wr_mask_padded[slice*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    glj_ram_hold #(
        .WIDTH       (WIDTH),
        .PADDED_WIDTH(PADDED_WIDTH)
    ) u_hold (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_data(rd_data_padded),
        .o_rd_data(o_rd_data)
    );

  end else begin : g_unmapped
    $error("glj_ram_1r1w: no macro for DEPTH %0d WIDTH %0d", DEPTH, WIDTH);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The enables come from flops that are unknown until the first clock edge,
  // which is in reset, so that edge is not checked.
  logic edge_seen_r;

  initial edge_seen_r = 1'b0;

  always @(posedge i_clk) edge_seen_r <= 1'b1;

  a_wr_addr_range :
  assert property (@(posedge i_clk) (edge_seen_r && i_wr_en) |-> (32'(i_wr_addr) < DEPTH))
  else $error("write address %0d out of range", i_wr_addr);

  a_rd_addr_range :
  assert property (@(posedge i_clk) (edge_seen_r && i_rd_en) |-> (32'(i_rd_addr) < DEPTH))
  else $error("read address %0d out of range", i_rd_addr);
`endif

endmodule
