// ============================================================================
// glj_model.svh
// Transaction-level reference model of glj_top
// ============================================================================

typedef struct {
  int unsigned data;
  int unsigned mask;
  bit error;
  bit error_care;
  int alternatives;
  int unsigned alt_data[STATUS_ALTERNATIVES];
  int unsigned alt_mask[STATUS_ALTERNATIVES];
} apb_expect_t;

class glj_model;
  int num_channels;
  bit acq_en;
  bit fll_en;

  int unsigned globals[int unsigned];
  int unsigned bank[MAX_CHANNELS][BANK_WORDS];
  glj_model_channel chan[MAX_CHANNELS];
  glj_model_gain gain_stream;

  // Clocks since the model was made, reset included
  longint unsigned clock_count;

  function new(int channels = MAX_CHANNELS, bit acq_enable = 1, bit fll_enable = 1);
    num_channels = channels;
    acq_en = acq_enable;
    fll_en = fll_enable;
    for (int ch = 0; ch < MAX_CHANNELS; ch++) chan[ch] = new(ch, fll_enable);
    gain_stream = new(channels);
    clock_count = 0;
    glj_model_channel::clock_now = 0;
    reset();
  endfunction

  // One clock edge, before the transfers of that edge
  function void tick();
    clock_count++;
    glj_model_channel::clock_now = clock_count;
  endfunction

  function void reset();
    globals.delete();
    globals[REG_IRQ_ENABLE] = 0;
    globals[REG_INTERVAL_N] = RST_INTERVAL_N;
    globals[REG_DLL_KP] = RST_DLL_KP;
    globals[REG_DLL_KI] = RST_DLL_KI;
    globals[REG_FLL_KP_PULLIN] = RST_FLL_KP_PULLIN;
    globals[REG_FLL_KI_PULLIN] = RST_FLL_KI_PULLIN;
    globals[REG_FLL_KP_TRACK] = RST_FLL_KP_TRACK;
    globals[REG_FLL_KI_TRACK] = RST_FLL_KI_TRACK;
    globals[REG_DISC_GAIN] = RST_DISC_GAIN;
    globals[REG_LOCK_THRESHOLD] = RST_LOCK_THRESHOLD;
    globals[REG_LOCK_CFG] = RST_LOCK_CFG;
    globals[REG_FREQ_LOCK_THRESHOLD] = RST_FREQ_LOCK_THRESHOLD;
    globals[REG_AGC_ENABLE] = 0;
    globals[REG_AGC_SETPOINT] = RST_AGC_SETPOINT;
    globals[REG_AGC_CFG] = RST_AGC_CFG;
    globals[REG_AGC_GAINS] = RST_AGC_GAINS;
    globals[REG_AGC_SAT] = RST_AGC_SAT;
    globals[REG_AGC_LIMITS] = RST_AGC_LIMITS;
    globals[REG_ACQ_CFG] = RST_ACQ_CFG;
    globals[REG_ACQ_THRESHOLD] = RST_ACQ_THRESHOLD;
    globals[REG_ACQ_TIMEOUT] = RST_ACQ_TIMEOUT;
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      foreach (bank[ch][w]) bank[ch][w] = 0;
      bank[ch][CH_CODE/4] = RST_CH_CODE;
      chan[ch].reset();
    end
    gain_stream.reset();
  endfunction

  // ==========================================================================
  // Configuration views
  // ==========================================================================

  function loop_cfg_t loop_cfg();
    loop_cfg_t cfg;
    cfg.interval_n = globals[REG_INTERVAL_N] & MASK_BYTE;
    cfg.dll_kp = globals[REG_DLL_KP] & MASK_HALF;
    cfg.dll_ki = globals[REG_DLL_KI] & MASK_HALF;
    cfg.fll_kp_pullin = globals[REG_FLL_KP_PULLIN] & MASK_HALF;
    cfg.fll_ki_pullin = globals[REG_FLL_KI_PULLIN] & MASK_HALF;
    cfg.fll_kp_track = globals[REG_FLL_KP_TRACK] & MASK_HALF;
    cfg.fll_ki_track = globals[REG_FLL_KI_TRACK] & MASK_HALF;
    cfg.disc_gain = globals[REG_DISC_GAIN] & MASK_HALF;
    cfg.lock_threshold = globals[REG_LOCK_THRESHOLD] & MASK_HALF;
    cfg.lock_max = globals[REG_LOCK_CFG] & MASK_BYTE;
    cfg.lock_track = (globals[REG_LOCK_CFG] >> 8) & MASK_BYTE;
    cfg.pullin_limit = globals[REG_LOCK_CFG] >> 16;
    cfg.freq_lock_threshold = globals[REG_FREQ_LOCK_THRESHOLD];
    return cfg;
  endfunction

  function agc_cfg_t agc_cfg();
    agc_cfg_t cfg;
    cfg.setpoint = sign_extend16(globals[REG_AGC_SETPOINT]);
    cfg.block_log2 = globals[REG_AGC_CFG] & MASK_NIBBLE;
    cfg.kp = globals[REG_AGC_GAINS] & MASK_HALF;
    cfg.ki = globals[REG_AGC_GAINS] >> 16;
    cfg.sat_limit = globals[REG_AGC_SAT] & MASK_HALF;
    cfg.attack_step = sign_extend16(globals[REG_AGC_SAT] >> 16);
    cfg.gain_min = sign_extend16(globals[REG_AGC_LIMITS]);
    cfg.gain_max = sign_extend16(globals[REG_AGC_LIMITS] >> 16);
    return cfg;
  endfunction

  function acq_cfg_t acq_cfg();
    acq_cfg_t cfg;
    cfg.retries = globals[REG_ACQ_CFG] & MASK_RETRIES;
    cfg.auto_reacquire = globals[REG_ACQ_CFG][ACQ_AUTO_BIT];
    cfg.threshold = globals[REG_ACQ_THRESHOLD] & MASK_HALF;
    cfg.setpoint = globals[REG_AGC_SETPOINT] & MASK_HALF;
    cfg.timeout = globals[REG_ACQ_TIMEOUT] & MASK_HALF;
    return cfg;
  endfunction

  function chan_cfg_t chan_cfg(int ch);
    chan_cfg_t cfg;
    cfg.poly_i = bank[ch][CH_POLY_I/4];
    cfg.poly_q = bank[ch][CH_POLY_Q/4];
    cfg.seed_i = bank[ch][CH_SEED_I/4];
    cfg.seed_q = bank[ch][CH_SEED_Q/4];
    cfg.degree = bank[ch][CH_CODE/4] & 32'h1F;
    cfg.spacing = (bank[ch][CH_CODE/4] >> 8) & 32'h3F;
    cfg.period = bank[ch][CH_PERIOD/4];
    cfg.nco_freq = int'(bank[ch][CH_NCO_FREQ/4]);
    cfg.start_index = bank[ch][CH_START_INDEX/4];
    cfg.start_chip = bank[ch][CH_START_CHIP/4];
    cfg.start_frac = bank[ch][CH_START_FRAC/4];
    return cfg;
  endfunction

  function bit config_valid(int ch);
    chan_cfg_t   cfg;
    int unsigned limit;
    int unsigned interval_n;
    cfg = chan_cfg(ch);
    interval_n = globals[REG_INTERVAL_N] & MASK_BYTE;
    if (cfg.degree < 2 || cfg.degree > 25) return 0;
    limit = 32'd1 << cfg.degree;
    if (cfg.period < 2 || cfg.period > 32'h01FF_FFFF) return 0;
    if (cfg.spacing < 2 || cfg.spacing > 32) return 0;
    if (cfg.seed_i == 0 || cfg.seed_q == 0) return 0;
    if (cfg.seed_i >= limit || cfg.seed_q >= limit) return 0;
    if (cfg.poly_i >= limit || cfg.poly_q >= limit) return 0;
    if (cfg.start_chip >= cfg.period) return 0;
    if (interval_n < 1 || interval_n > 150) return 0;
    return 1;
  endfunction

  function bit window_valid(int ch);
    int unsigned window;
    int unsigned period;
    window = bank[ch][CH_ACQ_WINDOW/4];
    period = bank[ch][CH_PERIOD/4];
    return window >= 1 && window <= WINDOW_MAX && window <= period;
  endfunction

  // A loss re-acquires with AUTO_REACQUIRE and a valid configuration and
  // window, and the new run loads the configuration as it stands then
  function void update_reacquire(int ch);
    chan[ch].reacquire = acq_en && globals[REG_ACQ_CFG][ACQ_AUTO_BIT] && config_valid(ch) &&
        window_valid(ch);
    chan[ch].acq_window = bank[ch][CH_ACQ_WINDOW/4];
    chan[ch].reacquire_loop = loop_cfg();
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================

  function bit global_rw(int unsigned offset, output int unsigned mask);
    case (offset)
      REG_IRQ_ENABLE: mask = MASK_IRQ;
      REG_ACQ_CFG: mask = MASK_ACQ_CFG;
      REG_ACQ_THRESHOLD, REG_ACQ_TIMEOUT: mask = MASK_HALF;
      REG_INTERVAL_N: mask = MASK_BYTE;
      REG_DLL_KP, REG_DLL_KI, REG_FLL_KP_PULLIN, REG_FLL_KI_PULLIN, REG_FLL_KP_TRACK,
      REG_FLL_KI_TRACK, REG_DISC_GAIN, REG_LOCK_THRESHOLD, REG_AGC_SETPOINT:
      mask = MASK_HALF;
      REG_AGC_CFG: mask = MASK_NIBBLE;
      REG_LOCK_CFG, REG_FREQ_LOCK_THRESHOLD, REG_AGC_GAINS, REG_AGC_SAT, REG_AGC_LIMITS: mask = '1;
      REG_AGC_ENABLE: mask = (num_channels >= 32) ? '1 : ((32'd1 << num_channels) - 1);
      default: begin
        mask = 0;
        return 0;
      end
    endcase
    return 1;
  endfunction

  function bit global_ro(int unsigned offset);
    return offset == REG_ID || offset == REG_VERSION || offset == REG_BUILD
        || offset == REG_IRQ_RAW || offset == REG_REC_DROPPED;
  endfunction

  function bit channel_decode(int unsigned addr, output int ch, output int unsigned offset);
    ch = 0;
    offset = 0;
    if (addr < BANK_BASE) return 0;
    ch = int'((addr - BANK_BASE) / BANK_STRIDE);
    offset = (addr - BANK_BASE) % BANK_STRIDE;
    return ch < num_channels && offset <= CH_ACQ_WINDOW;
  endfunction

  function int unsigned channel_mask(int unsigned offset);
    case (offset)
      CH_POLY_I, CH_POLY_Q, CH_SEED_I, CH_SEED_Q, CH_PERIOD, CH_START_CHIP: return MASK_LFSR;
      CH_CODE: return MASK_CODE;
      CH_NCO_FREQ, CH_START_INDEX: return '1;
      CH_START_FRAC: return MASK_FRAC;
      CH_ACQ_WINDOW: return MASK_WINDOW;
      default: return 0;
    endcase
  endfunction

  // ==========================================================================
  // APB
  // ==========================================================================

  // Applies a write and returns the expected PSLVERR
  function bit apb_write(int unsigned addr, int unsigned data, bit [3:0] strb);
    int ch;
    int unsigned offset;
    int unsigned mask;
    if (addr[1:0] != 0) return 1;
    if (strb != 4'hF) return 1;
    if (addr <= GLOBAL_LAST) begin
      if (addr == REG_IRQ_STATUS) begin
        clear_irq(data);
        return 0;
      end
      if (!global_rw(addr, mask)) return 1;
      if (addr == REG_AGC_ENABLE) agc_enable_write(data & mask);
      globals[addr] = data & mask;

      // A running channel keeps its own loop configuration. Only a later
      // re-acquisition checks and loads the new value.
      for (int channel = 0; channel < num_channels; channel++) begin
        if (chan[channel].state != ST_IDLE && chan[channel].state != ST_LOST) begin
          update_reacquire(channel);
        end
      end
      return 0;
    end
    if (!channel_decode(addr, ch, offset)) return 1;
    if (offset == CH_COMMAND) return command(ch, data);
    mask = channel_mask(offset);
    if (mask == 0) return 1;
    if (!(chan[ch].state == ST_IDLE || chan[ch].state == ST_LOST)) return 1;
    bank[ch][offset/4] = data & mask;
    return 0;
  endfunction

  function apb_expect_t apb_read(int unsigned addr);
    apb_expect_t exp;
    int ch;
    int unsigned offset;
    int unsigned mask;
    exp.data = 0;
    exp.mask = '1;
    exp.error = 0;
    exp.error_care = 1;
    exp.alternatives = 0;

    // Unaligned reads are left open, as unmapped ones are
    if (addr[1:0] != 0) begin
      exp.mask = 0;
      exp.error_care = 0;
      return exp;
    end
    if (addr <= GLOBAL_LAST) begin
      case (addr)
        REG_ID: exp.data = ID_VALUE;
        REG_VERSION: exp.data = VERSION_VALUE;
        REG_BUILD: exp.data = (num_channels & 32'h3F) | (32'(acq_en) << 8) | (32'(fll_en) << 9);
        REG_IRQ_STATUS: begin
          exp.data = irq_predicted() & globals[REG_IRQ_ENABLE];
          exp.mask = IRQ_PREDICTED;
        end
        REG_IRQ_RAW: begin
          exp.data = irq_predicted();
          exp.mask = IRQ_PREDICTED;
        end
        REG_REC_DROPPED: exp.mask = 0;
        default: begin
          if (global_rw(addr, mask)) begin
            exp.data = globals[addr];
          end else begin
            exp.mask = 0;
            exp.error_care = 0;
          end
        end
      endcase
      return exp;
    end
    if (!channel_decode(addr, ch, offset)) begin
      exp.mask = 0;
      exp.error_care = 0;
      return exp;
    end
    case (offset)
      CH_COMMAND: exp.data = 0;
      CH_STATUS: begin
        exp.data = chan[ch].status_word();
        exp.mask = chan[ch].status_mask();
        foreach (chan[ch].status_steps[k]) begin
          exp.alt_data[exp.alternatives] = chan[ch].status_steps[k].word;
          exp.alt_mask[exp.alternatives] = chan[ch].status_steps[k].mask;
          exp.alternatives++;
        end
      end
      CH_SAMPLE_INDEX: exp.data = chan[ch].next_index;
      CH_AGC_GAIN, CH_AGC_COUNTS: exp.mask = 0;
      default: exp.data = bank[ch][offset/4];
    endcase
    return exp;
  endfunction

  // Response to an access whose setup the block did not see, because it
  // fell in a reset that the master did not take part in. The access has no
  // effect.
  function apb_expect_t apb_unseen();
    apb_expect_t exp;
    exp.data = 0;
    exp.mask = '1;
    exp.error = 1;
    exp.error_care = 1;
    exp.alternatives = 0;
    return exp;
  endfunction

  function int unsigned status_word(int ch);
    return chan[ch].status_word();
  endfunction

  // ==========================================================================
  // Commands
  // ==========================================================================

  function bit command(int ch, int unsigned data);
    int unsigned bits;
    state_e state;
    // The whole value counts, so a command bit with any other bit set is refused
    bits  = data;
    state = chan[ch].state;
    if (!(bits == CMD_START_AT || bits == CMD_START_ACQ || bits == CMD_STOP)) return 1;
    case (bits)
      CMD_START_AT: begin
        if (!(state == ST_IDLE || state == ST_LOST)) return 1;
        if (!config_valid(ch)) return 1;
        chan[ch].start_at(chan_cfg(ch), loop_cfg());
        update_reacquire(ch);
      end
      CMD_START_ACQ: begin
        if (!acq_en) return 1;
        if (!(state == ST_IDLE || state == ST_LOST)) return 1;
        if (!config_valid(ch) || !window_valid(ch)) return 1;
        chan[ch].start_acq(chan_cfg(ch), loop_cfg(), bank[ch][CH_ACQ_WINDOW/4]);
        update_reacquire(ch);
      end
      default: begin
        if (state == ST_IDLE) return 1;
        chan[ch].stop();
      end
    endcase
    return 0;
  endfunction

  function void agc_enable_write(int unsigned value);
    int unsigned old_value;
    old_value = globals[REG_AGC_ENABLE];
    for (int ch = 0; ch < num_channels; ch++) begin
      if (value[ch] && !old_value[ch]) begin
        chan[ch].agc.enable(agc_cfg());
        gain_stream.enable(ch);
      end
      if (!value[ch] && old_value[ch]) chan[ch].agc.disable_loop();
    end
  endfunction

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  function int unsigned irq_predicted();
    int unsigned bits;
    bits = 0;
    for (int ch = 0; ch < num_channels; ch++) begin
      if (chan[ch].irq_start_refused) bits[IRQ_START_REFUSED] = 1;
      if (chan[ch].irq_lock_lost) bits[IRQ_LOCK_LOST] = 1;
    end
    return bits;
  endfunction

  function void clear_irq(int unsigned data);
    for (int ch = 0; ch < num_channels; ch++) begin
      if (data[IRQ_START_REFUSED]) chan[ch].irq_start_refused = 0;
      if (data[IRQ_LOCK_LOST]) chan[ch].irq_lock_lost = 0;
      if (data[IRQ_SATURATION]) chan[ch].agc.irq_saturation = 0;
    end
  endfunction

  // ==========================================================================
  // Samples
  // ==========================================================================

  function void sample (int ch, int i, int q);
    int blocks;
    blocks = chan[ch].agc.blocks.size();
    chan[ch].sample(i, q, agc_cfg());
    if (chan[ch].agc.blocks.size() > blocks) gain_stream.block_end(chan[ch].agc.blocks[blocks]);
  endfunction

  // One clock of the gain stream, with TREADY at the edge
  function void gain_clock(bit ready);
    int unsigned next_index[MAX_CHANNELS];
    for (int ch = 0; ch < MAX_CHANNELS; ch++) next_index[ch] = chan[ch].next_index;
    gain_stream.clock(ready, next_index);
  endfunction

  // ==========================================================================
  // Acquisition
  // ==========================================================================

  // Expected record for the design's acquisition record, or null when the
  // channel is not searching
  function glj_exp_record acq_record(int ch, int gen, acq_seen_t seen, output string problem);
    glj_exp_record rec;
    problem = "";
    if (chan[ch].state != ST_ACQUIRE || int'(chan[ch].gen) != gen) return null;
    rec = chan[ch].acq_expect(seen, acq_cfg(), problem);
    chan[ch].records.push_back(rec);
    return rec;
  endfunction

  function void acq_outcome(int ch, acq_seen_t seen);
    chan[ch].acq_outcome(seen, acq_cfg());
  endfunction

  function void gain_taken(int ch, int unsigned next_index);
    chan[ch].gain_word_taken(next_index);
  endfunction

  function int unsigned close_calls();
    int unsigned total;
    total = 0;
    for (int ch = 0; ch < num_channels; ch++) total += chan[ch].close_calls;
    return total;
  endfunction
endclass
