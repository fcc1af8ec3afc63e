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
  localparam int ORDER_DEPTH = EVENT_SOURCES * EVENT_QUEUE_DEPTH + TRACK_QUEUE_DEPTH + ACQ_QUEUE_DEPTH;
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  // ==========================================================================
  // Source queues
  // ==========================================================================

  logic                 [RECORD_SOURCES-1:0] queue_push;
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

  always_comb begin
    queue_push = '0;
    for (int source = 0; source < EVENT_SOURCES; source++) begin
      queue_push[source] = i_event_valid[source] && !queue_full[source];
    end
    queue_push[SOURCE_TRACK] = i_track_valid && !queue_full[SOURCE_TRACK];
    queue_push[SOURCE_ACQ]   = i_acq_valid && !queue_full[SOURCE_ACQ];
  end

  for (genvar source = 0; source < EVENT_SOURCES; source++) begin : g_event_queue
    logic empty;

    glj_fifo #(
        .WIDTH(EVENT_W),
        .DEPTH(EVENT_QUEUE_DEPTH)
    ) u_queue (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (queue_push[source]),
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
      .i_push     (queue_push[SOURCE_TRACK]),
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
      .i_push     (queue_push[SOURCE_ACQ]),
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
  // Arrival order
  // ==========================================================================

  // Each entry holds the sources that took a record on one clock. Records
  // are served entry by entry, so a channel's records leave in the order of
  // its events whatever queues they wait in. Within an entry the lowest
  // source goes first, which puts a lock loss ahead of an interval result
  // of the same channel. Every entry holds a queued record, so the order
  // queue cannot fill before the source queues do. It is a shift register,
  // so the head comes straight from flops.
  logic                                          order_push;
  logic                                          order_pop;
  logic [   ORDER_DEPTH-1:0][RECORD_SOURCES-1:0] order_r;
  logic [   ORDER_DEPTH-1:0][RECORD_SOURCES-1:0] order_nxt;
  logic [ ORDER_COUNT_W-1:0]                     order_count_r;
  logic [ ORDER_COUNT_W-1:0]                     order_tail;
  logic [RECORD_SOURCES-1:0]                     order_head;
  logic                                          order_empty;
  logic [RECORD_SOURCES-1:0]                     served_r;
  logic [RECORD_SOURCES-1:0]                     waiting;
  logic [RECORD_SOURCES-1:0]                     grant_mask;

  assign order_push  = (queue_push != '0);
  assign order_head  = order_r[0];
  assign order_empty = (order_count_r == '0);
  assign order_tail  = order_count_r - ORDER_COUNT_W'(order_pop);

  always_comb begin
    order_nxt = order_r;
    if (order_pop) begin
      order_nxt = {RECORD_SOURCES'(0), order_r[ORDER_DEPTH-1:1]};
    end
    if (order_push) begin
      order_nxt[order_tail] = queue_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_r       <= '0;
      order_count_r <= '0;
    end else begin
      order_r       <= order_nxt;
      order_count_r <= order_count_r + ORDER_COUNT_W'(order_push) - ORDER_COUNT_W'(order_pop);
    end
  end

  // ==========================================================================
  // Grant into the candidate register
  // ==========================================================================

  logic                                 cand_valid_r;
  logic            [RECORD_WORDS_W-1:0] cand_words_r;
  logic                                 cand_ends_run_r;
  logic            [          CH_W-1:0] cand_ch_r;
  logic            [         GEN_W-1:0] cand_gen_r;
  logic            [         REC_W-1:0] cand_word_r     [MAX_RECORD_WORDS];
  logic                                 cand_free;
  logic                                 cand_done;

  logic            [      SOURCE_W-1:0] grant;
  logic                                 grant_valid;
  logic                                 grant_take;
  glj_ctrl_event_t                      grant_event;

  // The queue_ready term never changes a grant. It keeps the record balance
  // independent of the order queue contents, so its proof stays inductive.
  assign waiting     = order_empty ? '0 : (order_head & ~served_r & queue_ready);
  assign grant_valid = (waiting != '0);
  assign grant_mask  = waiting & (~waiting + 1'b1);
  assign grant_take  = cand_free && grant_valid;

  always_comb begin
    grant = '0;
    for (int source = RECORD_SOURCES - 1; source >= 0; source--) begin
      if (waiting[source]) begin
        grant = SOURCE_W'(source);
      end
    end
  end

  assign queue_pop = grant_take ? grant_mask : '0;
  assign order_pop = grant_take && (waiting == grant_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      served_r     <= '0;
    end else begin
      if (cand_free) begin
        cand_valid_r <= grant_valid;
      end
      if (order_pop) begin
        served_r <= '0;
      end else if (grant_take) begin
        served_r <= served_r | grant_mask;
      end
    end
  end

  assign grant_event = event_head[(int'(grant)<EVENT_SOURCES)?grant : 0];

  always_ff @(posedge i_clk) begin
    if (grant_take) begin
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
  a_grant_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid |-> (int'(grant) < RECORD_SOURCES));

  a_order_entry_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !order_empty |-> ((order_head & ~served_r & ~queue_ready) == '0));

  a_served_in_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (served_r & ~order_head) == '0);

  a_order_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_push |-> (int'(order_tail) < ORDER_DEPTH));

  a_order_not_above_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(order_count_r) <= (int'(event_count[0]) + int'(event_count[1]) +
                              int'(event_count[2]) + int'(track_count) + int'(acq_count)));

  a_order_entries_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (order_r[order_count_r-1'b1] != '0) || order_empty);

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

  // Drops and stale records
  c_record_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_dropped);

  c_queue_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queue_overflow != '0);

  c_stale_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cand_consume && cand_stale);
`endif

endmodule
