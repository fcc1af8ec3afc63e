// ============================================================================
// glj_acq_peaks.sv
// Top-four peak list, noise floor and cell count
// ============================================================================

module glj_acq_peaks
  import glj_pkg::*;
  import glj_acq_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_clear,
    input  glj_acq_final_t                         i_final,
    input  logic            [       ACQ_POS_W-1:0] i_period4,
    output glj_acq_listed_t [       ACQ_PEAKS-1:0] o_list,
    output logic            [     ACQ_NOISE_W-1:0] o_noise_sum,
    output logic            [ACQ_CELL_COUNT_W-1:0] o_cells,
    output logic                                   o_busy
);

  localparam int PAIR_SUM_W = ACQ_ENERGY_W + 1;
  localparam int NEAR_W = $clog2(ACQ_NEAR_QUARTERS) + 1;
  localparam int RANK_W = $clog2(ACQ_PEAKS);
  localparam int LAST_RANK = ACQ_PEAKS - 1;

  // ==========================================================================
  // Input register (stage 1)
  // ==========================================================================

  glj_acq_final_t final_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_r.valid <= 1'b0;
    end else begin
      final_r.valid <= i_final.valid && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    final_r.hyp    <= i_final.hyp;
    final_r.ord_ok <= i_final.ord_ok;
    final_r.ord    <= i_final.ord;
    final_r.str_ok <= i_final.str_ok;
    final_r.str    <= i_final.str;
  end

  // ==========================================================================
  // Pair merge and pair sum (stage 2)
  // ==========================================================================

  // Ordinary cell h and the straddle cell h, h + 1 are a quarter chip apart,
  // so only the larger of the two is offered to the list.
  logic                    pick_str;
  logic                    cand_valid_r;
  logic [  ACQ_CELL_W-1:0] cand_cell_r;
  logic [ACQ_ENERGY_W-1:0] cand_energy_r;
  logic                    sum_valid_r;
  logic [  PAIR_SUM_W-1:0] pair_sum_r;
  logic [             1:0] pair_cells_r;

  assign pick_str = final_r.str_ok && (final_r.str > final_r.ord);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
    end else begin
      cand_valid_r <= final_r.valid && final_r.ord_ok && !i_clear;
      sum_valid_r  <= final_r.valid && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_cell_r <= {final_r.hyp, pick_str};
    cand_energy_r <= pick_str ? final_r.str : final_r.ord;
    pair_sum_r    <= (final_r.ord_ok ? PAIR_SUM_W'(final_r.ord) : '0) +
        (final_r.str_ok ? PAIR_SUM_W'(final_r.str) : '0);
    pair_cells_r <= {1'b0, final_r.ord_ok} + {1'b0, final_r.str_ok};
  end

  // ==========================================================================
  // Noise floor and cell count (stage 3)
  // ==========================================================================

  logic [     ACQ_NOISE_W-1:0] noise_r;
  logic [       ACQ_NOISE_W:0] noise_sum;
  logic [ACQ_CELL_COUNT_W-1:0] cells_r;

  assign noise_sum = (ACQ_NOISE_W + 1)'(noise_r) + (ACQ_NOISE_W + 1)'(pair_sum_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      noise_r <= '0;
      cells_r <= '0;
    end else if (sum_valid_r) begin
      noise_r <= noise_sum[ACQ_NOISE_W] ? '1 : noise_sum[ACQ_NOISE_W-1:0];
      cells_r <= cells_r + ACQ_CELL_COUNT_W'(pair_cells_r);
    end
  end

  // ==========================================================================
  // Distance limits of the candidate (stage 3)
  // ==========================================================================

  // Candidates arrive in increasing u, so a listed peak is within one chip
  // when its u is at least u - 3, or, across the period wrap, when it is
  // below 4 - (4P - u).
  localparam int NEAR_BACK = ACQ_NEAR_QUARTERS - 1;

  logic                    near_valid_r;
  logic [  ACQ_CELL_W-1:0] near_cell_r;
  logic [ACQ_ENERGY_W-1:0] near_energy_r;
  logic [  ACQ_CELL_W-1:0] near_low_r;
  logic [      NEAR_W-1:0] wrap_limit_r;
  logic [   ACQ_POS_W-1:0] room;

  assign room = i_period4 - ACQ_POS_W'(cand_cell_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_valid_r <= 1'b0;
    end else begin
      near_valid_r <= cand_valid_r && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    near_cell_r <= cand_cell_r;
    near_energy_r <= cand_energy_r;
    near_low_r    <= (cand_cell_r >= ACQ_CELL_W'(NEAR_BACK)) ?
        (cand_cell_r - ACQ_CELL_W'(NEAR_BACK)) : '0;
    wrap_limit_r  <= (room < ACQ_POS_W'(ACQ_NEAR_QUARTERS)) ?
        NEAR_W'(ACQ_POS_W'(ACQ_NEAR_QUARTERS) - room) : '0;
  end

  // ==========================================================================
  // List update (stage 4)
  // ==========================================================================

  // The list is sorted by energy, largest first, with empty slots last. A
  // candidate near a listed peak competes with the highest ranked such peak
  // only, otherwise with the last slot. The winner is inserted behind every
  // peak of equal or larger energy.
  glj_acq_listed_t [ACQ_PEAKS-1:0] list_r;
  glj_acq_listed_t [ACQ_PEAKS-1:0] list_nxt;
  glj_acq_listed_t                 cand;
  logic            [ACQ_PEAKS-1:0] near;
  logic            [ACQ_PEAKS-1:0] beats;
  logic            [   RANK_W-1:0] drop_rank;
  logic            [   RANK_W-1:0] insert_rank;
  logic                            insert;

  assign cand.valid   = 1'b1;
  assign cand.quarter = near_cell_r;
  assign cand.energy  = near_energy_r;

  always_comb begin
    for (int rank = 0; rank < ACQ_PEAKS; rank++) begin
      near[rank] = list_r[rank].valid && ((list_r[rank].quarter >= near_low_r) ||
          (list_r[rank].quarter < ACQ_CELL_W'(wrap_limit_r)));
      beats[rank] = !list_r[rank].valid || (near_energy_r > list_r[rank].energy);
    end
  end

  always_comb begin
    drop_rank = RANK_W'(LAST_RANK);
    for (int rank = LAST_RANK; rank >= 0; rank--) begin
      if (near[rank]) begin
        drop_rank = RANK_W'(rank);
      end
    end

    insert_rank = RANK_W'(LAST_RANK);
    for (int rank = LAST_RANK; rank >= 0; rank--) begin
      if (beats[rank]) begin
        insert_rank = RANK_W'(rank);
      end
    end

    insert = near_valid_r && beats[drop_rank];
  end

  always_comb begin
    list_nxt = list_r;
    if (insert) begin
      for (int rank = 1; rank < ACQ_PEAKS; rank++) begin
        if ((RANK_W'(rank) > insert_rank) && (RANK_W'(rank) <= drop_rank)) begin
          list_nxt[rank] = list_r[rank-1];
        end
      end
      list_nxt[insert_rank] = cand;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      list_r <= '0;
    end else begin
      list_r <= list_nxt;
    end
  end

  assign o_list      = list_r;
  assign o_noise_sum = noise_r;
  assign o_cells     = cells_r;
  assign o_busy      = final_r.valid || cand_valid_r || sum_valid_r || near_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [ACQ_CELL_W-1:0] last_cell_r;
  logic                  seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      seen_r <= 1'b0;
    end else if (near_valid_r) begin
      seen_r      <= 1'b1;
      last_cell_r <= near_cell_r;
    end
  end

  a_cells_increase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (near_valid_r && seen_r) |->
      (near_cell_r > last_cell_r))
  else $error("peak candidates out of order");

  a_inside_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) near_valid_r |->
      (ACQ_POS_W'(near_cell_r) < i_period4))
  else $error("candidate cell %0d beyond 4P", near_cell_r);

  for (genvar rank = 1; rank < ACQ_PEAKS; rank++) begin : g_sorted
    a_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) list_r[rank].valid |->
        (list_r[rank-1].valid && (list_r[rank-1].energy >= list_r[rank].energy)))
    else $error("peak list out of order at rank %0d", rank);
  end
`endif

endmodule
