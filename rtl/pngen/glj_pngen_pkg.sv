// ============================================================================
// glj_pngen_pkg.sv
// Code bank and jump engine types
// ============================================================================

package glj_pngen_pkg;

  import glj_pkg::*;

  // ==========================================================================
  // Code bank
  // ==========================================================================

  // Clocks from a sample at the code bank input to its chip bits
  localparam int PNGEN_LATENCY = 2;

  typedef struct packed {
    logic [LFSR_W-1:0] state_i;
    logic [LFSR_W-1:0] state_q;
    logic [CHIP_W-1:0] index;
  } glj_pngen_ctx_t;

  // Alignment shift MAX_DEGREE - d of states, seeds and polynomials
  localparam int ALIGN_SHIFT_W = $clog2(LFSR_W);

  // Configuration row, with the period and degree stored in the form the
  // step uses
  typedef struct packed {
    logic [LFSR_W-1:0]        poly_i;
    logic [LFSR_W-1:0]        poly_q;
    logic [LFSR_W-1:0]        seed_i;
    logic [LFSR_W-1:0]        seed_q;
    logic [LFSR_W-1:0]        start_i;
    logic [LFSR_W-1:0]        start_q;
    logic [CHIP_W-1:0]        start_chip;
    logic [CHIP_W-1:0]        last_chip;
    logic [ALIGN_SHIFT_W-1:0] shift;
  } glj_pngen_cfg_t;

  // ==========================================================================
  // Jump engine
  // ==========================================================================

  // Powers x^0 .. x^(2*MAX_DEGREE-1) mod g, one table row each
  localparam int JUMP_ROWS = 2 * MAX_DEGREE;
  localparam int JUMP_ROW_W = $clog2(JUMP_ROWS);

  // Product of two residues, degree at most 2*(MAX_DEGREE-1)
  localparam int JUMP_PRODUCT_W = 2 * MAX_DEGREE - 1;

  localparam int JUMP_BIT_W = $clog2(CHIP_W);
  localparam int JUMP_MAX_CYCLES = 64;

  typedef enum logic [2:0] {
    JUMP_IDLE = 3'd0,
    JUMP_TABLE = 3'd1,
    JUMP_POWER = 3'd2,
    JUMP_PRODUCT = 3'd3,
    JUMP_REDUCE = 3'd4
  } glj_jump_state_e;

endpackage
