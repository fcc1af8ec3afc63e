// ============================================================================
// tb_xstart.sv
// glj_top from unknown flops, control outputs after reset
// ============================================================================

`timescale 1ns / 1ps

module tb_xstart;

  import glj_pkg::*;
  import glj_reg_pkg::*;

  localparam real CLOCK_HALF_NS = 1.302;
  localparam real SETTLE_NS = 0.5;
  localparam int RESET_CYCLES = 4;
  localparam int RUN_CYCLES = 400;
  localparam int DRAIN_CYCLES = 8;
  localparam int WATCHDOG_CYCLES = 4000;
  localparam int SAMPLE_PERCENT = 70;
  localparam int READY_PERCENT = 60;
  localparam int FIRST_CHANNEL = 3;
  localparam int SECOND_CHANNEL = 17;
  localparam int MIN_CHECKED_CYCLES = RUN_CYCLES;
  localparam logic [APB_ADDR_W-1:0] UNMAPPED_ADDR = 12'h0FC;
  localparam logic [APB_DATA_W-1:0] IRQ_ENABLE_ALL = (1 << IRQ_W) - 1;
  localparam logic [APB_DATA_W-1:0] IRQ_REFUSED = 1 << IRQ_START_REFUSED_BIT;

  // A short valid code, x^5 + x^2 + 1 with period 31
  localparam int TEST_DEGREE = 5;
  localparam logic [APB_DATA_W-1:0] TEST_POLY = 32'h05;
  localparam logic [APB_DATA_W-1:0] TEST_SEED = 32'h01;
  localparam logic [APB_DATA_W-1:0] TEST_PERIOD = 32'd31;
  localparam logic [APB_DATA_W-1:0] TEST_CODE = (TEST_DEGREE << CH_CODE_DEGREE_LSB) |
      (SPACING_DEFAULT << CH_CODE_SPACING_LSB);
  localparam logic [APB_DATA_W-1:0] START_AT = 1 << CH_COMMAND_START_AT_BIT;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                  clk;
  logic                  rst_n;
  logic                  sample_valid;
  logic                  sample_ready;
  logic [          31:0] sample_data;
  logic [      CH_W-1:0] sample_ch;
  logic                  gain_valid;
  logic                  gain_ready;
  logic [          31:0] gain_data;
  logic [      CH_W-1:0] gain_ch;
  logic                  rec_valid;
  logic                  rec_ready;
  logic [     REC_W-1:0] rec_data;
  logic                  rec_last;
  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_STRB_W-1:0] pstrb;
  logic [APB_PROT_W-1:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  // The elaborated netlist has its build parameters applied already.
  glj_top u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .s_axis_sample_tvalid(sample_valid),
      .s_axis_sample_tready(sample_ready),
      .s_axis_sample_tdata (sample_data),
      .s_axis_sample_tuser (sample_ch),
      .m_axis_gain_tvalid  (gain_valid),
      .m_axis_gain_tready  (gain_ready),
      .m_axis_gain_tdata   (gain_data),
      .m_axis_gain_tuser   (gain_ch),
      .m_axis_rec_tvalid   (rec_valid),
      .m_axis_rec_tready   (rec_ready),
      .m_axis_rec_tdata    (rec_data),
      .m_axis_rec_tlast    (rec_last),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .o_irq               (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_NS) clk = ~clk;
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  string       test_name;
  int unsigned errors;
  string       first_error;
  int unsigned checked_cycles;
  logic        checking;
  logic        in_reset_check;

  task automatic report(string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  function automatic bit known(logic value);
    return (value === 1'b0) || (value === 1'b1);
  endfunction

  // ==========================================================================
  // Control outputs on every clock
  // ==========================================================================

  // Checked in the middle of each clock, when the outputs have settled.
  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      if (!known(sample_ready)) report("s_axis_sample_tready unknown");
      if (!known(gain_valid)) report("m_axis_gain_tvalid unknown");
      if (!known(rec_valid)) report("m_axis_rec_tvalid unknown");
      if (!known(rec_last)) begin
        report($sformatf("m_axis_rec_tlast unknown with m_axis_rec_tvalid %b", rec_valid));
      end
      if (!known(pready)) report("pready unknown");
      if (!known(pslverr)) report("pslverr unknown");
      if (!known(irq)) report("o_irq unknown");
    end
    if (in_reset_check) begin
      if (sample_ready !== 1'b0) report("s_axis_sample_tready not low in reset");
      if (gain_valid !== 1'b0) report("m_axis_gain_tvalid not low in reset");
      if (rec_valid !== 1'b0) report("m_axis_rec_tvalid not low in reset");
      if (pready !== 1'b0) report("pready not low in reset");
    end
  end

  // ==========================================================================
  // APB
  // ==========================================================================

  // Drives the setup phase from the current negative edge and checks the
  // access phase in the middle of the next clock.
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address,
                            input logic [APB_DATA_W-1:0] write_data,
                            input logic [APB_DATA_W-1:0] expected, input logic check_data,
                            input logic expected_error);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = write_data;
    @(negedge clk);
    penable = 1'b1;
    #(SETTLE_NS);

    // Channel bank accesses that read a RAM table take one wait state
    if ((pready === 1'b0) && address[CH_BANK_SEL_BIT]) begin
      @(negedge clk);
      #(SETTLE_NS);
    end
    if (pready !== 1'b1) begin
      report($sformatf("pready is %b in the access phase at 0x%03h", pready, address));
    end
    if (pslverr !== expected_error) begin
      report($sformatf("pslverr is %b at 0x%03h, expected %b", pslverr, address, expected_error));
    end
    if (check_data && (prdata !== expected)) begin
      report($sformatf("read 0x%08h at 0x%03h, expected 0x%08h", prdata, address, expected));
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address,
                           input logic [APB_DATA_W-1:0] write_data);
    apb_access(1'b1, address, write_data, '0, 1'b0, 1'b0);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] expected);
    apb_access(1'b0, address, '0, expected, 1'b1, 1'b0);
  endtask

  function automatic logic [APB_ADDR_W-1:0] channel_address(int ch,
                                                            logic [CH_BANK_OFFSET_W-1:0] offset);
    return REG_CH_BASE + APB_ADDR_W'(ch * REG_CH_STRIDE) + APB_ADDR_W'(offset);
  endfunction

  // ==========================================================================
  // Samples and stream readiness
  // ==========================================================================

  int unsigned samples_sent[MAX_CHANNELS];
  logic        streaming;

  // Sample inputs change on the negative edge, and a sample counts when it
  // is presented on a rising edge with TREADY high.
  always @(negedge clk) begin
    if (streaming) begin
      sample_valid <= ($urandom_range(99) < SAMPLE_PERCENT);
      sample_ch    <= CH_W'($urandom_range(MAX_CHANNELS - 1));
      sample_data  <= $urandom();
      gain_ready   <= ($urandom_range(99) < READY_PERCENT);
      rec_ready    <= ($urandom_range(99) < READY_PERCENT);
    end
  end

  int unsigned records_seen;

  always @(posedge clk) begin
    if (sample_valid && (sample_ready === 1'b1)) begin
      samples_sent[sample_ch] <= samples_sent[sample_ch] + 1;
    end
    if ((rec_valid === 1'b1) && rec_ready && (rec_last === 1'b1)) begin
      records_seen <= records_seen + 1;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic [APB_DATA_W-1:0] build_value;
  int                    acq_en;
  int                    fll_en;

  initial begin
    if (!$value$plusargs("testname=%s", test_name)) begin
      test_name = "xstart";
    end
    if (!$value$plusargs("acq_en=%d", acq_en)) begin
      acq_en = 1;
    end
    if (!$value$plusargs("fll_en=%d", fll_en)) begin
      fll_en = 1;
    end
    build_value = (APB_DATA_W'(MAX_CHANNELS) << BUILD_NUM_CHANNELS_LSB) |
        (APB_DATA_W'(acq_en) << BUILD_ACQ_EN_LSB) | (APB_DATA_W'(fll_en) << BUILD_FLL_EN_LSB);

    errors = 0;
    first_error = "";
    checked_cycles = 0;
    checking = 1'b0;
    in_reset_check = 1'b0;
    streaming = 1'b0;
    records_seen = 0;
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      samples_sent[ch] = 0;
    end

    // Inputs are known from time zero, every flop starts unknown.
    rst_n        = 1'b0;
    sample_valid = 1'b0;
    sample_data  = '0;
    sample_ch    = '0;
    gain_ready   = 1'b0;
    rec_ready    = 1'b0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = APB_STRB_FULL;
    pprot        = '0;

    @(negedge clk);
    in_reset_check = 1'b1;
    repeat (RESET_CYCLES - 1) @(negedge clk);
    in_reset_check = 1'b0;

    // The first rising edge out of reset carries a sample and the setup
    // phase of a read.
    rst_n          = 1'b1;
    checking       = 1'b1;
    sample_valid   = 1'b1;
    sample_ch      = CH_W'(FIRST_CHANNEL);
    sample_data    = $urandom();
    #(SETTLE_NS);
    if (sample_ready !== 1'b1) begin
      report("s_axis_sample_tready low on the first clock after reset");
    end
    apb_read(REG_ID, ID_VALUE);
    streaming = 1'b1;

    // Reads and writes while samples flow
    apb_read(REG_VERSION, VERSION_VALUE);
    apb_read(REG_BUILD, build_value);
    apb_read(REG_IRQ_STATUS, '0);
    apb_read(REG_IRQ_ENABLE, '0);
    apb_read(REG_IRQ_RAW, '0);
    apb_read(REG_REC_DROPPED, '0);
    apb_read(REG_INTERVAL_N, INTERVAL_N_RESET);
    apb_read(REG_LOCK_CFG, LOCK_CFG_RESET);
    apb_read(REG_AGC_ENABLE, AGC_ENABLE_RESET);
    apb_read(channel_address(0, REG_CH_STATUS), '0);
    apb_read(channel_address(FIRST_CHANNEL, REG_CH_CODE), CH_CODE_RESET);
    apb_access(1'b0, UNMAPPED_ADDR, '0, '0, 1'b1, 1'b1);
    apb_access(1'b1, REG_ID, '0, '0, 1'b0, 1'b1);
    apb_access(1'b1, REG_IRQ_ENABLE, IRQ_ENABLE_ALL, '0, 1'b0, 1'b0);
    apb_read(REG_IRQ_ENABLE, IRQ_ENABLE_ALL);

    // A start at index 0, which has passed: it is refused on the channel's
    // next sample with an event record and the interrupt.
    apb_write(channel_address(FIRST_CHANNEL, REG_CH_POLY_I), TEST_POLY);
    apb_write(channel_address(FIRST_CHANNEL, REG_CH_POLY_Q), TEST_POLY);
    apb_write(channel_address(FIRST_CHANNEL, REG_CH_SEED_I), TEST_SEED);
    apb_write(channel_address(FIRST_CHANNEL, REG_CH_SEED_Q), TEST_SEED);
    apb_write(channel_address(FIRST_CHANNEL, REG_CH_CODE), TEST_CODE);
    apb_write(channel_address(FIRST_CHANNEL, REG_CH_PERIOD), TEST_PERIOD);
    apb_write(channel_address(FIRST_CHANNEL, REG_CH_COMMAND), START_AT);

    repeat (RUN_CYCLES) @(negedge clk);

    // Sample indices once the stream has stopped
    streaming = 1'b0;
    @(negedge clk);
    sample_valid = 1'b0;
    repeat (DRAIN_CYCLES) @(negedge clk);
    apb_read(channel_address(FIRST_CHANNEL, REG_CH_SAMPLE_INDEX), samples_sent[FIRST_CHANNEL]);
    apb_read(channel_address(SECOND_CHANNEL, REG_CH_SAMPLE_INDEX), samples_sent[SECOND_CHANNEL]);
    apb_read(REG_IRQ_STATUS, IRQ_REFUSED);
    if (irq !== 1'b1) begin
      report("o_irq low after a refused start");
    end
    if (records_seen != 1) begin
      report($sformatf("%0d records sent, expected one", records_seen));
    end
    apb_write(REG_IRQ_STATUS, IRQ_REFUSED);
    apb_read(REG_IRQ_STATUS, '0);
    if (irq !== 1'b0) begin
      report("o_irq still high after the clear");
    end

    @(negedge clk);
    checking = 1'b0;
    if (checked_cycles < MIN_CHECKED_CYCLES) begin
      report($sformatf("only %0d clocks checked", checked_cycles));
    end
    if (errors != 0) begin
      $display("FAIL %s: %0d errors in %0d clocks, first: %s", test_name, errors, checked_cycles,
               first_error);
    end else begin
      $display("PASS %s", test_name);
    end
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name, WATCHDOG_CYCLES);
    $finish;
  end

endmodule
