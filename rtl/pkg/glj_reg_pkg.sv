// ============================================================================
// glj_reg_pkg.sv
// APB register map, fields and codes
// ============================================================================

package glj_reg_pkg;

  // The map also serves the testbenches, so not every constant is used by
  // the RTL.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Bus
  // ==========================================================================

  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = 4;
  localparam int APB_PROT_W = 3;

  localparam logic [APB_STRB_W-1:0] APB_STRB_FULL = '1;

  // Word addresses, channel bank selected by the top address bit
  localparam int REG_WORD_LSB = 2;
  localparam int CH_BANK_SEL_BIT = 11;
  localparam int CH_BANK_CH_LSB = 6;
  localparam int CH_BANK_OFFSET_W = 6;

  // ==========================================================================
  // Global registers
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_RAW = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_REC_DROPPED = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_INTERVAL_N = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_DLL_KP = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_DLL_KI = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_FLL_KP_PULLIN = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_FLL_KI_PULLIN = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_FLL_KP_TRACK = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_FLL_KI_TRACK = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_DISC_GAIN = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK_THRESHOLD = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK_CFG = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_FREQ_LOCK_THRESHOLD = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_ENABLE = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_SETPOINT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_CFG = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_GAINS = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_SAT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_LIMITS = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_CFG = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_THRESHOLD = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_TIMEOUT = 12'h078;

  // ==========================================================================
  // Channel bank, offsets within the bank
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_CH_BASE = 12'h800;
  localparam int REG_CH_STRIDE = 'h40;

  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_COMMAND = 6'h00;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_STATUS = 6'h04;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_POLY_I = 6'h08;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_POLY_Q = 6'h0C;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_SEED_I = 6'h10;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_SEED_Q = 6'h14;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_CODE = 6'h18;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_PERIOD = 6'h1C;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_NCO_FREQ = 6'h20;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_START_INDEX = 6'h24;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_START_CHIP = 6'h28;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_START_FRAC = 6'h2C;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_SAMPLE_INDEX = 6'h30;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_AGC_GAIN = 6'h34;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_AGC_COUNTS = 6'h38;
  localparam logic [CH_BANK_OFFSET_W-1:0] REG_CH_ACQ_WINDOW = 6'h3C;

  // ==========================================================================
  // Constant and reset values
  // ==========================================================================

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h474C_4A50;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [APB_DATA_W-1:0] INTERVAL_N_RESET = 32'd150;
  localparam logic [APB_DATA_W-1:0] DLL_KP_RESET = 32'd2048;
  localparam logic [APB_DATA_W-1:0] DLL_KI_RESET = 32'd32768;
  localparam logic [APB_DATA_W-1:0] FLL_KP_PULLIN_RESET = 32'd4096;
  localparam logic [APB_DATA_W-1:0] FLL_KI_PULLIN_RESET = 32'd4096;
  localparam logic [APB_DATA_W-1:0] FLL_KP_TRACK_RESET = 32'd32768;
  localparam logic [APB_DATA_W-1:0] FLL_KI_TRACK_RESET = 32'd4096;
  localparam logic [APB_DATA_W-1:0] DISC_GAIN_RESET = 32'd4386;
  localparam logic [APB_DATA_W-1:0] LOCK_THRESHOLD_RESET = 32'd100;
  localparam logic [APB_DATA_W-1:0] LOCK_CFG_RESET = 32'h0400_2040;
  localparam logic [APB_DATA_W-1:0] FREQ_LOCK_THRESHOLD_RESET = 32'h0001_0000;
  localparam logic [APB_DATA_W-1:0] AGC_ENABLE_RESET = 32'h0000_0000;
  localparam logic [APB_DATA_W-1:0] AGC_SETPOINT_RESET = 32'd4818;
  localparam logic [APB_DATA_W-1:0] AGC_CFG_RESET = 32'h0000_0008;
  localparam logic [APB_DATA_W-1:0] AGC_GAINS_RESET = 32'h0000_0060;
  localparam logic [APB_DATA_W-1:0] AGC_SAT_RESET = 32'h00C0_0010;
  localparam logic [APB_DATA_W-1:0] AGC_LIMITS_RESET = 32'h7FFF_8000;
  localparam logic [APB_DATA_W-1:0] ACQ_CFG_RESET = 32'h0000_0002;
  localparam logic [APB_DATA_W-1:0] ACQ_THRESHOLD_RESET = 32'h0000_2940;
  localparam logic [APB_DATA_W-1:0] ACQ_TIMEOUT_RESET = 32'h0000_FFFF;
  localparam logic [APB_DATA_W-1:0] CH_CODE_RESET = 32'h0000_0800;

  // ==========================================================================
  // Fields
  // ==========================================================================

  localparam int BUILD_NUM_CHANNELS_LSB = 0;
  localparam int BUILD_NUM_CHANNELS_W = 6;
  localparam int BUILD_ACQ_EN_LSB = 8;
  localparam int BUILD_FLL_EN_LSB = 9;

  localparam int INTERVAL_N_VALUE_LSB = 0;
  localparam int INTERVAL_N_VALUE_W = 8;
  localparam int INTERVAL_N_MIN = 1;
  localparam int INTERVAL_N_MAX = 150;

  // DLL_KP, DLL_KI, FLL gains, DISC_GAIN and LOCK_THRESHOLD
  localparam int GAIN_VALUE_LSB = 0;
  localparam int GAIN_VALUE_W = 16;

  localparam int LOCK_CFG_LOCK_MAX_LSB = 0;
  localparam int LOCK_CFG_LOCK_MAX_W = 8;
  localparam int LOCK_CFG_LOCK_TRACK_LSB = 8;
  localparam int LOCK_CFG_LOCK_TRACK_W = 8;
  localparam int LOCK_CFG_PULLIN_LIMIT_LSB = 16;
  localparam int LOCK_CFG_PULLIN_LIMIT_W = 16;

  localparam int AGC_SETPOINT_VALUE_LSB = 0;
  localparam int AGC_SETPOINT_VALUE_W = 16;
  localparam int AGC_CFG_BLOCK_LOG2_LSB = 0;
  localparam int AGC_CFG_BLOCK_LOG2_W = 4;
  localparam int AGC_GAINS_KP_LSB = 0;
  localparam int AGC_GAINS_KP_W = 16;
  localparam int AGC_GAINS_KI_LSB = 16;
  localparam int AGC_GAINS_KI_W = 16;
  localparam int AGC_SAT_LIMIT_LSB = 0;
  localparam int AGC_SAT_LIMIT_W = 16;
  localparam int AGC_SAT_ATTACK_STEP_LSB = 16;
  localparam int AGC_SAT_ATTACK_STEP_W = 16;
  localparam int AGC_LIMITS_GAIN_MIN_LSB = 0;
  localparam int AGC_LIMITS_GAIN_MIN_W = 16;
  localparam int AGC_LIMITS_GAIN_MAX_LSB = 16;
  localparam int AGC_LIMITS_GAIN_MAX_W = 16;

  localparam int ACQ_CFG_RETRIES_LSB = 0;
  localparam int ACQ_CFG_RETRIES_W = 4;
  localparam int ACQ_CFG_AUTO_REACQUIRE_BIT = 8;
  localparam int ACQ_THRESHOLD_VALUE_W = 16;
  localparam int ACQ_TIMEOUT_VALUE_W = 16;

  localparam int CH_COMMAND_START_AT_BIT = 0;
  localparam int CH_COMMAND_START_ACQ_BIT = 1;
  localparam int CH_COMMAND_STOP_BIT = 2;
  localparam int CH_COMMAND_W = 3;

  localparam int CH_STATUS_STATE_LSB = 0;
  localparam int CH_STATUS_STATE_W = 3;
  localparam int CH_STATUS_GENERATION_LSB = 4;
  localparam int CH_STATUS_GENERATION_W = 4;
  localparam int CH_STATUS_LOCK_COUNT_LSB = 8;
  localparam int CH_STATUS_LOCK_COUNT_W = 8;

  // CH_POLY_*, CH_SEED_*, CH_PERIOD and CH_START_CHIP
  localparam int CH_CODE_WORD_W = 25;

  localparam int CH_CODE_DEGREE_LSB = 0;
  localparam int CH_CODE_DEGREE_W = 5;
  localparam int CH_CODE_SPACING_LSB = 8;
  localparam int CH_CODE_SPACING_W = 6;

  localparam int CH_PERIOD_MIN = 2;
  localparam int CH_START_FRAC_W = 16;

  localparam int CH_AGC_GAIN_VALUE_LSB = 0;
  localparam int CH_AGC_GAIN_VALUE_W = 16;
  localparam int CH_AGC_GAIN_J_SAT_BIT = 16;
  localparam int CH_AGC_COUNTS_LATE_LSB = 0;
  localparam int CH_AGC_COUNTS_LATE_W = 16;
  localparam int CH_AGC_COUNTS_REPLACED_LSB = 16;
  localparam int CH_AGC_COUNTS_REPLACED_W = 16;

  localparam int CH_ACQ_WINDOW_W = 13;
  localparam int CH_ACQ_WINDOW_MIN = 1;
  localparam int CH_ACQ_WINDOW_MAX = 4096;

  // ==========================================================================
  // Channel states
  // ==========================================================================

  typedef enum logic [CH_STATUS_STATE_W-1:0] {
    STATE_IDLE     = 3'd0,
    STATE_STARTING = 3'd1,
    STATE_ACQUIRE  = 3'd2,
    STATE_PULLIN   = 3'd3,
    STATE_TRACK    = 3'd4,
    STATE_LOST     = 3'd5
  } glj_state_e;

  // ==========================================================================
  // Interrupt causes
  // ==========================================================================

  localparam int IRQ_START_REFUSED_BIT = 0;
  localparam int IRQ_LOCK_LOST_BIT = 1;
  localparam int IRQ_REC_DROPPED_BIT = 2;
  localparam int IRQ_GAIN_LATE_BIT = 3;
  localparam int IRQ_SATURATION_BIT = 4;
  localparam int IRQ_ACQ_DONE_BIT = 5;
  localparam int IRQ_ACQ_FAILED_BIT = 6;
  localparam int IRQ_CAPTURE_ABORTED_BIT = 7;
  localparam int IRQ_W = 8;

  /* verilator lint_on UNUSEDPARAM */

endpackage
