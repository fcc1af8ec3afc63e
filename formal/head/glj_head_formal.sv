// ============================================================================
// glj_head_formal.sv
// glj_head proof wrapper with a per-channel start model
// ============================================================================

module glj_head_formal
  import glj_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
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
    output glj_start_event_t                    o_start_event
);

  localparam int SIGN_BIT = INDEX_W - 1;

  logic [INDEX_W-1:0] index[NUM_CHANNELS];

  glj_head #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tready(s_axis_sample_tready),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tuser (s_axis_sample_tuser),
      .i_arm               (i_arm),
      .i_stop              (i_stop),
      .i_agc_enable        (i_agc_enable),
      .o_head              (o_head),
      .o_start_event       (o_start_event),
      .o_index             (index)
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
  // Start model
  // ==========================================================================

  // Packed copies of the model state, because Yosys cannot read a memory
  // inside a property. A sample is taken first, then the arm, then the stop.
  logic                                 sample_valid_r;
  logic [        CH_W-1:0]              sample_ch_r;
  logic [NUM_CHANNELS-1:0][INDEX_W-1:0] model_index_r;
  logic [NUM_CHANNELS-1:0][INDEX_W-1:0] model_index_nxt;
  logic [NUM_CHANNELS-1:0]              model_armed_r;
  logic [NUM_CHANNELS-1:0]              model_armed_nxt;
  logic [NUM_CHANNELS-1:0]              model_next_r;
  logic [NUM_CHANNELS-1:0][INDEX_W-1:0] model_target_r;
  logic [NUM_CHANNELS-1:0][  GEN_W-1:0] model_arm_gen_r;
  logic [NUM_CHANNELS-1:0]              model_arm_acq_r;
  logic [NUM_CHANNELS-1:0]              model_active_r;
  logic [NUM_CHANNELS-1:0]              model_active_nxt;
  logic [NUM_CHANNELS-1:0]              model_acq_r;
  logic [NUM_CHANNELS-1:0]              model_acq_nxt;
  logic [NUM_CHANNELS-1:0][  GEN_W-1:0] model_gen_r;
  logic [NUM_CHANNELS-1:0][  GEN_W-1:0] model_gen_nxt;
  logic [NUM_CHANNELS-1:0]              sample_here;

  // Decision for the sample at the head, from the interface rules
  logic                                 expect_start;
  logic                                 expect_refuse;
  logic [     INDEX_W-1:0]              expect_index;
  logic [       GEN_W-1:0]              expect_gen;
  logic                                 expect_active;
  logic                                 expect_acq;
  logic [     INDEX_W-1:0]              expect_event_index;
  logic [       GEN_W-1:0]              expect_event_gen;
  logic [     INDEX_W-1:0]              head_distance;
  logic [        CH_W-1:0]              head_ch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
    end else begin
      sample_valid_r <= s_axis_sample_tvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    sample_ch_r <= s_axis_sample_tuser;
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_sample_here
    assign sample_here[ch] = sample_valid_r && (sample_ch_r == CH_W'(ch));
  end

  always_comb begin
    head_ch            = '0;
    expect_start       = 1'b0;
    expect_refuse      = 1'b0;
    expect_index       = '0;
    expect_gen         = '0;
    expect_active      = 1'b0;
    expect_acq         = 1'b0;
    expect_event_index = '0;
    expect_event_gen   = '0;
    head_distance      = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (sample_here[ch]) begin
        head_ch = CH_W'(ch);
        expect_index = model_index_r[ch];
        head_distance = model_target_r[ch] - model_index_r[ch];
        expect_start       = model_armed_r[ch] &&
            (model_next_r[ch] || (model_target_r[ch] == model_index_r[ch]));
        expect_refuse = model_armed_r[ch] && !model_next_r[ch] && head_distance[SIGN_BIT];
        expect_active = expect_start || model_active_r[ch];
        expect_acq = expect_start ? model_arm_acq_r[ch] : model_acq_r[ch];
        expect_gen = expect_start ? model_arm_gen_r[ch] : model_gen_r[ch];
        expect_event_index = model_next_r[ch] ? model_index_r[ch] : model_target_r[ch];
        expect_event_gen = model_arm_gen_r[ch];
      end
    end
  end

  always_comb begin
    model_index_nxt  = model_index_r;
    model_armed_nxt  = model_armed_r;
    model_active_nxt = model_active_r;
    model_acq_nxt    = model_acq_r;
    model_gen_nxt    = model_gen_r;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (sample_here[ch]) begin
        model_index_nxt[ch] = model_index_r[ch] + 1'b1;
        if (expect_start) begin
          model_active_nxt[ch] = 1'b1;
          model_acq_nxt[ch]    = model_arm_acq_r[ch];
          model_gen_nxt[ch]    = model_arm_gen_r[ch];
        end
        if (expect_start || expect_refuse) begin
          model_armed_nxt[ch] = 1'b0;
        end
      end
      if (i_arm.valid && (i_arm.ch == CH_W'(ch))) begin
        model_armed_nxt[ch] = 1'b1;
      end
      if (i_stop.valid && (i_stop.ch == CH_W'(ch))) begin
        model_armed_nxt[ch]  = 1'b0;
        model_active_nxt[ch] = 1'b0;
        model_acq_nxt[ch]    = 1'b0;
        model_gen_nxt[ch]    = i_stop.gen;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_index_r  <= '0;
      model_armed_r  <= '0;
      model_active_r <= '0;
      model_acq_r    <= '0;
      model_gen_r    <= '0;
    end else begin
      model_index_r  <= model_index_nxt;
      model_armed_r  <= model_armed_nxt;
      model_active_r <= model_active_nxt;
      model_acq_r    <= model_acq_nxt;
      model_gen_r    <= model_gen_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (i_arm.valid && (i_arm.ch == CH_W'(ch))) begin
        model_next_r[ch]    <= i_arm.next_sample;
        model_target_r[ch]  <= i_arm.index;
        model_arm_gen_r[ch] <= i_arm.gen;
        model_arm_acq_r[ch] <= (i_arm.run == RUN_ACQ);
      end
    end
  end

  // Expected outputs one clock later
  logic               expect_head_valid_r;
  logic [   CH_W-1:0] expect_head_ch_r;
  logic [INDEX_W-1:0] expect_head_index_r;
  logic [  GEN_W-1:0] expect_head_gen_r;
  logic               expect_head_start_r;
  logic               expect_head_active_r;
  logic               expect_head_acq_r;
  logic               expect_event_valid_r;
  logic               expect_event_refused_r;
  logic [INDEX_W-1:0] expect_event_index_r;
  logic [  GEN_W-1:0] expect_event_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_head_valid_r  <= 1'b0;
      expect_event_valid_r <= 1'b0;
    end else begin
      expect_head_valid_r  <= sample_here != '0;
      expect_event_valid_r <= expect_start || expect_refuse;
    end
  end

  always_ff @(posedge i_clk) begin
    expect_head_ch_r       <= head_ch;
    expect_head_index_r    <= expect_index;
    expect_head_gen_r      <= expect_gen;
    expect_head_start_r    <= expect_start;
    expect_head_active_r   <= expect_active;
    expect_head_acq_r      <= expect_acq;
    expect_event_refused_r <= expect_refuse;
    expect_event_index_r   <= expect_event_index;
    expect_event_gen_r     <= expect_event_gen;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // glj_ctrl arms and stops existing channels only, arms a channel only
  // while it is not armed (or stops it on the same clock) and never arms a
  // channel to run off. Sample channels are left free.
  m_arm_channel_exists :
  assume property (@(posedge i_clk) !checking || !i_arm.valid || (int'(i_arm.ch) < NUM_CHANNELS));

  m_stop_channel_exists :
  assume property (@(posedge i_clk) !checking || !i_stop.valid || (int'(i_stop.ch) < NUM_CHANNELS));

  m_arm_runs :
  assume property (@(posedge i_clk)
      !checking || !i_arm.valid || (i_arm.run inside {RUN_ACQ, RUN_TRACK}));

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_environment
    m_no_rearm :
    assume property (@(posedge i_clk)
        !checking || !(i_arm.valid && (i_arm.ch == CH_W'(ch)) && model_armed_r[ch]) ||
        (i_stop.valid && (i_stop.ch == CH_W'(ch))));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Ready is low only in reset, checked from the first clock on.
  a_tready_outside_reset :
  assert property (@(posedge i_clk) s_axis_sample_tready == i_rst_n);

  a_head_valid :
  assert property (@(posedge i_clk) !checking || (o_head.valid == expect_head_valid_r));

  a_head_sideband :
  assert property (@(posedge i_clk)
      !checking || !o_head.valid || ((o_head.sb.ch == expect_head_ch_r) &&
      (o_head.sb.index == expect_head_index_r) && (o_head.sb.gen == expect_head_gen_r) &&
      (o_head.sb.start == expect_head_start_r) && (o_head.sb.active == expect_head_active_r) &&
      (o_head.sb.acq == expect_head_acq_r)));

  // One start or refusal per arm, on the sample the rule picks
  a_event_valid :
  assert property (@(posedge i_clk) !checking || (o_start_event.valid == expect_event_valid_r));

  a_event_fields :
  assert property (@(posedge i_clk)
      !checking || !o_start_event.valid || ((o_start_event.ch == expect_head_ch_r) &&
      (o_start_event.refused == expect_event_refused_r) &&
      (o_start_event.index == expect_event_index_r) &&
      (o_start_event.gen == expect_event_gen_r)));

  // A refusal names an index that has passed, read off the event and the
  // refused sample alone
  a_refusal_only_when_passed :
  assert property (@(posedge i_clk)
      !checking || !(o_start_event.valid && o_start_event.refused) ||
      (o_head.valid && (o_head.sb.ch == o_start_event.ch) && !o_head.sb.start &&
       ((o_start_event.index - o_head.sb.index) >= INDEX_W'(1) << SIGN_BIT)));

  a_start_marks_sample :
  assert property (@(posedge i_clk)
      !checking || !(o_start_event.valid && !o_start_event.refused) ||
      (o_head.valid && o_head.sb.start && o_head.sb.active &&
       (o_head.sb.ch == o_start_event.ch) && (o_head.sb.gen == o_start_event.gen)));

  a_start_has_event :
  assert property (@(posedge i_clk)
      !checking || !(o_head.valid && o_head.sb.start) ||
      (o_start_event.valid && !o_start_event.refused));

  // Every channel's index counts its own samples and nothing else.
  logic                                 previous_checked_r;
  logic [NUM_CHANNELS-1:0]              previous_sample_r;
  logic [NUM_CHANNELS-1:0][INDEX_W-1:0] previous_index_r;

  always_ff @(posedge i_clk) begin
    previous_checked_r <= checking;
    previous_sample_r  <= sample_here;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      previous_index_r[ch] <= index[ch];
    end
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_index_checks
    a_index_counts_samples :
    assert property (@(posedge i_clk) !checking || (index[ch] == model_index_r[ch]));

    a_index_own_samples_only :
    assert property (@(posedge i_clk)
        !(checking && previous_checked_r) ||
        (index[ch] == previous_index_r[ch] + INDEX_W'(previous_sample_r[ch])));
  end

`ifdef FORMAL
  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // The model state equals the unit's own state, which makes the proof
  // one-step inductive.
  logic         [1:0] expect_run    [NUM_CHANNELS];
  logic         [1:0] expect_arm_run[NUM_CHANNELS];
  glj_arm_row_t       model_row     [NUM_CHANNELS];
  glj_arm_row_t       table_row     [NUM_CHANNELS];

  a_input_register :
  assert property (@(posedge i_clk)
      !checking || ((u_dut.in_valid_r == sample_valid_r) && (u_dut.in_ch_r == sample_ch_r)));

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_invariants
    assign expect_run[ch] = !model_active_r[ch] ? RUN_OFF : model_acq_r[ch] ? RUN_ACQ : RUN_TRACK;
    assign expect_arm_run[ch] = model_arm_acq_r[ch] ? RUN_ACQ : RUN_TRACK;

    a_run_state :
    assert property (@(posedge i_clk)
        !checking || ((u_dut.run_r[ch] == expect_run[ch]) && (u_dut.gen_r[ch] == model_gen_r[ch])));

    a_model_acq_active :
    assert property (@(posedge i_clk) !checking || !model_acq_r[ch] || model_active_r[ch]);

    a_armed_state :
    assert property (@(posedge i_clk) !checking || (u_dut.armed_r[ch] == model_armed_r[ch]));

    assign model_row[ch] = '{
            gen: model_arm_gen_r[ch],
            run: glj_run_e'(expect_arm_run[ch]),
            next_sample: model_next_r[ch],
            index: model_target_r[ch]
        };

    assign table_row[ch] = u_dut.u_arm_table.g_array.mem[ch];

    a_arm_contents :
    assert property (@(posedge i_clk)
        !checking || !model_armed_r[ch] || (table_row[ch] == model_row[ch]));

    // The row seen on the head clock, from the table or forwarded
    a_arm_at_head :
    assert property (@(posedge i_clk)
        !checking || !(sample_here[ch] && model_armed_r[ch]) || (u_dut.armed_row == model_row[ch]));
  end
`endif

  // Reachability
  c_refused :
  cover property (@(posedge i_clk) checking && o_start_event.valid && o_start_event.refused);

  c_started_on_index :
  cover property (@(posedge i_clk)
      checking && o_start_event.valid && !o_start_event.refused && (o_start_event.index != '0));

  c_arm_with_sample :
  cover property (@(posedge i_clk)
      checking && i_arm.valid && sample_here[0] && (i_arm.ch == '0) && i_arm.next_sample);

`ifndef FORMAL
  // Temporal forms for simulation
  a_tready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !s_axis_sample_tready);

  a_arm_then_start_on_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && sample_valid_r && expect_start |=> o_start_event.valid && !o_start_event.refused
      && o_head.sb.start);

  a_refusal_follows_passed_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && sample_valid_r && expect_refuse |=> o_start_event.valid && o_start_event.refused
      && !o_head.sb.start);

  a_no_event_without_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && !(expect_start || expect_refuse) |=> !o_start_event.valid);
`endif

endmodule
