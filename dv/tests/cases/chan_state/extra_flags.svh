// ============================================================================
// extra_flags.svh
// Per-channel flags sized by the package for glj_head
// ============================================================================

// ============================================================================
// Extra channel flags
// ============================================================================

logic [MAX_CHANNELS-1:0] extra_seen_r;

always_ff @(posedge i_clk) begin
  if (!i_rst_n) begin
    extra_seen_r <= '0;
  end else if (sample_valid) begin
    extra_seen_r[slot] <= 1'b1;
  end
end
