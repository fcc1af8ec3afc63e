// ============================================================================
// tb_recip.sv
// Every entry of the regression reciprocal table
// ============================================================================

module tb_recip;
  import glj_pkg::*;
  import glj_freq_pkg::*;

  localparam int MAX_SEGMENTS = 150;
  localparam real MANTISSA_LOW = 2.0 ** (RECIP_MANT_W - 1);
  localparam real MANTISSA_HIGH = 2.0 ** RECIP_MANT_W;

  logic [  INTERVAL_W-1:0] segments;
  logic [RECIP_MANT_W-1:0] mantissa;
  logic [ RECIP_EXP_W-1:0] exponent;

  glj_recip_table u_dut (
      .i_segments(segments),
      .o_mantissa(mantissa),
      .o_exponent(exponent)
  );

  int    errors;
  string first;

  function automatic void fail(string text);
    if (errors == 0) first = text;
    errors++;
  endfunction

  initial begin
    real expected;
    real seen;
    real error_lsb;
    real worst_lsb;
    errors = 0;
    worst_lsb = 0.0;

    // Every interval length the block can be given
    for (int n = 0; n < 2 ** INTERVAL_W; n++) begin
      segments = INTERVAL_W'(n);
      #1;

      // No slope below two segments, and nothing past the longest interval
      if (n < 2 || n > MAX_SEGMENTS) begin
        if (mantissa != '0 || exponent != '0) begin
          fail($sformatf("N %0d: mantissa %0d exponent %0d, expected zero", n, mantissa, exponent));
        end
        continue;
      end

      // 12 / (N (N^2 - 1)) to within half a mantissa step
      expected = 12.0 / (real'(n) * (real'(n) * real'(n) - 1.0));
      seen = real'(mantissa) * (2.0 ** (-real'(exponent)));
      error_lsb = (seen - expected) / expected * MANTISSA_LOW;
      if (error_lsb < 0.0) error_lsb = -error_lsb;
      if (error_lsb > worst_lsb) worst_lsb = error_lsb;
      if (real'(mantissa) < MANTISSA_LOW || real'(mantissa) >= MANTISSA_HIGH) begin
        fail($sformatf("N %0d: mantissa %0d not normalised", n, mantissa));
      end
      if (error_lsb > 0.501) begin
        fail($sformatf("N %0d: %e against %e, %0.2f LSB", n, seen, expected, error_lsb));
      end
    end

    $display("recip: worst error %0.3f LSB of the mantissa", worst_lsb);
    if (errors == 0) $display("PASS recip");
    else $display("FAIL recip: %0d errors, first: %s", errors, first);
    $finish;
  end

endmodule
