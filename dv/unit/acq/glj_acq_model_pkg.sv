// ============================================================================
// glj_acq_model_pkg.sv
// Integer model of capture, search and decision
// ============================================================================

package glj_acq_model_pkg;

  import glj_pkg::*;

  localparam int CAPTURE = 8192;
  localparam int LAGS = 256;
  localparam int DWELL = 512;
  localparam int DWELLS = 16;
  localparam int PEAKS = 4;
  localparam longint NOISE_MAX = (longint'(1) << 44) - 1;
  localparam longint THRESHOLD_ONE = 4096;
  localparam int STRADDLE_NUM = 19;
  localparam int STRADDLE_DEN = 64;

  typedef int unsigned uint_t;

  // ==========================================================================
  // Code
  // ==========================================================================

  // Galois LFSR pair truncated to the period, one table entry per chip
  class AcqCode;
    int           degree;
    int unsigned  poly_i;
    int unsigned  poly_q;
    int unsigned  seed_i;
    int unsigned  seed_q;
    int unsigned  period;
    byte unsigned chips  [];

    function new(int degree, int unsigned poly_i, int unsigned poly_q, int unsigned seed_i,
                 int unsigned seed_q, int unsigned period);
      this.degree = degree;
      this.poly_i = poly_i;
      this.poly_q = poly_q;
      this.seed_i = seed_i;
      this.seed_q = seed_q;
      this.period = period;
      build();
    endfunction

    function void build();
      int unsigned mask;
      int unsigned state_i;
      int unsigned state_q;
      int unsigned top_i;
      int unsigned top_q;
      mask    = (degree == 32) ? '1 : ((32'd1 << degree) - 1);
      state_i = seed_i;
      state_q = seed_q;
      chips   = new[period];
      for (int unsigned chip = 0; chip < period; chip++) begin
        top_i       = (state_i >> (degree - 1)) & 1;
        top_q       = (state_q >> (degree - 1)) & 1;
        chips[chip] = byte'(top_i | (top_q << 1));
        state_i     = ((state_i << 1) & mask) ^ (top_i != 0 ? poly_i : 0);
        state_q     = ((state_q << 1) & mask) ^ (top_q != 0 ? poly_q : 0);
      end
    endfunction

    // Chip bits of half-chip n, b_I in bit 0 and b_Q in bit 1
    function byte unsigned half_chip(longint n);
      longint half_period;
      longint chip;
      half_period = 2 * longint'(period);
      chip = ((n % half_period + half_period) % half_period) / 2;
      return chips[chip];
    endfunction
  endclass

  // ==========================================================================
  // Search description and outcome
  // ==========================================================================

  class AcqPeakModel;
    bit     valid;
    longint position;
    longint energy;
  endclass

  class AcqOutcome;
    int unsigned s0;
    longint h0;
    longint base0;
    int qi[CAPTURE];
    int qq[CAPTURE];
    longint ord_energy[];
    longint str_energy[];
    bit ord_ok[];
    bit str_ok[];
    longint noise_sum;
    int cells;
    AcqPeakModel peaks[PEAKS];
    bit detected;
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================

  // Round half up, then saturate to 4 bits
  function automatic int quantise(int x, int shift);
    longint numerator;
    longint denominator;
    longint q;
    numerator   = 2 * longint'(x) + (longint'(1) << shift);
    denominator = longint'(1) << (shift + 1);
    if (numerator >= 0) begin
      q = numerator / denominator;
    end else begin
      q = -((-numerator + denominator - 1) / denominator);
    end
    if (q > 7) q = 7;
    if (q < -8) q = -8;
    return int'(q);
  endfunction

  function automatic longint modulo(longint value, longint base);
    return ((value % base) + base) % base;
  endfunction

  function automatic longint ring_distance(longint a, longint b, longint base);
    longint d;
    d = modulo(a - b, base);
    return (d < base - d) ? d : base - d;
  endfunction

  class AcqModel;

    // Sorted list, largest first, a new entry behind equal ones
    static function void offer(ref AcqPeakModel list[$], input longint energy, longint position,
                               longint ring);
      int near_rank;
      int insert_at;
      AcqPeakModel peak;
      near_rank = -1;
      foreach (list[rank]) begin
        if ((near_rank < 0) && (ring_distance(position, list[rank].position, ring) < 4)) begin
          near_rank = rank;
        end
      end
      if (near_rank >= 0) begin
        if (energy <= list[near_rank].energy) return;
        list.delete(near_rank);
      end else if (list.size() == PEAKS) begin
        if (energy <= list[PEAKS-1].energy) return;
        list.delete(PEAKS - 1);
      end
      insert_at = list.size();
      foreach (list[rank]) begin
        if ((insert_at == list.size()) && (energy > list[rank].energy)) begin
          insert_at = rank;
        end
      end
      peak          = new();
      peak.valid    = 1'b1;
      peak.energy   = energy;
      peak.position = position;
      list.insert(insert_at, peak);
    endfunction

    static function AcqOutcome run(glj_acq_cmd_t cmd, AcqCode code, int unsigned s0,
                                   int raw_i[CAPTURE], int raw_q[CAPTURE]);
      AcqOutcome outcome;
      longint half_period;
      longint ring;
      int hypotheses;
      int batches;
      longint nc_ord[];
      longint nc_str[];
      int code_i[];
      int code_q[];
      longint re[LAGS];
      longint im[LAGS];
      AcqPeakModel list[$];

      outcome       = new();
      half_period   = 2 * longint'(cmd.period);
      ring          = 4 * longint'(cmd.period);
      hypotheses    = 2 * int'(cmd.window);
      batches       = (hypotheses + LAGS - 1) / LAGS;

      outcome.s0    = s0;
      outcome.h0    = modulo(longint'(uint_t'(s0 - cmd.start_index)), half_period);
      outcome.base0 = modulo(2 * longint'(cmd.offset) + outcome.h0, half_period);
      for (int k = 0; k < CAPTURE; k++) begin
        outcome.qi[k] = quantise(raw_i[k], int'(cmd.shift));
        outcome.qq[k] = quantise(raw_q[k], int'(cmd.shift));
      end

      nc_ord             = new[batches * LAGS];
      nc_str             = new[batches * LAGS];
      outcome.ord_energy = new[batches * LAGS];
      outcome.str_energy = new[batches * LAGS];
      outcome.ord_ok     = new[batches * LAGS];
      outcome.str_ok     = new[batches * LAGS];
      code_i             = new[CAPTURE + LAGS];
      code_q             = new[CAPTURE + LAGS];

      // Correlate, square and sum per dwell
      for (int batch = 0; batch < batches; batch++) begin
        longint base;
        base = modulo(outcome.base0 + LAGS * batch, half_period);
        for (int n = 0; n < CAPTURE + LAGS; n++) begin
          byte unsigned bits;
          bits      = code.half_chip(base + n);
          code_i[n] = ((bits & 1) != 0) ? -1 : 1;
          code_q[n] = ((bits & 2) != 0) ? -1 : 1;
        end
        for (int dwell = 0; dwell < DWELLS; dwell++) begin
          for (int lag = 0; lag < LAGS; lag++) begin
            re[lag] = 0;
            im[lag] = 0;
            for (int k = dwell * DWELL; k < (dwell + 1) * DWELL; k++) begin
              re[lag] += outcome.qi[k] * code_i[lag+k] + outcome.qq[k] * code_q[lag+k];
              im[lag] += outcome.qq[k] * code_i[lag+k] - outcome.qi[k] * code_q[lag+k];
            end
          end
          for (int lag = 0; lag < LAGS; lag++) begin
            longint sum_re;
            longint sum_im;
            nc_ord[batch*LAGS+lag] += re[lag] * re[lag] + im[lag] * im[lag];
            if (lag < LAGS - 1) begin
              sum_re = re[lag] + re[lag+1];
              sum_im = im[lag] + im[lag+1];
              nc_str[batch*LAGS+lag] +=
                  (STRADDLE_NUM * (sum_re * sum_re + sum_im * sum_im)) / STRADDLE_DEN;
            end
          end
        end
      end

      // Final energies, noise floor, cells and peak list in hypothesis order
      outcome.noise_sum = 0;
      outcome.cells = 0;
      for (int h = 0; h < batches * LAGS; h++) begin
        longint position;
        outcome.ord_energy[h] = nc_ord[h];
        outcome.str_energy[h] = nc_str[h];
        outcome.ord_ok[h] = (h < hypotheses);
        outcome.str_ok[h] = ((h % LAGS) != LAGS - 1) && (h + 1 < hypotheses);
        if (!outcome.ord_ok[h]) continue;
        outcome.noise_sum += nc_ord[h];
        outcome.cells++;
        if (outcome.str_ok[h]) begin
          outcome.noise_sum += nc_str[h];
          outcome.cells++;
        end
        if (outcome.noise_sum > NOISE_MAX) outcome.noise_sum = NOISE_MAX;
        // An ordinary cell peaks a quarter-chip below its hypothesis, the
        // straddle cell on it
        position = 2 * modulo(outcome.base0 + h, half_period);
        if (outcome.str_ok[h] && (nc_str[h] > nc_ord[h])) begin
          offer(list, nc_str[h], position, ring);
        end else begin
          offer(list, nc_ord[h], modulo(position - 1, ring), ring);
        end
      end

      for (int rank = 0; rank < PEAKS; rank++) begin
        if (rank < list.size()) begin
          outcome.peaks[rank] = list[rank];
        end else begin
          outcome.peaks[rank] = new();
        end
      end

      outcome.detected = outcome.peaks[0].valid && (outcome.peaks[0].energy != 0) &&
          (outcome.peaks[0].energy * outcome.cells * THRESHOLD_ONE >=
           longint'(cmd.threshold) * outcome.noise_sum);
      return outcome;
    endfunction

  endclass

endpackage
