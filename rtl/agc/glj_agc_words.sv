// ============================================================================
// glj_agc_words.sv
// Pending gain words, round robin and gain stream
// ============================================================================

module glj_agc_words
  import glj_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS,
    localparam int ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_word_valid,
    input  logic                           i_clear,
    input  logic        [      ADDR_W-1:0] i_ch,
    input  logic signed [      GAIN_W-1:0] i_gain,
    input  logic        [GAIN_INDEX_W-1:0] i_apply_index,
    input  logic        [     INDEX_W-1:0] i_index           [NUM_CHANNELS],
    output logic                           m_axis_gain_tvalid,
    input  logic                           m_axis_gain_tready,
    output logic        [            31:0] m_axis_gain_tdata,
    output logic        [        CH_W-1:0] m_axis_gain_tuser,
    output logic        [     COUNT_W-1:0] o_late_count      [NUM_CHANNELS],
    output logic        [     COUNT_W-1:0] o_replaced_count  [NUM_CHANNELS],
    output logic                           o_late_event
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [GAIN_INDEX_W-1:0] LEAD = GAIN_INDEX_W'(GAIN_LEAD);

  typedef struct packed {
    logic [GAIN_INDEX_W-1:0]  apply_index;
    logic signed [GAIN_W-1:0] gain;
  } gain_word_t;

  // ==========================================================================
  // Pending words
  // ==========================================================================

  logic       [NUM_CHANNELS-1:0] pending_r;
  logic       [NUM_CHANNELS-1:0] arrival;
  gain_word_t                    new_word;

  logic                          load;
  logic                          choice_valid_r;
  logic       [      ADDR_W-1:0] choice_ch_r;

  assign arrival  = i_word_valid ? (NUM_CHANNELS'(1) << i_ch) : '0;
  assign new_word = '{apply_index: i_apply_index, gain: i_gain};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      if (load) begin
        pending_r[choice_ch_r] <= 1'b0;
      end
      if (i_word_valid) begin
        pending_r[i_ch] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Round robin
  // ==========================================================================

  // First pending channel after the last one presented, wrapping
  function automatic logic [ADDR_W:0] next_pending(logic [NUM_CHANNELS-1:0] requests,
                                                   logic [ADDR_W-1:0] last);
    logic [ADDR_W:0] choice;
    logic            found_after;
    choice = '0;
    found_after = 1'b0;
    for (int ch = NUM_CHANNELS - 1; ch >= 0; ch--) begin
      if (requests[ch]) begin
        if (ch > int'(last)) begin
          choice = {1'b1, ADDR_W'(ch)};
          found_after = 1'b1;
        end else if (!found_after) begin
          choice = {1'b1, ADDR_W'(ch)};
        end
      end
    end
    return choice;
  endfunction

  logic [NUM_CHANNELS-1:0] pending_kept;
  logic [NUM_CHANNELS-1:0] pending_taken;
  logic [      ADDR_W-1:0] last_served_r;
  logic [        ADDR_W:0] choice_kept;
  logic [        ADDR_W:0] choice_taken;
  logic [        ADDR_W:0] choice_nxt;

  // The choice is registered from the pending flags and last channel of the
  // next clock, so it is made among the words pending when the output is free
  // or accepted. Both outcomes of this clock's load are arbitrated ahead, so
  // TREADY drives only the final select.
  assign pending_kept  = pending_r | arrival;
  assign pending_taken = (pending_r & ~(NUM_CHANNELS'(1) << choice_ch_r)) | arrival;
  assign choice_kept   = next_pending(pending_kept, last_served_r);
  assign choice_taken  = next_pending(pending_taken, choice_ch_r);
  assign choice_nxt    = load ? choice_taken : choice_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      choice_valid_r <= 1'b0;
      choice_ch_r    <= '0;
      last_served_r  <= ADDR_W'(NUM_CHANNELS - 1);
    end else begin
      choice_valid_r <= choice_nxt[ADDR_W];
      choice_ch_r    <= choice_nxt[ADDR_W-1:0];
      if (load) begin
        last_served_r <= choice_ch_r;
      end
    end
  end

  // ==========================================================================
  // Pending word table
  // ==========================================================================

  // The row of the next choice is read on every clock, so the load sees every
  // word written up to the clock before it. A word written on the clock of
  // the read is forwarded.
  logic                    word_read;
  logic       [ADDR_W-1:0] word_read_ch;
  gain_word_t              ram_word;
  logic                    word_forward_r;
  gain_word_t              forward_word_r;

  assign word_read    = choice_nxt[ADDR_W];
  assign word_read_ch = choice_nxt[ADDR_W-1:0];

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(gain_word_t))
  ) u_word_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_word_valid),
      .i_wr_addr(i_ch),
      .i_wr_data(new_word),
      .i_wr_mask('1),
      .i_rd_en  (word_read),
      .i_rd_addr(word_read_ch),
      .o_rd_data(ram_word)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_forward_r <= 1'b0;
    end else begin
      word_forward_r <= word_read && i_word_valid && (i_ch == word_read_ch);
    end
  end

  always_ff @(posedge i_clk) begin
    forward_word_r <= new_word;
  end

  // ==========================================================================
  // Presentation and re-stamp
  // ==========================================================================

  logic                          out_valid_r;
  gain_word_t                    out_word_r;
  logic       [      ADDR_W-1:0] out_ch_r;
  logic                          late_event_r;

  gain_word_t                    load_word;
  logic       [GAIN_INDEX_W-1:0] next_index;
  logic       [GAIN_INDEX_W-1:0] index_ahead;
  logic                          late;

  assign load = choice_valid_r && (!out_valid_r || m_axis_gain_tready);
  assign load_word = word_forward_r ? forward_word_r : ram_word;
  assign next_index = GAIN_INDEX_W'(i_index[choice_ch_r]);
  assign index_ahead = next_index - load_word.apply_index;
  assign late = !index_ahead[GAIN_INDEX_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      late_event_r <= 1'b0;
    end else begin
      late_event_r <= load && late;
      if (load) begin
        out_valid_r <= 1'b1;
      end else if (m_axis_gain_tready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_ch_r <= choice_ch_r;
      out_word_r.gain <= load_word.gain;
      out_word_r.apply_index <= late ? next_index + LEAD : load_word.apply_index;
    end
  end

  // TVALID is also masked by the reset so no word is offered on the first
  // clock of a reset.
  assign m_axis_gain_tvalid = out_valid_r && i_rst_n;
  assign m_axis_gain_tdata  = out_word_r;
  assign m_axis_gain_tuser  = CH_W'(out_ch_r);
  assign o_late_event       = late_event_r;

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [COUNT_W-1:0] late_count_r    [NUM_CHANNELS];
  logic [COUNT_W-1:0] replaced_count_r[NUM_CHANNELS];
  logic               replace;

  // A word chosen for loading on this clock is presented, not replaced
  assign replace = i_word_valid && pending_r[i_ch] && !(load && (choice_ch_r == i_ch));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        late_count_r[ch]     <= '0;
        replaced_count_r[ch] <= '0;
      end
    end else begin
      if (load && late && (late_count_r[choice_ch_r] != COUNT_MAX)) begin
        late_count_r[choice_ch_r] <= late_count_r[choice_ch_r] + 1'b1;
      end
      if (replace && (replaced_count_r[i_ch] != COUNT_MAX)) begin
        replaced_count_r[i_ch] <= replaced_count_r[i_ch] + 1'b1;
      end
      if (i_clear) begin
        late_count_r[i_ch]     <= '0;
        replaced_count_r[i_ch] <= '0;
      end
    end
  end

  assign o_late_count     = late_count_r;
  assign o_replaced_count = replaced_count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_event_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_word_valid || i_clear) |-> (32'(i_ch) < NUM_CHANNELS));

  a_word_or_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_word_valid && i_clear));

  a_choice_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) choice_valid_r == (pending_r != '0));

  a_choice_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      choice_valid_r |-> ({1'b1, choice_ch_r} == next_pending(
      pending_r, last_served_r
  )));

  a_repeat_only_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load && (choice_ch_r == last_served_r)) |-> (pending_r == (NUM_CHANNELS'(1) << choice_ch_r)));

  a_load_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> ($past(
      word_read
  ) && ($past(
      word_read_ch
  ) == choice_ch_r)));

  a_word_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (word_read && i_word_valid && (i_ch == word_read_ch)) |=>
      (word_forward_r && (load_word == $past(
      new_word
  ))));

  c_word_forward_on_choice :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      !choice_valid_r && word_read && i_word_valid && (i_ch == word_read_ch));

  c_word_forward_while_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      choice_valid_r && !load && i_word_valid && (i_ch == choice_ch_r));

  c_choice_moved_while_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      choice_valid_r && !load && (choice_nxt[ADDR_W-1:0] != choice_ch_r));

  c_choice_on_accept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      load && m_axis_gain_tvalid && m_axis_gain_tready);

  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m_axis_gain_tvalid && !m_axis_gain_tready) |=> m_axis_gain_tvalid);

  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m_axis_gain_tvalid && !m_axis_gain_tready) |=>
      ($stable(
      m_axis_gain_tdata
  ) && $stable(
      m_axis_gain_tuser
  )));
`endif

endmodule
