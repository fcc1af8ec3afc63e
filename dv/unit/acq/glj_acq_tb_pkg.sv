// ============================================================================
// glj_acq_tb_pkg.sv
// Search descriptions and code choices for the acquisition tests
// ============================================================================

package glj_acq_tb_pkg;

  import glj_pkg::*;
  import glj_acq_model_pkg::*;

  localparam string POLY_FILE = "dv/tests/cases/primitive_polys.txt";

  typedef enum int {
    GAIN_NONE,
    GAIN_TARGET,
    GAIN_OTHERS
  } gain_mode_e;

  typedef enum int {
    STOP_NONE,
    STOP_COMMAND,
    STOP_CAPTURE,
    STOP_SEARCH
  } stop_mode_e;

  // ==========================================================================
  // Primitive polynomials
  // ==========================================================================

  class PolyTable;
    int unsigned polys[int][$];

    function new();
      int file;
      int degree;
      int unsigned poly;
      string line;
      file = $fopen(POLY_FILE, "r");
      if (file == 0) begin
        $display("ERROR cannot open %s", POLY_FILE);
        return;
      end
      while (!$feof(
          file
      )) begin
        void'($fgets(line, file));
        if ((line.len() == 0) || (line[0] == "#")) continue;
        if ($sscanf(line, "%d %h", degree, poly) == 2) begin
          polys[degree].push_back(poly);
        end
      end
      $fclose(file);
    endfunction

    function bit has(int degree);
      return polys.exists(degree) && (polys[degree].size() != 0);
    endfunction

    function int unsigned pick(int degree);
      return polys[degree][$urandom_range(polys[degree].size()-1)];
    endfunction
  endclass

  function automatic int unsigned random_seed(int degree);
    int unsigned seed;
    do begin
      seed = $urandom() & ((32'd1 << degree) - 1);
    end while (seed == 0);
    return seed;
  endfunction

  // ==========================================================================
  // One search
  // ==========================================================================

  class SearchSpec;
    string label;
    int ch;
    int gen;
    AcqCode code;
    int window;
    int unsigned offset;
    int unsigned start_index;
    int shift;
    int threshold;
    int timeout;

    // Pilot hypothesis, quarter-chip offset, level and carrier
    longint h_true;
    bit quarter;
    real amplitude;
    real sigma;
    real carrier;
    bit pilot_on;

    // Traffic
    int density;
    int stray;
    bit contention;
    gain_mode_e gain_mode;
    bit need_gain;
    int stop_after;
    int lead_in;
    int gap_after;
    int gap;
    stop_mode_e stop_mode;
    int stop_delay;
    bit sanity;

    function new(string label, AcqCode code, int window);
      this.label       = label;
      this.code        = code;
      this.window      = window;
      this.ch          = $urandom_range(MAX_CHANNELS - 1);
      this.gen         = $urandom_range((1 << GEN_W) - 1);
      this.offset      = $urandom_range(code.period - 1);
      this.start_index = $urandom();
      this.shift       = 9;
      this.threshold   = 12000;
      this.timeout     = 2000;
      this.h_true      = $urandom_range(2 * window - 1);
      this.quarter     = 1'b0;
      this.amplitude   = 1200.0;
      this.sigma       = 2000.0;
      this.carrier     = 0.0;
      this.pilot_on    = 1'b1;
      this.density     = 60;
      this.stray       = 5;
      this.contention  = 1'b0;
      this.gain_mode   = GAIN_NONE;
      this.need_gain   = 1'b0;
      this.stop_after  = -1;
      this.lead_in     = -1;
      this.gap_after   = -1;
      this.gap         = 0;
      this.stop_mode   = STOP_NONE;
      this.stop_delay  = 0;
      this.sanity      = 1'b0;
    endfunction

    function glj_acq_cmd_t command();
      glj_acq_cmd_t cmd;
      cmd.ch          = CH_W'(ch);
      cmd.gen         = GEN_W'(gen);
      cmd.start_index = start_index;
      cmd.window      = ACQ_WINDOW_W'(window);
      cmd.offset      = CHIP_W'(offset);
      cmd.period      = CHIP_W'(code.period);
      cmd.degree      = DEGREE_W'(code.degree);
      cmd.poly_i      = LFSR_W'(code.poly_i);
      cmd.poly_q      = LFSR_W'(code.poly_q);
      cmd.seed_i      = LFSR_W'(code.seed_i);
      cmd.seed_q      = LFSR_W'(code.seed_q);
      cmd.shift       = ACQ_SHIFT_W'(shift);
      cmd.threshold   = ACQ_THRESHOLD_W'(threshold);
      cmd.timeout     = ACQ_TIMEOUT_W'(timeout);
      return cmd;
    endfunction

    function int batches();
      return (2 * window + LAGS - 1) / LAGS;
    endfunction

    // Code phase of the pilot at S0 in quarter-chips. A chip held on two
    // samples is centred between them, so half-chip m sits at phase m/2 - 1/4.
    function longint true_position(longint base0);
      longint ring;
      ring = 4 * longint'(code.period);
      return (2 * ((base0 + h_true) % (2 * longint'(code.period))) + quarter - 1 + ring) % ring;
    endfunction
  endclass

endpackage
