// ============================================================================
// glj_freq_seg_state.sv
// Segment state table with lock and hold writes
// ============================================================================

module glj_freq_seg_state
  import glj_pkg::*;
  import glj_freq_pkg::*;
#(
    parameter int NUM_CHANNELS = 32
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                [GEN_W-1:0] i_gen            [NUM_CHANNELS],
    input  logic                            i_read_en,
    input  logic                [ CH_W-1:0] i_read_ch,
    output glj_freq_seg_state_t             o_state,
    input  logic                            i_write_en,
    input  logic                [ CH_W-1:0] i_write_ch,
    input  glj_freq_seg_state_t             i_write_state,
    input  logic                            i_write_hold,
    input  logic                            i_write_lock,
    input  logic                            i_freq_lock_valid,
    input  logic                [ CH_W-1:0] i_freq_lock_ch,
    input  logic                            i_freq_lock,
    input  glj_track_note_t                 i_track_note
);

  localparam int ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int STATE_W = $bits(glj_freq_seg_state_t);

  // ==========================================================================
  // Reset flags
  // ==========================================================================

  logic [ADDR_W-1:0] read_addr;
  logic [ADDR_W-1:0] write_addr;

  assign read_addr  = ADDR_W'(i_read_ch);
  assign write_addr = ADDR_W'(i_write_ch);

  logic [NUM_CHANNELS-1:0] row_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_written_r <= '0;
    end else if (i_write_en) begin
      row_written_r[write_addr] <= 1'b1;
    end
  end

  // ==========================================================================
  // Write port
  // ==========================================================================

  // The segment write has the port, then a lock flag, then a track note. A
  // flag that finds the port taken waits in its own register, a lock flag
  // for one clock and a track note for at most two, because segment writes
  // are at least three clocks apart.
  logic              lock_now;
  logic              lock_wait_r;
  logic [ADDR_W-1:0] lock_wait_addr_r;
  logic              lock_wait_flag_r;
  logic              lock_take_wait;
  logic              lock_take_now;

  logic              note_now;
  logic              note_wait_r;
  logic [ADDR_W-1:0] note_wait_addr_r;
  logic              note_take_wait;
  logic              note_take_now;

  assign lock_now = i_freq_lock_valid;
  assign note_now = i_track_note.valid && (i_track_note.gen == i_gen[ADDR_W'(i_track_note.ch)]);

  // A run start that clears FLL hold after a note arrived for the same row
  // supersedes the waiting note
  logic hold_clear;
  logic note_drop;

  assign hold_clear = i_write_hold || !row_written_r[write_addr];
  assign note_drop = note_wait_r && i_write_en && hold_clear && (write_addr == note_wait_addr_r);

  assign lock_take_wait = !i_write_en && lock_wait_r;
  assign lock_take_now = !i_write_en && !lock_wait_r && lock_now;
  assign note_take_wait = !i_write_en && !lock_wait_r && !lock_now && note_wait_r;
  assign note_take_now = !i_write_en && !lock_wait_r && !lock_now && !note_wait_r && note_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_wait_r <= 1'b0;
      note_wait_r <= 1'b0;
    end else begin
      lock_wait_r <= (lock_wait_r && !lock_take_wait) || (lock_now && !lock_take_now);
      note_wait_r <= (note_wait_r && !note_take_wait && !note_drop) || (note_now && !note_take_now);
    end
  end

  always_ff @(posedge i_clk) begin
    if (lock_now && !lock_take_now) begin
      lock_wait_addr_r <= ADDR_W'(i_freq_lock_ch);
      lock_wait_flag_r <= i_freq_lock;
    end
    if (note_now && !note_take_now) begin
      note_wait_addr_r <= ADDR_W'(i_track_note.ch);
    end
  end

  // FLL hold is only cleared by a segment, at a run start or on the first
  // write since reset. Track notes set it. A segment in track writes no lock
  // flag, because it only passes on the flag it read, and a flag that the
  // finaliser writes between that read and the row write must stay.
  logic                             state_write;
  logic                [ADDR_W-1:0] state_write_addr;
  glj_freq_seg_state_t              state_write_data;
  glj_freq_seg_state_t              state_write_mask;

  always_comb begin
    state_write                = i_write_en || lock_wait_r || lock_now || note_wait_r || note_now;
    state_write_addr           = write_addr;
    state_write_data           = i_write_state;
    state_write_mask           = '1;
    state_write_mask.fll_hold  = hold_clear;
    state_write_mask.freq_lock = i_write_lock || !row_written_r[write_addr];
    if (!i_write_en) begin
      state_write_data = '0;
      state_write_mask = '0;
      if (lock_take_wait || lock_take_now) begin
        state_write_addr           = lock_take_wait ? lock_wait_addr_r : ADDR_W'(i_freq_lock_ch);
        state_write_data.freq_lock = lock_take_wait ? lock_wait_flag_r : i_freq_lock;
        state_write_mask.freq_lock = 1'b1;
      end else begin
        state_write_addr          = note_take_wait ? note_wait_addr_r : ADDR_W'(i_track_note.ch);
        state_write_data.fll_hold = 1'b1;
        state_write_mask.fll_hold = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Table and read
  // ==========================================================================

  logic [STATE_W-1:0] state_read_bits;

  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk    (i_clk),
      .i_wr_en  (state_write),
      .i_wr_addr(state_write_addr),
      .i_wr_data(state_write_data),
      .i_wr_mask(state_write_mask),
      .i_rd_en  (i_read_en),
      .i_rd_addr(read_addr),
      .o_rd_data(state_read_bits)
  );

  // A flag written on the clock of the read, or still waiting, is missing
  // from the returned row and replaces its field
  logic read_lock_now;
  logic read_note_now;
  logic written_r;
  logic lock_hit_r;
  logic lock_hit_flag_r;
  logic note_hit_r;

  assign read_lock_now = lock_now && (ADDR_W'(i_freq_lock_ch) == read_addr);
  assign read_note_now = note_now && (ADDR_W'(i_track_note.ch) == read_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r  <= 1'b0;
      lock_hit_r <= 1'b0;
      note_hit_r <= 1'b0;
    end else if (i_read_en) begin
      written_r  <= row_written_r[read_addr];
      lock_hit_r <= read_lock_now || (lock_wait_r && (lock_wait_addr_r == read_addr));
      note_hit_r <= read_note_now || (note_wait_r && (note_wait_addr_r == read_addr));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_en) begin
      lock_hit_flag_r <= read_lock_now ? i_freq_lock : lock_wait_flag_r;
    end
  end

  always_comb begin
    o_state = glj_freq_seg_state_t'(state_read_bits);
    if (lock_hit_r) begin
      o_state.freq_lock = lock_hit_flag_r;
    end
    if (note_hit_r) begin
      o_state.fll_hold = 1'b1;
    end
    if (!written_r) begin
      o_state = '0;
    end
  end

  logic unused_note;
  assign unused_note = ^i_track_note.seg_unit;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A segment row is never read on the clock of its own write, so the
  // reset flag and the row agree
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_read_en && i_write_en) |-> (write_addr != read_addr));

  a_note_row_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      note_now |-> row_written_r[ADDR_W'(i_track_note.ch)]);

  a_lock_row_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_now |-> row_written_r[ADDR_W'(i_freq_lock_ch)]);

  a_lock_wait_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_wait_r |-> !lock_now);

  a_note_wait_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) note_wait_r |-> !note_now);

  a_lock_wait_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_wait_r |-> !i_write_en);

  a_note_wait_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (note_wait_r && $past(
      note_wait_r
  )) |-> !$past(
      note_wait_r, 2
  ));

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_write_en |-> (32'(i_write_ch) < NUM_CHANNELS)) and
      (lock_now |-> (32'(i_freq_lock_ch) < NUM_CHANNELS)) and
      (note_now |-> (32'(i_track_note.ch) < NUM_CHANNELS)));

  c_lock_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_read_en && read_lock_now);

  c_lock_wait_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_en && lock_wait_r && (lock_wait_addr_r == read_addr));

  c_note_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_read_en && read_note_now);

  c_note_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) note_drop);

  c_lock_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lock_now && i_write_en);

  // Lock flag written between a segment's read and its row write
  logic              read_valid_r;
  logic [ADDR_W-1:0] read_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_read_en;
    end
  end

  always_ff @(posedge i_clk) begin
    read_addr_r <= read_addr;
  end

  c_lock_before_row_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r && (lock_take_now || lock_take_wait) && (state_write_addr == read_addr_r) ##1
      i_write_en && !i_write_lock);
`endif

endmodule
