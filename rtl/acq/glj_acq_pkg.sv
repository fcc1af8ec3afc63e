// ============================================================================
// glj_acq_pkg.sv
// Local widths and types of the acquisition engine
// ============================================================================

package glj_acq_pkg;

  import glj_pkg::*;

  // ==========================================================================
  // Capture
  // ==========================================================================

  localparam int ACQ_QUANT_W = 4;
  localparam int ACQ_QUANT_MAX = 7;
  localparam int ACQ_QUANT_MIN = -8;

  localparam int ACQ_WORD_SAMPLES = 4;
  localparam int ACQ_BUF_DEPTH = ACQ_CAPTURE_SAMPLES / ACQ_WORD_SAMPLES;
  localparam int ACQ_BUF_ADDR_W = $clog2(ACQ_BUF_DEPTH);
  localparam int ACQ_BUF_W = 32;
  localparam int ACQ_SAMPLE_COUNT_W = $clog2(ACQ_CAPTURE_SAMPLES) + 1;

  // Clocks from a transfer on s_axis_sample to the capture tap, through
  // glj_head (2), glj_interp (17) and glj_nco (10)
  localparam int ACQ_TAP_DELAY = 29;
  localparam int ACQ_SETTLE_W = $clog2(ACQ_TAP_DELAY);

  // One captured sample, I in the low nibble
  typedef struct packed {
    logic signed [ACQ_QUANT_W-1:0] q;
    logic signed [ACQ_QUANT_W-1:0] i;
  } glj_acq_qsample_t;

  localparam int ACQ_QSAMPLE_W = $bits(glj_acq_qsample_t);

  // ==========================================================================
  // Hypotheses and phases
  // ==========================================================================

  // Half-chip phases below 2P and quarter-chip positions below 4P
  localparam int ACQ_HALF_W = CHIP_W + 1;

  // Hypothesis h below 2W and linear cell index u = 2h or 2h + 1 below 4W
  localparam int ACQ_HYP_W = ACQ_WINDOW_W + 1;
  localparam int ACQ_CELL_W = ACQ_WINDOW_W + 2;

  localparam int ACQ_CELL_BITS = $clog2(ACQ_CELLS);
  localparam int ACQ_DWELL_BITS = $clog2(ACQ_DWELLS);
  localparam int ACQ_DWELL_SAMPLE_BITS = $clog2(ACQ_DWELL_SAMPLES);
  localparam int ACQ_CELL_COUNT_W = 16;

  // ==========================================================================
  // Correlators and energies
  // ==========================================================================

  // x conj(c) of one 4-bit sample is within +-16 per component, and 512 of
  // them within +-8192
  localparam int ACQ_TERM_W = ACQ_QUANT_W + 2;
  localparam int ACQ_CORR_W = ACQ_TERM_W + ACQ_DWELL_SAMPLE_BITS;
  localparam int ACQ_STRADDLE_W = ACQ_CORR_W + 1;

  localparam int ACQ_MULT_W = 16;
  localparam int ACQ_SQUARE_W = 2 * ACQ_MULT_W;
  localparam int ACQ_DWELL_ENERGY_W = ACQ_SQUARE_W;

  // Straddle energies are scaled by 19/64, rounded down, per dwell
  localparam int ACQ_STRADDLE_NUM = 19;
  localparam int ACQ_STRADDLE_SHIFT = 6;

  // Noncoherent sums, two cells a word
  localparam int ACQ_NC_DEPTH = ACQ_CELLS / 2;
  localparam int ACQ_NC_ADDR_W = $clog2(ACQ_NC_DEPTH);
  localparam int ACQ_NC_W = 2 * ACQ_ENERGY_W;

  typedef struct packed {
    logic signed [ACQ_TERM_W-1:0] re;
    logic signed [ACQ_TERM_W-1:0] im;
  } glj_acq_term_t;

  typedef struct packed {
    logic signed [ACQ_CORR_W-1:0] re;
    logic signed [ACQ_CORR_W-1:0] im;
  } glj_acq_corr_t;

  // Terms for the chip pairs (b_I, b_Q) = 00, 01, 10, 11
  localparam int ACQ_CHIP_PAIRS = 4;

  // One cell of a dump on its way through the squaring pipeline
  typedef struct packed {
    logic valid;
    logic first_dwell;
    logic last_dwell;
    logic [ACQ_HYP_W-1:0] hyp;
    logic ord_ok;
    logic str_ok;
  } glj_acq_tag_t;

  // Final energies of one cell pair, ordinary h and straddle h, h + 1
  typedef struct packed {
    logic valid;
    logic [ACQ_HYP_W-1:0] hyp;
    logic ord_ok;
    logic [ACQ_ENERGY_W-1:0] ord;
    logic str_ok;
    logic [ACQ_ENERGY_W-1:0] str;
  } glj_acq_final_t;

  // ==========================================================================
  // Peak list
  // ==========================================================================

  // Peaks closer than one chip are merged
  localparam int ACQ_NEAR_QUARTERS = 4;

  typedef struct packed {
    logic valid;
    logic [ACQ_CELL_W-1:0] quarter;
    logic [ACQ_ENERGY_W-1:0] energy;
  } glj_acq_listed_t;

  // ==========================================================================
  // Control
  // ==========================================================================

  typedef enum logic [2:0] {
    ACQ_IDLE    = 3'd0,
    ACQ_CAPTURE = 3'd1,
    ACQ_STREAM  = 3'd2,
    ACQ_FILL    = 3'd3,
    ACQ_DRAIN   = 3'd4,
    ACQ_DECIDE  = 3'd5,
    ACQ_REPORT  = 3'd6,
    ACQ_ABORT   = 3'd7
  } glj_acq_state_e;

endpackage
