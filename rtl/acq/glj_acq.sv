// ============================================================================
// glj_acq.sv
// Blind acquisition capture, batch search and decision
// ============================================================================

module glj_acq
  import glj_pkg::*;
  import glj_acq_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  glj_nco_out_t    i_tap,
    input  logic            i_cmd_valid,
    output logic            o_cmd_ready,
    input  glj_acq_cmd_t    i_cmd,
    input  glj_stop_t       i_stop,
    input  glj_gain_taken_t i_gain_taken,
    output logic            o_jump_req_valid,
    input  logic            i_jump_req_ready,
    output glj_jump_req_t   o_jump_req,
    input  logic            i_jump_rsp_valid,
    input  glj_jump_rsp_t   i_jump_rsp,
    output logic            o_result_valid,
    output glj_acq_result_t o_result,
    output logic            o_busy
);

  localparam int ROUND_W = IQ_W + 1;
  localparam int STREAM_W = $clog2(ACQ_CAPTURE_SAMPLES);
  localparam int LAST_SAMPLE = ACQ_CAPTURE_SAMPLES - 1;
  localparam int LAST_DWELL_SAMPLE = ACQ_DWELL_SAMPLES - 1;

  // The next batch's replica jump is requested this many samples into a
  // stream, once the next base has settled
  localparam int JUMP_SAMPLE = 8;

  // ==========================================================================
  // Command and state
  // ==========================================================================

  glj_acq_state_e                  state_r;
  glj_acq_cmd_t                    cmd_r;
  logic                            accept;
  logic                            stop_hit;
  logic                            accept_stop;
  logic                            timeout_hit;
  logic                            abort;
  logic                            clear;

  logic           [ACQ_HALF_W-1:0] period2;
  logic           [ ACQ_POS_W-1:0] period4;
  logic           [ ACQ_HYP_W-1:0] window2;

  assign o_cmd_ready = (state_r == ACQ_IDLE);
  assign o_busy      = (state_r != ACQ_IDLE);
  assign accept      = i_cmd_valid && o_cmd_ready;

  // A STOP of the channel ends the search at once and without a result. A
  // command that meets a STOP of its channel is taken and dropped.
  assign stop_hit    = i_stop.valid && (state_r != ACQ_IDLE) && (i_stop.ch == cmd_r.ch);
  assign accept_stop = i_stop.valid && (i_stop.ch == i_cmd.ch);
  assign abort       = stop_hit || timeout_hit;
  assign clear       = accept || abort;

  assign period2     = {cmd_r.period, 1'b0};
  assign period4     = {cmd_r.period, 2'b00};
  assign window2     = {cmd_r.window, 1'b0};

  always_ff @(posedge i_clk) begin
    if (accept) begin
      cmd_r <= i_cmd;
    end
  end

  // ==========================================================================
  // Capture qualification
  // ==========================================================================

  logic                          tap_hit;
  logic [ACQ_SAMPLE_COUNT_W-1:0] taken_r;
  logic                          taking;
  logic [      ACQ_SETTLE_W-1:0] settle_r;
  logic                          counting;
  logic [     ACQ_TIMEOUT_W-1:0] quiet_r;
  logic [     ACQ_TIMEOUT_W-1:0] quiet_nxt;
  logic                          gain_change_r;
  logic [           INDEX_W-1:0] s0_r;

  assign taking = (state_r == ACQ_CAPTURE) && (taken_r != ACQ_SAMPLE_COUNT_W'(ACQ_CAPTURE_SAMPLES));
  assign tap_hit = taking && i_tap.valid && i_tap.sb.active && i_tap.sb.acq &&
      (i_tap.sb.ch == cmd_r.ch) && (i_tap.sb.gen == cmd_r.gen);

  // The tap runs ACQ_TAP_DELAY clocks behind s_axis_sample, so its first
  // ACQ_TAP_DELAY - 1 clocks after the command carry samples sent before it.
  // The quiet count starts after them to count port clocks from the command,
  // and every sample sent before it expires has then been captured.
  assign counting = taking && (settle_r == '0);

  // Consecutive clocks without a sample of the channel, zero disables
  assign quiet_nxt = quiet_r + 1'b1;
  assign timeout_hit = counting && !tap_hit && (cmd_r.timeout != '0) &&
      (quiet_nxt == cmd_r.timeout);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (accept) begin
      settle_r <= ACQ_SETTLE_W'(ACQ_TAP_DELAY - 1);
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      taken_r       <= '0;
      quiet_r       <= '0;
      gain_change_r <= 1'b0;
    end else begin
      if (tap_hit) begin
        taken_r <= taken_r + 1'b1;
        quiet_r <= '0;
      end else if (counting) begin
        quiet_r <= quiet_nxt;
      end

      if (taking && i_gain_taken.valid && (i_gain_taken.ch == cmd_r.ch)) begin
        gain_change_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tap_hit && (taken_r == '0)) begin
      s0_r <= i_tap.sb.index;
    end
  end

  // ==========================================================================
  // Capture quantisation and packing
  // ==========================================================================

  // Rounding half up without a divide. 2x is shifted right by the shift,
  // then one is added and the sum halved before the 4-bit saturation.
  logic                                      cap1_valid_r;
  logic                                      cap1_first_r;
  glj_iq_t                                   cap1_sample_r;
  logic                                      cap2_valid_r;
  logic signed      [           ROUND_W-1:0] cap2_i_r;
  logic signed      [           ROUND_W-1:0] cap2_q_r;
  logic                                      cap3_valid_r;
  glj_acq_qsample_t                          cap3_sample_r;
  logic signed      [           ROUND_W-1:0] round_i;
  logic signed      [           ROUND_W-1:0] round_q;
  logic             [ACQ_SAMPLE_COUNT_W-1:0] stored_r;
  logic             [   3*ACQ_QSAMPLE_W-1:0] pack_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      cap1_valid_r <= 1'b0;
      cap2_valid_r <= 1'b0;
      cap3_valid_r <= 1'b0;
    end else begin
      cap1_valid_r <= tap_hit;
      cap2_valid_r <= cap1_valid_r;
      cap3_valid_r <= cap2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cap1_first_r  <= (taken_r == '0);
    cap1_sample_r <= i_tap.acq_sample;
    cap2_i_r      <= $signed({cap1_sample_r.i, 1'b0}) >>> cmd_r.shift;
    cap2_q_r      <= $signed({cap1_sample_r.q, 1'b0}) >>> cmd_r.shift;
  end

  assign round_i = (cap2_i_r + ROUND_W'(1)) >>> 1;
  assign round_q = (cap2_q_r + ROUND_W'(1)) >>> 1;

  function automatic logic signed [ACQ_QUANT_W-1:0] saturate(logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'(ACQ_QUANT_MAX)) begin
      return ACQ_QUANT_W'(ACQ_QUANT_MAX);
    end else if (value < ROUND_W'(ACQ_QUANT_MIN)) begin
      return ACQ_QUANT_W'(ACQ_QUANT_MIN);
    end
    return ACQ_QUANT_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    cap3_sample_r.i <= saturate(round_i);
    cap3_sample_r.q <= saturate(round_q);
  end

  // Four samples a word, the first in the low byte
  logic                      buf_wr_en;
  logic [ACQ_BUF_ADDR_W-1:0] buf_wr_addr;
  logic [     ACQ_BUF_W-1:0] buf_wr_data;
  logic [               1:0] store_lane;

  assign store_lane  = stored_r[1:0];
  assign buf_wr_en   = cap3_valid_r && (store_lane == 2'd3);
  assign buf_wr_addr = stored_r[ACQ_BUF_ADDR_W+1:2];
  assign buf_wr_data = {cap3_sample_r, pack_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      stored_r <= '0;
    end else if (cap3_valid_r) begin
      stored_r <= stored_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap3_valid_r) begin
      pack_r <= {cap3_sample_r, pack_r[3*ACQ_QSAMPLE_W-1:ACQ_QSAMPLE_W]};
    end
  end

  logic capture_done;

  assign capture_done = (stored_r == ACQ_SAMPLE_COUNT_W'(ACQ_CAPTURE_SAMPLES));

  // ==========================================================================
  // Code phase at S0 and batch bases
  // ==========================================================================

  // h0 = (S0 - start) mod 2P, then B0 = (2 W0 + h0) mod 2P and each next
  // base 256 half-chips on, every sum needing one conditional subtraction
  logic                  rem_start;
  logic                  rem_busy;
  logic                  rem_done;
  logic [ACQ_HALF_W-1:0] rem_value;
  logic                  rem_owned_r;
  logic                  setup1_r;
  logic                  setup2_r;
  logic [ACQ_HALF_W-1:0] h0_r;
  logic [  ACQ_HALF_W:0] base_sum_r;
  logic [ACQ_HALF_W-1:0] base0_r;
  logic [ACQ_HALF_W-1:0] base_r;
  logic [  ACQ_HALF_W:0] base_plus_r;
  logic [ACQ_HALF_W-1:0] base_next_r;
  logic [  ACQ_HALF_W:0] base_sum_less;
  logic [  ACQ_HALF_W:0] base_plus_less;
  logic                  replica_jump;
  logic [ACQ_HALF_W-1:0] replica_base;

  assign rem_start = cap1_valid_r && cap1_first_r;

  glj_acq_remainder #(
      .DIVIDEND_W(INDEX_W),
      .DIVISOR_W (ACQ_HALF_W)
  ) u_remainder (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (rem_start),
      .i_dividend (s0_r - cmd_r.start_index),
      .i_divisor  (period2),
      .o_busy     (rem_busy),
      .o_done     (rem_done),
      .o_remainder(rem_value)
  );

  // An aborted capture still reports h0, so the remainder is owned until it
  // is done unless a new command or a STOP ends the search.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept || stop_hit) begin
      rem_owned_r <= 1'b0;
    end else if (rem_start) begin
      rem_owned_r <= 1'b1;
    end else if (rem_done) begin
      rem_owned_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      setup1_r <= 1'b0;
      setup2_r <= 1'b0;
    end else begin
      setup1_r <= rem_done && rem_owned_r && (state_r == ACQ_CAPTURE);
      setup2_r <= setup1_r;
    end
  end

  assign base_sum_less  = base_sum_r - (ACQ_HALF_W + 1)'(period2);
  assign base_plus_less = base_plus_r - (ACQ_HALF_W + 1)'(period2);

  always_ff @(posedge i_clk) begin
    if (rem_done && rem_owned_r) begin
      h0_r       <= rem_value;
      base_sum_r <= (ACQ_HALF_W + 1)'({cmd_r.offset, 1'b0}) + (ACQ_HALF_W + 1)'(rem_value);
    end
    if (setup1_r) begin
      base0_r <= base_sum_less[ACQ_HALF_W] ? ACQ_HALF_W'(base_sum_r) : ACQ_HALF_W'(base_sum_less);
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup2_r) begin
      base_r <= base0_r;
    end else if (replica_jump) begin
      base_r <= base_next_r;
    end
    base_plus_r <= (ACQ_HALF_W + 1)'(base_r) + (ACQ_HALF_W + 1)'(ACQ_CELLS);
    base_next_r <= base_plus_less[ACQ_HALF_W] ? ACQ_HALF_W'(base_plus_r) :
        ACQ_HALF_W'(base_plus_less);
  end

  // ==========================================================================
  // Search sequencing
  // ==========================================================================

  logic [ STREAM_W-1:0] sample_r;
  logic [ACQ_HYP_W-1:0] hyp_base_r;
  logic                 more_batches;
  logic                 stream_last;
  logic                 pipe_busy;
  logic                 energy_busy;
  logic                 peaks_busy;
  logic                 decide_done;
  logic                 decide_start;
  logic                 replica_primed;
  logic                 replica_filling;
  logic                 replica_filled;
  logic                 replica_fill;

  assign more_batches = (hyp_base_r + ACQ_HYP_W'(ACQ_CELLS)) < window2;
  assign stream_last = (sample_r == STREAM_W'(LAST_SAMPLE));

  // The taps are filled for batch 0 during the capture, and for a later
  // batch once the previous batch's last sample has left them
  assign replica_fill = replica_primed && !replica_filling && !replica_filled && !pipe_busy &&
      ((state_r == ACQ_CAPTURE) || (state_r == ACQ_FILL));

  assign replica_jump = setup2_r ||
      ((state_r == ACQ_STREAM) && (sample_r == STREAM_W'(JUMP_SAMPLE)) && more_batches);
  assign replica_base = setup2_r ? base0_r : base_next_r;

  assign decide_start = (state_r == ACQ_DRAIN) && !pipe_busy && !energy_busy && !peaks_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ACQ_IDLE;
    end else if (stop_hit) begin
      state_r <= ACQ_IDLE;
    end else begin
      case (state_r)
        ACQ_IDLE: begin
          if (accept && !accept_stop) begin
            state_r <= ACQ_CAPTURE;
          end
        end
        ACQ_CAPTURE: begin
          if (timeout_hit) begin
            state_r <= (taken_r == '0) ? ACQ_REPORT : ACQ_ABORT;
          end else if (capture_done && replica_filled) begin
            state_r <= ACQ_STREAM;
          end
        end
        ACQ_STREAM: begin
          if (stream_last) begin
            state_r <= more_batches ? ACQ_FILL : ACQ_DRAIN;
          end
        end
        ACQ_FILL: begin
          if (replica_filled) begin
            state_r <= ACQ_STREAM;
          end
        end
        ACQ_DRAIN: begin
          if (decide_start) begin
            state_r <= ACQ_DECIDE;
          end
        end
        ACQ_DECIDE: begin
          if (decide_done) begin
            state_r <= ACQ_REPORT;
          end
        end
        ACQ_ABORT: begin
          if (!rem_owned_r) begin
            state_r <= ACQ_REPORT;
          end
        end
        ACQ_REPORT: state_r <= ACQ_IDLE;
        default:    state_r <= ACQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      sample_r   <= '0;
      hyp_base_r <= '0;
    end else if (state_r == ACQ_STREAM) begin
      sample_r <= sample_r + 1'b1;
    end else if ((state_r == ACQ_FILL) && replica_filled) begin
      hyp_base_r <= hyp_base_r + ACQ_HYP_W'(ACQ_CELLS);
    end
  end

  // ==========================================================================
  // Stream buffer read and terms
  // ==========================================================================

  logic                                    buf_rd_en;
  logic             [  ACQ_BUF_ADDR_W-1:0] buf_rd_addr;
  logic             [       ACQ_BUF_W-1:0] buf_rd_data;
  logic                                    read_valid_r;
  logic             [                 1:0] read_lane_r;
  logic                                    read_first_r;
  logic                                    read_last_r;
  logic             [  ACQ_DWELL_BITS-1:0] read_dwell_r;
  glj_acq_qsample_t [ACQ_WORD_SAMPLES-1:0] read_word;
  glj_acq_qsample_t                        read_sample;
  logic signed      [      ACQ_TERM_W-1:0] sample_sum;
  logic signed      [      ACQ_TERM_W-1:0] sample_diff;
  logic                                    term_valid_r;
  logic                                    term_first_r;
  logic                                    term_last_r;
  logic             [  ACQ_DWELL_BITS-1:0] term_dwell_r;
  glj_acq_term_t    [  ACQ_CHIP_PAIRS-1:0] terms_r;

  assign buf_rd_en   = (state_r == ACQ_STREAM) && (sample_r[1:0] == 2'd0) && !stop_hit;
  assign buf_rd_addr = sample_r[STREAM_W-1:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      read_valid_r <= 1'b0;
      term_valid_r <= 1'b0;
    end else begin
      read_valid_r <= (state_r == ACQ_STREAM);
      term_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_lane_r <= sample_r[1:0];
    read_first_r <= (sample_r[ACQ_DWELL_SAMPLE_BITS-1:0] == '0);
    read_last_r  <= (sample_r[ACQ_DWELL_SAMPLE_BITS-1:0] == ACQ_DWELL_SAMPLE_BITS'(LAST_DWELL_SAMPLE));
    read_dwell_r <= sample_r[STREAM_W-1:ACQ_DWELL_SAMPLE_BITS];
  end

  assign read_word   = buf_rd_data;
  assign read_sample = read_word[read_lane_r];
  assign sample_sum  = ACQ_TERM_W'(read_sample.i) + ACQ_TERM_W'(read_sample.q);
  assign sample_diff = ACQ_TERM_W'(read_sample.i) - ACQ_TERM_W'(read_sample.q);

  // x conj(c) for (b_I, b_Q) = 00, 01, 10, 11, with s = I + Q and d = I - Q
  always_ff @(posedge i_clk) begin
    term_first_r  <= read_first_r;
    term_last_r   <= read_last_r;
    term_dwell_r  <= read_dwell_r;
    terms_r[0].re <= sample_sum;
    terms_r[0].im <= -sample_diff;
    terms_r[1].re <= sample_diff;
    terms_r[1].im <= sample_sum;
    terms_r[2].re <= -sample_diff;
    terms_r[2].im <= -sample_sum;
    terms_r[3].re <= -sample_sum;
    terms_r[3].im <= sample_diff;
  end

  assign pipe_busy = read_valid_r || term_valid_r;

  glj_ram_1p #(
      .DEPTH(ACQ_BUF_DEPTH),
      .WIDTH(ACQ_BUF_W)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_en     (buf_wr_en || buf_rd_en),
      .i_wr_en  (buf_wr_en),
      .i_addr   (buf_wr_en ? buf_wr_addr : buf_rd_addr),
      .i_wr_data(buf_wr_data),
      .o_rd_data(buf_rd_data)
  );

  // ==========================================================================
  // Replica lane and correlators
  // ==========================================================================

  logic          [ACQ_CELLS-1:0] tap_i;
  logic          [ACQ_CELLS-1:0] tap_q;
  glj_acq_corr_t                 shadow_cell;
  glj_acq_corr_t                 shadow_next;
  logic                          shadow_shift;
  logic                          dump;

  glj_replica #(
      .TAPS  (ACQ_CELLS),
      .HALF_W(ACQ_HALF_W)
  ) u_replica (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd           (cmd_r),
      .i_abort         (clear),
      .i_jump          (replica_jump && !clear),
      .i_base          (replica_base),
      .o_primed        (replica_primed),
      .i_fill          (replica_fill && !clear),
      .o_filling       (replica_filling),
      .o_filled        (replica_filled),
      .i_advance       (term_valid_r),
      .o_tap_i         (tap_i),
      .o_tap_q         (tap_q),
      .o_jump_req_valid(o_jump_req_valid),
      .i_jump_req_ready(i_jump_req_ready),
      .o_jump_req      (o_jump_req),
      .i_jump_rsp_valid(i_jump_rsp_valid),
      .i_jump_rsp      (i_jump_rsp)
  );

  glj_acq_corr u_corr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(term_valid_r),
      .i_first(term_first_r),
      .i_last (term_last_r),
      .i_terms(terms_r),
      .i_tap_i(tap_i),
      .i_tap_q(tap_q),
      .i_shift(shadow_shift),
      .o_cell (shadow_cell),
      .o_next (shadow_next)
  );

  assign dump = term_valid_r && term_last_r;

  // ==========================================================================
  // Energies, peak list and decision
  // ==========================================================================

  glj_acq_final_t                         final_cells;
  glj_acq_listed_t [       ACQ_PEAKS-1:0] list;
  logic            [     ACQ_NOISE_W-1:0] noise_sum;
  logic            [ACQ_CELL_COUNT_W-1:0] cells;
  logic                                   detected;
  glj_acq_peak_t   [       ACQ_PEAKS-1:0] peaks;

  glj_acq_energy u_energy (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_abort   (abort),
      .i_dump    (dump),
      .i_dwell   (term_dwell_r),
      .i_hyp_base(hyp_base_r),
      .i_window2 (window2),
      .i_cell    (shadow_cell),
      .i_next    (shadow_next),
      .o_shift   (shadow_shift),
      .o_final   (final_cells),
      .o_busy    (energy_busy)
  );

  glj_acq_peaks u_peaks (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_final    (final_cells),
      .i_period4  (period4),
      .o_list     (list),
      .o_noise_sum(noise_sum),
      .o_cells    (cells),
      .o_busy     (peaks_busy)
  );

  glj_acq_decide u_decide (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (clear),
      .i_start    (decide_start),
      .i_list     (list),
      .i_noise_sum(noise_sum),
      .i_cells    (cells),
      .i_threshold(cmd_r.threshold),
      .i_base2    ({base0_r, 1'b0}),
      .i_period4  (period4),
      .o_done     (decide_done),
      .o_detected (detected),
      .o_peaks    (peaks)
  );

  // ==========================================================================
  // Result
  // ==========================================================================

  // An aborted capture that took a sample waits for its h0
  glj_acq_result_t result_r;

  always_ff @(posedge i_clk) begin
    if ((state_r == ACQ_CAPTURE) && timeout_hit) begin
      result_r             <= '0;
      result_r.ch          <= cmd_r.ch;
      result_r.gen         <= cmd_r.gen;
      result_r.aborted     <= 1'b1;
      result_r.gain_change <= gain_change_r;
      result_r.s0          <= (taken_r == '0) ? '0 : s0_r;
    end else if ((state_r == ACQ_ABORT) && !rem_owned_r) begin
      result_r.h0 <= h0_r;
    end else if ((state_r == ACQ_DECIDE) && decide_done) begin
      result_r.ch          <= cmd_r.ch;
      result_r.gen         <= cmd_r.gen;
      result_r.aborted     <= 1'b0;
      result_r.detected    <= detected;
      result_r.gain_change <= gain_change_r;
      result_r.s0          <= s0_r;
      result_r.h0          <= h0_r;
      result_r.noise_sum   <= noise_sum;
      result_r.cells       <= cells;
      result_r.peaks       <= peaks;
    end
  end

  assign o_result_valid = (state_r == ACQ_REPORT) && !stop_hit;
  assign o_result       = result_r;

  // Inputs that acquisition does not use
  logic unused_tap;

  assign unused_tap = ^{
    i_tap.sb.start, i_tap.sb.agc_en, i_tap.chip, i_gain_taken.index, i_stop.gen, rem_busy
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (state_r == ACQ_IDLE))
  else $error("command accepted while a search is running");

  a_command_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |->
      ((32'(i_cmd.ch) < NUM_CHANNELS) && (i_cmd.window != '0) &&
       (32'(i_cmd.window) <= ACQ_MAX_WINDOW) &&
       (i_cmd.offset < i_cmd.period) && (i_cmd.period >= CHIP_W'(2)) &&
       (32'(i_cmd.window) <= 32'(i_cmd.period))))
  else $error("acquisition command outside its ranges");

  a_result_in_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |-> (state_r == ACQ_REPORT))
  else $error("result outside the report state");

  a_buffer_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_wr_en |->
      ((state_r == ACQ_CAPTURE) && (32'(stored_r) < ACQ_CAPTURE_SAMPLES)))
  else $error("capture write beyond the buffer");

  a_buffer_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_rd_en |->
      (capture_done && (32'(buf_rd_addr) < ACQ_BUF_DEPTH)))
  else $error("buffer read before the capture ended");

  a_no_timeout_in_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (settle_r != '0) |-> !timeout_hit)
  else $error("capture timed out before its first port clock reached the tap");

  // The wait of an aborted capture for h0 ends within one remainder run
  int abort_clocks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != ACQ_ABORT)) begin
      abort_clocks_r <= 0;
    end else begin
      abort_clocks_r <= abort_clocks_r + 1;
    end
  end

  a_abort_wait_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ACQ_ABORT) |-> (abort_clocks_r <= INDEX_W + 2))
  else $error("aborted capture still waits for h0 after %0d clocks", abort_clocks_r);

  a_taps_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == ACQ_STREAM) && (sample_r == '0)) |-> replica_filled)
  else $error("stream started with the replica taps not filled");

  a_hyp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dump |->
      (32'(hyp_base_r) < ACQ_MAX_WINDOW * 2))
  else $error("batch base beyond the largest window");

  // Batch b's last final energies enter the peak list within (b + 1)
  // batch budgets of the capture end, and within one budget of the clock its
  // replica fill began (the capture end for batch 0)
  longint clock_r;
  longint capture_end_r;
  longint batch_start_r   [ACQ_MAX_WINDOW*2/ACQ_CELLS];
  int     batch_started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clock_r         <= 0;
      batch_started_r <= 0;
    end else begin
      clock_r <= clock_r + 1;
      if ((state_r == ACQ_CAPTURE) && capture_done && replica_filled && !abort) begin
        capture_end_r    <= clock_r;
        batch_start_r[0] <= clock_r;
        batch_started_r  <= 1;
      end else if ((state_r == ACQ_FILL) && replica_fill && !abort) begin
        batch_start_r[batch_started_r] <= clock_r;
        batch_started_r                <= batch_started_r + 1;
      end
    end
  end

  logic   batch_end;
  int     batch_index;
  longint batch_elapsed;
  longint search_elapsed;

  assign batch_end      = final_cells.valid && (final_cells.hyp[ACQ_CELL_BITS-1:0] == '1);
  assign batch_index    = int'(final_cells.hyp[ACQ_HYP_W-1:ACQ_CELL_BITS]);
  assign batch_elapsed  = clock_r - batch_start_r[batch_index];
  assign search_elapsed = clock_r - capture_end_r;

  a_batch_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) batch_end |->
      (batch_elapsed <= longint'(ACQ_BATCH_CLOCKS)))
  else $error("batch %0d took %0d clocks", batch_index, batch_elapsed);

  a_search_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) batch_end |->
      (search_elapsed <= longint'(ACQ_BATCH_CLOCKS) * (longint'(batch_index) + 1)))
  else $error("search reached batch %0d after %0d clocks", batch_index, search_elapsed);
`endif

endmodule
