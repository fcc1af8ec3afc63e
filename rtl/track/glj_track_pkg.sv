// ============================================================================
// glj_track_pkg.sv
// Correlator context and timing of glj_track
// ============================================================================

package glj_track_pkg;

  import glj_pkg::*;
  import glj_pngen_pkg::*;

  // Sample at the input to its segment result
  localparam int TRACK_LATENCY = PNGEN_LATENCY + 2;

  // One despread term, the sum of two IQ_W values either sign
  localparam int TERM_W = IQ_W + 2;

  typedef struct packed {
    logic signed [TERM_W-1:0] q;
    logic signed [TERM_W-1:0] i;
  } glj_track_term_t;

  // Sideband that travels with a chip to the accumulate stage
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic [INDEX_W-1:0] index;
    glj_loop_e loop_mode;
    logic [UNIT_W-1:0] seg_unit;
    logic [UNIT_W-1:0] interval_unit;
    logic [INTERVAL_W-1:0] seg_in_interval;
    logic interval_last;
    logic seg_first;
    logic seg_mid;
    logic seg_last;
    logic [SEG_TIME_W-1:0] seg_time;
    logic sat;
  } glj_track_tag_t;

  typedef struct packed {
    glj_acc_t early;
    glj_acc_t prompt;
    glj_acc_t late;
    logic [CHIP_W-1:0] mid_chip;
    logic sat;
  } glj_track_ctx_t;

endpackage
