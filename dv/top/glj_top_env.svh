// ============================================================================
// glj_top_env.svh
// Shared environment of the glj_top testbenches
// ============================================================================

class glj_apb_req;
  bit write;
  int unsigned addr;
  int unsigned data;
  bit [3:0] strb;
  bit check;
  longint unsigned not_before;
  bit done;
  bit error;
  int unsigned rdata;
  longint unsigned done_cycle;
  int unsigned done_index;

  // The master is not reset: it holds the access through a reset, which
  // the agent starts on the access clock when reset_on_access is non-zero,
  // or on the setup clock with reset_at_setup
  bit hold_reset;
  int unsigned reset_on_access;
  bit reset_at_setup;
  bit held;
endclass

class glj_logged_record;
  logic [127:0] words[$];
  longint unsigned cycle;
endclass

// Gain word as first presented on the stream
typedef struct {
  longint unsigned cycle;
  int ch;
  int unsigned index_low;
  int unsigned index_high;
} glj_gain_shown_t;

class glj_top_env;
  // Clocks by which a register read or a gain word may lag the accepted samples
  localparam int unsigned INDEX_LAG = 8;
  localparam int ACCEPT_HISTORY = 64;
  localparam int unsigned RESET_CLOCKS = 8;

  virtual glj_top_if vif;
  glj_source_vif sample_vif;
  glj_model model;
  glj_top_scoreboard sb;

  // Run settings from the plusargs
  string test;
  string name;
  string log_path;
  int unsigned seed;
  int unsigned budget;

  // Channelizer, sample driver and acceptors
  glj_channelizer channelizer;
  glj_interleaver interleaver;
  glj_ready_pattern gain_ready;
  glj_ready_pattern rec_ready;
  glj_sample_driver driver;
  glj_gain_acceptor gain_acceptor;
  glj_record_acceptor rec_acceptor;

  longint unsigned cycles;
  int unsigned apb_errors;
  string first_apb_error;
  longint unsigned accepted;
  int unsigned rec_count;
  int unsigned gain_count;

  // Recent acceptance clocks and the largest index lag seen in reads
  longint unsigned accept_cycles[MAX_CHANNELS][$];
  int unsigned worst_index_lag;

  // Records of every channel as they arrived
  bit log_records;
  glj_logged_record rec_log[MAX_CHANNELS][$];

  // First word of a record on the stream, and the last clock with TREADY low or reset
  bit rec_on_stream;
  longint unsigned rec_ready_low;

  // Gain word on the stream
  bit gain_on_stream;
  glj_gain_shown_t gain_shown;

  // One sample of a channel injected by a test
  int inject_channel;
  longint unsigned inject_at;
  longint unsigned inject_cycle;

  // APB
  glj_apb_req apb_queue[$];
  glj_apb_req apb_now;
  int apb_phase;
  int unsigned apb_wait;
  int unsigned apb_timeouts;
  bit apb_trace;

  // Reset
  glj_apb_req release_access;
  bit in_reset;
  longint unsigned release_cycle;
  int unsigned reset_left;
  bit reset_release;
  int unsigned resets;
  bit reset_poke;
  bit poke_phase;
  int unsigned pokes;

  // Ports on the first edge after a reset
  bit release_sample;
  bit release_rec_valid;
  bit release_rec_ready;
  bit release_gain_valid;
  bit release_gain_ready;

  function new(virtual glj_top_if bench, int num_channels, bit acq_en, bit fll_en,
               string default_test, int unsigned default_budget);
    if (!$value$plusargs("test=%s", test)) test = default_test;
    if (!$value$plusargs("testname=%s", name)) name = test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", budget)) budget = default_budget;
    if (!$value$plusargs("log=%s", log_path)) log_path = {name, ".log"};
    void'($urandom(seed));

    // Reset asserted and APB idle from time zero
    vif = bench;
    vif.i_rst_n = 1'b0;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;

    model = new(num_channels, acq_en, fll_en);
    sample_vif = bench.sample_if;
    sb = new(model, seed);
    channelizer = new();
    interleaver = new(ORDER_ROUND_ROBIN, 1.0, 64'(seed), 1);
    gain_ready = new(READY_ALWAYS, 64'(seed) + 1);
    rec_ready = new(READY_ALWAYS, 64'(seed) + 2);
    driver = new(bench.sample_if, channelizer, interleaver);
    driver.enable = 0;
    gain_acceptor = new(bench.gain_if, channelizer, gain_ready);
    rec_acceptor = new(bench.rec_if, rec_ready);
    cycles = 0;
    rec_on_stream = 0;
    rec_ready_low = 0;
    apb_errors = 0;
    apb_timeouts = 0;
    first_apb_error = "";
    accepted = 0;
    rec_count = 0;
    gain_count = 0;
    apb_now = null;
    release_access = null;
    apb_phase = 0;
    in_reset = 1;
    release_cycle = 0;
    reset_left = 0;
    reset_release = 0;
    resets = 0;
    reset_poke = 0;
    poke_phase = 0;
    pokes = 0;
    apb_trace = $test$plusargs("apb_trace");
    worst_index_lag = 0;
    log_records = 0;
    gain_on_stream = 0;
    inject_channel = -1;
    inject_at = 0;
    inject_cycle = 0;
  endfunction

  function void apb_fail(string text);
    apb_errors++;
    if (apb_errors == 1) first_apb_error = $sformatf("seed %0d, %s", seed, text);
    if (apb_errors <= 20) $display("apb: %s", text);
  endfunction

  // ==========================================================================
  // Channel order and ready patterns
  // ==========================================================================

  function void order(glj_order_e channel_order, bit [MAX_CHANNELS-1:0] channels, real rate = 1.0,
                      int run_low = 64, int run_high = 4096, longint unsigned order_seed = 0);
    if (channels == '0) begin
      driver.enable = 0;
      return;
    end
    driver.interleaver =
        new(channel_order, rate, (order_seed != 0) ? order_seed : 64'(seed) + cycles, channels);
    driver.interleaver.run_low = run_low;
    driver.interleaver.run_high = run_high;
    driver.enable = channels != '0;
  endfunction

  function void ready(glj_ready_pattern pattern, glj_ready_e mode, real probability = 0.5,
                      int open_high = 64, int stall_high = 2000);
    pattern.mode = mode;
    pattern.probability = probability;
    pattern.open_high = open_high;
    pattern.stall_low = stall_high / 2;
    pattern.stall_high = stall_high;
  endfunction

  // ==========================================================================
  // Clocked process
  // ==========================================================================

  task run();
    forever begin
      @(sample_vif.source_cb);
      cycle();
    end
  endtask

  task cycle();
    bit rst_seen;
    cycles++;
    model.tick();
    rst_seen = sample_vif.source_cb.i_rst_n;

    // Reset seen by the block
    if (!rst_seen && !in_reset) begin
      in_reset = 1;
      resets++;
      model.reset();
      sb.flush();
      gain_on_stream = 0;
      if (apb_now != null && apb_now.hold_reset) begin
        apb_now.held = 1;
      end else begin
        if (apb_now != null) apb_fail($sformatf("access to 0x%03x cut by reset", apb_now.addr));
        apb_now   = null;
        apb_phase = 0;
      end
    end
    if (rst_seen && in_reset) begin
      release_cycle = cycles;
      release_sample = driver.presented && sample_vif.source_cb.tready;
      release_rec_valid = rec_acceptor.vif.monitor_cb.tvalid;
      release_rec_ready = rec_acceptor.vif.monitor_cb.tready;
      release_gain_valid = gain_acceptor.vif.monitor_cb.tvalid;
      release_gain_ready = gain_acceptor.vif.monitor_cb.tready;
    end
    if (rst_seen) in_reset = 0;

    // Transfers at the edge: samples before gain words, both before the next sample
    if (rst_seen) begin
      observe_sample();
      observe_gain();
      model.gain_clock(gain_acceptor.vif.monitor_cb.tready);
      observe_records();
    end
    if (!rst_seen) begin
      rec_on_stream = 0;
      rec_ready_low = cycles;
      channelizer.block_reset();
      driver.on_reset();
      rec_acceptor.on_reset();
    end

    drive_apb(rst_seen);
    drive_reset();
    if (inject_channel >= 0 && !driver.presented && cycles >= inject_at) begin
      driver.presented_sample = channelizer.peek_next(inject_channel);
      driver.presented_channel = inject_channel;
      driver.presented = 1;
      inject_channel = -1;
      inject_cycle = cycles;
    end
    driver.drive();
    gain_acceptor.drive();
    rec_acceptor.drive();
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================

  function void observe_sample();
    int ch;
    if (!(driver.presented && sample_vif.source_cb.tready)) return;
    ch = driver.presented_channel;
    model.sample(ch, driver.presented_sample.i, driver.presented_sample.q);
    driver.observe();
    if (block_index(ch) != model.chan[ch].next_index) begin
      $fatal(1, "env: ch %0d index %0d, model %0d", ch, block_index(ch), model.chan[ch].next_index);
    end
    sb.sample_seen(ch, model.chan[ch].next_index - 1, cycles);
    accept_cycles[ch].push_back(cycles);
    if (accept_cycles[ch].size() > ACCEPT_HISTORY) void'(accept_cycles[ch].pop_front());
    accepted++;
  endfunction

  // Samples of a channel accepted in the last clocks, this edge included
  function int unsigned recent_samples(int ch, int unsigned clocks);
    int unsigned count;
    count = 0;
    foreach (accept_cycles[ch][k]) begin
      if (accept_cycles[ch][k] + longint'(clocks) > cycles) count++;
    end
    return count;
  endfunction

  function void observe_gain();
    glj_gain_word_t word;
    int words;
    int ch;

    // First clock of a word on the stream
    if (gain_acceptor.vif.monitor_cb.tvalid && !gain_on_stream) begin
      ch = int'(gain_acceptor.vif.monitor_cb.tuser);
      gain_shown.cycle = cycles;
      gain_shown.ch = ch;
      gain_shown.index_high = model.chan[ch].next_index;
      gain_shown.index_low = gain_shown.index_high - recent_samples(ch, INDEX_LAG);
    end
    gain_on_stream = gain_acceptor.vif.monitor_cb.tvalid;

    words = gain_acceptor.words.size();
    gain_acceptor.observe(longint'(cycles));
    if (gain_acceptor.words.size() == words) return;
    gain_on_stream = 0;
    word = gain_acceptor.words[words];
    model.gain_taken(word.channel, 32'(word.next_index));
    sb.applied(word.channel, 32'(word.apply_field), 32'(word.next_index), 32'(word.effect_index));
    sb.gain_shown(gain_shown.index_low, gain_shown.index_high);
    sb.gain(word.channel, int'(signed'(word.gain)), 32'(word.apply_field), 32'(word.next_index));
    sb.gain_ordered(word.channel, 32'(word.apply_field));
    sb.gain_presented(word.channel, 32'(word.apply_field));
    gain_count++;
  endfunction

  function void observe_records();
    glj_record rec;
    int ch;
    if (rec_acceptor.vif.monitor_cb.tvalid && rec_acceptor.current == null && !rec_on_stream) begin
      rec_on_stream = 1;
      sb.presented(cycles, rec_ready_low, rec_acceptor.vif.monitor_cb.tdata);
    end
    if (!rec_acceptor.vif.monitor_cb.tready) rec_ready_low = cycles;

    rec_acceptor.observe();
    while (rec_acceptor.records.size() > 0) begin
      rec_on_stream = 0;
      rec = rec_acceptor.records.pop_front();
      ch = int'(rec.words[0][123:119]);
      if (log_records) begin
        glj_logged_record logged;
        logged = new();
        logged.words = rec.words;
        logged.cycle = cycles;
        rec_log[ch].push_back(logged);
      end
      sb.record(rec.words, model.chan[ch].next_index);
      rec_count++;
    end
  endfunction

  // ==========================================================================
  // Reset and APB
  // ==========================================================================

  function void drive_reset();
    if (reset_left > 0) begin
      reset_left--;
      vif.i_rst_n <= 1'b0;
      if (reset_left == 0) reset_release = 1;
    end else if (reset_release) begin
      reset_release = 0;
      vif.i_rst_n <= 1'b1;
    end
  endfunction

  function void apb_complete(glj_apb_req req);
    bit exp_error;
    apb_expect_t exp;
    int unsigned command;
    req.error = vif.response_cb.pslverr;
    req.rdata = vif.response_cb.prdata;
    req.done = 1;
    req.done_cycle = cycles;
    if (req.addr >= BANK_BASE) begin
      req.done_index = model.chan[((req.addr-BANK_BASE)/BANK_STRIDE)%MAX_CHANNELS].next_index;
    end
    if (apb_trace) begin
      $display("apb %0d: %s 0x%03x data 0x%08x pslverr %0d", cycles, req.write ? "write" : "read",
               req.addr, req.write ? req.data : req.rdata, req.error);
    end
    if (req.held) begin
      apb_complete_unseen(req);
      return;
    end
    if (req.write) begin
      exp_error = model.apb_write(req.addr, req.data, req.strb);
      if (!exp_error) sb.loop_write(req.addr, req.data);
      command   = req.data & strobe_mask(req.strb);
      if (!req.error && req.addr >= BANK_BASE
          && (req.addr - BANK_BASE) % BANK_STRIDE == CH_COMMAND && command == CMD_STOP) begin
        sb.stop_seen(((req.addr - BANK_BASE) / BANK_STRIDE) % MAX_CHANNELS, req.done_index, cycles);
      end
      if (req.check && req.error != exp_error) begin
        apb_fail($sformatf(
                 "write 0x%08x to 0x%03x: PSLVERR %0d, expected %0d",
                 req.data,
                 req.addr,
                 req.error,
                 exp_error
                 ));
      end
      if (!exp_error && req.addr == REG_AGC_ENABLE) begin
        for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
          if (req.data[ch]) sb.agc_enabled(ch);
        end
      end
    end else begin
      exp = model.apb_read(req.addr);
      if (req.check && exp.error_care && req.error != exp.error) begin
        apb_fail($sformatf(
                 "read of 0x%03x: PSLVERR %0d, expected %0d", req.addr, req.error, exp.error));
      end
      if (req.check && !read_matches(req, exp)) begin
        apb_fail($sformatf(
                 "read of 0x%03x: 0x%08x, expected 0x%08x under mask 0x%08x",
                 req.addr,
                 req.rdata,
                 exp.data,
                 exp.mask
                 ));
      end
    end
  endfunction

  static function int unsigned strobe_mask(bit [3:0] strb);
    int unsigned mask;
    mask = 0;
    for (int b = 0; b < 4; b++) if (strb[b]) mask |= 32'hFF << (8 * b);
    return mask;
  endfunction

  // An access held through a reset ends on the first clock after it and
  // leaves the model alone
  function void apb_complete_unseen(glj_apb_req req);
    apb_expect_t exp;
    string what;
    exp  = model.apb_unseen();
    what = $sformatf("%s of 0x%03x held through reset", req.write ? "write" : "read", req.addr);
    if (req.done_cycle != release_cycle) begin
      apb_fail($sformatf(
               "%s: PREADY %0d clocks after the reset", what, req.done_cycle - release_cycle));
    end
    if (req.check && req.error != exp.error) begin
      apb_fail($sformatf("%s: PSLVERR %0d, expected %0d", what, req.error, exp.error));
    end
    if (req.check && !req.write && ((req.rdata ^ exp.data) & exp.mask) != 0) begin
      apb_fail($sformatf("%s: PRDATA 0x%08x, expected 0x%08x", what, req.rdata, exp.data));
    end
  endfunction

  // An earlier status value and a sample index a few clocks behind also match
  function bit read_matches(glj_apb_req req, apb_expect_t exp);
    int ch;
    int unsigned lag;
    if (((req.rdata ^ exp.data) & exp.mask) == 0) return 1;
    for (int k = 0; k < exp.alternatives; k++) begin
      if (((req.rdata ^ exp.alt_data[k]) & exp.alt_mask[k]) == 0) return 1;
    end
    if (req.addr >= BANK_BASE && (req.addr - BANK_BASE) % BANK_STRIDE == CH_SAMPLE_INDEX) begin
      ch  = int'((req.addr - BANK_BASE) / BANK_STRIDE);
      lag = exp.data - req.rdata;
      if (lag <= recent_samples(ch, INDEX_LAG)) begin
        if (lag > worst_index_lag) worst_index_lag = lag;
        return 1;
      end
    end
    return 0;
  endfunction

  // APB traffic while the block is in reset, which must not complete
  function void poke_in_reset();
    poke_phase = !poke_phase;
    vif.psel <= 1'b1;
    vif.penable <= poke_phase;
    vif.pwrite <= 1'b1;
    vif.paddr <= 12'(REG_IRQ_ENABLE);
    vif.pwdata <= MASK_IRQ;
    vif.pstrb <= 4'hF;
    pokes++;
  endfunction

  // Ends an access that saw no PREADY within the limit. The test then fails on
  // the APB error instead of hanging.
  function void apb_abandon();
    apb_timeouts++;
    apb_fail($sformatf("no PREADY on 0x%03x after %0d wait states", apb_now.addr, apb_wait - 1));
    apb_now.error = 1;
    apb_now.done = 1;
    apb_now.done_cycle = cycles;
    apb_now = null;
    apb_phase = 0;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
  endfunction

  function void drive_apb(bit rst_seen);
    if (reset_poke && reset_left > 0) begin
      poke_in_reset();
      return;
    end
    if (reset_poke && reset_release) begin
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    end
    case (apb_phase)
      2: begin
        if (rst_seen && vif.response_cb.pready) begin
          apb_complete(apb_now);
          apb_now   = null;
          apb_phase = 0;
          vif.psel <= 1'b0;
          vif.penable <= 1'b0;
        end else if (rst_seen) begin
          apb_wait++;
          if (apb_wait > vif.APB_WAIT_LIMIT) apb_abandon();
        end
      end
      1: begin
        vif.penable <= 1'b1;
        apb_phase = 2;
        apb_wait  = 0;
        if (apb_now.reset_on_access > 0 && !apb_now.reset_at_setup) begin
          reset_left = apb_now.reset_on_access;
          reset_release = 0;
        end
      end
      default: ;
    endcase

    // Next access, the first one on the clock that releases reset
    if (apb_phase == 0 && reset_release && release_access != null) begin
      apb_now = release_access;
      release_access = null;
    end else if (apb_phase == 0 && apb_queue.size() > 0 && rst_seen && reset_left == 0
                 && !reset_release && apb_queue[0].not_before <= cycles) begin
      apb_now = apb_queue.pop_front();
    end
    if (apb_phase == 0 && apb_now != null) begin
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= apb_now.write;
      vif.paddr <= 12'(apb_now.addr);
      vif.pwdata <= apb_now.write ? apb_now.data : 32'($urandom());
      vif.pstrb <= apb_now.write ? apb_now.strb : 4'($urandom());
      vif.pprot <= 3'($urandom());
      apb_phase = 1;
      if (apb_now.reset_on_access > 0 && apb_now.reset_at_setup) begin
        reset_left = apb_now.reset_on_access;
        reset_release = 0;
      end
    end
  endfunction

  // ==========================================================================
  // Test-facing tasks
  // ==========================================================================

  function int unsigned block_index(int ch);
    return 32'(channelizer.next_index(ch));
  endfunction

  task wait_cycles(int unsigned count);
    repeat (count) @(sample_vif.source_cb);
  endtask

  task apb(glj_apb_req req);
    apb_queue.push_back(req);
    while (!req.done) @(sample_vif.source_cb);
  endtask

  // Queued without waiting, so that accesses run back to back
  function glj_apb_req post(bit write, int unsigned addr, int unsigned data = 0, bit check = 1,
                            longint unsigned not_before = 0);
    glj_apb_req req;
    req = new();
    req.write = write;
    req.addr = addr;
    req.data = data;
    req.strb = 4'hF;
    req.check = check;
    req.not_before = not_before;
    apb_queue.push_back(req);
    return req;
  endfunction

  task apb_drain();
    while (apb_queue.size() > 0 || apb_now != null) @(sample_vif.source_cb);
  endtask

  task write(int unsigned addr, int unsigned data, bit [3:0] strb = 4'hF, bit check = 1);
    glj_apb_req req;
    req = new();
    req.write = 1;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    req.check = check;
    apb(req);
  endtask

  task read(int unsigned addr, output int unsigned data, input bit check = 1);
    glj_apb_req req;
    req = new();
    req.write = 0;
    req.addr = addr;
    req.check = check;
    apb(req);
    data = req.rdata;
  endtask

  // Reset for a number of clocks, with an access on the clock after it
  task reset(int unsigned length, glj_apb_req first_access = null);
    reset_left = length;
    release_access = first_access;
    while (reset_left > 0 || reset_release) @(sample_vif.source_cb);
    if (first_access != null) begin
      while (!first_access.done) @(sample_vif.source_cb);
    end
  endtask

  // No sample presented for a few clocks
  task pause_input(int unsigned settle);
    driver.enable = 0;
    wait_cycles(1);
    while (driver.presented) @(sample_vif.source_cb);
    wait_cycles(settle);
  endtask

  task resume_input();
    driver.enable = 1;
  endtask

  // ==========================================================================
  // Run and result
  // ==========================================================================

  // A top with a monitor of its own forks it between launch and reset
  task launch();
    fork
      run();
      expire();
    join_none
  endtask

  task start();
    launch();
    reset(RESET_CLOCKS);
  endtask

  task expire();
    repeat (budget) @(posedge vif.i_clk);
    $display("FAIL %s: watchdog after %0d clocks, seed %0d, %0d samples, %0d records", name,
             budget, seed, accepted, rec_count);
    $finish;
  endtask

  // First failure of the ports, the APB responses or the scoreboard
  function string failure();
    if (sb.errors > 0) return sb.first_error;
    if (apb_errors > 0) return first_apb_error;
    if (vif.assertion_failures > 0) return vif.first_assertion;
    return "";
  endfunction

  // Port and APB protocol only, for runs whose model predictions are not checked
  function string protocol_failure();
    if (vif.assertion_failures > 0) return vif.first_assertion;
    if (apb_timeouts > 0)
      return $sformatf("seed %0d, %0d APB accesses without PREADY", seed, apb_timeouts);
    return "";
  endfunction

  function void report_close_calls();
    foreach (model.chan[ch]) begin
      foreach (model.chan[ch].close_call_log[k]) begin
        $display("%s: decision near a threshold, %s", name, model.chan[ch].close_call_log[k]);
      end
    end
  endfunction

  function void report(string reason);
    sb.latency_report(name);
    sb.lock_flag_report(name);
    if (reason == "") $display("PASS %s", name);
    else
      $display(
          "FAIL %s: %s (%0d scoreboard, %0d APB, %0d assertion errors)",
          name,
          reason,
          sb.errors,
          apb_errors,
          vif.assertion_failures
      );
  endfunction
endclass
