// ============================================================================
// glj_ctrl_rec_formal.sv
// glj_ctrl_rec proof wrapper with marked records
// ============================================================================

module glj_ctrl_rec_formal
  import glj_pkg::*;
  import glj_ctrl_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int QUEUE_DEPTH = 2,
    parameter int REC_FIFO_DEPTH = 4,
    parameter bit LIVE_ONLY = 1'b1,
    parameter int DRAIN_CLOCKS = 32,
    parameter bit CHECK_FRAMING = 1'b1,
    parameter bit CHECK_ORDER = 1'b1,
    parameter bit CHECK_BALANCE = 1'b1,
    parameter bit CHECK_ENTRY = 1'b1,
    parameter bit CHECK_HOLD = 1'b1,
    parameter bit CHECK_GRANT = 1'b1,
    parameter bit ORDER_ACROSS = 1'b0,
    parameter bit CHECK_CHANNEL = 1'b0,
    localparam int SOURCE_W = $clog2(RECORD_SOURCES),
    localparam int EVENT_CODE_W = $bits(glj_event_e)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic [RECORD_SOURCES-1:0]                   i_valid,
    input  logic [RECORD_SOURCES-1:0][        CH_W-1:0] i_ch,
    input  logic [RECORD_SOURCES-1:0][       GEN_W-1:0] i_gen,
    input  logic [ EVENT_SOURCES-1:0][EVENT_CODE_W-1:0] i_event_code,
    input  logic                                        i_acq_ends_run,
    input  logic [  NUM_CHANNELS-1:0][       GEN_W-1:0] i_live_gen,
    input  logic                                        i_pick_first,
    input  logic                                        i_pick_second,
    input  logic [      SOURCE_W-1:0]                   i_pick_source,
    input  logic                                        m_axis_rec_tready,
    output logic                                        m_axis_rec_tvalid,
    output logic [         REC_W-1:0]                   m_axis_rec_tdata,
    output logic                                        m_axis_rec_tlast
);

  localparam int SELECT_W = $clog2(NUM_CHANNELS);
  localparam int TYPE_W = $bits(glj_rec_type_e);

  // Width of the drop count of glj_ctrl_rec
  localparam int DROP_W = 3;
  localparam int MARK_W = 2;
  localparam int MARK_FIRST = 0;
  localparam int MARK_SECOND = 1;
  localparam int POS_W = RECORD_WORDS_W;
  localparam int EVENT_WORDS = 1;
  localparam int TRACK_WORDS = 2;
  localparam int ACQ_WORDS = 3;

  // Records the block can hold: the queues, the candidate, one per FIFO
  // word, and the drops counted one clock late
  localparam int MAX_DROPS_PER_CLOCK = RECORD_SOURCES + 1;
  localparam int CAPACITY = RECORD_SOURCES * QUEUE_DEPTH + 1 + REC_FIFO_DEPTH + MAX_DROPS_PER_CLOCK;
  localparam int BALANCE_W = $clog2(CAPACITY + 1) + 1;
  localparam int ENTRY_CAPACITY = RECORD_SOURCES * QUEUE_DEPTH + 1 + MAX_DROPS_PER_CLOCK;
  localparam int QUIET_W = $clog2(DRAIN_CLOCKS + 1);
  localparam int ORDER_DEPTH = RECORD_SOURCES * QUEUE_DEPTH;
  localparam int ENTRY_W = $clog2(ORDER_DEPTH + 1);
  localparam int AHEAD_W = $clog2(QUEUE_DEPTH + 1);

  // ==========================================================================
  // Records into the unit
  // ==========================================================================

  // Only the channel, generation, event code, run end and the marks are
  // free. A mark is placed in every word of the record that carries it.
  logic                 [       MARK_W-1:0] mark        [RECORD_SOURCES];
  logic                 [EVENT_SOURCES-1:0] event_valid;
  glj_ctrl_event_t                          event_in    [ EVENT_SOURCES];
  glj_interval_result_t                     track_in;
  glj_ctrl_acq_rec_t                        acq_in;
  logic                 [        GEN_W-1:0] live_gen    [  NUM_CHANNELS];
  logic                 [       DROP_W-1:0] dropped;

  always_comb begin
    for (int source = 0; source < EVENT_SOURCES; source++) begin
      event_valid[source]    = i_valid[source];
      event_in[source]       = '0;
      event_in[source].ch    = i_ch[source];
      event_in[source].gen   = i_gen[source];
      event_in[source].code  = glj_event_e'(i_event_code[source]);
      event_in[source].index = INDEX_W'(mark[source]);
    end

    track_in                      = '0;
    track_in.ch                   = i_ch[SOURCE_TRACK];
    track_in.gen                  = i_gen[SOURCE_TRACK];
    track_in.ref_index            = INDEX_W'(mark[SOURCE_TRACK]);
    track_in.freq                 = REC_FREQ_W'(mark[SOURCE_TRACK]);

    acq_in                        = '0;
    acq_in.result.ch              = i_ch[SOURCE_ACQ];
    acq_in.result.gen             = i_gen[SOURCE_ACQ];
    acq_in.result.s0              = INDEX_W'(mark[SOURCE_ACQ]);
    acq_in.result.peaks[0].energy = ACQ_ENERGY_W'(mark[SOURCE_ACQ]);
    acq_in.result.cells           = 16'(mark[SOURCE_ACQ]);
    acq_in.ends_run               = i_acq_ends_run;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      live_gen[ch] = i_live_gen[ch];
    end
  end

  glj_ctrl_rec #(
      .NUM_CHANNELS     (NUM_CHANNELS),
      .EVENT_QUEUE_DEPTH(QUEUE_DEPTH),
      .TRACK_QUEUE_DEPTH(QUEUE_DEPTH),
      .ACQ_QUEUE_DEPTH  (QUEUE_DEPTH),
      .REC_FIFO_DEPTH   (REC_FIFO_DEPTH)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_event_valid    (event_valid),
      .i_event          (event_in),
      .i_track_valid    (i_valid[SOURCE_TRACK]),
      .i_track          (track_in),
      .i_acq_valid      (i_valid[SOURCE_ACQ]),
      .i_acq            (acq_in),
      .i_gen            (live_gen),
      .m_axis_rec_tvalid(m_axis_rec_tvalid),
      .m_axis_rec_tready(m_axis_rec_tready),
      .m_axis_rec_tdata (m_axis_rec_tdata),
      .m_axis_rec_tlast (m_axis_rec_tlast),
      .o_dropped        (dropped)
  );

  // ==========================================================================
  // Check enable
  // ==========================================================================

  logic checking_r;
  logic checking;

