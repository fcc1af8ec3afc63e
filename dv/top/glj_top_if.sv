// ============================================================================
// glj_top_if.sv
// Clock, streams, APB4 and port checks of glj_top
// ============================================================================

interface glj_top_if;

  localparam realtime HALF_PERIOD = 1.302ns;

  // Longest run of APB wait states accepted in one access
  localparam int unsigned APB_WAIT_LIMIT = 16;

  // The environment drives reset and APB through a virtual interface, which
  // lint does not follow
  // verilator lint_off UNDRIVEN
  logic i_clk;
  logic i_rst_n;

  // APB4
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic o_irq;
  // verilator lint_on UNDRIVEN

  // APB responses as they stood before the edge that completes the access,
  // since the block updates its state on that same edge
  clocking response_cb @(posedge i_clk);
    input pready, pslverr, prdata, o_irq;
  endclocking

  // ==========================================================================
  // Streams
  // ==========================================================================

  glj_axis_if #(
      .DATA_WIDTH(32),
      .USER_WIDTH(5),
      .TB_SOURCE (1'b1)
  ) sample_if (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  glj_axis_if #(
      .DATA_WIDTH(32),
      .USER_WIDTH(5),
      .TB_SOURCE (1'b0)
  ) gain_if (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  glj_axis_if #(
      .DATA_WIDTH(128),
      .USER_WIDTH(1),
      .TB_SOURCE (1'b0)
  ) rec_if (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Streams without these sidebands
  assign gain_if.tlast = 1'b1;
  assign rec_if.tuser  = 1'b0;

  // ==========================================================================
  // Clock
  // ==========================================================================

  initial i_clk = 1'b0;
  always #(HALF_PERIOD) i_clk = ~i_clk;

  // ==========================================================================
  // Port assertions
  // ==========================================================================

  int unsigned assertion_failures = 0;
  string first_assertion = "";

  function automatic void assertion_failed(string text);
    assertion_failures++;
    if (assertion_failures == 1) first_assertion = text;
    if (assertion_failures <= 20) $display("assertion: %s at %0t", text, $time);
  endfunction

`ifndef SYNTHESIS
  // Wait states of the access in progress
  int unsigned apb_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(psel && penable) || pready) apb_wait_r <= 0;
    else apb_wait_r <= apb_wait_r + 1;
  end

  // Nothing is transferred in reset
  assert property (@(posedge i_clk) !i_rst_n |-> !sample_if.tready && !pready
                   && !gain_if.tvalid && !rec_if.tvalid)
  else assertion_failed("transfer possible in reset");

  // Samples are never refused outside reset
  assert property (@(posedge i_clk) i_rst_n |-> sample_if.tready)
  else assertion_failed("s_axis_sample_tready low outside reset");

  // Presented words are held until accepted
  property p_word_held(valid, ready, word);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> valid && $stable(
        word
    );
  endproperty

  assert property (p_word_held(gain_if.tvalid, gain_if.tready, {gain_if.tdata, gain_if.tuser}))
  else assertion_failed("gain word changed before it was accepted");

  assert property (p_word_held(rec_if.tvalid, rec_if.tready, {rec_if.tdata, rec_if.tlast}))
  else assertion_failed("record word changed before it was accepted");

  // At most APB_WAIT_LIMIT wait states in one access
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   psel && penable && !pready |-> apb_wait_r < APB_WAIT_LIMIT)
  else assertion_failed($sformatf("more than %0d APB wait states", APB_WAIT_LIMIT));

  // Known values on every handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {sample_if.tready, gain_if.tvalid, rec_if.tvalid, pready, o_irq}
  ))
  else assertion_failed("unknown handshake or interrupt");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   psel && penable && pready |-> !$isunknown(
      {prdata, pslverr}
  ))
  else assertion_failed("unknown APB response");
`endif

endinterface
