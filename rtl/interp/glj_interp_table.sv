// ============================================================================
// glj_interp_table.sv
// Per-channel loop table entry with tag lookup
// ============================================================================

module glj_interp_table
  import glj_pkg::*;
  import glj_interp_pkg::*;
#(
    parameter int NUM_CHANNELS = 32,
    parameter int VALUE_W = TABLE_VALUE_W,
    localparam int CH_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  glj_table_wr_t                       i_wr,
    input  logic               [CH_INDEX_W-1:0] i_rd_index,
    input  logic               [     GEN_W-1:0] i_rd_gen,
    output glj_interp_lookup_t                  o_lookup
);

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic                            valid_r  [NUM_CHANNELS];
  logic           [     GEN_W-1:0] gen_r    [NUM_CHANNELS];
  glj_unit_kind_e                  kind_r   [NUM_CHANNELS];
  logic           [    UNIT_W-1:0] unit_r   [NUM_CHANNELS];
  logic           [   VALUE_W-1:0] value_r  [NUM_CHANNELS];
  logic           [CH_INDEX_W-1:0] wr_index;

  assign wr_index = CH_INDEX_W'(i_wr.ch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        valid_r[ch] <= 1'b0;
      end
    end else if (i_wr.valid) begin
      valid_r[wr_index] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr.valid) begin
      gen_r[wr_index]   <= i_wr.entry.gen;
      kind_r[wr_index]  <= i_wr.entry.kind;
      unit_r[wr_index]  <= i_wr.entry.unit;
      value_r[wr_index] <= i_wr.entry.value[VALUE_W-1:0];
    end
  end

  if (VALUE_W < TABLE_VALUE_W) begin : g_unused_value
    logic unused_value;
    assign unused_value = ^i_wr.entry.value[TABLE_VALUE_W-1:VALUE_W];
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================

  logic tag_ok;

  assign tag_ok = valid_r[i_rd_index] && (gen_r[i_rd_index] == i_rd_gen);

  assign o_lookup.segment_ok = tag_ok && (kind_r[i_rd_index] == UNIT_SEGMENT);
  assign o_lookup.interval_ok = tag_ok && (kind_r[i_rd_index] == UNIT_INTERVAL);
  assign o_lookup.unit_next = unit_r[i_rd_index] + 1'b1;
  assign o_lookup.value = TABLE_VALUE_W'($signed(value_r[i_rd_index]));

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_write_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr.valid |-> (32'(i_wr.ch) < NUM_CHANNELS))
  else $error("table write for channel %0d", i_wr.ch);
`endif

endmodule
