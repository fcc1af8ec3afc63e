// ============================================================================
// glj_fifo.sv
// Synchronous show-ahead FIFO
// ============================================================================

module glj_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push,
    input  logic [      WIDTH-1:0] i_push_data,
    output logic                   o_full,
    input  logic                   i_pop,
    output logic [      WIDTH-1:0] o_pop_data,
    output logic                   o_empty,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_RAM = (DEPTH * WIDTH) > FLOP_MAX_BITS;
  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [ADDR_WIDTH-1:0] LAST_ADDR = ADDR_WIDTH'(DEPTH - 1);

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  logic                   push;
  logic                   pop;
  logic [COUNT_WIDTH-1:0] count_r;

  assign push = i_push && !o_full;
  assign pop  = i_pop && !o_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  assign o_count = count_r;
  assign o_full  = (count_r == COUNT_WIDTH'(DEPTH));
  assign o_empty = (count_r == '0);

  if (!USE_RAM) begin : g_flops

    // ========================================================================
    // Flop storage
    // ========================================================================

    logic [WIDTH-1:0] mem[DEPTH];
    logic [ADDR_WIDTH-1:0] wr_ptr_r;
    logic [ADDR_WIDTH-1:0] rd_ptr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (push) begin
          wr_ptr_r <= (wr_ptr_r == LAST_ADDR) ? '0 : wr_ptr_r + 1'b1;
        end
        if (pop) begin
          rd_ptr_r <= (rd_ptr_r == LAST_ADDR) ? '0 : rd_ptr_r + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem[wr_ptr_r] <= i_push_data;
      end
    end

    assign o_pop_data = mem[rd_ptr_r];

  end else begin : g_ram

    // ========================================================================
    // RAM storage
    // ========================================================================

    // The two-entry output stage holds the oldest words, so the head is
    // always in flops. Reads keep the stage plus the read in flight at two
    // words whenever the RAM holds data, which sustains one pop per clock
    // across the one-clock RAM latency.
    localparam int STAGE_DEPTH = 2;
    localparam int STAGE_COUNT_WIDTH = 2;

    logic [      COUNT_WIDTH-1:0] ram_count_r;
    logic [       ADDR_WIDTH-1:0] wr_ptr_r;
    logic [       ADDR_WIDTH-1:0] rd_ptr_r;
    logic                         rd_pending_r;
    logic [            WIDTH-1:0] ram_rd_data;

    logic [STAGE_COUNT_WIDTH-1:0] stage_count_r;
    logic [STAGE_COUNT_WIDTH-1:0] stage_count_nxt;
    logic [STAGE_COUNT_WIDTH-1:0] stage_kept;
    logic [STAGE_COUNT_WIDTH-1:0] stage_level;
    logic [            WIDTH-1:0] stage_data_r    [STAGE_DEPTH];
    logic [            WIDTH-1:0] stage_data_nxt  [STAGE_DEPTH];

    logic                         ram_rd;
    logic                         ram_wr;
    logic                         bypass;

    // Read and bypass decisions
    assign stage_kept = stage_count_r - STAGE_COUNT_WIDTH'(pop);
    assign stage_level = stage_kept + STAGE_COUNT_WIDTH'(rd_pending_r);
    assign ram_rd = (ram_count_r != '0) && (stage_level < STAGE_COUNT_WIDTH'(STAGE_DEPTH));
    assign bypass = push && (ram_count_r == '0) && (stage_level < STAGE_COUNT_WIDTH'(STAGE_DEPTH));
    assign ram_wr = push && !bypass;

    // RAM pointers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ram_count_r  <= '0;
        wr_ptr_r     <= '0;
        rd_ptr_r     <= '0;
        rd_pending_r <= 1'b0;
      end else begin
        ram_count_r  <= ram_count_r + COUNT_WIDTH'(ram_wr) - COUNT_WIDTH'(ram_rd);
        rd_pending_r <= ram_rd;
        if (ram_wr) begin
          wr_ptr_r <= (wr_ptr_r == LAST_ADDR) ? '0 : wr_ptr_r + 1'b1;
        end
        if (ram_rd) begin
          rd_ptr_r <= (rd_ptr_r == LAST_ADDR) ? '0 : rd_ptr_r + 1'b1;
        end
      end
    end

    glj_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (ram_wr),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(i_push_data),
        .i_wr_mask('1),
        .i_rd_en  (ram_rd),
        .i_rd_addr(rd_ptr_r),
        .o_rd_data(ram_rd_data)
    );

    // Output stage fill, oldest first
    always_comb begin
      stage_data_nxt  = stage_data_r;
      stage_count_nxt = stage_kept;

      if (pop) begin
        stage_data_nxt[0] = stage_data_r[1];
      end

      if (rd_pending_r) begin
        stage_data_nxt[stage_count_nxt[0]] = ram_rd_data;
        stage_count_nxt = stage_count_nxt + 1'b1;
      end

      if (bypass) begin
        stage_data_nxt[stage_count_nxt[0]] = i_push_data;
        stage_count_nxt = stage_count_nxt + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_count_r <= '0;
      end else begin
        stage_count_r <= stage_count_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      stage_data_r <= stage_data_nxt;
    end

    assign o_pop_data = stage_data_r[0];

    // ========================================================================
    // Storage assertions
    // ========================================================================

`ifndef SYNTHESIS
    a_stage_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_count_r <= STAGE_COUNT_WIDTH'(STAGE_DEPTH));

    a_ram_keeps_stage_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ram_count_r != '0) |->
        (stage_count_r + STAGE_COUNT_WIDTH'(rd_pending_r) == STAGE_COUNT_WIDTH'(STAGE_DEPTH)));

    a_words_accounted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r == ram_count_r + COUNT_WIDTH'(rd_pending_r) + COUNT_WIDTH'(stage_count_r));

    a_head_in_stage :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (count_r != '0) |-> (stage_count_r != '0));
`endif

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && o_full))
  else $error("push while full");

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && o_empty))
  else $error("pop while empty");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_WIDTH'(DEPTH));

  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (count_r == $past(
      count_r
  ) + COUNT_WIDTH'($past(
      push
  )) - COUNT_WIDTH'($past(
      pop
  ))));
`endif

endmodule
