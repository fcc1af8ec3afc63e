// ============================================================================
// glj_jump_arb.sv
// Jump engine arbiter, replica lane first
// ============================================================================

module glj_jump_arb
  import glj_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_acq_req_valid,
    output logic          o_acq_req_ready,
    input  glj_jump_req_t i_acq_req,
    output logic          o_acq_rsp_valid,
    input  logic          i_ctrl_req_valid,
    output logic          o_ctrl_req_ready,
    input  glj_jump_req_t i_ctrl_req,
    output logic          o_ctrl_rsp_valid,
    output logic          o_jump_req_valid,
    input  logic          i_jump_req_ready,
    output glj_jump_req_t o_jump_req,
    input  logic          i_jump_rsp_valid
);

  // ==========================================================================
  // Grant
  // ==========================================================================

  // One request is outstanding at a time. A new one may go on the clock its
  // predecessor's response returns.
  logic outstanding_r;
  logic owner_acq_r;
  logic slot_free;
  logic accept;

  assign slot_free        = !outstanding_r || i_jump_rsp_valid;
  assign o_jump_req_valid = slot_free && (i_acq_req_valid || i_ctrl_req_valid);
  assign o_jump_req       = i_acq_req_valid ? i_acq_req : i_ctrl_req;
  assign o_acq_req_ready  = slot_free && i_jump_req_ready;
  assign o_ctrl_req_ready = slot_free && i_jump_req_ready && !i_acq_req_valid;
  assign accept           = o_jump_req_valid && i_jump_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= 1'b0;
      owner_acq_r   <= 1'b0;
    end else begin
      if (accept) begin
        outstanding_r <= 1'b1;
        owner_acq_r   <= i_acq_req_valid;
      end else if (i_jump_rsp_valid) begin
        outstanding_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Response routing
  // ==========================================================================

  assign o_acq_rsp_valid  = i_jump_rsp_valid && outstanding_r && owner_acq_r;
  assign o_ctrl_rsp_valid = i_jump_rsp_valid && outstanding_r && !owner_acq_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_jump_rsp_valid |-> outstanding_r);

  a_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (outstanding_r && !i_jump_rsp_valid) |-> !accept);

  a_acq_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_acq_req_valid && i_ctrl_req_valid) |-> !o_ctrl_req_ready);

  a_response_to_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_acq_rsp_valid && o_ctrl_rsp_valid));
`endif

endmodule
