// ============================================================================
// extra_flops.svh
// Reset per-channel counter array for glj_head
// ============================================================================

// ============================================================================
// Extra channel state
// ============================================================================

logic [3:0] extra_count_r[NUM_CHANNELS];

always_ff @(posedge i_clk) begin
  if (!i_rst_n) begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      extra_count_r[ch] <= '0;
    end
  end else if (sample_valid) begin
    extra_count_r[slot] <= extra_count_r[slot] + 1'b1;
  end
end
