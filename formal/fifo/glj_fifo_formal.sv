// ============================================================================
// glj_fifo_formal.sv
// glj_fifo proof wrapper with two tracked elements
// ============================================================================

module glj_fifo_formal #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CHECK_WIDTH = WIDTH,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1),
    localparam int TRACKED = 2
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push,
    input  logic [      WIDTH-1:0] i_push_data,
    input  logic                   i_pop,
    input  logic [    TRACKED-1:0] i_pick,
    output logic                   o_full,
    output logic                   o_empty,
    output logic [      WIDTH-1:0] o_pop_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  glj_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_push),
      .i_push_data(i_push_data),
      .o_full     (o_full),
      .i_pop      (i_pop),
      .o_pop_data (o_pop_data),
      .o_empty    (o_empty),
      .o_count    (o_count)
  );

  // ==========================================================================
  // Check enable
  // ==========================================================================

  // Checks start after the first reset, and the proof starts in reset.
  logic checking_r;
  logic checking;

`ifdef FORMAL
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end
  end
`endif

  always_ff @(posedge i_clk) begin
    checking_r <= !i_rst_n || checking_r;
  end

  assign checking = i_rst_n && checking_r;

  // ==========================================================================
  // Occupancy model
  // ==========================================================================

  // Pushes into a full FIFO and pops from an empty one are left to the
  // environment, and the unit must ignore them.
  logic [COUNT_WIDTH-1:0] model_count_r;
  logic                   model_full;
  logic                   model_empty;
  logic                   push;
  logic                   pop;

  assign model_full  = (model_count_r == COUNT_WIDTH'(DEPTH));
  assign model_empty = (model_count_r == '0);
  assign push        = i_push && !model_full;
  assign pop         = i_pop && !model_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  // ==========================================================================
  // Tracked elements
  // ==========================================================================

  // An element is picked on its push, and the model counts the elements
  // still ahead of it. The second pick is only taken while the first
  // element is inside, so the two are always in push order. The arrays are
  // packed because Yosys cannot read a memory inside a property.
  logic [TRACKED-1:0]                  tracked_r;
  logic [TRACKED-1:0][COUNT_WIDTH-1:0] ahead_r;
  logic [TRACKED-1:0][CHECK_WIDTH-1:0] data_r;
  logic [TRACKED-1:0]                  at_head;
  logic [TRACKED-1:0]                  leaves;
  logic [TRACKED-1:0]                  picked;

  for (genvar element = 0; element < TRACKED; element++) begin : g_tracked
    assign at_head[element] = tracked_r[element] && (ahead_r[element] == '0);
    assign leaves[element]  = at_head[element] && pop;

    if (element == 0) begin : g_first
      assign picked[element] = push && i_pick[element] && !tracked_r[element];
    end else begin : g_later
      assign picked[element] = push && i_pick[element] && !tracked_r[element] &&
          tracked_r[element-1] && !leaves[element-1];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tracked_r[element] <= 1'b0;
      end else if (picked[element]) begin
        tracked_r[element] <= 1'b1;
      end else if (leaves[element]) begin
        tracked_r[element] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (picked[element]) begin
        ahead_r[element] <= model_count_r - COUNT_WIDTH'(pop);
        data_r[element]  <= i_push_data[CHECK_WIDTH-1:0];
      end else if (tracked_r[element] && pop && !at_head[element]) begin
        ahead_r[element] <= ahead_r[element] - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Single-expression properties, proven by Yosys and run in Verilator
  a_count :
  assert property (@(posedge i_clk) !checking || (o_count == model_count_r));

  a_full :
  assert property (@(posedge i_clk) !checking || (o_full == model_full));

  a_empty :
  assert property (@(posedge i_clk) !checking || (o_empty == model_empty));

  for (genvar element = 0; element < TRACKED; element++) begin : g_checks
    a_tracked_at_head :
    assert property (@(posedge i_clk)
        !checking || !at_head[element] || (!o_empty && (o_pop_data[CHECK_WIDTH-1:0] == data_r[element])));
  end

  // Reachability
  c_full :
  cover property (@(posedge i_clk) checking && o_full && i_pop);

  c_second_leaves :
  cover property (@(posedge i_clk) checking && leaves[1] && push);

  c_wrap_both :
  cover property (@(posedge i_clk)
      checking && tracked_r[0] && tracked_r[1] && (ahead_r[1] == COUNT_WIDTH'(DEPTH - 1)));

`ifndef FORMAL
  // Temporal forms for simulation
  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking ##1 checking |->
      (o_count == $past(
      o_count
  ) + COUNT_WIDTH'($past(
      push
  )) - COUNT_WIDTH'($past(
      pop
  ))));

  a_full_blocks_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && o_full && i_push && !i_pop |=> o_full && $stable(
      o_pop_data
  ));

  a_empty_blocks_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && o_empty && i_pop && !i_push |=> o_empty);

  for (genvar element = 0; element < TRACKED; element++) begin : g_leave_checks
    a_tracked_leaves_with_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        checking && leaves[element] |-> (o_pop_data[CHECK_WIDTH-1:0] == data_r[element]));
  end
`endif

endmodule