`ifdef FORMAL
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end
  end
`endif

  always_ff @(posedge i_clk) begin
    checking_r <= !i_rst_n || checking_r;
  end

  assign checking = i_rst_n && checking_r;

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Channels exist, event codes are defined, and with LIVE_ONLY every record
  // carries the live generation of its channel, which never changes.
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] live_gen_r;

  always_ff @(posedge i_clk) begin
    live_gen_r <= i_live_gen;
  end

  for (genvar source = 0; source < RECORD_SOURCES; source++) begin : g_environment
    m_channel_exists :
    assume property (@(posedge i_clk) !checking || (int'(i_ch[source]) < NUM_CHANNELS));

    if (LIVE_ONLY) begin : g_live
      m_live_generation :
      assume property (@(posedge i_clk)
          !checking || !i_valid[source] ||
          (i_gen[source] == i_live_gen[i_ch[source][SELECT_W-1:0]]));
    end
  end

  for (genvar source = 0; source < EVENT_SOURCES; source++) begin : g_event_codes
    m_event_code :
    assume property (@(posedge i_clk)
        !checking || !i_valid[source] || ((i_event_code[source] >= EVENT_CODE_W'(EVT_STARTED)) &&
                                          (i_event_code[source] <= EVENT_CODE_W'(EVT_STOPPED))));
  end

  if (LIVE_ONLY) begin : g_stable_generation
    m_generation_stable :
    assume property (@(posedge i_clk) !checking || (i_live_gen == live_gen_r));
  end

  // ==========================================================================
  // Marked records
  // ==========================================================================

  // The first mark goes on one record of any source. The second goes on a
  // later record of the same source, or with ORDER_ACROSS on a later record
  // of the same channel from any source.
  logic                first_chosen_r;
  logic                second_chosen_r;
  logic [SOURCE_W-1:0] second_source_r;
  logic [SOURCE_W-1:0] first_source_r;
  logic                pick_first;
  logic                pick_second;
  logic [SOURCE_W-1:0] second_source;
  logic [SELECT_W-1:0] first_select_r;
  logic [   GEN_W-1:0] first_gen_r;
  logic                first_ends_run_r;
  logic                first_ends_run;
  logic                first_stale_r;
  logic                first_seen_r;
  logic                second_seen_r;

  assign pick_first = checking && i_pick_first && !first_chosen_r &&
      (int'(i_pick_source) < RECORD_SOURCES) && i_valid[i_pick_source];
  assign second_source = ORDER_ACROSS ? i_pick_source : first_source_r;
  assign pick_second = checking && i_pick_second && first_chosen_r && !second_chosen_r &&
      (int'(second_source) < RECORD_SOURCES) && i_valid[second_source] &&
      (!ORDER_ACROSS || (i_ch[second_source][SELECT_W-1:0] == first_select_r));

  always_comb begin
    for (int source = 0; source < RECORD_SOURCES; source++) begin
      mark[source] = '0;
      mark[source][MARK_FIRST] = pick_first && (i_pick_source == SOURCE_W'(source));
      mark[source][MARK_SECOND] = pick_second && (second_source == SOURCE_W'(source));
    end
  end

  always_comb begin
    first_ends_run = 1'b0;
    if (int'(i_pick_source) == SOURCE_ACQ) begin
      first_ends_run = i_acq_ends_run;
    end else if (int'(i_pick_source) < EVENT_SOURCES) begin
      first_ends_run = event_ends_run(glj_event_e'(i_event_code[i_pick_source]));
    end
  end

  // The first record is stale while its generation differs from the live
  // one on every clock from its offer on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_chosen_r  <= 1'b0;
      second_chosen_r <= 1'b0;
    end else begin
      if (pick_first) begin
        first_chosen_r <= 1'b1;
      end
      if (pick_second) begin
        second_chosen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_first) begin
      first_source_r   <= i_pick_source;
      first_select_r   <= i_ch[i_pick_source][SELECT_W-1:0];
      first_gen_r      <= i_gen[i_pick_source];
      first_ends_run_r <= first_ends_run;
      first_stale_r    <= (i_live_gen[i_ch[i_pick_source][SELECT_W-1:0]] != i_gen[i_pick_source]);
    end else begin
      first_stale_r <= first_stale_r && (i_live_gen[first_select_r] != first_gen_r);
    end
    if (pick_second) begin
      second_source_r <= second_source;
    end
  end

  // ==========================================================================
  // Output stream parser
  // ==========================================================================

  logic                            word_fire;
  logic                            record_end;
  logic                            first_word;
  logic               [ POS_W-1:0] position_r;
  glj_rec_type_e                   type_r;
  logic               [MARK_W-1:0] record_mark_r;
  glj_rec_type_e                   word_type;
  glj_rec_type_e                   record_type;
  logic               [ POS_W-1:0] record_words;
  logic                            known_type;
  logic               [MARK_W-1:0] word_mark;

  // Views of the output word, of which only the type and marks are read
  /* verilator lint_off UNUSEDSIGNAL */
  glj_rec_event_t                  out_event;
  glj_rec_track0_t                 out_track0;
  glj_rec_track1_t                 out_track1;
  glj_ctrl_rec_acq0_t              out_acq0;
  glj_ctrl_rec_acq1_t              out_acq1;
  glj_ctrl_rec_acq2_t              out_acq2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign word_fire = m_axis_rec_tvalid && m_axis_rec_tready;
  assign record_end = word_fire && m_axis_rec_tlast;
  assign first_word = (position_r == '0);
  assign word_type = glj_rec_type_e'(m_axis_rec_tdata[REC_W-1-:TYPE_W]);
  assign record_type = first_word ? word_type : type_r;
  assign known_type = record_type inside {REC_EVENT, REC_TRACK, REC_ACQ};

  assign out_event = m_axis_rec_tdata;
  assign out_track0 = m_axis_rec_tdata;
  assign out_track1 = m_axis_rec_tdata;
  assign out_acq0 = m_axis_rec_tdata;
  assign out_acq1 = m_axis_rec_tdata;
  assign out_acq2 = m_axis_rec_tdata;

  always_comb begin
    record_words = POS_W'(EVENT_WORDS);
    word_mark    = '0;
    case (record_type)
      REC_TRACK: begin
        record_words = POS_W'(TRACK_WORDS);
        word_mark = first_word ? out_track0.ref_index[MARK_W-1:0] : out_track1.freq[MARK_W-1:0];
      end
      REC_ACQ: begin
        record_words = POS_W'(ACQ_WORDS);
        if (first_word) begin
          word_mark = out_acq0.s0[MARK_W-1:0];
        end else if (position_r == POS_W'(1)) begin
          word_mark = out_acq1.energy0[MARK_W-1:0];
        end else begin
          word_mark = out_acq2.cells[MARK_W-1:0];
        end
      end
      default: begin
        word_mark = out_event.index[MARK_W-1:0];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r    <= '0;
      first_seen_r  <= 1'b0;
      second_seen_r <= 1'b0;
    end else if (word_fire) begin
      position_r <= m_axis_rec_tlast ? '0 : position_r + 1'b1;
      if (first_word && word_mark[MARK_FIRST]) begin
        first_seen_r <= 1'b1;
      end
      if (first_word && word_mark[MARK_SECOND]) begin
        second_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_fire && first_word) begin
      type_r        <= word_type;
      record_mark_r <= word_mark;
    end
  end

  // ==========================================================================
  // Record balance
  // ==========================================================================

  // Records offered less records sent less drops counted
  logic [BALANCE_W-1:0] balance_r;
  logic [  QUIET_W-1:0] quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      balance_r <= '0;
      quiet_r   <= '0;
    end else begin
      balance_r <= balance_r + BALANCE_W'($countones(
          i_valid
      )) - BALANCE_W'(record_end) - BALANCE_W'(dropped);
      if ((i_valid != '0) || !m_axis_rec_tready) begin
        quiet_r <= '0;
      end else if (quiet_r != '1) begin
        quiet_r <= quiet_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The groups below are proven in separate runs, because the hold check
  // reads every data bit and the balance needs its own engine.
  if (CHECK_FRAMING) begin : g_framing
    // Whole records: a known type first, TLAST on exactly the last word, and
    // the marks of the first word on every later word
    a_known_type :
    assert property (@(posedge i_clk) !checking || !word_fire || known_type);

    a_tlast_on_last_word :
    assert property (@(posedge i_clk)
        !checking || !word_fire || (m_axis_rec_tlast == (position_r == record_words - 1'b1)));

    a_words_of_one_record :
    assert property (@(posedge i_clk)
        !checking || !word_fire || first_word || (word_mark == record_mark_r));

    // A record of an ended run is never sent, unless it reports the end.
    a_stale_dropped :
    assert property (@(posedge i_clk)
        !checking || !(word_fire && first_word && word_mark[MARK_FIRST] && first_stale_r &&
                       !first_ends_run_r));
  end

  if (CHECK_ORDER) begin : g_order
    // A record leaves at most once, and a source's records, or with
    // ORDER_ACROSS a channel's records, leave in order.
    a_first_once :
    assert property (@(posedge i_clk)
        !checking || !(word_fire && first_word && word_mark[MARK_FIRST] && first_seen_r));

    a_second_once :
    assert property (@(posedge i_clk)
        !checking || !(word_fire && first_word && word_mark[MARK_SECOND] && second_seen_r));

    if (ORDER_ACROSS) begin : g_channel
      a_channel_order :
      assert property (@(posedge i_clk)
          !checking || !(word_fire && first_word && word_mark[MARK_FIRST] && second_seen_r));
    end else begin : g_source
      a_source_order :
      assert property (@(posedge i_clk)
          !checking || !(word_fire && first_word && word_mark[MARK_FIRST] && second_seen_r));
    end
  end

  // Every record is sent or counted as dropped, and nothing is counted
  // twice.
  if (CHECK_BALANCE && LIVE_ONLY) begin : g_balance
    a_balance_range :
    assert property (@(posedge i_clk) !checking || (balance_r <= BALANCE_W'(CAPACITY)));

    a_drained_balance :
    assert property (@(posedge i_clk)
        !checking || (quiet_r < QUIET_W'(DRAIN_CLOCKS)) || (balance_r == '0));
  end

  // ==========================================================================
  // Record balance at the record FIFO input
  // ==========================================================================

  // Every offered record is taken into the record FIFO, counted as dropped
  // or dropped for its generation, exactly once. The unit's queue counts,
  // candidate and pending drop count hold the rest. This is read from
  // internal signals, and the FIFO proof carries it on to the port.
  logic [BALANCE_W-1:0] entry_balance_r;
  logic [BALANCE_W-1:0] entry_inside;
  logic                 entry_taken;
  logic                 stale_drop;
  logic                 candidate_held;

  assign entry_taken = u_dut.cand_accept;
  assign stale_drop = u_dut.cand_consume && u_dut.cand_stale;
  assign candidate_held = u_dut.cand_valid_r && !u_dut.word_pending;
  assign entry_inside   = BALANCE_W'(u_dut.event_count[0]) + BALANCE_W'(u_dut.event_count[1]) +
      BALANCE_W'(u_dut.event_count[2]) + BALANCE_W'(u_dut.track_count) +
      BALANCE_W'(u_dut.acq_count) + BALANCE_W'(candidate_held) + BALANCE_W'(dropped);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_balance_r <= '0;
    end else begin
      entry_balance_r <= entry_balance_r + BALANCE_W'($countones(i_valid)) -
          BALANCE_W'(entry_taken) - BALANCE_W'(stale_drop) - BALANCE_W'(dropped);
    end
  end

  if (CHECK_ENTRY) begin : g_entry
    a_entry_balance :
    assert property (@(posedge i_clk) !checking || (entry_balance_r == entry_inside));

    a_entry_range :
    assert property (@(posedge i_clk) !checking || (entry_balance_r <= BALANCE_W'(ENTRY_CAPACITY)));

    // Candidate invariants that make the balance inductive
    a_pending_has_candidate :
    assert property (@(posedge i_clk) !checking || !u_dut.word_pending || u_dut.cand_valid_r);

    a_candidate_length :
    assert property (@(posedge i_clk)
        !checking || !u_dut.cand_valid_r ||
        ((u_dut.cand_words_r != '0) && (u_dut.word_index_r < u_dut.cand_words_r)));

    a_queue_counts :
    assert property (@(posedge i_clk)
        !checking || ((int'(u_dut.event_count[0]) <= QUEUE_DEPTH) &&
        (int'(u_dut.event_count[1]) <= QUEUE_DEPTH) && (int'(u_dut.event_count[2]) <= QUEUE_DEPTH) &&
        (int'(u_dut.track_count) <= QUEUE_DEPTH) && (int'(u_dut.acq_count) <= QUEUE_DEPTH)));
  end

  // A presented word is held until taken.
  logic             stalled_r;
  logic [REC_W-1:0] stalled_data_r;
  logic             stalled_last_r;

  always_ff @(posedge i_clk) begin
    stalled_r      <= checking && m_axis_rec_tvalid && !m_axis_rec_tready;
    stalled_data_r <= m_axis_rec_tdata;
    stalled_last_r <= m_axis_rec_tlast;
  end

  if (CHECK_HOLD) begin : g_hold
    a_word_held :
    assert property (@(posedge i_clk)
        !checking || !stalled_r || (m_axis_rec_tvalid && (m_axis_rec_tdata == stalled_data_r) &&
                                    (m_axis_rec_tlast == stalled_last_r)));
  end

  // ==========================================================================
  // Grant order
  // ==========================================================================

  // The two marked records are followed from their source queues to their
  // grant by position alone: the records ahead of each in its own queue and
  // the order queue entries ahead of its entry. Record data is not read, so
  // the source queues count as FIFOs by the FIFO proof, and the candidate
  // and record FIFO pass records on in grant order.
  logic [RECORD_SOURCES-1:0]                     grant_push;
  logic [RECORD_SOURCES-1:0]                     grant_pop;
  logic [RECORD_SOURCES-1:0][       AHEAD_W-1:0] queue_level;
  logic [       ENTRY_W-1:0]                     order_level;
  logic [       ENTRY_W-1:0]                     order_tail;
  logic                                          order_pop;
  logic [   ORDER_DEPTH-1:0][RECORD_SOURCES-1:0] order_entries;
  logic [RECORD_SOURCES-1:0]                     served;
  logic [        MARK_W-1:0]                     track_live_r;
  logic [        MARK_W-1:0]                     track_pick;
  logic [        MARK_W-1:0]                     track_granted;
  logic [        MARK_W-1:0][      SOURCE_W-1:0] track_source_r;
  logic [        MARK_W-1:0][       AHEAD_W-1:0] track_ahead_r;
  logic [        MARK_W-1:0][       ENTRY_W-1:0] track_entry_r;
  logic [        MARK_W-1:0][         ENTRY_W:0] track_before;
  logic [RECORD_SOURCES-1:0][         ENTRY_W:0] source_pending;

  assign grant_push = u_dut.queue_push;
  assign grant_pop = u_dut.queue_pop;
  assign queue_level[0] = AHEAD_W'(u_dut.event_count[0]);
  assign queue_level[1] = AHEAD_W'(u_dut.event_count[1]);
  assign queue_level[2] = AHEAD_W'(u_dut.event_count[2]);
  assign queue_level[SOURCE_TRACK] = AHEAD_W'(u_dut.track_count);
  assign queue_level[SOURCE_ACQ] = AHEAD_W'(u_dut.acq_count);
  assign order_level = ENTRY_W'(u_dut.order_count_r);
  assign order_tail = ENTRY_W'(u_dut.order_tail);
  assign order_pop = u_dut.order_pop;
  assign order_entries = u_dut.order_r;
  assign served = u_dut.served_r;
  assign track_pick[MARK_FIRST] = pick_first;
  assign track_pick[MARK_SECOND] = pick_second;

  always_comb begin
    for (int mark_index = 0; mark_index < MARK_W; mark_index++) begin
      track_granted[mark_index] = track_live_r[mark_index] &&
          grant_pop[track_source_r[mark_index]] && (track_ahead_r[mark_index] == '0);
      track_before[mark_index] = '0;
      for (int entry = 0; entry < ORDER_DEPTH; entry++) begin
        if (entry < int'(track_entry_r[mark_index])) begin
          track_before[mark_index] += (ENTRY_W + 1)'(order_entries[entry][track_source_r[mark_index]]);
        end
      end
      if (track_entry_r[mark_index] != '0) begin
        track_before[mark_index] -= (ENTRY_W + 1)'(served[track_source_r[mark_index]]);
      end
    end
    for (int source = 0; source < RECORD_SOURCES; source++) begin
      source_pending[source] = '0;
      for (int entry = 0; entry < ORDER_DEPTH; entry++) begin
        if (entry < int'(order_level)) begin
          source_pending[source] += (ENTRY_W + 1)'(order_entries[entry][source]);
        end
      end
      source_pending[source] -= (ENTRY_W + 1)'(served[source]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_live_r <= '0;
    end else begin
      for (int mark_index = 0; mark_index < MARK_W; mark_index++) begin
        if (track_pick[mark_index]) begin
          track_live_r[mark_index] <= grant_push[mark_index == MARK_FIRST ? i_pick_source : second_source];
        end else if (track_granted[mark_index]) begin
          track_live_r[mark_index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int mark_index = 0; mark_index < MARK_W; mark_index++) begin
      if (track_pick[mark_index]) begin
        track_source_r[mark_index] <= (mark_index == MARK_FIRST) ? i_pick_source : second_source;
        track_ahead_r[mark_index] <= queue_level[(mark_index == MARK_FIRST) ? i_pick_source :
            second_source] - AHEAD_W'(grant_pop[(mark_index == MARK_FIRST) ? i_pick_source :
            second_source]);
        track_entry_r[mark_index] <= order_tail;
      end else begin
        if (grant_pop[track_source_r[mark_index]] && (track_ahead_r[mark_index] != '0)) begin
          track_ahead_r[mark_index] <= track_ahead_r[mark_index] - 1'b1;
        end
        if (order_pop && (track_entry_r[mark_index] != '0)) begin
          track_entry_r[mark_index] <= track_entry_r[mark_index] - 1'b1;
        end
      end
    end
  end

  if (CHECK_GRANT) begin : g_grant
    // The second record is never granted while the first waits.
    a_grant_order :
    assert property (@(posedge i_clk)
        !checking || !(track_granted[MARK_SECOND] && track_live_r[MARK_FIRST]));

    // Invariants that make the grant order inductive
    for (genvar source = 0; source < RECORD_SOURCES; source++) begin : g_source_count
      a_queue_level :
      assert property (@(posedge i_clk)
          !checking || ((int'(queue_level[source]) <= QUEUE_DEPTH) &&
                        (int'(source_pending[source]) == int'(queue_level[source]))));
    end

    for (genvar entry = 0; entry < ORDER_DEPTH; entry++) begin : g_entry_used
      a_entry_used :
      assert property (@(posedge i_clk)
          !checking || ((entry < int'(order_level)) == (order_entries[entry] != '0)));
    end

    a_order_level :
    assert property (@(posedge i_clk) !checking || (int'(order_level) <= ORDER_DEPTH));

    a_served_in_head :
    assert property (@(posedge i_clk)
        !checking || (((served & ~order_entries[0]) == '0) && (served != order_entries[0] ||
                                                                 served == '0)));

    for (genvar mark_index = 0; mark_index < MARK_W; mark_index++) begin : g_tracked
      a_tracked_position :
      assert property (@(posedge i_clk)
          !checking || !track_live_r[mark_index] ||
          ((int'(track_source_r[mark_index]) < RECORD_SOURCES) &&
           (track_entry_r[mark_index] < order_level) &&
           order_entries[track_entry_r[mark_index]][track_source_r[mark_index]] &&
           (int'(track_before[mark_index]) == int'(track_ahead_r[mark_index])) &&
           ((track_entry_r[mark_index] != '0) || !served[track_source_r[mark_index]])));
    end

    a_tracked_in_order :
    assert property (@(posedge i_clk)
        !checking || !(track_live_r[MARK_FIRST] && track_live_r[MARK_SECOND]) ||
        (track_entry_r[MARK_FIRST] < track_entry_r[MARK_SECOND]));

    a_second_after_first :
    assert property (@(posedge i_clk) !checking || !track_live_r[MARK_SECOND] || first_chosen_r);
  end

  // ==========================================================================
  // Marked records past the grant
  // ==========================================================================

  // From its grant a marked record is followed through the candidate and,
  // by the number of words ahead of its first word, through the record
  // FIFO. The invariants tie the marks in the queue heads, the candidate and
  // every FIFO word that starts a record to this tracking, which makes the
  // channel order at the port inductive at queues of one.
  localparam int FIFO_SLOT_W = $clog2(REC_FIFO_DEPTH + 1);
  localparam int FIFO_PTR_W = $clog2(REC_FIFO_DEPTH);
  localparam int FIFO_WORD_W = REC_W + 1;

  function automatic logic [MARK_W-1:0] start_mark(logic [REC_W-1:0] word);
    glj_rec_event_t     as_event;
    glj_rec_track0_t    as_track;
    glj_ctrl_rec_acq0_t as_acq;
    as_event = word;
    as_track = word;
    as_acq   = word;
    case (glj_rec_type_e'(word[REC_W-1-:TYPE_W]))
      REC_TRACK: return as_track.ref_index[MARK_W-1:0];
      REC_ACQ:   return as_acq.s0[MARK_W-1:0];
      default:   return as_event.index[MARK_W-1:0];
    endcase
  endfunction

  logic [     MARK_W-1:0]                  in_cand_r;
  logic [     MARK_W-1:0]                  in_fifo_r;
  logic [     MARK_W-1:0][FIFO_SLOT_W-1:0] fifo_ahead_r;
  logic [REC_FIFO_DEPTH-1:0][FIFO_WORD_W-1:0] fifo_slot;
  logic [REC_FIFO_DEPTH-1:0]               slot_starts;
  logic [     MARK_W-1:0]                  cand_mark;
  logic [  FIFO_SLOT_W-1:0]                fifo_level;
  logic [   FIFO_PTR_W-1:0]                fifo_rd_ptr;
  logic [   FIFO_PTR_W-1:0]                fifo_wr_ptr;
  logic                                    fifo_out;
  logic                                    tail_ends_record;

  assign fifo_level  = FIFO_SLOT_W'(u_dut.fifo_count);
  assign fifo_rd_ptr = FIFO_PTR_W'(u_dut.u_record_fifo.g_flops.rd_ptr_r);
  assign fifo_wr_ptr = FIFO_PTR_W'(u_dut.u_record_fifo.g_flops.wr_ptr_r);
  assign fifo_out    = u_dut.fifo_pop;
  assign cand_mark   = start_mark(u_dut.cand_word_r[0]);

  // FIFO words in output order: slot 0 is the word at the port
  logic [REC_FIFO_DEPTH-1:0][FIFO_WORD_W-1:0] fifo_mem;

  for (genvar entry = 0; entry < REC_FIFO_DEPTH; entry++) begin : g_fifo_mem
    assign fifo_mem[entry] = u_dut.u_record_fifo.g_flops.mem[entry];
  end

  // Record position and length of every FIFO word, written with the word
  logic [REC_FIFO_DEPTH-1:0][POS_W-1:0] word_pos_r;
  logic [REC_FIFO_DEPTH-1:0][POS_W-1:0] word_len_r;
  logic [REC_FIFO_DEPTH-1:0][POS_W-1:0] slot_pos;
  logic [REC_FIFO_DEPTH-1:0][POS_W-1:0] slot_len;

  always_ff @(posedge i_clk) begin
    if (u_dut.fifo_push) begin
      word_pos_r[fifo_wr_ptr] <= u_dut.word_pending ? POS_W'(u_dut.word_index_r) : '0;
      word_len_r[fifo_wr_ptr] <= POS_W'(u_dut.cand_words_r);
    end
  end

  for (genvar slot = 0; slot < REC_FIFO_DEPTH; slot++) begin : g_slot
    logic [FIFO_PTR_W-1:0] address;

    assign address         = fifo_rd_ptr + FIFO_PTR_W'(slot);
    assign slot_pos[slot]  = word_pos_r[address];
    assign slot_len[slot]  = word_len_r[address];
    assign fifo_slot[slot] = fifo_mem[address];

    if (slot == 0) begin : g_head
      assign slot_starts[slot] = (position_r == '0);
    end else begin : g_next
      assign slot_starts[slot] = fifo_slot[slot-1][REC_W];
    end
  end

  logic [FIFO_PTR_W-1:0] tail_slot;

  assign tail_slot = FIFO_PTR_W'(fifo_level - 1'b1);
  assign tail_ends_record = (fifo_level == '0) ? (position_r == '0) : fifo_slot[tail_slot][REC_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_cand_r <= '0;
      in_fifo_r <= '0;
    end else begin
      for (int mark_index = 0; mark_index < MARK_W; mark_index++) begin
        if (track_granted[mark_index]) begin
          in_cand_r[mark_index] <= 1'b1;
        end else if (in_cand_r[mark_index] && u_dut.cand_consume) begin
          in_cand_r[mark_index] <= 1'b0;
        end
        if (in_cand_r[mark_index] && u_dut.cand_accept) begin
          in_fifo_r[mark_index] <= 1'b1;
        end else if (in_fifo_r[mark_index] && fifo_out && (fifo_ahead_r[mark_index] == '0)) begin
          in_fifo_r[mark_index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int mark_index = 0; mark_index < MARK_W; mark_index++) begin
      if (in_cand_r[mark_index] && u_dut.cand_accept) begin
        fifo_ahead_r[mark_index] <= fifo_level - FIFO_SLOT_W'(fifo_out);
      end else if (fifo_out && (fifo_ahead_r[mark_index] != '0)) begin
        fifo_ahead_r[mark_index] <= fifo_ahead_r[mark_index] - 1'b1;
      end
    end
  end

  if (CHECK_CHANNEL) begin : g_channel_invariants
    // Record FIFO shape
    a_fifo_level :
    assert property (@(posedge i_clk)
        !checking || ((int'(fifo_level) <= REC_FIFO_DEPTH) &&
                      (FIFO_PTR_W'(int'(fifo_rd_ptr) + int'(fifo_level)) == fifo_wr_ptr)));

    a_tail_state :
    assert property (@(posedge i_clk) !checking || (tail_ends_record == !u_dut.word_pending));

    // Record framing inside the FIFO and at the port
    for (genvar slot = 0; slot < REC_FIFO_DEPTH; slot++) begin : g_slot_frame
      a_slot_frame :
      assert property (@(posedge i_clk)
          !checking || (slot >= int'(fifo_level)) ||
          ((slot_len[slot] != '0) && (int'(slot_len[slot]) <= MAX_RECORD_WORDS) &&
           (slot_pos[slot] < slot_len[slot]) &&
           (fifo_slot[slot][REC_W] == (slot_pos[slot] == slot_len[slot] - 1'b1))));

      if (slot == 0) begin : g_head
        a_head_position :
        assert property (@(posedge i_clk)
            !checking || (fifo_level == '0) || (slot_pos[0] == position_r));
      end else begin : g_next
        a_next_position :
        assert property (@(posedge i_clk)
            !checking || (slot >= int'(fifo_level)) ||
            (fifo_slot[slot-1][REC_W] ? (slot_pos[slot] == '0) :
             ((slot_pos[slot] == slot_pos[slot-1] + 1'b1) && (slot_len[slot] == slot_len[slot-1]))));
      end
    end

    a_pending_words :
    assert property (@(posedge i_clk)
        !checking || !u_dut.word_pending ||
        ((u_dut.word_index_r < u_dut.cand_words_r) && (u_dut.cand_valid_r) &&
         (int'(fifo_level) + int'(u_dut.cand_words_r) - int'(u_dut.word_index_r) <=
          REC_FIFO_DEPTH) &&
         ((fifo_level == '0) ? (position_r == POS_W'(u_dut.word_index_r)) :
          ((slot_pos[tail_slot] + 1'b1 == POS_W'(u_dut.word_index_r)) &&
           (slot_len[tail_slot] == POS_W'(u_dut.cand_words_r))))));

    a_candidate_words :
    assert property (@(posedge i_clk)
        !checking || !u_dut.cand_valid_r ||
        ((u_dut.cand_words_r != '0) && (int'(u_dut.cand_words_r) <= MAX_RECORD_WORDS)));

    // Queue heads carry exactly the marks of the records tracked there
    for (genvar source = 0; source < RECORD_SOURCES; source++) begin : g_head_marks
      logic [MARK_W-1:0] head_mark;
      logic [MARK_W-1:0] head_tracked;

      if (source < EVENT_SOURCES) begin : g_event
        assign head_mark = u_dut.event_head[source].index[MARK_W-1:0];
      end else if (source == SOURCE_TRACK) begin : g_track
        assign head_mark = u_dut.track_head.ref_index[MARK_W-1:0];
      end else begin : g_acq
        assign head_mark = u_dut.acq_head.result.s0[MARK_W-1:0];
      end

      for (genvar mark_index = 0; mark_index < MARK_W; mark_index++) begin : g_tracked
        assign head_tracked[mark_index] = track_live_r[mark_index] &&
            (track_source_r[mark_index] == SOURCE_W'(source));
      end

      a_head_marks :
      assert property (@(posedge i_clk)
          !checking || (queue_level[source] == '0) || (head_mark == head_tracked));

      a_empty_queue_untracked :
      assert property (@(posedge i_clk)
          !checking || (queue_level[source] != '0) || (head_tracked == '0));
    end

    // Candidate
    a_candidate_marks :
    assert property (@(posedge i_clk)
        !checking || !u_dut.cand_valid_r || u_dut.word_pending || (cand_mark == in_cand_r));

    a_candidate_tracked :
    assert property (@(posedge i_clk)
        !checking || (in_cand_r == '0) || (u_dut.cand_valid_r && !u_dut.word_pending));

    // FIFO words that start a record
    for (genvar slot = 0; slot < REC_FIFO_DEPTH; slot++) begin : g_slot_marks
      logic [MARK_W-1:0] slot_tracked;

      for (genvar mark_index = 0; mark_index < MARK_W; mark_index++) begin : g_tracked
        assign slot_tracked[mark_index] = in_fifo_r[mark_index] &&
            (fifo_ahead_r[mark_index] == FIFO_SLOT_W'(slot));
      end

      a_slot_marks :
      assert property (@(posedge i_clk)
          !checking || (slot >= int'(fifo_level)) || !slot_starts[slot] ||
          (start_mark(fifo_slot[slot][REC_W-1:0]) == slot_tracked));
    end

    for (genvar mark_index = 0; mark_index < MARK_W; mark_index++) begin : g_fifo_tracked
      a_tracked_slot :
      assert property (@(posedge i_clk)
          !checking || !in_fifo_r[mark_index] ||
          ((fifo_ahead_r[mark_index] < fifo_level) && slot_starts[fifo_ahead_r[mark_index]]));

      a_one_place :
      assert property (@(posedge i_clk)
          !checking || ($countones({track_live_r[mark_index], in_cand_r[mark_index],
                                    in_fifo_r[mark_index]}) <= 1));
    end

    a_chosen_first :
    assert property (@(posedge i_clk)
        !checking || first_chosen_r ||
        !(track_live_r[MARK_FIRST] || in_cand_r[MARK_FIRST] || in_fifo_r[MARK_FIRST] ||
          first_seen_r));

    a_chosen_second :
    assert property (@(posedge i_clk)
        !checking || second_chosen_r ||
        !(track_live_r[MARK_SECOND] || in_cand_r[MARK_SECOND] || in_fifo_r[MARK_SECOND] ||
          second_seen_r));

    a_second_chosen_after_first :
    assert property (@(posedge i_clk) !checking || !second_chosen_r || first_chosen_r);

    // The second record is never further along than a pending first
    a_candidate_order :
    assert property (@(posedge i_clk)
        !checking || !in_cand_r[MARK_SECOND] || !track_live_r[MARK_FIRST]);

    a_fifo_order :
    assert property (@(posedge i_clk)
        !checking || !in_fifo_r[MARK_SECOND] ||
        (!track_live_r[MARK_FIRST] && !in_cand_r[MARK_FIRST] &&
         (!in_fifo_r[MARK_FIRST] || (fifo_ahead_r[MARK_FIRST] < fifo_ahead_r[MARK_SECOND]))));

    a_seen_order :
    assert property (@(posedge i_clk)
        !checking || !second_seen_r ||
        !(track_live_r[MARK_FIRST] || in_cand_r[MARK_FIRST] || in_fifo_r[MARK_FIRST]));

    a_first_seen_gone :
    assert property (@(posedge i_clk)
        !checking || !first_seen_r ||
        !(track_live_r[MARK_FIRST] || in_cand_r[MARK_FIRST] || in_fifo_r[MARK_FIRST]));

    a_second_seen_gone :
    assert property (@(posedge i_clk)
        !checking || !second_seen_r ||
        !(track_live_r[MARK_SECOND] || in_cand_r[MARK_SECOND] || in_fifo_r[MARK_SECOND]));
  end

  // Reachability
  c_marked_in_order :
  cover property (@(posedge i_clk)
      checking && word_fire && first_word && word_mark[MARK_SECOND] && first_seen_r);

  c_acq_record_sent :
  cover property (@(posedge i_clk) checking && record_end && (record_type == REC_ACQ));

  c_counted_drop :
  cover property (@(posedge i_clk) checking && (dropped != '0) && (balance_r != '0));

  if (ORDER_ACROSS) begin : g_across_cover
    c_channel_in_order :
    cover property (@(posedge i_clk)
        checking && word_fire && first_word && word_mark[MARK_SECOND] && first_seen_r &&
        (second_source_r != first_source_r));
  end

`ifndef FORMAL
  // Temporal forms for simulation
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && m_axis_rec_tvalid && !m_axis_rec_tready |=>
      m_axis_rec_tvalid && $stable(
      m_axis_rec_tdata
  ) && $stable(
      m_axis_rec_tlast
  ));

  a_record_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && word_fire && !m_axis_rec_tlast |=> !first_word);

  a_record_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking && record_end |=> first_word);
`endif

endmodule
