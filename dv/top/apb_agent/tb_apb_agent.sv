// ============================================================================
// tb_apb_agent.sv
// APB agent of the shared environment against wait states
// ============================================================================

`timescale 1ns / 1ps

module tb_apb_agent;

  import glj_model_pkg::*;
  import glj_top_tb_pkg::*;

  localparam int unsigned DEFAULT_BUDGET = 20_000;
  localparam int unsigned STALL_WAITS = 40;
  localparam int unsigned SCRATCH_WORDS = 16;
  localparam int unsigned HELD_ADDRESS = 32'h024;
  localparam int unsigned HELD_DATA = 32'hA5A5_0F0F;
  localparam int unsigned HELD_RESET = 2;

  glj_top_if bench ();

  // ==========================================================================
  // Responder
  // ==========================================================================

  // Stands in for glj_top, with the wait states of each access taken from
  // a queue filled by the test
  int unsigned planned_waits[$];
  int unsigned waits_left_r;
  int unsigned waits_seen_r;
  logic [31:0] scratch_r[SCRATCH_WORDS];

  assign bench.pready  = bench.i_rst_n && bench.psel && bench.penable && waits_left_r == 0;
  assign bench.prdata  = scratch_r[bench.paddr[5:2]];
  assign bench.pslverr = 1'b0;
  assign bench.o_irq   = 1'b0;

  always @(posedge bench.i_clk) begin
    if (!bench.i_rst_n) begin
      waits_left_r <= 0;
      waits_seen_r <= 0;
    end else if (bench.psel && !bench.penable) begin
      waits_left_r <= (planned_waits.size() > 0) ? planned_waits.pop_front() : 0;
      waits_seen_r <= 0;
    end else if (bench.psel && bench.penable && waits_left_r != 0) begin
      waits_left_r <= waits_left_r - 1;
      waits_seen_r <= waits_seen_r + 1;
    end
    if (bench.i_rst_n && bench.pready && bench.pwrite) scratch_r[bench.paddr[5:2]] <= bench.pwdata;
  end

  // Streams idle, samples always taken
  assign bench.sample_if.tready = bench.i_rst_n;
  assign bench.gain_if.tvalid = 1'b0;
  assign bench.gain_if.tdata = '0;
  assign bench.gain_if.tuser = '0;
  assign bench.rec_if.tvalid = 1'b0;
  assign bench.rec_if.tdata = '0;
  assign bench.rec_if.tlast = 1'b0;

  // ==========================================================================
  // Test run
  // ==========================================================================

  initial begin
    glj_top_env env;
    glj_apb_req req;
    string errors[$];
    string reason;
    int unsigned data;
    int unsigned value;
    int unsigned address;
    int unsigned errors_before;
    int unsigned resets_before;

    env = new(bench, MAX_CHANNELS, 1'b1, 1'b1, "apb_agent", DEFAULT_BUDGET);
    env.start();

    // Every wait-state count up to the limit, on writes and reads
    for (int waits = 0; waits <= int'(bench.APB_WAIT_LIMIT); waits++) begin
      address = REG_IRQ_ENABLE;
      data = $urandom();
      planned_waits.push_back(waits);
      env.write(address, data, 4'hF, 0);
      if (waits_seen_r != waits)
        errors.push_back($sformatf("write took %0d wait states, planned %0d", waits_seen_r, waits));
      planned_waits.push_back(bench.APB_WAIT_LIMIT - waits);
      env.read(address, value, 0);
      if (value != data)
        errors.push_back($sformatf(
                         "read 0x%08x after %0d wait states, wrote 0x%08x",
                         value,
                         bench.APB_WAIT_LIMIT - waits,
                         data
                         ));
    end
    if (env.apb_errors != 0)
      errors.push_back($sformatf("%0d APB errors within the limit", env.apb_errors));

    // An access past the limit is ended with an error instead of hanging
    planned_waits.push_back(STALL_WAITS);
    req = env.post(1'b1, REG_IRQ_ENABLE, 32'h0, 1'b0);
    env.apb_drain();
    if (!req.done || !req.error) errors.push_back("stalled access not ended with an error");
    if (env.apb_timeouts != 1)
      errors.push_back($sformatf("%0d APB time-outs, expected 1", env.apb_timeouts));
    if (bench.assertion_failures != 1)
      errors.push_back($sformatf("%0d assertion failures, expected 1", bench.assertion_failures));

    // The agent goes on after the stalled access
    planned_waits.push_back(3);
    env.write(REG_IRQ_ENABLE, 32'h1234_5678, 4'hF, 0);
    env.read(REG_IRQ_ENABLE, value, 0);
    if (value != 32'h1234_5678)
      errors.push_back($sformatf("read 0x%08x after the stalled access", value));
    if (env.apb_timeouts != 1) errors.push_back("access after the stalled one timed out");

    // A master that is not reset holds its access through a reset that
    // starts on the access clock, and the access ends on the first clock
    // after it
    errors_before = env.apb_errors;
    resets_before = env.resets;
    req = new();
    req.write = 1'b1;
    req.addr = HELD_ADDRESS;
    req.data = HELD_DATA;
    req.strb = 4'hF;
    req.check = 1'b0;
    req.hold_reset = 1'b1;
    req.reset_on_access = HELD_RESET;
    env.apb(req);
    if (!req.held || env.resets != resets_before + 1)
      errors.push_back("held access did not meet the reset");
    if (req.done_cycle != env.release_cycle)
      errors.push_back(
          $sformatf(
          "held access ended %0d clocks after the reset", req.done_cycle - env.release_cycle));
    if (scratch_r[HELD_ADDRESS[5:2]] != HELD_DATA)
      errors.push_back($sformatf("held write left 0x%08x", scratch_r[HELD_ADDRESS[5:2]]));
    if (env.apb_errors != errors_before)
      errors.push_back($sformatf("%0d APB errors on the held access", env.apb_errors - errors_before
                       ));
    env.read(HELD_ADDRESS, value, 0);
    if (value != HELD_DATA) errors.push_back($sformatf("read 0x%08x after the held write", value));

    reason = (errors.size() > 0) ? errors[0] : "";
    $display("%s: %0d clocks, %0d APB time-outs, %0d assertion failures", env.name, env.cycles,
             env.apb_timeouts, bench.assertion_failures);
    if (reason == "") $display("PASS %s", env.name);
    else $display("FAIL %s: %s", env.name, reason);
    $finish;
  end

endmodule
