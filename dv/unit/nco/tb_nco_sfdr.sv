// ============================================================================
// tb_nco_sfdr.sv
// Spurious-free dynamic range of the NCO phasor
// ============================================================================

module tb_nco_sfdr;

  import glj_pkg::*;
  import glj_nco_pkg::*;
  import glj_tb_pkg::*;

  localparam int FFT_LOG2 = 13;
  localparam int FFT_SIZE = 1 << FFT_LOG2;
  localparam int TAG_W = FFT_LOG2;
  localparam int NUM_WORDS = 22;
  localparam int WATCHDOG_CYCLES = NUM_WORDS * (FFT_SIZE + 100) + 1000;

  localparam real SFDR_LIMIT_DB = 90.0;
  localparam real SFDR_CAP_DB = 200.0;
  localparam real TWO_PI = 6.283185307179586;
  localparam real PHASE_SCALE = 4294967296.0;
  localparam real FULL_SCALE = 131072.0;

  // Largest phasor error against 2^17 e^{j theta}, in LSB
  localparam real PHASOR_LIMIT = 2.0;

  // Awkward words (odd, near the quadrant and Nyquist points, on the
  // phase rounding boundary) and two that fall on FFT bins
  localparam logic [PHASE_W-1:0] WORDS[NUM_WORDS] = '{
      32'h0000_0001,
      32'hFFFF_FFFF,
      32'h0000_0800,
      32'h0000_1000,
      32'h0001_0001,
      32'h0000_ABCD,
      32'h0012_3457,
      32'h00F0_0F0F,
      32'h0FED_CBA9,
      32'h1234_5679,
      32'h3A5C_1E97,
      32'h4000_0001,
      32'h3FFF_FFFF,
      32'h5555_5555,
      32'h6789_ABCD,
      32'h7FFF_FFFF,
      32'h8000_0001,
      32'h9E37_79B9,
      32'hAAAA_AAAB,
      32'hDEAD_BEEF,
      32'h0028_0000,
      32'h1F38_0000
  };

  // Flat-top window coefficients, for amplitudes without scalloping loss
  localparam int WINDOW_TERMS = 5;
  localparam real WINDOW_COEF[WINDOW_TERMS] = '{
      0.21557895,
      0.41663158,
      0.277263158,
      0.083578947,
      0.006947368
  };

  logic                       clk;
  logic                       rst_n;
  logic                       in_valid;
  logic        [ PHASE_W-1:0] in_phase;
  logic        [   TAG_W-1:0] in_tag;
  logic                       out_valid;
  logic signed [SINCOS_W-1:0] out_cos;
  logic signed [SINCOS_W-1:0] out_sin;
  logic        [   TAG_W-1:0] out_tag;

  glj_nco_sincos #(
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_phase(in_phase),
      .i_tag  (in_tag),
      .o_valid(out_valid),
      .o_cos  (out_cos),
      .o_sin  (out_sin),
      .o_tag  (out_tag)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Capture
  // ==========================================================================

  TestResult result;
  real captured_re[FFT_SIZE];
  real captured_im[FFT_SIZE];
  bit captured[FFT_SIZE];
  int unsigned captured_count;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      captured_re[out_tag] <= real'(out_cos);
      captured_im[out_tag] <= real'(out_sin);
      captured[out_tag] <= 1'b1;
      captured_count <= captured_count + 1;
    end
  end

  // ==========================================================================
  // FFT
  // ==========================================================================

  real twiddle_re[FFT_SIZE/2];
  real twiddle_im[FFT_SIZE/2];
  real window[FFT_SIZE];
  real window_sum;

  function automatic void fft_setup();
    window_sum = 0.0;
    for (int k = 0; k < FFT_SIZE / 2; k++) begin
      twiddle_re[k] = $cos(TWO_PI * real'(k) / real'(FFT_SIZE));
      twiddle_im[k] = -$sin(TWO_PI * real'(k) / real'(FFT_SIZE));
    end
    for (int n = 0; n < FFT_SIZE; n++) begin
      window[n] = 0.0;
      for (int term = 0; term < WINDOW_TERMS; term++) begin
        window[n] += ((term % 2 == 0) ? 1.0 : -1.0) * WINDOW_COEF[term] *
            $cos(TWO_PI * real'(term) * real'(n) / real'(FFT_SIZE));
      end
      window_sum += window[n];
    end
  endfunction

  function automatic int bit_reverse(int value);
    int reversed;
    reversed = 0;
    for (int bit_index = 0; bit_index < FFT_LOG2; bit_index++) begin
      reversed |= ((value >> bit_index) & 1) << (FFT_LOG2 - 1 - bit_index);
    end
    return reversed;
  endfunction

  // In-place radix-2 decimation in time
  function automatic void fft(ref real re[FFT_SIZE], ref real im[FFT_SIZE]);
    real swap;
    real product_re;
    real product_im;
    int  partner;
    int  half;
    int  stride;

    for (int n = 0; n < FFT_SIZE; n++) begin
      partner = bit_reverse(n);
      if (partner > n) begin
        swap = re[n];
        re[n] = re[partner];
        re[partner] = swap;
        swap = im[n];
        im[n] = im[partner];
        im[partner] = swap;
      end
    end

    for (int level = 1; level <= FFT_LOG2; level++) begin
      half   = 1 << (level - 1);
      stride = FFT_SIZE >> level;
      for (int base = 0; base < FFT_SIZE; base += 2 * half) begin
        for (int k = 0; k < half; k++) begin
          product_re = re[base+k+half] * twiddle_re[k*stride] -
              im[base+k+half] * twiddle_im[k*stride];
          product_im = re[base+k+half] * twiddle_im[k*stride] +
              im[base+k+half] * twiddle_re[k*stride];
          re[base+k+half] = re[base+k] - product_re;
          im[base+k+half] = im[base+k] - product_im;
          re[base+k] = re[base+k] + product_re;
          im[base+k] = im[base+k] + product_im;
        end
      end
    end
  endfunction

  // ==========================================================================
  // SFDR of one capture
  // ==========================================================================

  // The ideal tone is fitted and removed, so its window leakage cannot hide
  // or mimic a spur. Every spur is then a bin of the windowed residual,
  // compared with the fitted carrier through the window's coherent gain.
  function automatic real measure_sfdr(logic [PHASE_W-1:0] word, output real worst_phasor);
    real ideal_re[FFT_SIZE];
    real ideal_im[FFT_SIZE];
    real residual_re[FFT_SIZE];
    real residual_im[FFT_SIZE];
    real angle;
    real fit_re;
    real fit_im;
    real fit_norm;
    real carrier;
    real peak;
    real magnitude;
    real error;
    logic [PHASE_W-1:0] phase;

    fit_re = 0.0;
    fit_im = 0.0;
    fit_norm = 0.0;
    worst_phasor = 0.0;
    phase = '0;
    for (int n = 0; n < FFT_SIZE; n++) begin
      angle = TWO_PI * real'(phase) / PHASE_SCALE;
      ideal_re[n] = $cos(angle);
      ideal_im[n] = $sin(angle);
      fit_re += ideal_re[n] * captured_re[n] + ideal_im[n] * captured_im[n];
      fit_im += ideal_re[n] * captured_im[n] - ideal_im[n] * captured_re[n];
      fit_norm += 1.0;
      error = $sqrt((captured_re[n] - FULL_SCALE * ideal_re[n]) ** 2 +
                    (captured_im[n] - FULL_SCALE * ideal_im[n]) ** 2);
      if (error > worst_phasor) worst_phasor = error;
      phase = phase + word;
    end
    fit_re /= fit_norm;
    fit_im /= fit_norm;

    for (int n = 0; n < FFT_SIZE; n++) begin
      residual_re[n] = window[n] * (captured_re[n] - (fit_re * ideal_re[n] - fit_im * ideal_im[n]));
      residual_im[n] = window[n] * (captured_im[n] - (fit_re * ideal_im[n] + fit_im * ideal_re[n]));
    end
    fft(residual_re, residual_im);

    peak = 0.0;
    for (int k = 0; k < FFT_SIZE; k++) begin
      magnitude = $sqrt(residual_re[k] ** 2 + residual_im[k] ** 2);
      if (magnitude > peak) peak = magnitude;
    end
    carrier = $sqrt(fit_re ** 2 + fit_im ** 2) * window_sum;
    if (peak * $pow(10.0, SFDR_CAP_DB / 20.0) <= carrier) begin
      return SFDR_CAP_DB;
    end
    return 20.0 * $log10(carrier / peak);
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    real sfdr;
    real worst_sfdr;
    real worst_phasor;
    real phasor;
    logic [PHASE_W-1:0] worst_word;
    logic [PHASE_W-1:0] phase;
    int unsigned missing;

    result = new(test_name("nco_sfdr"));
    void'(seed_random());
    fft_setup();
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_phase = '0;
    in_tag = '0;
    captured_count = 0;
    worst_sfdr = SFDR_CAP_DB;
    worst_phasor = 0.0;
    worst_word = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int word_index = 0; word_index < NUM_WORDS; word_index++) begin
      for (int n = 0; n < FFT_SIZE; n++) begin
        captured[n] = 1'b0;
      end
      captured_count = 0;

      phase = '0;
      for (int n = 0; n < FFT_SIZE; n++) begin
        @(posedge clk);
        in_valid <= 1'b1;
        in_phase <= phase;
        in_tag   <= TAG_W'(n);
        phase = phase + WORDS[word_index];
      end
      @(posedge clk);
      in_valid <= 1'b0;
      repeat (SINCOS_LATENCY + 2) @(posedge clk);

      missing = 0;
      for (int n = 0; n < FFT_SIZE; n++) begin
        missing += captured[n] ? 0 : 1;
      end
      result.check((captured_count == FFT_SIZE) && (missing == 0), $sformatf(
                   "word %08h: %0d outputs, %0d missing", WORDS[word_index], captured_count, missing
                   ));
      sfdr = measure_sfdr(WORDS[word_index], phasor);
      $display("word %08h  SFDR %6.1f dBc  phasor error %.3f LSB", WORDS[word_index], sfdr, phasor);
      result.check(sfdr >= SFDR_LIMIT_DB, $sformatf(
                   "word %08h: SFDR %.1f dBc below %.1f", WORDS[word_index], sfdr, SFDR_LIMIT_DB));
      result.check(phasor <= PHASOR_LIMIT, $sformatf(
                   "word %08h: phasor error %.3f LSB", WORDS[word_index], phasor));
      if (sfdr < worst_sfdr) begin
        worst_sfdr = sfdr;
        worst_word = WORDS[word_index];
      end
      if (phasor > worst_phasor) worst_phasor = phasor;
    end

    $display("worst SFDR %.1f dBc at word %08h, worst phasor error %.3f LSB", worst_sfdr,
             worst_word, worst_phasor);
    result.finish(3 * NUM_WORDS);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", result.name, WATCHDOG_CYCLES);
    $finish;
  end

endmodule
