// ============================================================================
// glj_model_acq.svh
// Capture, search and decision of one acquisition attempt
// ============================================================================

typedef struct {
  real energy;
  real tolerance;
  int unsigned position;
} acq_peak_t;

class glj_model_acq;
  localparam real SQRT2 = 1.4142135623730951;
  localparam int unsigned MAX_PERIOD = 32'h0010_0000;

  // Margin of a derotated component at a quantiser step, in input LSB and
  // relative. The derotation is modelled bit for bit, so the margin only
  // widens the comparison.
  localparam real DEROTATION_LSB = 1.0;
  localparam real DEROTATION_RELATIVE = 4.0e-5;

  // Peak reach in half-chips. A straddle counts at its upper cell, and
  // exactly one chip counts as within.
  localparam int unsigned REACH = 2;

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

  // Components that a derotation rounding may move by one step
  int unsure[NONCOHERENT_BLOCKS];
  int unsigned unsure_total;

  // Code over one period and 4,096 chips more
  int code_i[];
  int code_q[];

  // Hypothesis j sits at half-chip H = (2 W0 + h0 + j) mod 2P and multiplies
  // sample m of the capture by chip floor((H + m) / 2). Cell j and the pair
  // j-1, j.
  longint unsigned base;
  real cell_energy[];
  real cell_tolerance[];
  real pair_energy[];
  real pair_tolerance[];

  // Every cell and straddle by quarter-chip position
  acq_peak_t candidates[int unsigned];

  // Records that matched
  static int unsigned matched_at = 0;

  // Results
  int unsigned cells;
  int unsigned pairs;
  real noise_sum;
  real noise_tolerance;
  real top_energy;
  real top_tolerance;
  bit detected;
  bit decision_close;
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

  function int quantise(real value, real magnitude, output bit moved);
    real level;
    real nearest;
    real margin;
    int  result;
    level = value / real'(32'd1 << shift) + 0.5;
    result = int'($floor(level));
    nearest = $floor(level + 0.5);
    margin = (DEROTATION_LSB + DEROTATION_RELATIVE * magnitude) / real'(32'd1 << shift);
    moved = abs_real(level - nearest) < margin && nearest > real'(QUANT_MIN) &&
        nearest <= real'(QUANT_MAX);
    if (result < QUANT_MIN) result = QUANT_MIN;
    if (result > QUANT_MAX) result = QUANT_MAX;
    return result;
  endfunction

  function void quantise_capture();
    int unsigned phase;
    cplx_t x;
    real magnitude;
    bit moved;
    unsure_total = 0;
    foreach (unsure[b]) unsure[b] = 0;
    for (int m = 0; m < CAPTURE_SAMPLES; m++) begin
      phase = (capture_index + 32'(m) - start_index) * 32'(nco_freq);
      x = chip_cplx(glj_model_chip::derotate(chip_make(longint'(raw_i[m]), longint'(raw_q[m])), phase));
      magnitude = c_abs(x);
      cap_i[m] = quantise(x.re, magnitude, moved);
      if (moved) unsure[m/COHERENT_SAMPLES]++;
      cap_q[m] = quantise(x.im, magnitude, moved);
      if (moved) unsure[m/COHERENT_SAMPLES]++;
    end
    foreach (unsure[b]) unsure_total += 32'(unsure[b]);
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

  function void correlate();
    int total;
    longint unsigned hypothesis;
    int chip;
    int sum_re;
    int sum_im;
    int last_re[NONCOHERENT_BLOCKS];
    int last_im[NONCOHERENT_BLOCKS];
    real energy;
    real tolerance;
    real pair;
    real pair_tol;
    real magnitude;
    real pair_re;
    real pair_im;
    real moved;

    total = 2 * int'(window);
    cell_energy = new[total];
    cell_tolerance = new[total];
    pair_energy = new[total];
    pair_tolerance = new[total];
    base = (2 * longint'(offset) + longint'(half_chip)) % (2 * longint'(period));
    foreach (last_re[b]) begin
      last_re[b] = 0;
      last_im[b] = 0;
    end

    for (int j = 0; j < total; j++) begin
      hypothesis = (base + longint'(j)) % (2 * longint'(period));
      energy = 0.0;
      tolerance = 0.0;
      pair = 0.0;
      pair_tol = 0.0;
      for (int b = 0; b < NONCOHERENT_BLOCKS; b++) begin
        sum_re = 0;
        sum_im = 0;
        for (int m = b * COHERENT_SAMPLES; m < (b + 1) * COHERENT_SAMPLES; m++) begin
          chip = int'((hypothesis + longint'(m)) >> 1);
          sum_re += cap_i[m] * code_i[chip] + cap_q[m] * code_q[chip];
          sum_im += cap_q[m] * code_i[chip] - cap_i[m] * code_q[chip];
        end
        moved = real'(unsure[b]);
        energy += real'(sum_re) * real'(sum_re) + real'(sum_im) * real'(sum_im);
        magnitude = $sqrt(real'(sum_re) * real'(sum_re) + real'(sum_im) * real'(sum_im));
        tolerance += 2.0 * SQRT2 * magnitude * moved + 2.0 * moved * moved;
        pair_re = real'(sum_re + last_re[b]);
        pair_im = real'(sum_im + last_im[b]);
        pair += pair_re * pair_re + pair_im * pair_im;
        pair_tol += 4.0 * SQRT2 * $sqrt(
            pair_re * pair_re + pair_im * pair_im
        ) * moved + 8.0 * moved * moved;
        last_re[b] = sum_re;
        last_im[b] = sum_im;
      end
      cell_energy[j] = energy;
      cell_tolerance[j] = tolerance;
      pair_energy[j] = STRADDLE_WEIGHT * pair;
      pair_tolerance[j] = STRADDLE_WEIGHT * pair_tol + 1.0;
    end
  endfunction

  // Distance modulo 2P of the half-chips of two quarter-chip positions
  function int unsigned half_distance(int unsigned a, int unsigned b);
    longint unsigned circle;
    longint unsigned half_a;
    longint unsigned half_b;
    longint unsigned d;
    circle = 2 * longint'(period);
    half_a = ((64'(a) + 1) >> 1) % circle;
    half_b = ((64'(b) + 1) >> 1) % circle;
    d = (half_a >= half_b) ? half_a - half_b : half_b - half_a;
    if (d > circle - d) d = circle - d;
    return 32'(d);
  endfunction

  // One candidate into the peak list. Within the reach it only replaces a
  // larger neighbour's entry when it is larger itself.
  function void offer(ref acq_peak_t list[$], input acq_peak_t candidate, input int unsigned reach);
    int near;
    int slot;
    near = -1;
    foreach (list[k]) begin
      if (near < 0 && half_distance(list[k].position, candidate.position) <= reach) near = k;
    end
    if (near >= 0) begin
      if (candidate.energy <= list[near].energy) return;
      list.delete(near);
    end else if (list.size() == ACQ_PEAKS) begin
      if (candidate.energy <= list[ACQ_PEAKS-1].energy) return;
      void'(list.pop_back());
    end
    slot = list.size();
    while (slot > 0 && list[slot-1].energy < candidate.energy) slot--;
    list.insert(slot, candidate);
  endfunction

  function void take(acq_peak_t candidate);
    candidates[candidate.position] = candidate;
    noise_sum += candidate.energy;
    noise_tolerance += candidate.tolerance;
    if (candidate.energy > top_energy) begin
      top_energy = candidate.energy;
      top_tolerance = candidate.tolerance;
    end
    offer(peaks, candidate, REACH);
  endfunction

  function void decide();
    acq_peak_t candidate;
    longint unsigned circle;
    int last;
    real top;
    real margin;
    circle = 4 * longint'(period);
    noise_sum = 0.0;
    noise_tolerance = 0.0;
    top_energy = 0.0;
    top_tolerance = 0.0;
    peaks.delete();
    candidates.delete();

    // Cells of a batch, then its straddles
    for (int first = 0; first < 2 * int'(window); first += BATCH_HYPOTHESES) begin
      last = first + BATCH_HYPOTHESES;
      if (last > 2 * int'(window)) last = 2 * int'(window);
      for (int j = first; j < last; j++) begin
        candidate.energy = cell_energy[j];
        candidate.tolerance = cell_tolerance[j];
        candidate.position = 32'((2 * (base + longint'(j)) - 1 + circle) % circle);
        take(candidate);
      end
      for (int j = first + 1; j < last; j++) begin
        candidate.energy = pair_energy[j];
        candidate.tolerance = pair_tolerance[j];
        candidate.position = 32'((2 * (base + longint'(j) - 1)) % circle);
        take(candidate);
      end
    end

    // Threshold
    top = top_energy * real'(cells);
    margin = top_tolerance * real'(cells) + real'(threshold) / THRESHOLD_UNIT * noise_tolerance;
    detected = top_energy > 0.0 && top >= real'(threshold) / THRESHOLD_UNIT * noise_sum;
    decision_close = abs_real(top - real'(threshold) / THRESHOLD_UNIT * noise_sum) <= margin;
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

  function bit peak_matches(acq_peak_t peak, longint unsigned energy, int unsigned position);
    return position == peak.position &&
        abs_real(real'(energy) - peak.energy) <= peak.tolerance + 1.0;
  endfunction

  // The order in which candidates enter the list is open, and it decides
  // which neighbours of a peak survive. Peak 0 must be the largest
  // candidate. Every other entry must be a candidate with its energy, in
  // order, and more than one chip from peak 0.
  function string compare(acq_seen_t seen);
    string diff;
    diff = compare_at(seen, 0);
    if (diff == "") matched_at++;
    return diff;
  endfunction

  function string compare_at(acq_seen_t seen, int unsigned lead);
    string diff;
    acq_peak_t peak;
    int unsigned used;
    int unsigned position;
    diff = "";
    if (seen.cells != cells) diff = {diff, " cells"};
    if (abs_real(real'(seen.noise_sum) - noise_sum) > noise_tolerance + real'(pairs)) begin
      diff = {diff, " noise sum"};
    end
    if (!decision_close && seen.detected != detected) diff = {diff, " detected"};

    used = 0;
    for (int k = 0; k < ACQ_PEAKS; k++) begin
      if (seen.energy[k] == 0 && seen.position[k] == 0) continue;
      used++;
      position = 32'((64'(seen.position[k]) + 64'(lead)) % (4 * longint'(period)));
      if (!candidates.exists(position)) begin
        diff = {diff, $sformatf(" peak %0d position", k)};
        continue;
      end
      peak = candidates[position];
      if (!peak_matches(peak, seen.energy[k], position)) begin
        diff = {diff, $sformatf(" peak %0d energy", k)};
      end
      if (k == 0 && peak.energy + peak.tolerance + top_tolerance < top_energy) begin
        diff = {diff, " peak 0 not the largest"};
      end
      if (k > 0 && seen.energy[k] > seen.energy[k-1])
        diff = {diff, $sformatf(" peak %0d order", k)};
      if (k > 0 && quarter_distance(seen.position[k], seen.position[0]) <= 4) begin
        diff = {diff, $sformatf(" peak %0d within a chip of peak 0", k)};
      end
    end
    if (used != peaks.size()) diff = {diff, " peak count"};
    if (diff != "" && lead == 0 && $test$plusargs("acq_trace")) begin
      for (int k = 0; k < ACQ_PEAKS; k++) begin
        $display("acq trace: around %0d:%s", seen.position[k], around(seen.position[k]));
      end
    end
    return diff;
  endfunction

  function int unsigned quarter_distance(int unsigned a, int unsigned b);
    longint unsigned circle;
    longint unsigned d;
    circle = 4 * longint'(period);
    d = (a >= b) ? 64'(a - b) : 64'(b - a);
    if (d > circle - d) d = circle - d;
    return 32'(d);
  endfunction

  // Candidates within a chip and a half of a position, for failure reports
  function string around(int unsigned position);
    string text;
    longint unsigned circle;
    longint unsigned spot;
    text   = "";
    circle = 4 * longint'(period);
    for (int j = 0; j < 2 * int'(window); j++) begin
      spot = (2 * (base + longint'(j))) % circle;
      if (half_distance(32'(spot), position) <= 3) begin
        text = {text, $sformatf(" %0d:%0.0f", spot, cell_energy[j])};
        if (j % BATCH_HYPOTHESES != 0) begin
          text = {text, $sformatf(" %0d:%0.0f", (spot + circle - 1) % circle, pair_energy[j])};
        end
      end
    end
    return text;
  endfunction

  function string describe();
    string text;
    text = $sformatf(
        " (model: cells %0d noise %0.0f +- %0.0f detected %0d%s, shift %0d, %0d unsure",
        cells,
        noise_sum,
        noise_tolerance,
        detected,
        decision_close ? " close" : "",
        shift,
        unsure_total
    );
    foreach (peaks[k]) begin
      text = {
        text,
        $sformatf(
            ", peak %0.0f +- %0.0f at %0d", peaks[k].energy, peaks[k].tolerance, peaks[k].position
        )
      };
    end
    return {text, ")"};
  endfunction
endclass
