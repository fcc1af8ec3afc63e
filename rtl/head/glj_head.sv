// ============================================================================
// glj_head.sv
// Sample input, channel index, run mode and starts
// ============================================================================

module glj_head
  import glj_pkg::*;
#(
    parameter int NUM_CHANNELS = 32
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                s_axis_sample_tvalid,
    output logic                                s_axis_sample_tready,
    input  logic             [            31:0] s_axis_sample_tdata,
    input  logic             [        CH_W-1:0] s_axis_sample_tuser,
    input  glj_arm_t                            i_arm,
    input  glj_stop_t                           i_stop,
    input  logic             [NUM_CHANNELS-1:0] i_agc_enable,
    output glj_head_t                           o_head,
    output glj_start_event_t                    o_start_event,
    output logic             [     INDEX_W-1:0] o_index             [NUM_CHANNELS]
);

  localparam int LATENCY = 2;
  localparam int SLOT_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int ARM_ROW_W = $bits(glj_arm_row_t);

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic                   in_valid_r;
  logic        [CH_W-1:0] in_ch_r;
  glj_sample_t            in_sample_r;

  // Ready follows the reset directly, so the first clock after reset can
  // carry a sample.
  assign s_axis_sample_tready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= s_axis_sample_tvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_ch_r     <= s_axis_sample_tuser;
    in_sample_r <= s_axis_sample_tdata;
  end

  // ==========================================================================
  // Channel state
  // ==========================================================================

  logic         [  INDEX_W-1:0] index_r       [NUM_CHANNELS];
  glj_run_e                     run_r         [NUM_CHANNELS];
  logic         [    GEN_W-1:0] gen_r         [NUM_CHANNELS];
  logic                         armed_r       [NUM_CHANNELS];

  logic         [  INDEX_W-1:0] index_nxt     [NUM_CHANNELS];
  glj_run_e                     run_nxt       [NUM_CHANNELS];
  logic         [    GEN_W-1:0] gen_nxt       [NUM_CHANNELS];
  logic                         armed_nxt     [NUM_CHANNELS];

  // ==========================================================================
  // Arm table
  // ==========================================================================

  logic                         read_accept;
  logic         [   SLOT_W-1:0] read_slot;
  logic         [   SLOT_W-1:0] arm_slot;
  glj_arm_row_t                 arm_row;
  logic         [ARM_ROW_W-1:0] table_rd_data;
  logic                         forward_nxt;
  logic                         forward_r;
  glj_arm_row_t                 forward_row_r;
  glj_arm_row_t                 armed_row;

  if (NUM_CHANNELS < MAX_CHANNELS) begin : g_read_check
    assign read_accept = s_axis_sample_tvalid && (s_axis_sample_tuser < CH_W'(NUM_CHANNELS));
  end else begin : g_read_all
    assign read_accept = s_axis_sample_tvalid;
  end

  assign read_slot           = s_axis_sample_tuser[SLOT_W-1:0];
  assign arm_slot            = i_arm.ch[SLOT_W-1:0];

  assign arm_row.gen         = i_arm.gen;
  assign arm_row.run         = i_arm.run;
  assign arm_row.next_sample = i_arm.next_sample;
  assign arm_row.index       = i_arm.index;

  // The row is read as the sample enters and used on the head clock
  glj_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(ARM_ROW_W)
  ) u_arm_table (
      .i_clk    (i_clk),
      .i_wr_en  (i_arm.valid),
      .i_wr_addr(arm_slot),
      .i_wr_data(arm_row),
      .i_wr_mask('1),
      .i_rd_en  (read_accept),
      .i_rd_addr(read_slot),
      .o_rd_data(table_rd_data)
  );

  // An arm on the clock its channel's sample enters is written too late for
  // that read, so the arm is carried to the head clock beside the table.
  assign forward_nxt = read_accept && i_arm.valid && (arm_slot == read_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_r <= 1'b0;
    end else begin
      forward_r <= forward_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (forward_nxt) begin
      forward_row_r <= arm_row;
    end
  end

  assign armed_row = forward_r ? forward_row_r : glj_arm_row_t'(table_rd_data);

  // ==========================================================================
  // Start decision for the sample at the head
  // ==========================================================================

  logic                   sample_valid;
  logic     [INDEX_W-1:0] sample_index;
  logic     [INDEX_W-1:0] distance;
  logic                   index_hit;
  logic                   start_hit;
  logic                   start_refused;
  glj_run_e               run_now;
  logic     [  GEN_W-1:0] gen_now;
  logic     [ SLOT_W-1:0] slot;
  logic     [ SLOT_W-1:0] stop_slot;

  assign slot      = in_ch_r[SLOT_W-1:0];
  assign stop_slot = i_stop.ch[SLOT_W-1:0];

  if (NUM_CHANNELS < MAX_CHANNELS) begin : g_channel_check
    assign sample_valid = in_valid_r && (in_ch_r < CH_W'(NUM_CHANNELS));
  end else begin : g_all_channels
    assign sample_valid = in_valid_r;
  end

  // An arm for the next sample starts on whatever index comes and is never
  // refused.
  assign sample_index  = index_r[slot];
  assign distance      = armed_row.index - sample_index;
  assign index_hit     = armed_row.next_sample || (armed_row.index == sample_index);
  assign start_hit     = armed_r[slot] && index_hit;
  assign start_refused = armed_r[slot] && !armed_row.next_sample && distance[INDEX_W-1];
  assign run_now       = start_hit ? armed_row.run : run_r[slot];
  assign gen_now       = start_hit ? armed_row.gen : gen_r[slot];

  // ==========================================================================
  // Per-channel update
  // ==========================================================================

  // The sample is applied first, then the arm, then the stop, so a request
  // on the same clock as a sample of its channel acts from the next sample.
  always_comb begin
    index_nxt = index_r;
    run_nxt   = run_r;
    gen_nxt   = gen_r;
    armed_nxt = armed_r;

    if (sample_valid) begin
      index_nxt[slot] = sample_index + 1'b1;
      if (start_hit) begin
        run_nxt[slot] = armed_row.run;
        gen_nxt[slot] = armed_row.gen;
      end
      if (start_hit || start_refused) begin
        armed_nxt[slot] = 1'b0;
      end
    end

    if (i_arm.valid) begin
      armed_nxt[arm_slot] = 1'b1;
    end

    if (i_stop.valid) begin
      run_nxt[stop_slot]   = RUN_OFF;
      gen_nxt[stop_slot]   = i_stop.gen;
      armed_nxt[stop_slot] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        index_r[ch] <= '0;
        run_r[ch]   <= RUN_OFF;
        gen_r[ch]   <= '0;
        armed_r[ch] <= 1'b0;
      end
    end else begin
      index_r <= index_nxt;
      run_r   <= run_nxt;
      gen_r   <= gen_nxt;
      armed_r <= armed_nxt;
    end
  end

  assign o_index = index_r;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  glj_head_t        head_r;
  glj_start_event_t start_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r.valid        <= 1'b0;
      start_event_r.valid <= 1'b0;
    end else begin
      head_r.valid        <= sample_valid;
      start_event_r.valid <= sample_valid && (start_hit || start_refused);
    end
  end

  always_ff @(posedge i_clk) begin
    head_r.sb.ch     <= in_ch_r;
    head_r.sb.index  <= sample_index;
    head_r.sb.gen    <= gen_now;
    head_r.sb.active <= (run_now != RUN_OFF);
    head_r.sb.start  <= start_hit;
    head_r.sb.acq    <= (run_now == RUN_ACQ);
    head_r.sb.agc_en <= i_agc_enable[slot];
    head_r.sample    <= in_sample_r;
  end

  // The table row of a channel never armed since power-up is unknown, so the
  // event fields are loaded only on a decision, which needs the armed flag.
  always_ff @(posedge i_clk) begin
    if (sample_valid && (start_hit || start_refused)) begin
      start_event_r.ch      <= in_ch_r;
      start_event_r.gen     <= armed_row.gen;
      start_event_r.refused <= start_refused;
      start_event_r.index   <= armed_row.next_sample ? sample_index : armed_row.index;
    end
  end

  assign o_head        = head_r;
  assign o_start_event = start_event_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [NUM_CHANNELS-1:0] arm_open_r;
  logic [NUM_CHANNELS-1:0] arm_open_nxt;

  // Reference copy of the armed flag, opened by an arm and closed by its one
  // start, refusal or stop
  always_comb begin
    arm_open_nxt = arm_open_r;
    if (sample_valid && (start_hit || start_refused)) begin
      arm_open_nxt[slot] = 1'b0;
    end
    if (i_arm.valid) begin
      arm_open_nxt[arm_slot] = 1'b1;
    end
    if (i_stop.valid) begin
      arm_open_nxt[stop_slot] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_open_r <= '0;
    end else begin
      arm_open_r <= arm_open_nxt;
    end
  end

  a_tready_outside_reset :
  assert property (@(posedge i_clk) i_rst_n |-> s_axis_sample_tready);

  a_no_accept_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !s_axis_sample_tready);

  a_start_from_open_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sample_valid && (start_hit || start_refused)) |-> arm_open_r[slot]);

  a_start_or_refuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(start_hit && start_refused));

  a_no_rearm_while_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arm.valid |-> (!armed_r[arm_slot] || (i_stop.valid && (i_stop.ch == i_arm.ch))));

  a_armed_matches_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r |-> (armed_r[slot] == arm_open_r[slot]));

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s_axis_sample_tvalid && s_axis_sample_tready && (int'(s_axis_sample_tuser) < NUM_CHANNELS))
      |-> ##LATENCY o_head.valid);

  a_start_is_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head.valid && o_head.sb.start |-> o_head.sb.active);

  // Previous-clock copies, because $past of an array element is not usable
  // in Verilator 5.052
  logic                    index_checked_r;
  logic [NUM_CHANNELS-1:0] sample_prev_r;
  logic [     INDEX_W-1:0] index_prev_r    [NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    index_checked_r <= i_rst_n;
    index_prev_r    <= index_r;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sample_prev_r[ch] <= sample_valid && (slot == SLOT_W'(ch));
    end
  end

  // Reference copy of the arm rows, written on the arm clock
  glj_arm_row_t arm_reference_r[NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    if (i_arm.valid) begin
      arm_reference_r[arm_slot] <= arm_row;
    end
  end

  a_arm_row_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sample_valid && armed_r[slot]) |-> (armed_row == arm_reference_r[slot]))
  else $error("arm row of channel %0d differs from the last arm", in_ch_r);

  a_arm_forward_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read_accept && i_arm.valid && (arm_slot == read_slot)) |=> forward_r);

  c_arm_forward_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sample_valid && forward_r && start_hit);

  c_arm_forward_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sample_valid && forward_r && start_refused);

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_index_checks
    a_index_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (index_checked_r && sample_prev_r[ch]) |-> (index_r[ch] == index_prev_r[ch] + 1'b1));

    a_index_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (index_checked_r && !sample_prev_r[ch]) |-> (index_r[ch] == index_prev_r[ch]));
  end
`endif

endmodule
