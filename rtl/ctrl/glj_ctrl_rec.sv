// ============================================================================
// glj_ctrl_rec.sv
// Record queues, arbiter and record FIFO
// ============================================================================

module glj_ctrl_rec
  import glj_pkg::*;
  import glj_ctrl_pkg::*;
#(
    parameter int NUM_CHANNELS = 32,
    parameter int EVENT_QUEUE_DEPTH = 16,
    parameter int TRACK_QUEUE_DEPTH = 4,
    parameter int REC_FIFO_DEPTH = 64,
    localparam int DROP_W = 3
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                 [EVENT_SOURCES-1:0] i_event_valid,
    input  glj_ctrl_event_t                          i_event          [EVENT_SOURCES],
    input  logic                                     i_track_valid,
    input  glj_interval_result_t                     i_track,
    input  logic                 [        GEN_W-1:0] i_gen            [ NUM_CHANNELS],
    output logic                                     m_axis_rec_tvalid,
    input  logic                                     m_axis_rec_tready,
    output logic                 [        REC_W-1:0] m_axis_rec_tdata,
    output logic                                     m_axis_rec_tlast,
    output logic                 [       DROP_W-1:0] o_dropped
);

  localparam int SOURCE_W = 2;
  localparam int EVENT_W = $bits(glj_ctrl_event_t);
  localparam int TRACK_W = $bits(glj_interval_result_t);
  localparam int EVENT_COUNT_W = $clog2(EVENT_QUEUE_DEPTH + 1);
  localparam int TRACK_COUNT_W = $clog2(TRACK_QUEUE_DEPTH + 1);
  localparam int FIFO_W = REC_W + 1;
  localparam int FIFO_COUNT_W = $clog2(REC_FIFO_DEPTH + 1);

  // ==========================================================================
  // Source queues
  // ==========================================================================

  logic                 [RECORD_SOURCES-1:0] queue_ready;
  logic                 [RECORD_SOURCES-1:0] queue_pop;
  logic                 [RECORD_SOURCES-1:0] queue_full;
  logic                 [RECORD_SOURCES-1:0] queue_overflow;
  glj_ctrl_event_t                           event_head     [EVENT_SOURCES];
  glj_interval_result_t                      track_head;
  logic                 [ EVENT_COUNT_W-1:0] event_count    [EVENT_SOURCES];
  logic                 [ TRACK_COUNT_W-1:0] track_count;

  for (genvar source = 0; source < EVENT_SOURCES; source++) begin : g_event_queue
    logic empty;

    glj_fifo #(
        .WIDTH(EVENT_W),
        .DEPTH(EVENT_QUEUE_DEPTH)
    ) u_queue (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (i_event_valid[source] && !queue_full[source]),
        .i_push_data(i_event[source]),
        .o_full     (queue_full[source]),
        .i_pop      (queue_pop[source]),
        .o_pop_data (event_head[source]),
        .o_empty    (empty),
        .o_count    (event_count[source])
    );

    assign queue_ready[source]    = !empty;
    assign queue_overflow[source] = i_event_valid[source] && queue_full[source];
  end

  logic track_empty;

  glj_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(TRACK_QUEUE_DEPTH)
  ) u_track_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_track_valid && !queue_full[SOURCE_TRACK]),
      .i_push_data(i_track),
      .o_full     (queue_full[SOURCE_TRACK]),
      .i_pop      (queue_pop[SOURCE_TRACK]),
      .o_pop_data (track_head),
      .o_empty    (track_empty),
      .o_count    (track_count)
  );

  assign queue_ready[SOURCE_TRACK]    = !track_empty;
  assign queue_overflow[SOURCE_TRACK] = i_track_valid && queue_full[SOURCE_TRACK];

  // ==========================================================================
  // Round-robin grant into the candidate register
  // ==========================================================================

  logic                           cand_valid_r;
  logic                           cand_two_words_r;
  logic                           cand_ends_run_r;
  logic            [    CH_W-1:0] cand_ch_r;
  logic            [   GEN_W-1:0] cand_gen_r;
  logic            [   REC_W-1:0] cand_word0_r;
  logic            [   REC_W-1:0] cand_word1_r;
  logic                           cand_free;
  logic                           cand_done;

  logic            [SOURCE_W-1:0] rr_r;
  logic            [SOURCE_W-1:0] grant;
  logic                           grant_valid;
  logic            [SOURCE_W-1:0] candidate_source;
  glj_ctrl_event_t                grant_event;

  always_comb begin
    grant_valid = 1'b0;
    grant       = rr_r;
    for (int offset = 0; offset < RECORD_SOURCES; offset++) begin
      candidate_source = rr_r + SOURCE_W'(offset);
      if (!grant_valid && queue_ready[candidate_source]) begin
        grant_valid = 1'b1;
        grant       = candidate_source;
      end
    end
  end

  always_comb begin
    queue_pop = '0;
    if (cand_free && grant_valid) begin
      queue_pop[grant] = 1'b1;
    end
  end

  assign grant_event = event_head[(grant==SOURCE_W'(SOURCE_TRACK))?0 : grant];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      rr_r         <= '0;
    end else begin
      if (cand_free) begin
        cand_valid_r <= grant_valid;
      end
      if (cand_free && grant_valid) begin
        rr_r <= grant + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_free && grant_valid) begin
      if (grant == SOURCE_W'(SOURCE_TRACK)) begin
        cand_two_words_r <= 1'b1;
        cand_ends_run_r  <= 1'b0;
        cand_ch_r        <= track_head.ch;
        cand_gen_r       <= track_head.gen;
        cand_word0_r     <= track_word0(track_head);
        cand_word1_r     <= track_word1(track_head);
      end else begin
        cand_two_words_r <= 1'b0;
        cand_ends_run_r  <= event_ends_run(grant_event.code);
        cand_ch_r        <= grant_event.ch;
        cand_gen_r       <= grant_event.gen;
        cand_word0_r     <= event_word(grant_event);
      end
    end
  end

  // ==========================================================================
  // Generation check, fit check and record FIFO
  // ==========================================================================

  logic                    word1_pending_r;
  logic                    cand_consume;
  logic                    cand_stale;
  logic                    cand_fits;
  logic                    fifo_push;
  logic [      FIFO_W-1:0] fifo_push_data;
  logic                    fifo_full;
  logic                    fifo_empty;
  logic                    fifo_pop;
  logic [      FIFO_W-1:0] fifo_pop_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic                    record_dropped;

  // A record of a run that has ended is dropped here, so no record of a
  // stopped run can follow its stopped or lock-lost event.
  assign cand_consume = cand_valid_r && !word1_pending_r;
  assign cand_stale = !cand_ends_run_r && (cand_gen_r != i_gen[cand_ch_r]);
  assign cand_fits = cand_two_words_r ?
      (fifo_count <= FIFO_COUNT_W'(REC_FIFO_DEPTH - 2)) :
      (fifo_count <= FIFO_COUNT_W'(REC_FIFO_DEPTH - 1));

  assign record_dropped = cand_consume && !cand_stale && !cand_fits;
  assign cand_done = word1_pending_r ||
      (cand_consume && (cand_stale || !cand_fits || !cand_two_words_r));
  assign cand_free = !cand_valid_r || cand_done;

  assign fifo_push = word1_pending_r || (cand_consume && !cand_stale && cand_fits);
  assign fifo_push_data = word1_pending_r ? {1'b1, cand_word1_r} :
      {!cand_two_words_r, cand_word0_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word1_pending_r <= 1'b0;
    end else begin
      word1_pending_r <= cand_consume && !cand_stale && cand_fits && cand_two_words_r;
    end
  end

  glj_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(REC_FIFO_DEPTH)
  ) u_record_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (fifo_push),
      .i_push_data(fifo_push_data),
      .o_full     (fifo_full),
      .i_pop      (fifo_pop),
      .o_pop_data (fifo_pop_data),
      .o_empty    (fifo_empty),
      .o_count    (fifo_count)
  );

  assign m_axis_rec_tvalid = i_rst_n && !fifo_empty;
  assign m_axis_rec_tdata  = fifo_pop_data[REC_W-1:0];
  assign m_axis_rec_tlast  = fifo_pop_data[REC_W];
  assign fifo_pop          = m_axis_rec_tvalid && m_axis_rec_tready;

  // ==========================================================================
  // Drop count
  // ==========================================================================

  logic [DROP_W-1:0] dropped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_r <= '0;
    end else begin
      dropped_r <= DROP_W'($countones(queue_overflow)) + DROP_W'(record_dropped);
    end
  end

  assign o_dropped = dropped_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic unused_counts;
  assign unused_counts = ^{event_count[0], event_count[1], event_count[2], track_count};

  a_source_count :
  assert property (@(posedge i_clk) RECORD_SOURCES == (1 << SOURCE_W));

  a_record_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> !fifo_full);

  a_second_word_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fifo_push && !fifo_push_data[REC_W]) |=> (fifo_push && fifo_push_data[REC_W]));

  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m_axis_rec_tvalid && !m_axis_rec_tready) |=>
      (m_axis_rec_tvalid && $stable(
      m_axis_rec_tdata
  ) && $stable(
      m_axis_rec_tlast
  )));

  a_rec_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !m_axis_rec_tvalid);
`endif

endmodule
