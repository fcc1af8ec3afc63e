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
    parameter int ACQ_QUEUE_DEPTH = 2,
    parameter int REC_FIFO_DEPTH = 64,
    localparam int DROP_W = 3
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                 [EVENT_SOURCES-1:0] i_event_valid,
    input  glj_ctrl_event_t                          i_event          [EVENT_SOURCES],
    input  logic                                     i_track_valid,
    input  glj_interval_result_t                     i_track,
    input  logic                                     i_acq_valid,
    input  glj_ctrl_acq_rec_t                        i_acq,
    input  logic                 [        GEN_W-1:0] i_gen            [ NUM_CHANNELS],
    output logic                                     m_axis_rec_tvalid,
    input  logic                                     m_axis_rec_tready,
    output logic                 [        REC_W-1:0] m_axis_rec_tdata,
    output logic                                     m_axis_rec_tlast,
    output logic                 [       DROP_W-1:0] o_dropped
);

  localparam int SOURCE_W = $clog2(RECORD_SOURCES);
  localparam int EVENT_W = $bits(glj_ctrl_event_t);
  localparam int TRACK_W = $bits(glj_interval_result_t);
  localparam int ACQ_W = $bits(glj_ctrl_acq_rec_t);
  localparam int EVENT_COUNT_W = $clog2(EVENT_QUEUE_DEPTH + 1);
  localparam int TRACK_COUNT_W = $clog2(TRACK_QUEUE_DEPTH + 1);
  localparam int ACQ_COUNT_W = $clog2(ACQ_QUEUE_DEPTH + 1);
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
  glj_ctrl_acq_rec_t                         acq_head;
  logic                 [ EVENT_COUNT_W-1:0] event_count    [EVENT_SOURCES];
  logic                 [ TRACK_COUNT_W-1:0] track_count;
  logic                 [   ACQ_COUNT_W-1:0] acq_count;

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

  logic acq_empty;

  glj_fifo #(
      .WIDTH(ACQ_W),
      .DEPTH(ACQ_QUEUE_DEPTH)
  ) u_acq_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_acq_valid && !queue_full[SOURCE_ACQ]),
      .i_push_data(i_acq),
      .o_full     (queue_full[SOURCE_ACQ]),
      .i_pop      (queue_pop[SOURCE_ACQ]),
      .o_pop_data (acq_head),
      .o_empty    (acq_empty),
      .o_count    (acq_count)
  );

  assign queue_ready[SOURCE_ACQ]    = !acq_empty;
  assign queue_overflow[SOURCE_ACQ] = i_acq_valid && queue_full[SOURCE_ACQ];

  // ==========================================================================
  // Round-robin grant into the candidate register
  // ==========================================================================

  logic                                 cand_valid_r;
  logic            [RECORD_WORDS_W-1:0] cand_words_r;
  logic                                 cand_ends_run_r;
  logic            [          CH_W-1:0] cand_ch_r;
  logic            [         GEN_W-1:0] cand_gen_r;
  logic            [         REC_W-1:0] cand_word_r      [MAX_RECORD_WORDS];
  logic                                 cand_free;
  logic                                 cand_done;

  logic            [      SOURCE_W-1:0] rr_r;
  logic            [      SOURCE_W-1:0] grant;
  logic                                 grant_valid;
  logic            [        SOURCE_W:0] candidate_sum;
  logic            [      SOURCE_W-1:0] candidate_source;
  glj_ctrl_event_t                      grant_event;

  always_comb begin
    grant_valid = 1'b0;
    grant       = rr_r;
    for (int offset = 0; offset < RECORD_SOURCES; offset++) begin
      candidate_sum = (SOURCE_W + 1)'(rr_r) + (SOURCE_W + 1)'(offset);
      if (candidate_sum >= (SOURCE_W + 1)'(RECORD_SOURCES)) begin
        candidate_sum = candidate_sum - (SOURCE_W + 1)'(RECORD_SOURCES);
      end
      candidate_source = SOURCE_W'(candidate_sum);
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

  assign grant_event = event_head[(int'(grant)<EVENT_SOURCES)?grant : 0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      rr_r         <= '0;
    end else begin
      if (cand_free) begin
        cand_valid_r <= grant_valid;
      end
      if (cand_free && grant_valid) begin
        rr_r <= (grant == SOURCE_W'(RECORD_SOURCES - 1)) ? '0 : grant + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_free && grant_valid) begin
      case (int'(grant))
        SOURCE_TRACK: begin
          cand_words_r    <= RECORD_WORDS_W'(2);
          cand_ends_run_r <= 1'b0;
          cand_ch_r       <= track_head.ch;
          cand_gen_r      <= track_head.gen;
          cand_word_r[0]  <= track_word0(track_head);
          cand_word_r[1]  <= track_word1(track_head);
        end
        SOURCE_ACQ: begin
          cand_words_r    <= RECORD_WORDS_W'(3);
          cand_ends_run_r <= acq_head.ends_run;
          cand_ch_r       <= acq_head.result.ch;
          cand_gen_r      <= acq_head.result.gen;
          cand_word_r[0]  <= acq_word0(acq_head);
          cand_word_r[1]  <= acq_word1(acq_head);
          cand_word_r[2]  <= acq_word2(acq_head);
        end
        default: begin
          cand_words_r    <= RECORD_WORDS_W'(1);
          cand_ends_run_r <= event_ends_run(grant_event.code);
          cand_ch_r       <= grant_event.ch;
          cand_gen_r      <= grant_event.gen;
          cand_word_r[0]  <= event_word(grant_event);
        end
      endcase
    end
  end

  // ==========================================================================
  // Generation check, fit check and record FIFO
  // ==========================================================================

  logic [RECORD_WORDS_W-1:0] word_index_r;
  logic                      word_pending;
  logic                      word_last;
  logic                      cand_consume;
  logic                      cand_stale;
  logic                      cand_fits;
  logic                      cand_accept;
  logic                      fifo_push;
  logic [        FIFO_W-1:0] fifo_push_data;
  logic                      fifo_full;
  logic                      fifo_empty;
  logic                      fifo_pop;
  logic [        FIFO_W-1:0] fifo_pop_data;
  logic [  FIFO_COUNT_W-1:0] fifo_count;
  logic                      record_dropped;

  // A record of a run that has ended is dropped here, so no record of a
  // stopped run can follow its stopped or lock-lost event. Words after the
  // first follow on consecutive clocks.
  assign word_pending = (word_index_r != '0);
  assign word_last = (word_index_r == cand_words_r - 1'b1);
  assign cand_consume = cand_valid_r && !word_pending;
  assign cand_stale = !cand_ends_run_r && (cand_gen_r != i_gen[cand_ch_r]);
  assign cand_fits = (fifo_count <= FIFO_COUNT_W'(REC_FIFO_DEPTH) - FIFO_COUNT_W'(cand_words_r));
  assign cand_accept = cand_consume && !cand_stale && cand_fits;

  assign record_dropped = cand_consume && !cand_stale && !cand_fits;
  assign cand_done = (word_pending && word_last) ||
      (cand_consume && (cand_stale || !cand_fits || (cand_words_r == RECORD_WORDS_W'(1))));
  assign cand_free = !cand_valid_r || cand_done;

  assign fifo_push = word_pending || cand_accept;
  assign fifo_push_data = word_pending ? {word_last, cand_word_r[word_index_r]} :
      {(cand_words_r == RECORD_WORDS_W'(1)), cand_word_r[0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_index_r <= '0;
    end else if (cand_accept && (cand_words_r != RECORD_WORDS_W'(1))) begin
      word_index_r <= RECORD_WORDS_W'(1);
    end else if (word_pending && !word_last) begin
      word_index_r <= word_index_r + 1'b1;
    end else begin
      word_index_r <= '0;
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
  assign m_axis_rec_tlast  = !fifo_empty && fifo_pop_data[REC_W];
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
  assign unused_counts = ^{event_count[0], event_count[1], event_count[2], track_count, acq_count};

  a_grant_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid |-> (int'(grant) < RECORD_SOURCES));

  a_record_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> !fifo_full);

  a_next_word_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fifo_push && !fifo_push_data[REC_W]) |=> fifo_push);

  a_record_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid_r |-> ((cand_words_r != '0) && (int'(cand_words_r) <= MAX_RECORD_WORDS)));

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
