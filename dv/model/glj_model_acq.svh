// ============================================================================
// glj_model_acq.svh
// Capture, search and decision of one acquisition attempt
// ============================================================================

typedef struct {
  longint energy;
  int unsigned position;
} acq_peak_t;

class glj_model_acq;
  localparam int unsigned MAX_PERIOD = 32'h0010_0000;

  // Attempt
  int unsigned period;
  int unsigned window;
  int unsigned offset;
  int unsigned start_index;
  int unsigned capture_index;
  int unsigned half_chip;
  int unsigned shift;
  int unsigned threshold;
  int nco_freq;

  // Input samples, then the quantised capture
  int raw_i[CAPTURE_SAMPLES];
  int raw_q[CAPTURE_SAMPLES];
  int cap_i[CAPTURE_SAMPLES];
  int cap_q[CAPTURE_SAMPLES];

  // Code over one period and 4,096 chips more
  int code_i[];
  int code_q[];

  // Hypothesis j sits at half-chip H_j = (2 W0 + h0 + j) mod 2P. X_j is its
  // cell and Y_j the straddle of j and j + 1, when it exists.
  longint unsigned base;
  longint dwell_re[];
  longint dwell_im[];
  longint cell_energy[];
  longint pair_energy[];
  bit pair_valid[];

  // Records that matched
  static int unsigned matched_at = 0;

  // Results
  int unsigned cells;
  int unsigned pairs;
  longint unsigned noise_sum;
  longint top_energy;
  bit detected;
  acq_peak_t peaks[$];

  // ==========================================================================
  // Parameters of the attempt
  // ==========================================================================

  // Largest k with SETPOINT >= ceil(385.318 (k + 1.5)), else 0
  static function int unsigned shift_of(int setpoint);
    int unsigned result;
    result = 0;
    for (int k = 1; k <= SHIFT_MAX; k++) begin
      if (real'(setpoint) >= $ceil(SHIFT_STEP * (real'(k) + SHIFT_BIAS))) result = k;
    end
    return result;
  endfunction

  static function int unsigned batches(int unsigned window_chips);
    return (2 * window_chips + BATCH_HYPOTHESES - 1) / BATCH_HYPOTHESES;
  endfunction

  static function int unsigned handoff_lead(int unsigned window_chips);
    return CAPTURE_SAMPLES + batches(window_chips) * HANDOFF_BATCH_SAMPLES + HANDOFF_TAIL_SAMPLES;
  endfunction

  // Start index and quarter-chip code phase of the handoff
  function void handoff(int unsigned position, output int unsigned index,
                        output int unsigned quarter);
    longint unsigned lead;
    lead = longint'(handoff_lead(window));
    index = capture_index + 32'(lead);
    quarter = 32'((longint'(position) + 2 * lead) % (4 * longint'(period)));
  endfunction

  // ==========================================================================
  // Capture
  // ==========================================================================

  // floor(x / 2^s + 1/2) on the 4-bit range
  function int quantise(longint value);
    longint level;
    level = (2 * value + (longint'(1) <<< shift)) >>> (shift + 1);
    if (level < longint'(QUANT_MIN)) level = longint'(QUANT_MIN);
    if (level > longint'(QUANT_MAX)) level = longint'(QUANT_MAX);
    return int'(level);
  endfunction

  function void quantise_capture();
    int unsigned phase;
    chip_value_t x;
    for (int m = 0; m < CAPTURE_SAMPLES; m++) begin
      phase = (capture_index + 32'(m) - start_index) * 32'(nco_freq);
      x = glj_model_chip::derotate(chip_make(longint'(raw_i[m]), longint'(raw_q[m])), phase);
      cap_i[m] = quantise(x.re);
      cap_q[m] = quantise(x.im);
    end
  endfunction

  function void load_code(glj_model_code code);
    int length;
    cplx_t chip;
    length = int'(period) + CAPTURE_SAMPLES / 2 + 1;
    code_i = new[length];
    code_q = new[length];
    code.jump(0);
    for (int t = 0; t < length; t++) begin
      chip = code.value();
      code_i[t] = int'(chip.re);
      code_q[t] = int'(chip.im);
      code.step();
    end
  endfunction

  // ==========================================================================
  // Search
  // ==========================================================================

  function longint square(longint re, longint im);
    return re * re + im * im;
  endfunction

  // Z_{j,k}, then X_j and Y_j
  function void correlate();
    int total;
    longint unsigned hypothesis;
    int chip;
    int at;
    int next;
    longint sum_re;
    longint sum_im;

    total = 2 * int'(window);
    dwell_re = new[total * NONCOHERENT_BLOCKS];
    dwell_im = new[total * NONCOHERENT_BLOCKS];
    cell_energy = new[total];
    pair_energy = new[total];
    pair_valid = new[total];
    base = (2 * longint'(offset) + longint'(half_chip)) % (2 * longint'(period));

    for (int j = 0; j < total; j++) begin
      hypothesis = (base + longint'(j)) % (2 * longint'(period));
      for (int k = 0; k < NONCOHERENT_BLOCKS; k++) begin
        sum_re = 0;
        sum_im = 0;
        for (int m = k * COHERENT_SAMPLES; m < (k + 1) * COHERENT_SAMPLES; m++) begin
          chip = int'((hypothesis + longint'(m)) >> 1);
          sum_re += longint'(cap_i[m] * code_i[chip] + cap_q[m] * code_q[chip]);
          sum_im += longint'(cap_q[m] * code_i[chip] - cap_i[m] * code_q[chip]);
        end
        dwell_re[j*NONCOHERENT_BLOCKS+k] = sum_re;
        dwell_im[j*NONCOHERENT_BLOCKS+k] = sum_im;
      end
    end

    for (int j = 0; j < total; j++) begin
      cell_energy[j] = 0;
      pair_energy[j] = 0;
      pair_valid[j] = j + 1 < total && (j + 1) % BATCH_HYPOTHESES != 0;
      for (int k = 0; k < NONCOHERENT_BLOCKS; k++) begin
        at = j * NONCOHERENT_BLOCKS + k;
        next = at + NONCOHERENT_BLOCKS;
        cell_energy[j] += square(dwell_re[at], dwell_im[at]);
        if (pair_valid[j]) begin
          pair_energy[j] += (STRADDLE_WEIGHT * square(
              dwell_re[at] + dwell_re[next], dwell_im[at] + dwell_im[next]
          )) >>> STRADDLE_SHIFT;
        end
      end
    end
  endfunction

  // Positions of X_j and Y_j in quarter-chips modulo 4P
  function int unsigned cell_position(int j);
    longint unsigned circle;
    circle = 4 * longint'(period);
    return 32'((2 * ((base + longint'(j)) % (2 * longint'(period))) + circle - 1) % circle);
  endfunction

  function int unsigned pair_position(int j);
    return 32'((2 * ((base + longint'(j)) % (2 * longint'(period)))) % (4 * longint'(period)));
  endfunction

  function int unsigned quarter_distance(int unsigned a, int unsigned b);
    longint unsigned circle;
    longint unsigned d;
    circle = 4 * longint'(period);
    d = (a >= b) ? 64'(a - b) : 64'(b - a);
    if (d > circle - d) d = circle - d;
    return 32'(d);
  endfunction

  // One cell into the peak list. Near a listed peak it only replaces the
  // highest-ranked near one, and only when larger.
  function void offer(input acq_peak_t candidate);
    int rival;
    int slot;
    rival = -1;
    foreach (peaks[k]) begin
      if (rival < 0 && longint'(quarter_distance(peaks[k].position, candidate.position)) <
          NEAR_QUARTERS) begin
        rival = k;
      end
    end
    if (rival >= 0) begin
      if (candidate.energy <= peaks[rival].energy) return;
      peaks.delete(rival);
    end else if (peaks.size() == ACQ_PEAKS) begin
      if (candidate.energy <= peaks[ACQ_PEAKS-1].energy) return;
      void'(peaks.pop_back());
    end
    slot = peaks.size();
    while (slot > 0 && peaks[slot-1].energy < candidate.energy) slot--;
    peaks.insert(slot, candidate);
  endfunction

  function void add_noise(longint energy);
    noise_sum += longint'(energy);
    if (noise_sum > NOISE_SUM_MAX) noise_sum = NOISE_SUM_MAX;
  endfunction

  function void decide();
    acq_peak_t candidate;
    logic [127:0] top;
    logic [127:0] limit;
    noise_sum = 0;
    peaks.delete();

    // Larger of X_j and Y_j, X_j on a tie
    for (int j = 0; j < 2 * int'(window); j++) begin
      add_noise(cell_energy[j]);
      candidate.energy = cell_energy[j];
      candidate.position = cell_position(j);
      if (pair_valid[j]) begin
        add_noise(pair_energy[j]);
        if (pair_energy[j] > cell_energy[j]) begin
          candidate.energy = pair_energy[j];
          candidate.position = pair_position(j);
        end
      end
      offer(candidate);
    end

    // Threshold
    top_energy = (peaks.size() > 0) ? peaks[0].energy : 0;
    top = (128'(top_energy) * 128'(cells)) << THRESHOLD_SHIFT;
    limit = 128'(threshold) * 128'(noise_sum);
    detected = top_energy > 0 && top >= limit;
  endfunction

  function void run(glj_model_code code);
    if (period > MAX_PERIOD) $fatal(1, "model: acquisition of period %0d not modelled", period);
    quantise_capture();
    load_code(code);
    correlate();
    pairs = 2 * window - batches(window);
    cells = 2 * window + pairs;
    decide();
  endfunction

  // ==========================================================================
  // Comparison with the design's record
  // ==========================================================================

  function string compare(acq_seen_t seen);
    string diff;
    diff = "";
    if (seen.cells != cells) diff = {diff, " cells"};
    if (seen.noise_sum != noise_sum) diff = {diff, " noise sum"};
    if (seen.detected != detected) diff = {diff, " detected"};
    for (int k = 0; k < ACQ_PEAKS; k++) begin
      if (k < peaks.size()) begin
        if (seen.position[k] != peaks[k].position) diff = {diff, $sformatf(" peak %0d position", k)};
        if (seen.energy[k] != 64'(peaks[k].energy)) diff = {diff, $sformatf(" peak %0d energy", k)};
      end else if (seen.energy[k] != 0 || seen.position[k] != 0) begin
        diff = {diff, $sformatf(" peak %0d unused", k)};
      end
    end
    if (diff == "") matched_at++;
    if (diff != "" && $test$plusargs("acq_trace")) begin
      for (int k = 0; k < ACQ_PEAKS; k++) begin
        $display("acq trace: seen peak %0d at %0d energy %0d, around:%s", k, seen.position[k],
                 seen.energy[k], around(seen.position[k]));
      end
    end
    return diff;
  endfunction

  // Cells and straddles within six quarter-chips of a position, for failure
  // reports
  function string around(int unsigned position);
    string text;
    text = "";
    for (int j = 0; j < 2 * int'(window); j++) begin
      if (quarter_distance(cell_position(j), position) <= 6) begin
        text = {text, $sformatf(" X%0d@%0d:%0d", j, cell_position(j), cell_energy[j])};
      end
      if (pair_valid[j] && quarter_distance(pair_position(j), position) <= 6) begin
        text = {text, $sformatf(" Y%0d@%0d:%0d", j, pair_position(j), pair_energy[j])};
      end
    end
    return text;
  endfunction

  function string describe();
    string text;
    text = $sformatf(
        " (model: cells %0d noise %0d detected %0d, shift %0d", cells, noise_sum, detected, shift
    );
    foreach (peaks[k]) begin
      text = {text, $sformatf(", peak %0d at %0d", peaks[k].energy, peaks[k].position)};
    end
    return {text, ")"};
  endfunction
endclass
