// ============================================================================
// glj_ctrl_tb_pkg.sv
// Register map, code arithmetic and records for tb_ctrl
// ============================================================================

package glj_ctrl_tb_pkg;

  // ==========================================================================
  // Register map as written in the specification
  // ==========================================================================

  typedef enum int {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_W1C,
    ACCESS_WO
  } access_e;

  typedef struct {
    string           name;
    int              offset;
    access_e access;
    int unsigned     reset;
    int unsigned     mask;
  } reg_info_t;

  localparam int CH_BASE = 'h800;
  localparam int CH_STRIDE = 'h40;

  localparam int CH_COMMAND = 'h00;
  localparam int CH_STATUS = 'h04;
  localparam int CH_POLY_I = 'h08;
  localparam int CH_POLY_Q = 'h0C;
  localparam int CH_SEED_I = 'h10;
  localparam int CH_SEED_Q = 'h14;
  localparam int CH_CODE = 'h18;
  localparam int CH_PERIOD = 'h1C;
  localparam int CH_NCO_FREQ = 'h20;
  localparam int CH_START_INDEX = 'h24;
  localparam int CH_START_CHIP = 'h28;
  localparam int CH_START_FRAC = 'h2C;
  localparam int CH_SAMPLE_INDEX = 'h30;
  localparam int CH_AGC_GAIN = 'h34;
  localparam int CH_AGC_COUNTS = 'h38;
  localparam int CH_ACQ_WINDOW = 'h3C;

  localparam int IRQ_STATUS = 'h010;
  localparam int IRQ_ENABLE = 'h014;
  localparam int IRQ_RAW = 'h018;
  localparam int REC_DROPPED = 'h01C;
  localparam int INTERVAL_N = 'h020;
  localparam int LOCK_CFG = 'h044;
  localparam int AGC_ENABLE = 'h050;
  localparam int AGC_SETPOINT = 'h054;
  localparam int ACQ_CFG = 'h070;
  localparam int ACQ_THRESHOLD = 'h074;
  localparam int ACQ_TIMEOUT = 'h078;

  localparam int CMD_START_AT = 1;
  localparam int CMD_START_ACQ = 2;
  localparam int CMD_STOP = 4;

  localparam int ST_IDLE = 0;
  localparam int ST_STARTING = 1;
  localparam int ST_ACQUIRE = 2;
  localparam int ST_PULLIN = 3;
  localparam int ST_TRACK = 4;
  localparam int ST_LOST = 5;

  localparam int EV_STARTED = 1;
  localparam int EV_REFUSED = 2;
  localparam int EV_TRACK = 3;
  localparam int EV_LOST = 4;
  localparam int EV_STOPPED = 5;

  localparam int IRQ_BIT_REFUSED = 0;
  localparam int IRQ_BIT_LOST = 1;
  localparam int IRQ_BIT_DROPPED = 2;
  localparam int IRQ_BIT_LATE = 3;
  localparam int IRQ_BIT_SAT = 4;
  localparam int IRQ_BIT_ACQ_DONE = 5;
  localparam int IRQ_BIT_ACQ_FAILED = 6;
  localparam int IRQ_BIT_ABORTED = 7;

  // Acquisition constants of the specification
  localparam int ACQ_CAPTURE = 8192;
  localparam int ACQ_BATCH = 8704;
  localparam int ACQ_MARGIN = 512;

  function automatic void global_regs(ref reg_info_t regs[$], input int num_channels,
                                      input bit acq_en, input bit fll_en);
    int unsigned build;
    build = num_channels | (int'(acq_en) << 8) | (int'(fll_en) << 9);
    regs.delete();
    regs.push_back('{"ID", 'h000, ACCESS_RO, 32'h474C4A50, 32'hFFFFFFFF});
    regs.push_back('{"VERSION", 'h004, ACCESS_RO, 32'h00010000, 32'hFFFFFFFF});
    regs.push_back('{"BUILD", 'h008, ACCESS_RO, build, 32'h0000033F});
    regs.push_back('{"IRQ_STATUS", 'h010, ACCESS_W1C, 0, 32'h000000FF});
    regs.push_back('{"IRQ_ENABLE", 'h014, ACCESS_RW, 0, 32'h000000FF});
    regs.push_back('{"IRQ_RAW", 'h018, ACCESS_RO, 0, 32'h000000FF});
    regs.push_back('{"REC_DROPPED", 'h01C, ACCESS_RO, 0, 32'hFFFFFFFF});
    regs.push_back('{"INTERVAL_N", 'h020, ACCESS_RW, 150, 32'h000000FF});
    regs.push_back('{"DLL_KP", 'h024, ACCESS_RW, 2048, 32'h0000FFFF});
    regs.push_back('{"DLL_KI", 'h028, ACCESS_RW, 32768, 32'h0000FFFF});
    regs.push_back('{"FLL_KP_PULLIN", 'h02C, ACCESS_RW, 4096, 32'h0000FFFF});
    regs.push_back('{"FLL_KI_PULLIN", 'h030, ACCESS_RW, 4096, 32'h0000FFFF});
    regs.push_back('{"FLL_KP_TRACK", 'h034, ACCESS_RW, 32768, 32'h0000FFFF});
    regs.push_back('{"FLL_KI_TRACK", 'h038, ACCESS_RW, 4096, 32'h0000FFFF});
    regs.push_back('{"DISC_GAIN", 'h03C, ACCESS_RW, 4386, 32'h0000FFFF});
    regs.push_back('{"LOCK_THRESHOLD", 'h040, ACCESS_RW, 100, 32'h0000FFFF});
    regs.push_back('{"LOCK_CFG", 'h044, ACCESS_RW, 32'h04002040, 32'hFFFFFFFF});
    regs.push_back('{"FREQ_LOCK_THRESHOLD", 'h048, ACCESS_RW, 32'h00010000, 32'hFFFFFFFF});
    regs.push_back('{"AGC_ENABLE", 'h050, ACCESS_RW, 0,
                   (num_channels == 32) ? 32'hFFFFFFFF : ((32'd1 << num_channels) - 1)});
    regs.push_back('{"AGC_SETPOINT", 'h054, ACCESS_RW, 4818, 32'h0000FFFF});
    regs.push_back('{"AGC_CFG", 'h058, ACCESS_RW, 32'h00000008, 32'h0000000F});
    regs.push_back('{"AGC_GAINS", 'h05C, ACCESS_RW, 32'h00000060, 32'hFFFFFFFF});
    regs.push_back('{"AGC_SAT", 'h060, ACCESS_RW, 32'h00C00010, 32'hFFFFFFFF});
    regs.push_back('{"AGC_LIMITS", 'h064, ACCESS_RW, 32'h7FFF8000, 32'hFFFFFFFF});
    regs.push_back('{"ACQ_CFG", 'h070, ACCESS_RW, 32'h00000002, 32'h0000010F});
    regs.push_back('{"ACQ_THRESHOLD", 'h074, ACCESS_RW, 32'h00002940, 32'h0000FFFF});
    regs.push_back('{"ACQ_TIMEOUT", 'h078, ACCESS_RW, 32'h0000FFFF, 32'h0000FFFF});
  endfunction

  function automatic void channel_regs(ref reg_info_t regs[$]);
    regs.delete();
    regs.push_back('{"CH_COMMAND", CH_COMMAND, ACCESS_WO, 0, 32'h00000000});
    regs.push_back('{"CH_STATUS", CH_STATUS, ACCESS_RO, 0, 32'h0000FFF7});
    regs.push_back('{"CH_POLY_I", CH_POLY_I, ACCESS_RW, 0, 32'h01FFFFFF});
    regs.push_back('{"CH_POLY_Q", CH_POLY_Q, ACCESS_RW, 0, 32'h01FFFFFF});
    regs.push_back('{"CH_SEED_I", CH_SEED_I, ACCESS_RW, 0, 32'h01FFFFFF});
    regs.push_back('{"CH_SEED_Q", CH_SEED_Q, ACCESS_RW, 0, 32'h01FFFFFF});
    regs.push_back('{"CH_CODE", CH_CODE, ACCESS_RW, 32'h00000800, 32'h00003F1F});
    regs.push_back('{"CH_PERIOD", CH_PERIOD, ACCESS_RW, 0, 32'h01FFFFFF});
    regs.push_back('{"CH_NCO_FREQ", CH_NCO_FREQ, ACCESS_RW, 0, 32'hFFFFFFFF});
    regs.push_back('{"CH_START_INDEX", CH_START_INDEX, ACCESS_RW, 0, 32'hFFFFFFFF});
    regs.push_back('{"CH_START_CHIP", CH_START_CHIP, ACCESS_RW, 0, 32'h01FFFFFF});
    regs.push_back('{"CH_START_FRAC", CH_START_FRAC, ACCESS_RW, 0, 32'h0000FFFF});
    regs.push_back('{"CH_SAMPLE_INDEX", CH_SAMPLE_INDEX, ACCESS_RO, 0, 32'hFFFFFFFF});
    regs.push_back('{"CH_AGC_GAIN", CH_AGC_GAIN, ACCESS_RO, 0, 32'h0001FFFF});
    regs.push_back('{"CH_AGC_COUNTS", CH_AGC_COUNTS, ACCESS_RO, 0, 32'hFFFFFFFF});
    regs.push_back('{"CH_ACQ_WINDOW", CH_ACQ_WINDOW, ACCESS_RW, 0, 32'h00001FFF});
  endfunction

  // ==========================================================================
  // Code arithmetic over GF(2)
  // ==========================================================================

  // a * b mod (x^d + poly), both below degree d
  function automatic longint unsigned mul_mod(longint unsigned a, longint unsigned b, int degree,
                                              longint unsigned poly);
    longint unsigned product;
    longint unsigned mask;
    mask = (64'd1 << degree) - 1;
    product = 0;
    for (int bit_index = degree - 1; bit_index >= 0; bit_index--) begin
      product = product << 1;
      if (product[degree]) begin
        product = (product & mask) ^ poly;
      end
      if (b[bit_index]) begin
        product = product ^ a;
      end
    end
    return product;
  endfunction

  // seed * x^k mod g, the LFSR state of chip k
  function automatic longint unsigned chip_state(longint unsigned seed, longint unsigned poly,
                                                 int degree, longint unsigned k);
    longint unsigned power;
    longint unsigned base;
    power = 1;
    base  = 2;
    while (k != 0) begin
      if (k[0]) begin
        power = mul_mod(power, base, degree, poly);
      end
      base = mul_mod(base, base, degree, poly);
      k    = k >> 1;
    end
    return mul_mod(seed, power, degree, poly);
  endfunction

  // ==========================================================================
  // Acquisition arithmetic
  // ==========================================================================

  // Handoff distance L_H(W) in samples
  function automatic longint unsigned handoff_distance(int window);
    return ACQ_CAPTURE + ((2 * window + 255) / 256) * ACQ_BATCH + ACQ_MARGIN;
  endfunction

  // Capture shift implied by the AGC setpoint: floor(log2(sigma)) - 1, with
  // sigma^2 = P_B / 2 and P_B = 10^(setpoint / 640)
  function automatic int capture_shift(int setpoint);
    real sigma_log2;
    int  shift;
    sigma_log2 = (real'(setpoint) / 640.0 / $log10(2.0) - 1.0) / 2.0;
    shift = int'($floor(sigma_log2)) - 1;
    if (shift < 0) begin
      shift = 0;
    end
    if (shift > 15) begin
      shift = 15;
    end
    return shift;
  endfunction

  typedef struct {
    int unsigned     ch;
    int unsigned     gen;
    bit              detected;
    bit              aborted;
    bit              gain_change;
    int unsigned     attempt;
    longint unsigned noise_sum;
    int unsigned     s0;
    int unsigned     h0;
    int unsigned     cells;
    int unsigned     position[4];
    int unsigned     energy[4];
  } acq_outcome_t;

  // ==========================================================================
  // Record words from the specification tables
  // ==========================================================================

  typedef logic [127:0] word_t;

  typedef struct {
    int    ch;
    int    words;
    word_t word[3];
  } record_t;

  function automatic record_t event_record(int ch, int gen, int code, int unsigned index,
                                           int seg_unit, bit run_clamp = 1'b0);
    record_t record;
    record.ch               = ch;
    record.words            = 1;
    record.word[0]          = '0;
    record.word[1]          = '0;
    record.word[2]          = '0;
    record.word[0][127:124] = 4'd2;
    record.word[0][123:119] = 5'(ch);
    record.word[0][118:115] = 4'(gen);
    record.word[0][111:108] = 4'(code);
    record.word[0][96]      = run_clamp;
    record.word[0][95:64]   = index;
    record.word[0][63:48]   = 16'(seg_unit);
    return record;
  endfunction

  typedef struct {
    int              ch;
    int              gen;
    int              interval;
    int              segments;
    int unsigned     ref_index;
    longint          freq;
    longint unsigned code_phase;
    int              prompt_mag;
    bit              sat;
    bit              code_lock;
    bit              freq_lock;
  } interval_t;

  function automatic record_t acq_record(acq_outcome_t outcome);
    record_t record;
    record.ch               = outcome.ch;
    record.words            = 3;
    record.word[0]          = '0;
    record.word[1]          = '0;
    record.word[2]          = '0;
    record.word[0][127:124] = 4'd3;
    record.word[0][123:119] = 5'(outcome.ch);
    record.word[0][118:115] = 4'(outcome.gen);
    record.word[0][114]     = outcome.detected;
    record.word[0][113]     = outcome.aborted;
    record.word[0][112]     = outcome.gain_change;
    record.word[0][111:108] = 4'(outcome.attempt);
    record.word[0][107:64]  = 44'(outcome.noise_sum);
    record.word[0][63:32]   = outcome.s0;
    record.word[0][25:0]    = 26'(outcome.h0);
    record.word[1][127:96]  = outcome.energy[0];
    record.word[1][95:64]   = outcome.energy[1];
    record.word[1][63:32]   = outcome.energy[2];
    record.word[1][31:0]    = outcome.energy[3];
    record.word[2][127:112] = 16'(outcome.cells);
    record.word[2][107:81]  = 27'(outcome.position[0]);
    record.word[2][80:54]   = 27'(outcome.position[1]);
    record.word[2][53:27]   = 27'(outcome.position[2]);
    record.word[2][26:0]    = 27'(outcome.position[3]);
    return record;
  endfunction

  function automatic record_t track_record(interval_t result);
    record_t record;
    record.ch               = result.ch;
    record.words            = 2;
    record.word[0]          = '0;
    record.word[1]          = '0;
    record.word[2]          = '0;
    record.word[0][127:124] = 4'd1;
    record.word[0][123:119] = 5'(result.ch);
    record.word[0][118:115] = 4'(result.gen);
    record.word[0][111:96]  = 16'(result.interval);
    record.word[0][95:88]   = 8'(result.segments);
    record.word[0][82]      = result.sat;
    record.word[0][81]      = result.code_lock;
    record.word[0][80]      = result.freq_lock;
    record.word[0][79:64]   = 16'(result.prompt_mag);
    record.word[0][63:32]   = result.ref_index;
    record.word[1][127:88]  = 40'(result.freq);
    record.word[1][87:47]   = 41'(result.code_phase);
    return record;
  endfunction

endpackage
