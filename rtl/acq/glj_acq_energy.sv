// ============================================================================
// glj_acq_energy.sv
// Dump squaring, straddle scaling and noncoherent sums
// ============================================================================

module glj_acq_energy
  import glj_pkg::*;
  import glj_acq_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_abort,
    input  logic                                i_dump,
    input  logic           [ACQ_DWELL_BITS-1:0] i_dwell,
    input  logic           [     ACQ_HYP_W-1:0] i_hyp_base,
    input  logic           [     ACQ_HYP_W-1:0] i_window2,
    input  glj_acq_corr_t                       i_cell,
    input  glj_acq_corr_t                       i_next,
    output logic                                o_shift,
    output glj_acq_final_t                      o_final,
    output logic                                o_busy
);

  localparam int SCALED_W = ACQ_DWELL_ENERGY_W + $clog2(ACQ_STRADDLE_NUM) + 1;
  localparam int PIPE_STAGES = 7;

  localparam int STAGE_SQUARE = 2;
  localparam int STAGE_SCALE = 4;
  localparam int STAGE_SUM = 5;
  localparam int STAGE_OUT = 6;

  localparam int SQUARES = 4;
  localparam int ORD_RE = 0;
  localparam int ORD_IM = 1;
  localparam int STR_RE = 2;
  localparam int STR_IM = 3;

  // ==========================================================================
  // Dump sequencing
  // ==========================================================================

  logic                      run_r;
  logic [ ACQ_CELL_BITS-1:0] cell_r;
  logic [ACQ_DWELL_BITS-1:0] dwell_r;
  logic [     ACQ_HYP_W-1:0] hyp_base_r;
  logic [     ACQ_HYP_W-1:0] window2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= 1'b0;
      cell_r <= '0;
    end else if (i_abort) begin
      run_r  <= 1'b0;
      cell_r <= '0;
    end else if (i_dump) begin
      run_r  <= 1'b1;
      cell_r <= '0;
    end else if (run_r) begin
      cell_r <= cell_r + 1'b1;
      if (cell_r == ACQ_CELL_BITS'(ACQ_CELLS - 1)) begin
        run_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dump) begin
      dwell_r    <= i_dwell;
      hyp_base_r <= i_hyp_base;
      window2_r  <= i_window2;
    end
  end

  assign o_shift = run_r;

  // ==========================================================================
  // Cell and straddle sums into the multipliers (stage 0)
  // ==========================================================================

  glj_acq_tag_t                      tag_r       [1:PIPE_STAGES-1];
  glj_acq_tag_t                      tag0;
  logic         [     ACQ_HYP_W-1:0] hyp0;
  logic signed  [ACQ_STRADDLE_W-1:0] straddle_re;
  logic signed  [ACQ_STRADDLE_W-1:0] straddle_im;
  logic         [    ACQ_MULT_W-1:0] square_in   [        SQUARES];
  logic         [  ACQ_SQUARE_W-1:0] square_out  [        SQUARES];

  assign hyp0 = hyp_base_r + ACQ_HYP_W'(cell_r);

  always_comb begin
    tag0.valid       = run_r;
    tag0.first_dwell = (dwell_r == '0);
    tag0.last_dwell  = (dwell_r == ACQ_DWELL_BITS'(ACQ_DWELLS - 1));
    tag0.hyp         = hyp0;
    tag0.ord_ok      = (hyp0 < window2_r);
    tag0.str_ok      = (cell_r != ACQ_CELL_BITS'(ACQ_CELLS - 1)) && ((hyp0 + 1'b1) < window2_r);
  end

  assign straddle_re = ACQ_STRADDLE_W'(i_cell.re) + ACQ_STRADDLE_W'(i_next.re);
  assign straddle_im = ACQ_STRADDLE_W'(i_cell.im) + ACQ_STRADDLE_W'(i_next.im);

  assign square_in[ORD_RE] = ACQ_MULT_W'(i_cell.re);
  assign square_in[ORD_IM] = ACQ_MULT_W'(i_cell.im);
  assign square_in[STR_RE] = ACQ_MULT_W'(straddle_re);
  assign square_in[STR_IM] = ACQ_MULT_W'(straddle_im);

  for (genvar square = 0; square < SQUARES; square++) begin : g_square
    glj_mult #(
        .A_W   (ACQ_MULT_W),
        .B_W   (ACQ_MULT_W),
        .SIGNED(1'b1)
    ) u_mult (
        .i_clk(i_clk),
        .i_a  (square_in[square]),
        .i_b  (square_in[square]),
        .o_p  (square_out[square])
    );
  end

  // ==========================================================================
  // Tag pipeline
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage < PIPE_STAGES; stage++) begin
        tag_r[stage].valid <= 1'b0;
      end
    end else if (i_abort) begin
      for (int stage = 1; stage < PIPE_STAGES; stage++) begin
        tag_r[stage].valid <= 1'b0;
      end
    end else begin
      tag_r[1].valid <= tag0.valid;
      for (int stage = 2; stage < PIPE_STAGES; stage++) begin
        tag_r[stage].valid <= tag_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[1].first_dwell <= tag0.first_dwell;
    tag_r[1].last_dwell  <= tag0.last_dwell;
    tag_r[1].hyp         <= tag0.hyp;
    tag_r[1].ord_ok      <= tag0.ord_ok;
    tag_r[1].str_ok      <= tag0.str_ok;
    for (int stage = 2; stage < PIPE_STAGES; stage++) begin
      tag_r[stage].first_dwell <= tag_r[stage-1].first_dwell;
      tag_r[stage].last_dwell  <= tag_r[stage-1].last_dwell;
      tag_r[stage].hyp         <= tag_r[stage-1].hyp;
      tag_r[stage].ord_ok      <= tag_r[stage-1].ord_ok;
      tag_r[stage].str_ok      <= tag_r[stage-1].str_ok;
    end
  end

  // ==========================================================================
  // Energies and the straddle scale (stages 2 to 4)
  // ==========================================================================

  logic [ACQ_DWELL_ENERGY_W-1:0] ord3_r;
  logic [ACQ_DWELL_ENERGY_W-1:0] str3_r;
  logic [ACQ_DWELL_ENERGY_W-1:0] ord4_r;
  logic [          SCALED_W-1:0] str4_r;
  logic [          SCALED_W-1:0] str_times3_r;
  logic [ACQ_DWELL_ENERGY_W-1:0] ord5_r;
  logic [          SCALED_W-1:0] str_times19;
  logic [ACQ_DWELL_ENERGY_W-1:0] str5_r;

  always_ff @(posedge i_clk) begin
    ord3_r <= square_out[ORD_RE] + square_out[ORD_IM];
    str3_r <= square_out[STR_RE] + square_out[STR_IM];
  end

  // 19 E = 16 E + 3 E, in two adds
  always_ff @(posedge i_clk) begin
    ord4_r       <= ord3_r;
    str4_r       <= SCALED_W'(str3_r);
    str_times3_r <= SCALED_W'(str3_r) + (SCALED_W'(str3_r) << 1);
  end

  assign str_times19 = (str4_r << 4) + str_times3_r;

  always_ff @(posedge i_clk) begin
    ord5_r <= ord4_r;
    str5_r <= ACQ_DWELL_ENERGY_W'(str_times19 >> ACQ_STRADDLE_SHIFT);
  end

  // ==========================================================================
  // Noncoherent sums, two cells a word (stages 4 to 6)
  // ==========================================================================

  // Cells 2w and 2w + 1 pass on consecutive clocks. The word is read for the
  // even cell and written after the odd one. Dumps are 512 clocks apart, so a
  // word is never read before its previous write has landed.
  logic                     nc_rd_en;
  logic [ACQ_NC_ADDR_W-1:0] nc_rd_addr;
  logic                     nc_wr_en;
  logic [ACQ_NC_ADDR_W-1:0] nc_wr_addr;
  logic [     ACQ_NC_W-1:0] ord_rd_word;
  logic [     ACQ_NC_W-1:0] str_rd_word;
  logic [     ACQ_NC_W-1:0] ord_wr_word;
  logic [     ACQ_NC_W-1:0] str_wr_word;

  assign nc_rd_en = tag_r[STAGE_SCALE].valid && !tag_r[STAGE_SCALE].first_dwell &&
      !tag_r[STAGE_SCALE].hyp[0];
  assign nc_rd_addr = tag_r[STAGE_SCALE].hyp[ACQ_CELL_BITS-1:1];

  logic [ACQ_ENERGY_W-1:0] ord_prev;
  logic [ACQ_ENERGY_W-1:0] str_prev;
  logic [ACQ_ENERGY_W-1:0] ord6_r;
  logic [ACQ_ENERGY_W-1:0] str6_r;
  logic [ACQ_ENERGY_W-1:0] ord_even_r;
  logic [ACQ_ENERGY_W-1:0] str_even_r;

  always_comb begin
    if (tag_r[STAGE_SUM].first_dwell) begin
      ord_prev = '0;
      str_prev = '0;
    end else if (tag_r[STAGE_SUM].hyp[0]) begin
      ord_prev = ord_rd_word[ACQ_NC_W-1:ACQ_ENERGY_W];
      str_prev = str_rd_word[ACQ_NC_W-1:ACQ_ENERGY_W];
    end else begin
      ord_prev = ord_rd_word[ACQ_ENERGY_W-1:0];
      str_prev = str_rd_word[ACQ_ENERGY_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    ord6_r <= ord_prev + ACQ_ENERGY_W'(ord5_r);
    str6_r <= str_prev + ACQ_ENERGY_W'(str5_r);
  end

  always_ff @(posedge i_clk) begin
    if (tag_r[STAGE_OUT].valid && !tag_r[STAGE_OUT].hyp[0]) begin
      ord_even_r <= ord6_r;
      str_even_r <= str6_r;
    end
  end

  assign nc_wr_en = tag_r[STAGE_OUT].valid && !tag_r[STAGE_OUT].last_dwell &&
      tag_r[STAGE_OUT].hyp[0];
  assign nc_wr_addr = tag_r[STAGE_OUT].hyp[ACQ_CELL_BITS-1:1];
  assign ord_wr_word = {ord6_r, ord_even_r};
  assign str_wr_word = {str6_r, str_even_r};

  glj_ram_1r1w #(
      .DEPTH(ACQ_NC_DEPTH),
      .WIDTH(ACQ_NC_W)
  ) u_ord_ram (
      .i_clk    (i_clk),
      .i_wr_en  (nc_wr_en),
      .i_wr_addr(nc_wr_addr),
      .i_wr_data(ord_wr_word),
      .i_wr_mask('1),
      .i_rd_en  (nc_rd_en),
      .i_rd_addr(nc_rd_addr),
      .o_rd_data(ord_rd_word)
  );

  glj_ram_1r1w #(
      .DEPTH(ACQ_NC_DEPTH),
      .WIDTH(ACQ_NC_W)
  ) u_str_ram (
      .i_clk    (i_clk),
      .i_wr_en  (nc_wr_en),
      .i_wr_addr(nc_wr_addr),
      .i_wr_data(str_wr_word),
      .i_wr_mask('1),
      .i_rd_en  (nc_rd_en),
      .i_rd_addr(nc_rd_addr),
      .o_rd_data(str_rd_word)
  );

  // ==========================================================================
  // Final energies
  // ==========================================================================

  always_comb begin
    o_final.valid  = tag_r[STAGE_OUT].valid && tag_r[STAGE_OUT].last_dwell;
    o_final.hyp    = tag_r[STAGE_OUT].hyp;
    o_final.ord_ok = tag_r[STAGE_OUT].ord_ok;
    o_final.ord    = ord6_r;
    o_final.str_ok = tag_r[STAGE_OUT].str_ok;
    o_final.str    = str6_r;
  end

  always_comb begin
    o_busy = run_r;
    for (int stage = 1; stage < PIPE_STAGES; stage++) begin
      o_busy = o_busy || tag_r[stage].valid;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_dump_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dump |-> !o_busy)
  else $error("dump while the previous dump is still being squared");

  a_square_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_r[STAGE_SQUARE].valid |->
      (!square_out[ORD_RE][ACQ_SQUARE_W-1] && !square_out[ORD_IM][ACQ_SQUARE_W-1] &&
       !square_out[STR_RE][ACQ_SQUARE_W-1] && !square_out[STR_IM][ACQ_SQUARE_W-1]))
  else $error("negative square");

  logic even_out;

  assign even_out = tag_r[STAGE_OUT].valid && !tag_r[STAGE_OUT].hyp[0];

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nc_wr_en |-> $past(even_out))
  else $error("noncoherent word written without its even cell");

  logic [ACQ_ENERGY_W:0] ord_wide;
  logic [ACQ_ENERGY_W:0] str_wide;

  assign ord_wide = (ACQ_ENERGY_W + 1)'(ord_prev) + (ACQ_ENERGY_W + 1)'(ord5_r);
  assign str_wide = (ACQ_ENERGY_W + 1)'(str_prev) + (ACQ_ENERGY_W + 1)'(str5_r);

  a_energy_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_r[STAGE_SUM].valid |->
      (!ord_wide[ACQ_ENERGY_W] && !str_wide[ACQ_ENERGY_W]))
  else $error("noncoherent sum overflow");
`endif

endmodule
