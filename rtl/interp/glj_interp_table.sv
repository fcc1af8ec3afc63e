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
    input  logic                                i_clear,
    input  logic               [CH_INDEX_W-1:0] i_clear_index,
    input  logic                                i_rd_en,
    input  logic               [CH_INDEX_W-1:0] i_rd_index,
    input  logic               [     GEN_W-1:0] i_rd_gen,
    output glj_interp_lookup_t                  o_lookup
);

  typedef struct packed {
    logic [GEN_W-1:0] gen;
    glj_unit_kind_e kind;
    logic [UNIT_W-1:0] unit_next;
    logic sat;
    logic [VALUE_W-1:0] value;
  } row_t;

  localparam int ROW_W = $bits(row_t);

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic [CH_INDEX_W-1:0] wr_index;
  row_t                  wr_row;
  row_t                  rd_row;

  assign wr_index = CH_INDEX_W'(i_wr.ch);

  // The unit is advanced on the way in, so the update stage compares only
  assign wr_row = '{
          gen: i_wr.entry.gen,
          kind: i_wr.entry.kind,
          unit_next: i_wr.entry.unit + 1'b1,
          sat: i_wr.entry.sat,
          value: i_wr.entry.value[VALUE_W-1:0]
      };

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(ROW_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr.valid),
      .i_wr_addr(wr_index),
      .i_wr_data(wr_row),
      .i_wr_mask('1),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_index),
      .o_rd_data(rd_row)
  );

  if (VALUE_W < TABLE_VALUE_W) begin : g_unused_value
    logic unused_value;
    assign unused_value = ^i_wr.entry.value[TABLE_VALUE_W-1:VALUE_W];
  end

  // Row written in the channel's current run. The start clears it, because
  // the 4-bit generation of an old row matches again sixteen changes later.
  logic [NUM_CHANNELS-1:0] written_r;
  logic                    rd_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      if (i_clear) begin
        written_r[i_clear_index] <= 1'b0;
      end
      if (i_wr.valid) begin
        written_r[wr_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_written_r <= 1'b0;
    end else if (i_rd_en) begin
      rd_written_r <= written_r[i_rd_index] && !(i_clear && (i_clear_index == i_rd_index));
    end
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================

  logic tag_ok;

  assign tag_ok = rd_written_r && (rd_row.gen == i_rd_gen);

  assign o_lookup.segment_ok = tag_ok && (rd_row.kind == UNIT_SEGMENT);
  assign o_lookup.interval_ok = tag_ok && (rd_row.kind == UNIT_INTERVAL);
  assign o_lookup.unit_next = rd_row.unit_next;
  assign o_lookup.sat = rd_row.sat;
  assign o_lookup.value = TABLE_VALUE_W'($signed(rd_row.value));

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_write_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr.valid |-> (32'(i_wr.ch) < NUM_CHANNELS))
  else $error("table write for channel %0d", i_wr.ch);

  a_read_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> (32'(i_rd_index) < NUM_CHANNELS))
  else $error("table read for channel %0d", i_rd_index);

  // Shadow copy in flops, for comparison with the RAM read
  row_t shadow_r[NUM_CHANNELS];
  row_t expect_row_r;
  logic expect_valid_r;

  always_ff @(posedge i_clk) begin
    if (i_wr.valid) begin
      shadow_r[wr_index] <= wr_row;
    end
    expect_row_r <= shadow_r[i_rd_index];
    if (!i_rst_n) begin
      expect_valid_r <= 1'b0;
    end else begin
      expect_valid_r <= i_rd_en && written_r[i_rd_index] &&
          !(i_clear && (i_clear_index == i_rd_index));
    end
  end

  // A write on the clock of the read of the same row is not seen by it
  a_read_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      expect_valid_r |-> (rd_written_r && (rd_row == expect_row_r)))
  else $error("table row of channel %0d differs from its last write", $past(i_rd_index));
`endif

endmodule
