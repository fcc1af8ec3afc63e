// ============================================================================
// glj_jump_arb_formal.sv
// glj_jump_arb proof wrapper with an abstract jump engine
// ============================================================================

module glj_jump_arb_formal
  import glj_pkg::*;
#(
    parameter int RSP_LATENCY_MAX = 4,
    parameter bit CHECK_PROGRESS  = 1'b1
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_acq_req_valid,
    input  glj_jump_req_t i_acq_req,
    input  logic          i_ctrl_req_valid,
    input  glj_jump_req_t i_ctrl_req,
    input  logic          i_jump_req_ready,
    input  logic          i_jump_rsp_valid,
    output logic          o_acq_req_ready,
    output logic          o_acq_rsp_valid,
    output logic          o_ctrl_req_ready,
    output logic          o_ctrl_rsp_valid,
    output logic          o_jump_req_valid,
    output glj_jump_req_t o_jump_req
);

  // Clocks a request may wait: the request in the engine, then for the
  // control side one acquisition request ahead of it
  localparam int ACQ_WAIT_MAX = RSP_LATENCY_MAX - 1;
  localparam int CTRL_WAIT_MAX = 2 * RSP_LATENCY_MAX - 1;
  localparam int WAIT_W = $clog2(CTRL_WAIT_MAX + 2);
  localparam int LATENCY_W = $clog2(RSP_LATENCY_MAX + 1);
  localparam int ENGINE_COUNT_W = 2;

  glj_jump_arb u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_acq_req_valid (i_acq_req_valid),
      .o_acq_req_ready (o_acq_req_ready),
      .i_acq_req       (i_acq_req),
      .o_acq_rsp_valid (o_acq_rsp_valid),
      .i_ctrl_req_valid(i_ctrl_req_valid),
      .o_ctrl_req_ready(o_ctrl_req_ready),
      .i_ctrl_req      (i_ctrl_req),
      .o_ctrl_rsp_valid(o_ctrl_rsp_valid),
      .o_jump_req_valid(o_jump_req_valid),
      .i_jump_req_ready(i_jump_req_ready),
      .o_jump_req      (o_jump_req),
      .i_jump_rsp_valid(i_jump_rsp_valid)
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
  // Engine and requester model
  // ==========================================================================

  logic                      acq_fire;
  logic                      ctrl_fire;
  logic                      engine_accept;
  logic [ENGINE_COUNT_W-1:0] engine_count_r;
  logic                      owner_acq_r;
  logic [     LATENCY_W-1:0] latency_r;

  assign acq_fire      = i_acq_req_valid && o_acq_req_ready;
  assign ctrl_fire     = i_ctrl_req_valid && o_ctrl_req_ready;
  assign engine_accept = o_jump_req_valid && i_jump_req_ready;

  // The count saturates so that a second outstanding request stays visible.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_count_r <= '0;
      owner_acq_r    <= 1'b0;
      latency_r      <= '0;
    end else begin
      if (engine_accept && !i_jump_rsp_valid && (engine_count_r != '1)) begin
        engine_count_r <= engine_count_r + 1'b1;
      end else if (!engine_accept && i_jump_rsp_valid) begin
        engine_count_r <= engine_count_r - 1'b1;
      end
      if (engine_accept) begin
        owner_acq_r <= acq_fire;
      end
      if (engine_accept) begin
        latency_r <= '0;
      end else if ((engine_count_r != '0) && (latency_r != '1)) begin
        latency_r <= latency_r + 1'b1;
      end
    end
  end

  // The engine answers only a request that it holds.
  m_response_owed :
  assume property (@(posedge i_clk) !checking || (engine_count_r != '0) || !i_jump_rsp_valid);

  // ==========================================================================
  // Safety properties
  // ==========================================================================

  a_one_outstanding :
  assert property (@(posedge i_clk) !checking || (engine_count_r <= ENGINE_COUNT_W'(1)));

  a_accept_is_one_handshake :
  assert property (@(posedge i_clk)
      !checking || ((engine_accept == (acq_fire || ctrl_fire)) && !(acq_fire && ctrl_fire)));

  a_acq_request_forwarded :
  assert property (@(posedge i_clk) !checking || !acq_fire || (o_jump_req == i_acq_req));

  a_ctrl_request_forwarded :
  assert property (@(posedge i_clk) !checking || !ctrl_fire || (o_jump_req == i_ctrl_req));

  a_acq_first :
  assert property (@(posedge i_clk)
      !checking || !(i_acq_req_valid && i_ctrl_req_valid) || !ctrl_fire);

  a_no_idle_grant :
  assert property (@(posedge i_clk)
      !checking || !((i_acq_req_valid || i_ctrl_req_valid) && i_jump_req_ready &&
                     ((engine_count_r == '0) || i_jump_rsp_valid)) || engine_accept);

  a_acq_response_routed :
  assert property (@(posedge i_clk)
      !checking || (o_acq_rsp_valid == (i_jump_rsp_valid && owner_acq_r)));

  a_ctrl_response_routed :
  assert property (@(posedge i_clk)
      !checking || (o_ctrl_rsp_valid == (i_jump_rsp_valid && !owner_acq_r)));

  // ==========================================================================
  // Progress
  // ==========================================================================

  // Requests are held until taken. The engine is ready whenever it holds no
  // request and answers within RSP_LATENCY_MAX clocks. The acquisition side
  // has one request at a time, as glj_replica waits for its response.
  logic          [WAIT_W-1:0] acq_wait_r;
  logic          [WAIT_W-1:0] ctrl_wait_r;
  logic                       acq_held_r;
  logic                       ctrl_held_r;
  glj_jump_req_t              acq_req_r;
  glj_jump_req_t              ctrl_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_wait_r  <= '0;
      ctrl_wait_r <= '0;
      acq_held_r  <= 1'b0;
      ctrl_held_r <= 1'b0;
    end else begin
      acq_held_r  <= i_acq_req_valid && !acq_fire;
      ctrl_held_r <= i_ctrl_req_valid && !ctrl_fire;
      if (!i_acq_req_valid || acq_fire) begin
        acq_wait_r <= '0;
      end else if (acq_wait_r != '1) begin
        acq_wait_r <= acq_wait_r + 1'b1;
      end
      if (!i_ctrl_req_valid || ctrl_fire) begin
        ctrl_wait_r <= '0;
      end else if (ctrl_wait_r != '1) begin
        ctrl_wait_r <= ctrl_wait_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    acq_req_r  <= i_acq_req;
    ctrl_req_r <= i_ctrl_req;
  end

  if (CHECK_PROGRESS) begin : g_progress
    m_acq_request_held :
    assume property (@(posedge i_clk)
        !checking || !acq_held_r || (i_acq_req_valid && (i_acq_req == acq_req_r)));

    m_ctrl_request_held :
    assume property (@(posedge i_clk)
        !checking || !ctrl_held_r || (i_ctrl_req_valid && (i_ctrl_req == ctrl_req_r)));

    m_engine_ready_when_free :
    assume property (@(posedge i_clk)
        !checking || !((engine_count_r == '0) || i_jump_rsp_valid) || i_jump_req_ready);

    m_engine_latency :
    assume property (@(posedge i_clk)
        !checking || (engine_count_r == '0) || (latency_r < LATENCY_W'(RSP_LATENCY_MAX - 1)) ||
        i_jump_rsp_valid);

    m_one_acq_request :
    assume property (@(posedge i_clk)
        !checking || !((engine_count_r != '0) && owner_acq_r) || !i_acq_req_valid);

    a_acq_wait_bounded :
    assert property (@(posedge i_clk) !checking || (acq_wait_r <= WAIT_W'(ACQ_WAIT_MAX)));

    a_ctrl_wait_bounded :
    assert property (@(posedge i_clk) !checking || (ctrl_wait_r <= WAIT_W'(CTRL_WAIT_MAX)));

    // Both bounds are reached, so they are exact.
    c_acq_wait_max :
    cover property (@(posedge i_clk) checking && (acq_wait_r == WAIT_W'(ACQ_WAIT_MAX)));

    c_ctrl_wait_max :
    cover property (@(posedge i_clk) checking && (ctrl_wait_r == WAIT_W'(CTRL_WAIT_MAX)));
  end

  // Reachability
  c_ctrl_after_acq :
  cover property (@(posedge i_clk) checking && ctrl_fire && o_acq_rsp_valid);

  c_both_waiting :
  cover property (@(posedge i_clk)
      checking && acq_fire && i_ctrl_req_valid && (ctrl_wait_r == WAIT_W'(2)));

`ifndef FORMAL
  // Temporal forms for simulation
  a_no_accept_while_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && (engine_count_r != '0) && !i_jump_rsp_valid |-> !engine_accept);

  a_response_to_acq_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && acq_fire ##1 i_jump_rsp_valid |->
      o_acq_rsp_valid && !o_ctrl_rsp_valid);

  a_response_to_ctrl_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && ctrl_fire ##1 i_jump_rsp_valid |->
      o_ctrl_rsp_valid && !o_acq_rsp_valid);

  a_acq_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && i_acq_req_valid && i_ctrl_req_valid |-> !o_ctrl_req_ready);
`endif

endmodule
