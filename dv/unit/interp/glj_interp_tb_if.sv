// ============================================================================
// glj_interp_tb_if.sv
// Testbench signals of glj_interp
// ============================================================================

interface glj_interp_tb_if (
    input logic clk
);

  import glj_pkg::*;

  logic                       rst_n;
  glj_head_t                  head;
  glj_cfg_wr_t                cfg_wr;
  glj_loop_cfg_t              loop_cfg;
  glj_disc_t                  disc;
  glj_table_wr_t              fll_wr;
  glj_table_wr_t              mode_wr;
  glj_interp_out_t            interp_out;
  glj_loop_clamp_t            loop_clamp;
  logic                       table_error;

  // Probes inside the unit
  logic                       ctx_wr_en;
  logic            [CH_W-1:0] ctx_wr_ch;
  glj_table_wr_t              dll_wr;

endinterface
