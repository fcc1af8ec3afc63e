// ============================================================================
// glj_axis_if.sv
// AXI4-Stream bundle with testbench clocking blocks
// ============================================================================

// TB_SOURCE is 1 where the testbench transmits (the sample stream) and 0
// where it receives (the gain and record streams). The testbench drives only
// its own side, through the clocking block of that side.
interface glj_axis_if #(
    parameter int DATA_WIDTH = 32,
    parameter int USER_WIDTH = 5,
    parameter bit TB_SOURCE  = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n
);

  // Each instance drives one side and the design drives the other, through
  // ports that lint does not follow
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off UNDRIVEN

  logic                  tvalid;
  logic                  tready;
  logic [DATA_WIDTH-1:0] tdata;
  logic [USER_WIDTH-1:0] tuser;
  logic                  tlast;

  // Testbench drive, before the choice of side
  logic                  source_tvalid;
  logic [DATA_WIDTH-1:0] source_tdata;
  logic [USER_WIDTH-1:0] source_tuser;
  logic                  source_tlast;
  logic                  sink_tready;

  if (TB_SOURCE) begin : g_source
    assign tvalid = source_tvalid;
    assign tdata  = source_tdata;
    assign tuser  = source_tuser;
    assign tlast  = source_tlast;
  end else begin : g_sink
    assign tready = sink_tready;
  end

  // ==========================================================================
  // Clocking blocks
  // ==========================================================================

  clocking source_cb @(posedge i_clk);
    default input #1step output #0;
    output tvalid = source_tvalid;
    output tdata = source_tdata;
    output tuser = source_tuser;
    output tlast = source_tlast;
    input tready;
    input i_rst_n;
  endclocking

  clocking sink_cb @(posedge i_clk);
    default input #1step output #0;
    input tvalid;
    input tdata;
    input tuser;
    input tlast;
    output tready = sink_tready;
    input i_rst_n;
  endclocking

  clocking monitor_cb @(posedge i_clk);
    default input #1step;
    input tvalid;
    input tready;
    input tdata;
    input tuser;
    input tlast;
    input i_rst_n;
  endclocking

  // verilator lint_on UNDRIVEN
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  // A presented word is held unchanged until it is accepted
  property p_valid_held;
    @(posedge i_clk) disable iff (!i_rst_n) tvalid && !tready |=> tvalid;
  endproperty

  property p_payload_held;
    @(posedge i_clk) disable iff (!i_rst_n) tvalid && !tready |=> $stable(
        {tdata, tuser, tlast}
    );
  endproperty

  // No transfer while the receiver is in reset
  property p_no_transfer_in_reset;
    @(posedge i_clk) !i_rst_n |-> !(tvalid && tready);
  endproperty

  property p_handshake_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {tvalid, tready}
    );
  endproperty

  a_valid_held :
  assert property (p_valid_held)
  else $error("glj_axis_if: tvalid dropped before the transfer");

  a_payload_held :
  assert property (p_payload_held)
  else $error("glj_axis_if: payload changed before the transfer");

  a_no_transfer_in_reset :
  assert property (p_no_transfer_in_reset)
  else $error("glj_axis_if: transfer during reset");

  a_handshake_known :
  assert property (p_handshake_known)
  else $error("glj_axis_if: tvalid or tready unknown");

`endif

endinterface
