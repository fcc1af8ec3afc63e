// ============================================================================
// glj_replica.sv
// Half-chip code replica lane for the acquisition correlators
// ============================================================================

module glj_replica
  import glj_pkg::*;
#(
    parameter int TAPS   = 256,
    parameter int HALF_W = CHIP_W + 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  glj_acq_cmd_t               i_cmd,
    input  logic                       i_abort,
    input  logic                       i_jump,
    input  logic          [HALF_W-1:0] i_base,
    output logic                       o_primed,
    input  logic                       i_fill,
    output logic                       o_filling,
    output logic                       o_filled,
    input  logic                       i_advance,
    output logic          [  TAPS-1:0] o_tap_i,
    output logic          [  TAPS-1:0] o_tap_q,
    output logic                       o_jump_req_valid,
    input  logic                       i_jump_req_ready,
    output glj_jump_req_t              o_jump_req,
    input  logic                       i_jump_rsp_valid,
    input  glj_jump_rsp_t              i_jump_rsp
);

  localparam int SHIFT_W = $clog2(LFSR_W);
  localparam int FILL_CLOCKS = TAPS / 2;
  localparam int FILL_W = $clog2(FILL_CLOCKS + 1);

  // ==========================================================================
  // Aligned code configuration
  // ==========================================================================

  // States, seeds and polynomials are kept shifted up by 25 - d, so the chip
  // bit is always the top bit and a step needs no degree mask.
  logic [SHIFT_W-1:0] align_shift;
  logic [ LFSR_W-1:0] poly_i_r;
  logic [ LFSR_W-1:0] poly_q_r;
  logic [ LFSR_W-1:0] seed_i_r;
  logic [ LFSR_W-1:0] seed_q_r;
  logic [ CHIP_W-1:0] last_chip_r;

  assign align_shift = SHIFT_W'(MAX_DEGREE - 32'(i_cmd.degree));

  always_ff @(posedge i_clk) begin
    poly_i_r    <= i_cmd.poly_i << align_shift;
    poly_q_r    <= i_cmd.poly_q << align_shift;
    seed_i_r    <= i_cmd.seed_i << align_shift;
    seed_q_r    <= i_cmd.seed_q << align_shift;
    last_chip_r <= i_cmd.period - 1'b1;
  end

  // ==========================================================================
  // Jump request
  // ==========================================================================

  // A response that was requested before an abort is still owed by the
  // engine, so it is awaited and dropped before the next request goes out.
  logic              want_r;
  logic              wait_r;
  logic              drop_r;
  logic [CHIP_W-1:0] want_chip_r;
  logic              want_half_r;
  logic              jump_accept;
  logic              rsp_taken;

  assign o_jump_req_valid = want_r && !wait_r;
  assign jump_accept      = o_jump_req_valid && i_jump_req_ready;
  assign rsp_taken        = i_jump_rsp_valid && wait_r && !drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      want_r <= 1'b0;
      wait_r <= 1'b0;
      drop_r <= 1'b0;
    end else begin
      if (i_abort) begin
        want_r <= 1'b0;
      end else if (i_jump) begin
        want_r <= 1'b1;
      end else if (jump_accept) begin
        want_r <= 1'b0;
      end

      if (jump_accept) begin
        wait_r <= 1'b1;
      end else if (i_jump_rsp_valid) begin
        wait_r <= 1'b0;
      end

      if (i_abort && (wait_r || jump_accept) && !i_jump_rsp_valid) begin
        drop_r <= 1'b1;
      end else if (i_jump_rsp_valid) begin
        drop_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_jump) begin
      want_chip_r <= CHIP_W'(i_base >> 1);
      want_half_r <= i_base[0];
    end
  end

  always_comb begin
    o_jump_req        = '0;
    o_jump_req.ch     = i_cmd.ch;
    o_jump_req.gen    = i_cmd.gen;
    o_jump_req.degree = i_cmd.degree;
    o_jump_req.poly_i = i_cmd.poly_i;
    o_jump_req.poly_q = i_cmd.poly_q;
    o_jump_req.seed_i = i_cmd.seed_i;
    o_jump_req.seed_q = i_cmd.seed_q;
    o_jump_req.chip   = want_chip_r;
  end

  // ==========================================================================
  // Jump result
  // ==========================================================================

  logic              primed_r;
  logic [LFSR_W-1:0] next_i_r;
  logic [LFSR_W-1:0] next_q_r;
  logic [CHIP_W-1:0] next_chip_r;
  logic              next_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= 1'b0;
    end else if (i_abort || i_fill) begin
      primed_r <= 1'b0;
    end else if (rsp_taken) begin
      primed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_taken) begin
      next_i_r    <= i_jump_rsp.state_i << align_shift;
      next_q_r    <= i_jump_rsp.state_q << align_shift;
      next_chip_r <= want_chip_r;
      next_half_r <= want_half_r;
    end
  end

  assign o_primed = primed_r;

  // ==========================================================================
  // Half-chip generator
  // ==========================================================================

  // A fill pushes two half-chips a clock, so the generator steps one chip a
  // clock then. The second half-chip of a pair at an odd base belongs to the
  // next chip, which is the stepped state's top bit.
  logic [LFSR_W-1:0] lfsr_i_r;
  logic [LFSR_W-1:0] lfsr_q_r;
  logic [CHIP_W-1:0] chip_r;
  logic              half_r;
  logic [LFSR_W-1:0] step_i;
  logic [LFSR_W-1:0] step_q;
  logic [CHIP_W-1:0] step_chip;
  logic              filling;
  logic              chip_step;
  logic [       1:0] pair_i;
  logic [       1:0] pair_q;

  always_comb begin
    if (chip_r == last_chip_r) begin
      step_i    = seed_i_r;
      step_q    = seed_q_r;
      step_chip = '0;
    end else begin
      step_i    = (lfsr_i_r << 1) ^ (lfsr_i_r[LFSR_W-1] ? poly_i_r : '0);
      step_q    = (lfsr_q_r << 1) ^ (lfsr_q_r[LFSR_W-1] ? poly_q_r : '0);
      step_chip = chip_r + 1'b1;
    end
  end

  assign chip_step = filling || (i_advance && half_r);
  assign pair_i    = {half_r ? step_i[LFSR_W-1] : lfsr_i_r[LFSR_W-1], lfsr_i_r[LFSR_W-1]};
  assign pair_q    = {half_r ? step_q[LFSR_W-1] : lfsr_q_r[LFSR_W-1], lfsr_q_r[LFSR_W-1]};

  always_ff @(posedge i_clk) begin
    if (i_fill) begin
      lfsr_i_r <= next_i_r;
      lfsr_q_r <= next_q_r;
      chip_r   <= next_chip_r;
      half_r   <= next_half_r;
    end else begin
      if (chip_step) begin
        lfsr_i_r <= step_i;
        lfsr_q_r <= step_q;
        chip_r   <= step_chip;
      end
      if (i_advance && !filling) begin
        half_r <= !half_r;
      end
    end
  end

  // ==========================================================================
  // Tap register
  // ==========================================================================

  // Tap j holds half-chip B + j + k while sample k is correlated
  logic [  TAPS-1:0] tap_i_r;
  logic [  TAPS-1:0] tap_q_r;
  logic [FILL_W-1:0] fill_left_r;
  logic              filled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_left_r <= '0;
      filled_r    <= 1'b0;
    end else if (i_abort) begin
      fill_left_r <= '0;
      filled_r    <= 1'b0;
    end else if (i_fill) begin
      fill_left_r <= FILL_W'(FILL_CLOCKS);
      filled_r    <= 1'b0;
    end else if (filling) begin
      fill_left_r <= fill_left_r - 1'b1;
      filled_r    <= (fill_left_r == FILL_W'(1));
    end else if (i_advance) begin
      filled_r <= 1'b0;
    end
  end

  assign filling = (fill_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (filling) begin
      tap_i_r <= {pair_i, tap_i_r[TAPS-1:2]};
      tap_q_r <= {pair_q, tap_q_r[TAPS-1:2]};
    end else if (i_advance) begin
      tap_i_r <= {lfsr_i_r[LFSR_W-1], tap_i_r[TAPS-1:1]};
      tap_q_r <= {lfsr_q_r[LFSR_W-1], tap_q_r[TAPS-1:1]};
    end
  end

  assign o_filling = filling;
  assign o_filled  = filled_r;
  assign o_tap_i   = tap_i_r;
  assign o_tap_q   = tap_q_r;

  // Code fields that only the jump engine or the owner uses
  logic unused_cmd;

  assign unused_cmd = ^{
    i_cmd.start_index,
    i_cmd.window,
    i_cmd.offset,
    i_cmd.shift,
    i_cmd.threshold,
    i_cmd.timeout,
    i_jump_rsp.ch,
    i_jump_rsp.gen
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_fill_needs_jump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill |-> primed_r)
  else $error("replica fill without a jump result");

  a_no_advance_in_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill_left_r != '0) |-> !i_advance)
  else $error("replica advanced while filling");

  a_one_jump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_jump |-> (!want_r && !primed_r))
  else $error("replica jump requested while another is pending");

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_jump_req_valid && !i_jump_req_ready && !i_abort) |=>
      (o_jump_req_valid && $stable(
      o_jump_req
  )))
  else $error("replica jump request changed before it was taken");

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_jump_rsp_valid |-> wait_r)
  else $error("jump response without a request");

  a_response_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_taken |->
      ((i_jump_rsp.ch == i_cmd.ch) && (i_jump_rsp.gen == i_cmd.gen)))
  else $error("jump response for channel %0d generation %0d", i_jump_rsp.ch, i_jump_rsp.gen);

  a_chip_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jump_accept |->
      (want_chip_r <= (i_cmd.period - 1'b1)))
  else $error("replica jump to chip %0d past the period", want_chip_r);
`endif

endmodule
