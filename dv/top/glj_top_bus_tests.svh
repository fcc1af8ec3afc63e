// ============================================================================
// glj_top_bus_tests.svh
// Gain word order and APB accesses held through reset
// ============================================================================

class glj_top_bus_tests extends glj_top_load_tests;
  localparam int unsigned RR_BLOCK_LOG2 = 7;
  localparam int unsigned RR_KP = 64;
  localparam int unsigned RR_SETTLE = 40;
  localparam int unsigned RR_DRAIN = 200;
  localparam int unsigned HELD_CHANNEL = 4;
  localparam int unsigned HELD_POLY = 32'h0000_0011;
  localparam int unsigned HELD_SETTLE = 300;

  function new(glj_top_env test_env);
    super.new(test_env);
  endfunction

  // ==========================================================================
  // gain_rr
  // ==========================================================================

  // One AGC block of a channel fed alone, then the input held
  task gain_block(int ch);
    int blocks;
    blocks = model.chan[ch].agc.blocks.size();
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 1.0);
    while (model.chan[ch].agc.blocks.size() == blocks) env.wait_cycles(1);
    env.pause_input(RR_SETTLE);
  endtask

  // Words accepted once TREADY is raised, against the expected channels
  task gain_release(int expected[$], string what);
    int first;
    string seen;
    first = env.gain_acceptor.words.size();
    env.ready(env.gain_ready, READY_ALWAYS);
    env.wait_cycles(RR_DRAIN);
    seen = "";
    for (int k = first; k < env.gain_acceptor.words.size(); k++) begin
      seen = {seen, $sformatf(" %0d", env.gain_acceptor.words[k].channel)};
    end
    $display("gain_rr: %s, channels%s", what, seen);
    if (env.gain_acceptor.words.size() - first != expected.size()) begin
      error($sformatf(
            "gain_rr: %s, %0d words (channels%s), expected %0d",
            what,
            env.gain_acceptor.words.size() - first,
            seen,
            expected.size()
            ));
      return;
    end
    foreach (expected[k]) begin
      if (env.gain_acceptor.words[first+k].channel != expected[k]) begin
        error($sformatf(
              "gain_rr: %s, word %0d from ch %0d, expected ch %0d (channels%s)",
              what,
              k,
              env.gain_acceptor.words[first+k].channel,
              expected[k],
              seen
              ));
        return;
      end
    end
  endtask

  task gain_rr();
    int a;
    int b;
    int c;
    int expected[$];
    bit [MAX_CHANNELS-1:0] channels;
    glj_channel_config settings;
    a = 9 % num_channels;
    b = 10 % num_channels;
    c = 11 % num_channels;
    channels = (32'd1 << a) | (32'd1 << b) | (32'd1 << c);
    for (int ch = 0; ch < num_channels; ch++) begin
      if (!channels[ch]) continue;
      settings = directed(ch, 9, 0, 0.0, 10.0);
      settings.level_dbfs = SEARCH_LEVEL_DBFS;
      channelizer.configure(ch, settings);
    end
    env.sb.gain_order = 1;
    env.write(REG_AGC_CFG, RR_BLOCK_LOG2);
    env.write(REG_AGC_GAINS, RR_KP);
    env.ready(env.gain_ready, READY_NEVER);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << a, 1.0);
    env.wait_cycles(100);
    enable_agc(channels);

    // The first word is presented and held, two more come in reverse order
    gain_block(a);
    if (!env.gain_acceptor.vif.monitor_cb.tvalid || int'(env.gain_acceptor.vif.monitor_cb.tuser) != a)
      error($sformatf("gain_rr: no word of ch %0d presented after its block", a));
    gain_block(c);
    gain_block(b);
    expected = '{a, b, c};
    gain_release(expected, "words of 9, 11, 10 pending");

    // A second word of the held channel while another channel waits, formed
    // after the other channel's word and before it
    env.ready(env.gain_ready, READY_NEVER);
    gain_block(a);
    gain_block(b);
    gain_block(a);
    expected = '{a, b, a};
    gain_release(expected, "second word of 9 after the word of 10");
    env.ready(env.gain_ready, READY_NEVER);
    gain_block(a);
    gain_block(a);
    gain_block(b);
    gain_release(expected, "second word of 9 before the word of 10");
    env.pause_input(RR_SETTLE);
    env.sb.drained();
  endtask

  // ==========================================================================
  // apb_reset_held
  // ==========================================================================

  // An access met by a reset that starts on its access clock, or on its
  // setup clock, held by the master until PREADY
  task held_access(bit write, int unsigned addr, int unsigned data, int unsigned length,
                   string what, bit at_setup = 0);
    glj_apb_req req;
    int unsigned value;
    int ch;
    string clock_name;
    ch = HELD_CHANNEL % num_channels;
    if (at_setup) clock_name = "setup";
    else clock_name = "access";
    env.write(REG_IRQ_ENABLE, MASK_IRQ);
    env.write(bank(ch, CH_POLY_I), HELD_POLY);
    req = new();
    req.write = write;
    req.addr = addr;
    req.data = data;
    req.strb = 4'hF;
    req.check = 1;
    req.hold_reset = 1;
    req.reset_on_access = length;
    req.reset_at_setup = at_setup;
    env.apb(req);
    $display("apb_reset_held: %s, reset of %0d from the %s clock: PREADY %0d clocks after it,",
             what, length, clock_name, req.done_cycle - env.release_cycle);
    $display("apb_reset_held: PSLVERR %0d, PRDATA 0x%08x", req.error, req.rdata);
    if (!req.held)
      error($sformatf("apb_reset_held: %s, reset of %0d missed the access", what, length));
    env.read(REG_IRQ_ENABLE, value);
    env.read(bank(ch, CH_STATUS), value);
    env.wait_cycles(HELD_SETTLE);
    env.read(bank(ch, CH_STATUS), value);
  endtask

  task apb_reset_held();
    glj_apb_req first;
    int unsigned value;
    int ch;
    ch = HELD_CHANNEL % num_channels;
    setup();
    program_channel(ch);
    env.order(ORDER_ROUND_ROBIN, 32'd1 << ch, 0.5);
    env.wait_cycles(100);
    for (int unsigned length = 1; length <= 3; length++) begin
      held_access(1, REG_IRQ_ENABLE, 32'h0F, length, "write of 0x0F to IRQ_ENABLE");
      held_access(0, REG_IRQ_ENABLE, 0, length, "read of IRQ_ENABLE");
      program_channel(ch);
      held_access(1, bank(ch, CH_COMMAND), CMD_START_AT, length, "START_AT");
      held_access(0, bank(ch, CH_POLY_I), 0, length, "read of CH_POLY_I");
      held_access(1, REG_IRQ_ENABLE, 32'h0F, length, "write of 0x0F to IRQ_ENABLE", 1);
    end

    // An access set up on the first clock after the reset is ordinary
    env.write(REG_IRQ_ENABLE, MASK_IRQ);
    first = new();
    first.write = 1;
    first.addr = REG_IRQ_ENABLE;
    first.data = 32'h0F;
    first.strb = 4'hF;
    first.check = 1;
    env.reset(2, first);
    env.read(REG_IRQ_ENABLE, value);
    if (value != 32'h0F) begin
      error($sformatf(
            "apb_reset_held: IRQ_ENABLE 0x%02x after a write set up after the reset", value));
    end
    drain();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  virtual task run(string name);
    if (name != "gain_rr" && name != "apb_reset_held") begin
      super.run(name);
      return;
    end
    if (!polys.load(POLY_FILE)) begin
      error($sformatf("cannot read %s", POLY_FILE));
      return;
    end
    if (name == "gain_rr") gain_rr();
    else apb_reset_held();
  endtask
endclass
