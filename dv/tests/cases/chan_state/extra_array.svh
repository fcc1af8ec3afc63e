// ============================================================================
// extra_array.svh
// Unreset per-channel array for glj_head, outside the wrappers
// ============================================================================

// ============================================================================
// Extra channel table
// ============================================================================

logic [11:0] extra_table  [NUM_CHANNELS];
logic [11:0] extra_read_r;

always_ff @(posedge i_clk) begin
  if (sample_valid) begin
    extra_table[slot] <= in_sample_r[11:0];
  end
  extra_read_r <= extra_table[slot];
end
