// ============================================================================
// tb_freq_seg_state.sv
// Segment state table against a flop array
// ============================================================================

module tb_freq_seg_state;

  import glj_pkg::*;
  import glj_tb_pkg::*;
  import glj_freq_pkg::*;

  parameter int NUM_CHANNELS = 4;

  localparam int CYCLES = 40_000;
  localparam int RESET_AT = 17_000;
  localparam int SEG_SPACING = 3;
  localparam int FLAG_SPACING = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                [GEN_W-1:0] gen         [NUM_CHANNELS];
  logic                            read_en;
  logic                [ CH_W-1:0] read_ch;
  glj_freq_seg_state_t             state;
  logic                            write_en;
  logic                [ CH_W-1:0] write_ch;
  glj_freq_seg_state_t             write_state;
  logic                            write_hold;
  logic                            write_lock;
  logic                            lock_valid;
  logic                [ CH_W-1:0] lock_ch;
  logic                            lock_flag;
  glj_track_note_t                 note;

  glj_freq_seg_state #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_gen            (gen),
      .i_read_en        (read_en),
      .i_read_ch        (read_ch),
      .o_state          (state),
      .i_write_en       (write_en),
      .i_write_ch       (write_ch),
      .i_write_state    (write_state),
      .i_write_hold     (write_hold),
      .i_write_lock     (write_lock),
      .i_freq_lock_valid(lock_valid),
      .i_freq_lock_ch   (lock_ch),
      .i_freq_lock      (lock_flag),
      .i_track_note     (note)
  );

  // ==========================================================================
  // Flop array model
  // ==========================================================================

  // The rows as flops written on the clock edge, read combinationally on the
  // clock after the read request. Within one edge the segment write comes
  // first, then the lock flag, then the track note. Once a row is written, a
  // segment write keeps its lock flag and FLL hold unless it is told to write
  // them.
  glj_freq_seg_state_t rows   [NUM_CHANNELS];
  bit                  written[NUM_CHANNELS];

  function automatic void model_reset();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      rows[ch]    = '0;
      written[ch] = 1'b0;
    end
  endfunction

  function automatic void model_write();
    if (write_en) begin
      glj_freq_seg_state_t row;
      row = write_state;
      if (!write_hold && written[write_ch]) begin
        row.fll_hold = rows[write_ch].fll_hold;
      end
      if (!write_lock && written[write_ch]) begin
        row.freq_lock = rows[write_ch].freq_lock;
      end
      rows[write_ch]    = row;
      written[write_ch] = 1'b1;
    end
    if (lock_valid) begin
      rows[lock_ch].freq_lock = lock_flag;
    end
    if (note.valid && (note.gen == gen[note.ch])) begin
      rows[note.ch].fll_hold = 1'b1;
    end
  endfunction

  // ==========================================================================
  // Stimulus and check
  // ==========================================================================

  TestResult                      result;
  int                             cycle;
  bit                             expect_valid;
  glj_freq_seg_state_t            expected;
  int                             since_write;
  int                             since_lock;
  int                             since_note;
  bit                             last_write;
  bit                             last_lock;
  bit                             last_note;
  logic                [CH_W-1:0] last_lock_ch;
  logic                [CH_W-1:0] last_note_ch;
  bit                             last_note_live;

  // Reads that meet a flag write of their own channel, by distance from the
  // flag's arrival: 0 (same clock), 1 behind a segment write (waiting) and
  // 1 on a free port
  int                             lock_same_clock;
  int                             lock_waiting;
  int                             lock_written;
  int                             note_same_clock;
  int                             note_waiting;
  int                             note_written;

  function automatic logic [CH_W-1:0] pick_channel(logic [CH_W-1:0] near);
    if ($urandom_range(0, 1) == 0) begin
      return near;
    end
    return CH_W'($urandom_range(0, NUM_CHANNELS - 1));
  endfunction

  function automatic bit any_written();
    foreach (written[ch]) begin
      if (written[ch]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [CH_W-1:0] pick_written(logic [CH_W-1:0] near);
    logic [CH_W-1:0] ch;
    ch = pick_channel(near);
    while (!written[ch]) begin
      ch = CH_W'($urandom_range(0, NUM_CHANNELS - 1));
    end
    return ch;
  endfunction

  // Inputs for the next edge, with the spacing the segment pipeline keeps
  task automatic drive_next();
    logic [CH_W-1:0] next_read_ch;
    logic [CH_W-1:0] next_write_ch;
    bit              next_read;
    bit              next_write;

    next_read    = rst_n && ($urandom_range(0, 1) == 0);
    next_read_ch = CH_W'($urandom_range(0, NUM_CHANNELS - 1));
    next_write   = rst_n && (since_write >= SEG_SPACING) && ($urandom_range(0, 2) != 0);
    next_write_ch = CH_W'($urandom_range(0, NUM_CHANNELS - 1));
    if (next_read && next_write && (next_write_ch == next_read_ch)) begin
      next_write_ch = CH_W'((int'(next_read_ch) + 1) % NUM_CHANNELS);
    end

    read_en <= next_read;
    read_ch <= next_read_ch;
    write_en <= next_write;
    write_ch <= next_write_ch;
    write_state <= '{
        last_gen: GEN_W'($urandom()),
        unit_wraps: 1'($urandom()),
        interval_seen: 1'($urandom()),
        lock_count: LOCK_COUNT_W'($urandom()),
        freq_lock: 1'($urandom()),
        fll_hold: 1'b0
    };
    write_hold <= ($urandom_range(0, 3) == 0);
    write_lock <= ($urandom_range(0, 1) == 0);

    lock_valid <= 1'b0;
    if (rst_n && any_written() && (since_lock >= FLAG_SPACING) && ($urandom_range(0, 3) == 0)) begin
      lock_valid <= 1'b1;
      lock_ch    <= pick_written(next_read_ch);
      lock_flag  <= 1'($urandom());
    end

    note.valid <= 1'b0;
    if (rst_n && any_written() && (since_note >= FLAG_SPACING) && ($urandom_range(0, 3) == 0)) begin
      logic [CH_W-1:0] ch;
      ch = pick_written(next_read_ch);
      note.valid    <= 1'b1;
      note.ch       <= ch;
      note.gen      <= ($urandom_range(0, 4) == 0) ? gen[ch] + 1'b1 : gen[ch];
      note.seg_unit <= UNIT_W'($urandom());
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    result.at(0, cycle);

    // Row requested on the previous edge
    if (expect_valid) begin
      result.compare("state row", glj_tb_pkg::word_t'(state), glj_tb_pkg::word_t'(expected));
    end

    if (!rst_n) begin
      model_reset();
      expect_valid <= 1'b0;
      since_write = SEG_SPACING;
      since_lock  = FLAG_SPACING;
      since_note  = FLAG_SPACING;
      last_write  = 1'b0;
      last_lock   = 1'b0;
      last_note   = 1'b0;
    end else begin
      model_write();

      if (read_en) begin
        if (lock_valid && (lock_ch == read_ch)) lock_same_clock++;
        if (last_lock && last_write && (last_lock_ch == read_ch)) lock_waiting++;
        if (last_lock && !last_write && (last_lock_ch == read_ch)) lock_written++;
        if (note.valid && (note.gen == gen[note.ch]) && (note.ch == read_ch)) note_same_clock++;
        if (last_note && last_note_live && last_write && (last_note_ch == read_ch)) begin
          note_waiting++;
        end
        if (last_note && last_note_live && !last_write && (last_note_ch == read_ch)) begin
          note_written++;
        end
      end

      expect_valid <= read_en;
      expected     <= rows[read_ch];
      last_write     = write_en;
      last_lock      = lock_valid;
      last_lock_ch   = lock_ch;
      last_note      = note.valid;
      last_note_ch   = note.ch;
      last_note_live = note.valid && (note.gen == gen[note.ch]);
      since_write    = write_en ? 1 : since_write + 1;
      since_lock     = lock_valid ? 1 : since_lock + 1;
      since_note     = note.valid ? 1 : since_note + 1;
    end

    drive_next();
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int unsigned seed;
    seed   = seed_random();
    result = new(test_name("freq_seg_state"));
    cycle  = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      gen[ch] = GEN_W'($urandom());
    end
    read_en      = 1'b0;
    write_en     = 1'b0;
    lock_valid   = 1'b0;
    note         = '0;
    expect_valid = 1'b0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (RESET_AT) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES - RESET_AT) @(posedge clk);

    $display(
        "freq_seg_state: seed %0d, %0d channels, lock flag at distance 0 / waiting / 1: %0d / %0d / %0d, track note: %0d / %0d / %0d",
        seed, NUM_CHANNELS, lock_same_clock, lock_waiting, lock_written, note_same_clock,
        note_waiting, note_written);
    result.check(lock_same_clock > 0, "no lock flag on the read clock");
    result.check(lock_waiting > 0, "no read of a waiting lock flag");
    result.check(lock_written > 0, "no read one clock after a lock flag");
    result.check(note_same_clock > 0, "no track note on the read clock");
    result.check(note_waiting > 0, "no read of a waiting track note");
    result.check(note_written > 0, "no read one clock after a track note");
    result.finish(CYCLES / 4);
  end

endmodule
