// Register map of the controller.
package vgv_regs_pkg;
  import vgv_pkg::*;

  // The map keeps every offset and field for software, so the RTL leaves
  // some of them and some address bits unused.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  typedef logic [11:0] reg_addr_t;
  typedef logic [31:0] word_t;

  localparam int unsigned BLOCK_WORDS = 64;
  localparam int unsigned WORD_IDX_W = 6;
  typedef word_t [BLOCK_WORDS-1:0] block_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;

  typedef struct packed {
    int unsigned lsb;
    int unsigned width;
  } field_t;

  typedef enum logic [2:0] {
    ACC_NONE = 3'd0,  // unmapped
    ACC_RW   = 3'd1,
    ACC_SH   = 3'd2,  // shadowed per rail
    ACC_BK   = 3'd3,  // coefficient bank
    ACC_RO   = 3'd4,
    ACC_W1C  = 3'd5,
    ACC_W1   = 3'd6
  } access_e;

  // Error causes, in priority order
  typedef enum logic [2:0] {
    ERR_NONE        = 3'd0,
    ERR_UNMAPPED    = 3'd1,
    ERR_READ_ONLY   = 3'd2,
    ERR_PENDING     = 3'd3,
    ERR_ACTIVE_BANK = 3'd4,
    ERR_RAIL_ON     = 3'd5,
    ERR_RANGE       = 3'd6
  } err_cause_e;

  localparam word_t ID_VALUE = 32'h5647_0001;

  // BLOCK BASES
  localparam reg_addr_t GLB_BASE = 12'h000;
  localparam reg_addr_t RAIL_BASE = 12'h400;
  localparam reg_addr_t RAIL_STRIDE = 12'h100;
  localparam reg_addr_t PHASE_BASE = 12'h800;
  localparam reg_addr_t PHASE_STRIDE = 12'h010;

  // GLOBAL REGISTERS
  localparam reg_addr_t GLB_ID = 12'h000;
  localparam reg_addr_t GLB_BUILD = 12'h004;
  localparam reg_addr_t GLB_CMD = 12'h008;
  localparam reg_addr_t GLB_EVENT = 12'h00C;
  localparam reg_addr_t GLB_STAGE_SEEN = 12'h010;
  localparam reg_addr_t GLB_STAGE_FAULT = 12'h014;
  localparam reg_addr_t GLB_ERR_INFO = 12'h018;
  localparam reg_addr_t GLB_LOG_COUNT = 12'h020;
  localparam reg_addr_t GLB_LOG_LO = 12'h024;
  localparam reg_addr_t GLB_LOG_HI = 12'h028;
  localparam reg_addr_t GLB_AFE_STAT = 12'h02C;
  localparam reg_addr_t GLB_AFE_LATE = 12'h034;
  localparam reg_addr_t GLB_AFE_VT = 12'h040;
  localparam reg_addr_t GLB_AFE_VIN = 12'h044;
  localparam reg_addr_t GLB_AFE_TEMP = 12'h048;
  localparam reg_addr_t GLB_BAL_CTRL = 12'h04C;
  localparam reg_addr_t GLB_BAL_TEMP = 12'h050;
  localparam reg_addr_t GLB_PROT_OTP = 12'h054;
  localparam reg_addr_t GLB_PROT_UVLO = 12'h058;
  localparam reg_addr_t GLB_TLM_CFG = 12'h05C;
  localparam reg_addr_t GLB_I2C_CFG = 12'h060;
  localparam reg_addr_t GLB_I2C_STAT = 12'h064;
  localparam reg_addr_t GLB_FVID_CFG = 12'h068;
  localparam reg_addr_t GLB_FVID_STAT = 12'h06C;

  // RAIL REGISTERS, OFFSET IN THE RAIL BLOCK
  localparam reg_addr_t RAIL_CTRL = 12'h000;
  localparam reg_addr_t RAIL_CMD = 12'h004;
  localparam reg_addr_t RAIL_TARGET = 12'h008;
  localparam reg_addr_t RAIL_STATUS = 12'h00C;
  localparam reg_addr_t RAIL_DAC = 12'h010;
  localparam reg_addr_t RAIL_PWM_PERIOD = 12'h020;
  localparam reg_addr_t RAIL_PWM_MIN = 12'h024;
  localparam reg_addr_t RAIL_PWM_DEAD = 12'h028;
  localparam reg_addr_t RAIL_REF_TARGET = 12'h02C;
  localparam reg_addr_t RAIL_REF_LL = 12'h030;
  localparam reg_addr_t RAIL_REF_SEQ = 12'h034;
  localparam reg_addr_t RAIL_AFE = 12'h038;
  localparam reg_addr_t RAIL_COMP_INT = 12'h03C;
  localparam reg_addr_t RAIL_PHM_CTRL = 12'h040;
  localparam reg_addr_t RAIL_PHM_LEVEL = 12'h044;
  localparam reg_addr_t RAIL_PHM_LIGHT = 12'h048;
  localparam reg_addr_t RAIL_PHM_LIGHT_LEVEL = 12'h04C;
  localparam reg_addr_t RAIL_ATR_CTRL = 12'h050;
  localparam reg_addr_t RAIL_ATR_LEVEL = 12'h054;
  localparam reg_addr_t RAIL_ATR_TIME = 12'h058;
  localparam reg_addr_t RAIL_PROT_VOLT = 12'h05C;
  localparam reg_addr_t RAIL_PROT_OCP = 12'h060;
  localparam reg_addr_t RAIL_PROT_TOCP = 12'h064;
  localparam reg_addr_t RAIL_PROT_RESP = 12'h068;
  localparam reg_addr_t RAIL_PROT_PGOOD = 12'h06C;
  localparam reg_addr_t RAIL_BANK0_KI = 12'h080;
  localparam reg_addr_t RAIL_BANK0_B0 = 12'h084;
  localparam reg_addr_t RAIL_BANK0_B1 = 12'h088;
  localparam reg_addr_t RAIL_BANK0_A1 = 12'h08C;
  localparam reg_addr_t RAIL_BANK0_A2 = 12'h090;
  localparam reg_addr_t RAIL_BANK1_KI = 12'h0A0;
  localparam reg_addr_t RAIL_BANK1_B0 = 12'h0A4;
  localparam reg_addr_t RAIL_BANK1_B1 = 12'h0A8;
  localparam reg_addr_t RAIL_BANK1_A1 = 12'h0AC;
  localparam reg_addr_t RAIL_BANK1_A2 = 12'h0B0;
  localparam reg_addr_t RAIL_COMP_STAT = 12'h0C0;
  localparam reg_addr_t RAIL_PHM_STAT = 12'h0C4;
  localparam reg_addr_t RAIL_ATR_STAT = 12'h0C8;
  localparam reg_addr_t RAIL_PROT_STAT = 12'h0CC;
  localparam reg_addr_t RAIL_AFE_STAT = 12'h0D0;
  localparam reg_addr_t RAIL_TLM_VI = 12'h0D4;
  localparam reg_addr_t RAIL_TLM_POUT = 12'h0D8;
  localparam reg_addr_t RAIL_TLM_VPEAK = 12'h0DC;
  localparam reg_addr_t RAIL_TLM_IPEAK = 12'h0E0;
  localparam reg_addr_t RAIL_TLM_ENERGY_LO = 12'h0E4;
  localparam reg_addr_t RAIL_TLM_ENERGY_HI = 12'h0E8;
  localparam reg_addr_t RAIL_TLM_PPEAK = 12'h0EC;
  localparam reg_addr_t RAIL_TLM_PVALLEY = 12'h0F0;

  localparam int unsigned BANK_COEFS = 5;  // ki, b0, b1, a1, a2
  localparam int unsigned BANK_STRIDE_WORDS = 8;

  // PHASE REGISTERS, OFFSET IN THE PHASE BLOCK
  localparam reg_addr_t PHASE_CTRL = 12'h000;
  localparam reg_addr_t PHASE_IADC = 12'h004;
  localparam reg_addr_t PHASE_BAL = 12'h008;

  // GLOBAL FIELDS
  localparam field_t GLB_ID_ID = '{lsb: 0, width: 32};
  localparam field_t GLB_BUILD_RAIL1_EN = '{lsb: 0, width: 1};
  localparam field_t GLB_BUILD_ATR_EN = '{lsb: 1, width: 1};
  localparam field_t GLB_BUILD_LIGHT_LOAD_EN = '{lsb: 2, width: 1};
  localparam field_t GLB_BUILD_I2C_EN = '{lsb: 3, width: 1};
  localparam field_t GLB_BUILD_PHASES = '{lsb: 8, width: 5};
  localparam field_t GLB_CMD_TLM_CLEAR = '{lsb: 0, width: 1};
  localparam field_t GLB_CMD_LOG_POP = '{lsb: 1, width: 1};
  localparam field_t GLB_EVENT_COMMIT_DONE = '{lsb: 0, width: 2};
  localparam field_t GLB_EVENT_SWAP_DONE = '{lsb: 2, width: 2};
  localparam field_t GLB_EVENT_SETTLED = '{lsb: 4, width: 2};
  localparam field_t GLB_EVENT_PGOOD_LOST = '{lsb: 6, width: 2};
  localparam field_t GLB_EVENT_LOG = '{lsb: 8, width: 1};
  localparam field_t GLB_EVENT_ACCESS_ERR = '{lsb: 9, width: 1};
  localparam field_t GLB_EVENT_PEC_ERR = '{lsb: 10, width: 1};
  localparam field_t GLB_EVENT_I2C_TIMEOUT = '{lsb: 11, width: 1};
  localparam field_t GLB_STAGE_SEEN_SEEN = '{lsb: 0, width: 16};
  localparam field_t GLB_STAGE_FAULT_PINS = '{lsb: 0, width: 16};
  localparam field_t GLB_ERR_INFO_ADDR = '{lsb: 0, width: 12};
  localparam field_t GLB_ERR_INFO_CAUSE = '{lsb: 16, width: 3};
  localparam field_t GLB_ERR_INFO_COUNT = '{lsb: 24, width: 8};
  localparam field_t GLB_LOG_COUNT_COUNT = '{lsb: 0, width: 5};
  localparam field_t GLB_LOG_COUNT_DROPPED = '{lsb: 16, width: 16};
  localparam field_t GLB_LOG_LO_ENTRY = '{lsb: 0, width: 32};
  localparam field_t GLB_LOG_HI_ENTRY = '{lsb: 0, width: 32};
  localparam field_t GLB_AFE_STAT_TAG_MISMATCH = '{lsb: 0, width: 16};
  localparam field_t GLB_AFE_STAT_REQ_DROP = '{lsb: 16, width: 16};
  localparam field_t GLB_AFE_LATE_LATE_COUNT = '{lsb: 0, width: 16};
  localparam field_t GLB_AFE_VT_VT_INTERVAL = '{lsb: 0, width: 16};
  localparam field_t GLB_AFE_VIN_VIN_GAIN = '{lsb: 0, width: 12};
  localparam field_t GLB_AFE_VIN_VIN_OFFSET = '{lsb: 16, width: 10};
  localparam field_t GLB_AFE_TEMP_TEMP_OFFSET = '{lsb: 0, width: 10};
  localparam field_t GLB_BAL_CTRL_ENABLE = '{lsb: 0, width: 1};
  localparam field_t GLB_BAL_CTRL_GAIN_SHIFT = '{lsb: 4, width: 4};
  localparam field_t GLB_BAL_CTRL_TRIM_LIMIT = '{lsb: 16, width: 12};
  localparam field_t GLB_BAL_TEMP_TEMP_KNEE = '{lsb: 0, width: 12};
  localparam field_t GLB_BAL_TEMP_DERATE_SLOPE = '{lsb: 16, width: 8};
  localparam field_t GLB_PROT_OTP_OTP_LEVEL = '{lsb: 0, width: 12};
  localparam field_t GLB_PROT_OTP_OTP_CLEAR = '{lsb: 16, width: 12};
  localparam field_t GLB_PROT_UVLO_UVLO_ON = '{lsb: 0, width: 12};
  localparam field_t GLB_PROT_UVLO_UVLO_OFF = '{lsb: 16, width: 12};
  localparam field_t GLB_TLM_CFG_VOUT_SHIFT = '{lsb: 0, width: 4};
  localparam field_t GLB_TLM_CFG_IOUT_SHIFT = '{lsb: 4, width: 4};
  localparam field_t GLB_TLM_CFG_POUT_SHIFT = '{lsb: 8, width: 4};
  localparam field_t GLB_I2C_CFG_ADDR = '{lsb: 0, width: 7};
  localparam field_t GLB_I2C_CFG_TIMEOUT = '{lsb: 16, width: 16};
  localparam field_t GLB_I2C_STAT_PEC_ERRORS = '{lsb: 0, width: 16};
  localparam field_t GLB_I2C_STAT_TIMEOUTS = '{lsb: 16, width: 16};
  localparam field_t GLB_FVID_CFG_TIMEOUT = '{lsb: 0, width: 16};
  localparam field_t GLB_FVID_STAT_FRAMES = '{lsb: 0, width: 16};
  localparam field_t GLB_FVID_STAT_ERRORS = '{lsb: 16, width: 16};

  // RAIL FIELDS
  localparam field_t RAIL_CTRL_ENABLE = '{lsb: 0, width: 1};
  localparam field_t RAIL_CMD_COMMIT = '{lsb: 0, width: 1};
  localparam field_t RAIL_CMD_SWAP = '{lsb: 1, width: 1};
  localparam field_t RAIL_CMD_FAULT_CLEAR = '{lsb: 2, width: 1};
  localparam field_t RAIL_TARGET_TARGET = '{lsb: 0, width: 12};
  localparam field_t RAIL_STATUS_STATE = '{lsb: 0, width: 3};
  localparam field_t RAIL_STATUS_RUN = '{lsb: 3, width: 1};
  localparam field_t RAIL_STATUS_SS_DONE = '{lsb: 4, width: 1};
  localparam field_t RAIL_STATUS_RAMP_BUSY = '{lsb: 5, width: 1};
  localparam field_t RAIL_STATUS_PGOOD = '{lsb: 6, width: 1};
  localparam field_t RAIL_STATUS_BANK_SEL = '{lsb: 8, width: 1};
  localparam field_t RAIL_STATUS_COMMIT_PENDING = '{lsb: 9, width: 1};
  localparam field_t RAIL_STATUS_SWAP_PENDING = '{lsb: 10, width: 1};
  localparam field_t RAIL_DAC_DAC = '{lsb: 0, width: 12};
  localparam field_t RAIL_DAC_VREF = '{lsb: 16, width: 12};
  localparam field_t RAIL_PWM_PERIOD_PERIOD = '{lsb: 0, width: 11};
  localparam field_t RAIL_PWM_PERIOD_MAX_DUTY = '{lsb: 16, width: 8};
  localparam field_t RAIL_PWM_MIN_MIN_ON = '{lsb: 0, width: 8};
  localparam field_t RAIL_PWM_MIN_MIN_OFF = '{lsb: 8, width: 8};
  localparam field_t RAIL_PWM_DEAD_DEAD_RISE = '{lsb: 0, width: 8};
  localparam field_t RAIL_PWM_DEAD_DEAD_FALL = '{lsb: 8, width: 8};
  localparam field_t RAIL_REF_TARGET_BOOT_TARGET = '{lsb: 0, width: 12};
  localparam field_t RAIL_REF_TARGET_SLEW = '{lsb: 16, width: 6};
  localparam field_t RAIL_REF_TARGET_SS_SLEW = '{lsb: 24, width: 6};
  localparam field_t RAIL_REF_LL_R_LL = '{lsb: 0, width: 10};
  localparam field_t RAIL_REF_LL_LL_FILTER = '{lsb: 16, width: 4};
  localparam field_t RAIL_REF_SEQ_SEQ_DELAY = '{lsb: 0, width: 16};
  localparam field_t RAIL_REF_SEQ_SEQ_AFTER = '{lsb: 16, width: 1};
  localparam field_t RAIL_REF_SEQ_SS_TAPER = '{lsb: 20, width: 4};
  localparam field_t RAIL_REF_SEQ_VID_TAPER = '{lsb: 24, width: 4};
  localparam field_t RAIL_AFE_ERR_OFFSET = '{lsb: 0, width: 8};
  localparam field_t RAIL_AFE_STALE_WINDOW = '{lsb: 8, width: 8};
  localparam field_t RAIL_AFE_SENSE_COUNT = '{lsb: 16, width: 8};
  localparam field_t RAIL_COMP_INT_INT_LO = '{lsb: 0, width: 16};
  localparam field_t RAIL_COMP_INT_INT_HI = '{lsb: 16, width: 16};
  localparam field_t RAIL_PHM_CTRL_AUTO_EN = '{lsb: 0, width: 1};
  localparam field_t RAIL_PHM_CTRL_N_MAX = '{lsb: 8, width: 5};
  localparam field_t RAIL_PHM_CTRL_N_MIN = '{lsb: 16, width: 5};
  localparam field_t RAIL_PHM_CTRL_DWELL = '{lsb: 24, width: 8};
  localparam field_t RAIL_PHM_LEVEL_ADD_LEVEL = '{lsb: 0, width: 12};
  localparam field_t RAIL_PHM_LEVEL_DROP_LEVEL = '{lsb: 16, width: 12};
  localparam field_t RAIL_PHM_LIGHT_LIGHT_EN = '{lsb: 0, width: 1};
  localparam field_t RAIL_PHM_LIGHT_DE_RATIO = '{lsb: 8, width: 8};
  localparam field_t RAIL_PHM_LIGHT_LEVEL_LIGHT_ENTRY = '{lsb: 0, width: 12};
  localparam field_t RAIL_PHM_LIGHT_LEVEL_LIGHT_EXIT = '{lsb: 16, width: 12};
  localparam field_t RAIL_ATR_CTRL_ENABLE = '{lsb: 0, width: 1};
  localparam field_t RAIL_ATR_CTRL_BLANK_LOW = '{lsb: 1, width: 1};
  localparam field_t RAIL_ATR_CTRL_EXIT_BAND = '{lsb: 8, width: 8};
  localparam field_t RAIL_ATR_LEVEL_INS_LEVEL = '{lsb: 0, width: 8};
  localparam field_t RAIL_ATR_LEVEL_INS_SLOPE = '{lsb: 8, width: 8};
  localparam field_t RAIL_ATR_LEVEL_UNL_LEVEL = '{lsb: 16, width: 8};
  localparam field_t RAIL_ATR_LEVEL_UNL_SLOPE = '{lsb: 24, width: 8};
  localparam field_t RAIL_ATR_TIME_MAX_TIME = '{lsb: 0, width: 12};
  localparam field_t RAIL_ATR_TIME_LOCKOUT = '{lsb: 16, width: 12};
  localparam field_t RAIL_PROT_VOLT_OVP_LEVEL = '{lsb: 0, width: 12};
  localparam field_t RAIL_PROT_VOLT_UVP_LEVEL = '{lsb: 16, width: 12};
  localparam field_t RAIL_PROT_OCP_OCP_LEVEL = '{lsb: 0, width: 12};
  localparam field_t RAIL_PROT_OCP_CBC_COUNT = '{lsb: 16, width: 8};
  localparam field_t RAIL_PROT_TOCP_TOCP_LEVEL = '{lsb: 0, width: 16};
  localparam field_t RAIL_PROT_TOCP_PGOOD_BAND = '{lsb: 16, width: 8};
  localparam field_t RAIL_PROT_RESP_LATCH_OFF = '{lsb: 0, width: 1};
  localparam field_t RAIL_PROT_RESP_OVP_LOW = '{lsb: 1, width: 1};
  localparam field_t RAIL_PROT_RESP_RETRIES = '{lsb: 4, width: 4};
  localparam field_t RAIL_PROT_RESP_HICCUP_TIME = '{lsb: 16, width: 16};
  localparam field_t RAIL_PROT_PGOOD_DELAY = '{lsb: 0, width: 12};
  localparam field_t RAIL_PROT_PGOOD_FILTER = '{lsb: 16, width: 12};
  localparam field_t RAIL_BANK_COEF = '{lsb: 0, width: 18};
  localparam field_t RAIL_COMP_STAT_DUTY = '{lsb: 0, width: 16};
  localparam field_t RAIL_COMP_STAT_CLAMP_HI = '{lsb: 16, width: 1};
  localparam field_t RAIL_COMP_STAT_CLAMP_LO = '{lsb: 17, width: 1};
  localparam field_t RAIL_COMP_STAT_INT_BOUND = '{lsb: 18, width: 1};
  localparam field_t RAIL_PHM_STAT_COUNT = '{lsb: 0, width: 5};
  localparam field_t RAIL_PHM_STAT_LIGHT = '{lsb: 8, width: 1};
  localparam field_t RAIL_PHM_STAT_ADD_EVENTS = '{lsb: 16, width: 8};
  localparam field_t RAIL_PHM_STAT_DROP_EVENTS = '{lsb: 24, width: 8};
  localparam field_t RAIL_ATR_STAT_INS_EVENTS = '{lsb: 0, width: 8};
  localparam field_t RAIL_ATR_STAT_UNL_EVENTS = '{lsb: 8, width: 8};
  localparam field_t RAIL_PROT_STAT_CAUSE = '{lsb: 0, width: 4};
  localparam field_t RAIL_PROT_STAT_LATCHED = '{lsb: 4, width: 1};
  localparam field_t RAIL_PROT_STAT_RETRY_COUNT = '{lsb: 8, width: 4};
  localparam field_t RAIL_PROT_STAT_FLAGS = '{lsb: 16, width: 9};
  localparam field_t RAIL_AFE_STAT_STALE_COUNT = '{lsb: 0, width: 16};
  localparam field_t RAIL_AFE_STAT_DROP_COUNT = '{lsb: 16, width: 16};
  localparam field_t RAIL_TLM_VI_VOUT = '{lsb: 0, width: 16};
  localparam field_t RAIL_TLM_VI_IOUT = '{lsb: 16, width: 16};
  localparam field_t RAIL_TLM_POUT_POUT = '{lsb: 0, width: 24};
  localparam field_t RAIL_TLM_VPEAK_VOUT_PEAK = '{lsb: 0, width: 16};
  localparam field_t RAIL_TLM_VPEAK_VOUT_VALLEY = '{lsb: 16, width: 16};
  localparam field_t RAIL_TLM_IPEAK_IOUT_PEAK = '{lsb: 0, width: 16};
  localparam field_t RAIL_TLM_IPEAK_IOUT_VALLEY = '{lsb: 16, width: 16};
  localparam field_t RAIL_TLM_ENERGY_LO_ENERGY = '{lsb: 0, width: 32};
  localparam field_t RAIL_TLM_ENERGY_HI_ENERGY = '{lsb: 0, width: 16};
  localparam field_t RAIL_TLM_PPEAK_POUT_PEAK = '{lsb: 0, width: 24};
  localparam field_t RAIL_TLM_PVALLEY_POUT_VALLEY = '{lsb: 0, width: 24};

  // PHASE FIELDS
  localparam field_t PHASE_CTRL_ENABLE = '{lsb: 0, width: 1};
  localparam field_t PHASE_CTRL_RAIL = '{lsb: 1, width: 1};
  localparam field_t PHASE_IADC_IADC_OFFSET = '{lsb: 0, width: 10};
  localparam field_t PHASE_IADC_IADC_GAIN = '{lsb: 16, width: 12};
  localparam field_t PHASE_BAL_BAL_WEIGHT = '{lsb: 0, width: 8};
  localparam field_t PHASE_BAL_BAL_GAIN = '{lsb: 16, width: 10};

  // LEGAL RANGES NOT GIVEN BY THE SHARED PACKAGE
  localparam int unsigned STALE_WINDOW_MIN = 8;
  localparam int unsigned TRIM_LIMIT_MAX = 2047;
  localparam int unsigned FVID_TIMEOUT_MIN = 16;

  // ---------------------------------------------------------------------
  // RECORDS HELD BY THE REGISTER FILE
  // ---------------------------------------------------------------------

  typedef struct packed {
    pwm_cfg_t      pwm;
    ref_cfg_t      refc;
    afe_rail_cfg_t afe_rail;
    comp_cfg_t     comp;
    phm_cfg_t      phm;
    atr_cfg_t      atr;
    prot_cfg_t     prot;
  } rail_cfg_t;

  typedef struct packed {
    afe_glb_cfg_t  afe;
    bal_cfg_t      bal;
    prot_glb_cfg_t prot_glb;
    tlm_cfg_t      tlm;
    logic [6:0]    i2c_addr;
    logic [15:0]   i2c_timeout;
    logic [15:0]   fvid_timeout;
  } glb_cfg_t;

  // RESET VALUES
  localparam comp_cfg_t COMP_CFG_RESET = '{int_hi: 16'sh3000, int_lo: 16'sh0000};

  localparam phm_cfg_t PHM_CFG_RESET = '{
      auto_en: 1'b0,
      n_max: 5'd8,
      n_min: 5'd1,
      add_level: 12'd240,
      drop_level: 12'd160,
      dwell: 8'd16,
      light_en: 1'b0,
      light_entry: 12'd80,
      light_exit: 12'd160,
      de_ratio: 8'd8
  };

  localparam atr_cfg_t ATR_CFG_RESET = '{
      enable: 1'b0,
      ins_level: 8'd40,
      ins_slope: 8'd20,
      unl_level: 8'd40,
      unl_slope: 8'd20,
      exit_band: 8'd10,
      max_time: 12'd640,
      lockout: 12'd320,
      blank_low: 1'b0
  };

  localparam prot_cfg_t PROT_CFG_RESET = '{
      ovp_level: 12'd2000,
      uvp_level: 12'd1200,
      ocp_level: 12'd480,
      tocp_level: 16'd6400,
      cbc_count: 8'd4,
      latch_off: 1'b0,
      retries: 4'd3,
      hiccup_time: 16'd1250,
      ovp_low: 1'b0,
      pgood_band: 8'd50,
      pgood_delay: 12'd4,
      pgood_filter: 12'd400
  };

  localparam rail_cfg_t RAIL_CFG_RESET = '{
      pwm: PWM_CFG_RESET,
      refc: REF_CFG_RESET,
      afe_rail: AFE_RAIL_CFG_RESET,
      comp: COMP_CFG_RESET,
      phm: PHM_CFG_RESET,
      atr: ATR_CFG_RESET,
      prot: PROT_CFG_RESET
  };

  localparam phase_cfg_t PHASE_CFG_RESET = '{
      enable: 1'b0,
      rail: 1'b0,
      iadc_offset: 10'sd128,
      iadc_gain: 12'd2048,
      bal_weight: 8'd128,
      bal_gain: 10'd512
  };

  localparam glb_cfg_t GLB_CFG_RESET = '{
      afe: '{
          vt_interval: 16'd3200,
          vin_gain: 12'd1024,
          vin_offset: 10'sd0,
          temp_offset: 10'sd0
      },
      bal: '{
          enable: 1'b0,
          gain_shift: 4'd4,
          trim_limit: 12'sd64,
          temp_knee: 12'd800,
          derate_slope: 8'd0
      },
      prot_glb: '{
          otp_level: 12'd1000,
          otp_clear: 12'd840,
          uvlo_on: 12'd1000,
          uvlo_off: 12'd900
      },
      tlm: '{vout_shift: 4'd6, iout_shift: 4'd6, pout_shift: 4'd6},
      i2c_addr: 7'h60,
      i2c_timeout: 16'd31250,
      fvid_timeout: 16'd320
  };

  // One access to the register file, decoded in the APB setup phase
  typedef struct packed {
    logic                 write;
    reg_addr_t            addr;
    logic                 glb;     // block hits
    logic [NUM_RAILS-1:0] rail;
    logic                 phase;
    word_idx_t            word;
    logic                 mapped;
    word_t                wdata;
    logic [3:0]           strb;
  } reg_req_t;

  // ---------------------------------------------------------------------
  // MAP HELPERS
  // ---------------------------------------------------------------------


  function automatic word_idx_t widx(reg_addr_t offset);
    return offset[7:2];
  endfunction

  function automatic int unsigned bank_widx(int unsigned bank, int unsigned coef);
    return int'(widx(RAIL_BANK0_KI)) + bank * BANK_STRIDE_WORDS + coef;
  endfunction

  function automatic access_e [BLOCK_WORDS-1:0] glb_access_map();
    access_e [BLOCK_WORDS-1:0] a;
    a = '{default: ACC_NONE};
    a[widx(GLB_ID)] = ACC_RO;
    a[widx(GLB_BUILD)] = ACC_RO;
    a[widx(GLB_CMD)] = ACC_W1;
    a[widx(GLB_EVENT)] = ACC_W1C;
    a[widx(GLB_STAGE_SEEN)] = ACC_W1C;
    a[widx(GLB_STAGE_FAULT)] = ACC_RO;
    a[widx(GLB_ERR_INFO)] = ACC_RO;
    a[widx(GLB_LOG_COUNT)] = ACC_RO;
    a[widx(GLB_LOG_LO)] = ACC_RO;
    a[widx(GLB_LOG_HI)] = ACC_RO;
    a[widx(GLB_AFE_STAT)] = ACC_RO;
    a[widx(GLB_AFE_LATE)] = ACC_RO;
    a[widx(GLB_AFE_VT)] = ACC_RW;
    a[widx(GLB_AFE_VIN)] = ACC_RW;
    a[widx(GLB_AFE_TEMP)] = ACC_RW;
    a[widx(GLB_BAL_CTRL)] = ACC_RW;
    a[widx(GLB_BAL_TEMP)] = ACC_RW;
    a[widx(GLB_PROT_OTP)] = ACC_RW;
    a[widx(GLB_PROT_UVLO)] = ACC_RW;
    a[widx(GLB_TLM_CFG)] = ACC_RW;
    a[widx(GLB_I2C_CFG)] = ACC_RW;
    a[widx(GLB_I2C_STAT)] = ACC_RO;
    a[widx(GLB_FVID_CFG)] = ACC_RW;
    a[widx(GLB_FVID_STAT)] = ACC_RO;
    return a;
  endfunction

  function automatic access_e [BLOCK_WORDS-1:0] rail_access_map();
    access_e [BLOCK_WORDS-1:0] a;
    a = '{default: ACC_NONE};
    a[widx(RAIL_CTRL)] = ACC_RW;
    a[widx(RAIL_CMD)] = ACC_W1;
    a[widx(RAIL_TARGET)] = ACC_RW;
    a[widx(RAIL_STATUS)] = ACC_RO;
    a[widx(RAIL_DAC)] = ACC_RO;
    for (int k = int'(widx(RAIL_PWM_PERIOD)); k <= int'(widx(RAIL_PROT_PGOOD)); k++) begin
      a[k] = ACC_SH;
    end
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < BANK_COEFS; c++) begin
        a[bank_widx(b, c)] = ACC_BK;
      end
    end
    for (int k = int'(widx(RAIL_COMP_STAT)); k <= int'(widx(RAIL_TLM_PVALLEY)); k++) begin
      a[k] = ACC_RO;
    end
    return a;
  endfunction

  // The phase block is 16 groups of four words, {phase, word}.
  function automatic access_e [BLOCK_WORDS-1:0] phase_access_map();
    access_e [BLOCK_WORDS-1:0] a;
    a = '{default: ACC_NONE};
    for (int p = 0; p < NUM_PHASES; p++) begin
      a[p*4+int'(widx(PHASE_CTRL))] = ACC_RW;
      a[p*4+int'(widx(PHASE_IADC))] = ACC_RW;
      a[p*4+int'(widx(PHASE_BAL))]  = ACC_RW;
    end
    return a;
  endfunction

  localparam access_e [BLOCK_WORDS-1:0] GLB_ACCESS = glb_access_map();
  localparam access_e [BLOCK_WORDS-1:0] RAIL_ACCESS = rail_access_map();
  localparam access_e [BLOCK_WORDS-1:0] PHASE_ACCESS = phase_access_map();

  function automatic reg_addr_t rail_base(int unsigned rail);
    return reg_addr_t'(32'(RAIL_BASE) + rail * 32'(RAIL_STRIDE));
  endfunction

  function automatic reg_req_t reg_decode(logic write, reg_addr_t addr, word_t wdata,
                                          logic [3:0] strb);
    reg_req_t r;
    r.write = write;
    r.addr  = addr;
    r.wdata = wdata;
    r.strb  = strb;
    r.word  = addr[7:2];
    r.glb   = addr[11:8] == GLB_BASE[11:8];
    for (int k = 0; k < NUM_RAILS; k++) begin
      r.rail[k] = addr[11:8] == rail_base(k) [11:8];
    end
    r.phase = addr[11:8] == PHASE_BASE[11:8];
    r.mapped = (r.glb && GLB_ACCESS[r.word] != ACC_NONE) ||
        (|r.rail && RAIL_ACCESS[r.word] != ACC_NONE) ||
        (r.phase && PHASE_ACCESS[r.word] != ACC_NONE);
    return r;
  endfunction

  function automatic word_t byte_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic block_t keep_words(block_t w, logic [BLOCK_WORDS-1:0] on);
    block_t k;
    for (int i = 0; i < BLOCK_WORDS; i++) begin
      k[i] = on[i] ? w[i] : '0;
    end
    return k;
  endfunction

  // Words that a build option removes
  function automatic logic [BLOCK_WORDS-1:0] rail_words_built(bit atr_en, bit light_load_en);
    logic [BLOCK_WORDS-1:0] on;
    on = '1;
    if (!atr_en) begin
      on[widx(RAIL_ATR_CTRL)]  = 1'b0;
      on[widx(RAIL_ATR_LEVEL)] = 1'b0;
      on[widx(RAIL_ATR_TIME)]  = 1'b0;
      on[widx(RAIL_ATR_STAT)]  = 1'b0;
    end
    if (!light_load_en) begin
      on[widx(RAIL_PHM_LIGHT)] = 1'b0;
      on[widx(RAIL_PHM_LIGHT_LEVEL)] = 1'b0;
    end
    return on;
  endfunction

  function automatic logic [BLOCK_WORDS-1:0] glb_words_built(bit i2c_en);
    logic [BLOCK_WORDS-1:0] on;
    on = '1;
    if (!i2c_en) begin
      on[widx(GLB_I2C_CFG)]  = 1'b0;
      on[widx(GLB_I2C_STAT)] = 1'b0;
    end
    return on;
  endfunction

  // ---------------------------------------------------------------------
  // RECORDS TO WORDS AND BACK
  // ---------------------------------------------------------------------

  function automatic block_t rail_cfg_words(rail_cfg_t c);
    block_t w;
    w = '0;
    w[widx(RAIL_PWM_PERIOD)][RAIL_PWM_PERIOD_PERIOD.lsb+:11] = c.pwm.period;
    w[widx(RAIL_PWM_PERIOD)][RAIL_PWM_PERIOD_MAX_DUTY.lsb+:8] = c.pwm.max_duty;
    w[widx(RAIL_PWM_MIN)][RAIL_PWM_MIN_MIN_ON.lsb+:8] = c.pwm.min_on;
    w[widx(RAIL_PWM_MIN)][RAIL_PWM_MIN_MIN_OFF.lsb+:8] = c.pwm.min_off;
    w[widx(RAIL_PWM_DEAD)][RAIL_PWM_DEAD_DEAD_RISE.lsb+:8] = c.pwm.dead_rise;
    w[widx(RAIL_PWM_DEAD)][RAIL_PWM_DEAD_DEAD_FALL.lsb+:8] = c.pwm.dead_fall;

    w[widx(RAIL_REF_TARGET)][RAIL_REF_TARGET_BOOT_TARGET.lsb+:12] = c.refc.boot_target;
    w[widx(RAIL_REF_TARGET)][RAIL_REF_TARGET_SLEW.lsb+:6] = c.refc.slew;
    w[widx(RAIL_REF_TARGET)][RAIL_REF_TARGET_SS_SLEW.lsb+:6] = c.refc.ss_slew;
    w[widx(RAIL_REF_LL)][RAIL_REF_LL_R_LL.lsb+:10] = c.refc.r_ll;
    w[widx(RAIL_REF_LL)][RAIL_REF_LL_LL_FILTER.lsb+:4] = c.refc.ll_filter;
    w[widx(RAIL_REF_SEQ)][RAIL_REF_SEQ_SEQ_DELAY.lsb+:16] = c.refc.seq_delay;
    w[widx(RAIL_REF_SEQ)][RAIL_REF_SEQ_SEQ_AFTER.lsb+:1] = c.refc.seq_after;
    w[widx(RAIL_REF_SEQ)][RAIL_REF_SEQ_SS_TAPER.lsb+:4] = c.refc.ss_taper;
    w[widx(RAIL_REF_SEQ)][RAIL_REF_SEQ_VID_TAPER.lsb+:4] = c.refc.vid_taper;

    w[widx(RAIL_AFE)][RAIL_AFE_ERR_OFFSET.lsb+:8] = c.afe_rail.err_offset;
    w[widx(RAIL_AFE)][RAIL_AFE_STALE_WINDOW.lsb+:8] = c.afe_rail.stale_window;
    w[widx(RAIL_AFE)][RAIL_AFE_SENSE_COUNT.lsb+:8] = c.afe_rail.sense_count;

    w[widx(RAIL_COMP_INT)][RAIL_COMP_INT_INT_LO.lsb+:16] = c.comp.int_lo;
    w[widx(RAIL_COMP_INT)][RAIL_COMP_INT_INT_HI.lsb+:16] = c.comp.int_hi;

    w[widx(RAIL_PHM_CTRL)][RAIL_PHM_CTRL_AUTO_EN.lsb+:1] = c.phm.auto_en;
    w[widx(RAIL_PHM_CTRL)][RAIL_PHM_CTRL_N_MAX.lsb+:5] = c.phm.n_max;
    w[widx(RAIL_PHM_CTRL)][RAIL_PHM_CTRL_N_MIN.lsb+:5] = c.phm.n_min;
    w[widx(RAIL_PHM_CTRL)][RAIL_PHM_CTRL_DWELL.lsb+:8] = c.phm.dwell;
    w[widx(RAIL_PHM_LEVEL)][RAIL_PHM_LEVEL_ADD_LEVEL.lsb+:12] = c.phm.add_level;
    w[widx(RAIL_PHM_LEVEL)][RAIL_PHM_LEVEL_DROP_LEVEL.lsb+:12] = c.phm.drop_level;
    w[widx(RAIL_PHM_LIGHT)][RAIL_PHM_LIGHT_LIGHT_EN.lsb+:1] = c.phm.light_en;
    w[widx(RAIL_PHM_LIGHT)][RAIL_PHM_LIGHT_DE_RATIO.lsb+:8] = c.phm.de_ratio;
    w[widx(RAIL_PHM_LIGHT_LEVEL)][RAIL_PHM_LIGHT_LEVEL_LIGHT_ENTRY.lsb+:12] = c.phm.light_entry;
    w[widx(RAIL_PHM_LIGHT_LEVEL)][RAIL_PHM_LIGHT_LEVEL_LIGHT_EXIT.lsb+:12] = c.phm.light_exit;

    w[widx(RAIL_ATR_CTRL)][RAIL_ATR_CTRL_ENABLE.lsb+:1] = c.atr.enable;
    w[widx(RAIL_ATR_CTRL)][RAIL_ATR_CTRL_BLANK_LOW.lsb+:1] = c.atr.blank_low;
    w[widx(RAIL_ATR_CTRL)][RAIL_ATR_CTRL_EXIT_BAND.lsb+:8] = c.atr.exit_band;
    w[widx(RAIL_ATR_LEVEL)][RAIL_ATR_LEVEL_INS_LEVEL.lsb+:8] = c.atr.ins_level;
    w[widx(RAIL_ATR_LEVEL)][RAIL_ATR_LEVEL_INS_SLOPE.lsb+:8] = c.atr.ins_slope;
    w[widx(RAIL_ATR_LEVEL)][RAIL_ATR_LEVEL_UNL_LEVEL.lsb+:8] = c.atr.unl_level;
    w[widx(RAIL_ATR_LEVEL)][RAIL_ATR_LEVEL_UNL_SLOPE.lsb+:8] = c.atr.unl_slope;
    w[widx(RAIL_ATR_TIME)][RAIL_ATR_TIME_MAX_TIME.lsb+:12] = c.atr.max_time;
    w[widx(RAIL_ATR_TIME)][RAIL_ATR_TIME_LOCKOUT.lsb+:12] = c.atr.lockout;

    w[widx(RAIL_PROT_VOLT)][RAIL_PROT_VOLT_OVP_LEVEL.lsb+:12] = c.prot.ovp_level;
    w[widx(RAIL_PROT_VOLT)][RAIL_PROT_VOLT_UVP_LEVEL.lsb+:12] = c.prot.uvp_level;
    w[widx(RAIL_PROT_OCP)][RAIL_PROT_OCP_OCP_LEVEL.lsb+:12] = c.prot.ocp_level;
    w[widx(RAIL_PROT_OCP)][RAIL_PROT_OCP_CBC_COUNT.lsb+:8] = c.prot.cbc_count;
    w[widx(RAIL_PROT_TOCP)][RAIL_PROT_TOCP_TOCP_LEVEL.lsb+:16] = c.prot.tocp_level;
    w[widx(RAIL_PROT_TOCP)][RAIL_PROT_TOCP_PGOOD_BAND.lsb+:8] = c.prot.pgood_band;
    w[widx(RAIL_PROT_RESP)][RAIL_PROT_RESP_LATCH_OFF.lsb+:1] = c.prot.latch_off;
    w[widx(RAIL_PROT_RESP)][RAIL_PROT_RESP_OVP_LOW.lsb+:1] = c.prot.ovp_low;
    w[widx(RAIL_PROT_RESP)][RAIL_PROT_RESP_RETRIES.lsb+:4] = c.prot.retries;
    w[widx(RAIL_PROT_RESP)][RAIL_PROT_RESP_HICCUP_TIME.lsb+:16] = c.prot.hiccup_time;
    w[widx(RAIL_PROT_PGOOD)][RAIL_PROT_PGOOD_DELAY.lsb+:12] = c.prot.pgood_delay;
    w[widx(RAIL_PROT_PGOOD)][RAIL_PROT_PGOOD_FILTER.lsb+:12] = c.prot.pgood_filter;
    return w;
  endfunction

  function automatic rail_cfg_t rail_cfg_fields(block_t w);
    rail_cfg_t c;
    c.pwm.period = w[widx(RAIL_PWM_PERIOD)][RAIL_PWM_PERIOD_PERIOD.lsb+:11];
    c.pwm.max_duty = w[widx(RAIL_PWM_PERIOD)][RAIL_PWM_PERIOD_MAX_DUTY.lsb+:8];
    c.pwm.min_on = w[widx(RAIL_PWM_MIN)][RAIL_PWM_MIN_MIN_ON.lsb+:8];
    c.pwm.min_off = w[widx(RAIL_PWM_MIN)][RAIL_PWM_MIN_MIN_OFF.lsb+:8];
    c.pwm.dead_rise = w[widx(RAIL_PWM_DEAD)][RAIL_PWM_DEAD_DEAD_RISE.lsb+:8];
    c.pwm.dead_fall = w[widx(RAIL_PWM_DEAD)][RAIL_PWM_DEAD_DEAD_FALL.lsb+:8];

    c.refc.boot_target = w[widx(RAIL_REF_TARGET)][RAIL_REF_TARGET_BOOT_TARGET.lsb+:12];
    c.refc.slew = w[widx(RAIL_REF_TARGET)][RAIL_REF_TARGET_SLEW.lsb+:6];
    c.refc.ss_slew = w[widx(RAIL_REF_TARGET)][RAIL_REF_TARGET_SS_SLEW.lsb+:6];
    c.refc.r_ll = w[widx(RAIL_REF_LL)][RAIL_REF_LL_R_LL.lsb+:10];
    c.refc.ll_filter = w[widx(RAIL_REF_LL)][RAIL_REF_LL_LL_FILTER.lsb+:4];
    c.refc.seq_delay = w[widx(RAIL_REF_SEQ)][RAIL_REF_SEQ_SEQ_DELAY.lsb+:16];
    c.refc.seq_after = w[widx(RAIL_REF_SEQ)][RAIL_REF_SEQ_SEQ_AFTER.lsb+:1];
    c.refc.ss_taper = w[widx(RAIL_REF_SEQ)][RAIL_REF_SEQ_SS_TAPER.lsb+:4];
    c.refc.vid_taper = w[widx(RAIL_REF_SEQ)][RAIL_REF_SEQ_VID_TAPER.lsb+:4];

    c.afe_rail.err_offset = w[widx(RAIL_AFE)][RAIL_AFE_ERR_OFFSET.lsb+:8];
    c.afe_rail.stale_window = w[widx(RAIL_AFE)][RAIL_AFE_STALE_WINDOW.lsb+:8];
    c.afe_rail.sense_count = w[widx(RAIL_AFE)][RAIL_AFE_SENSE_COUNT.lsb+:8];

    c.comp.int_lo = w[widx(RAIL_COMP_INT)][RAIL_COMP_INT_INT_LO.lsb+:16];
    c.comp.int_hi = w[widx(RAIL_COMP_INT)][RAIL_COMP_INT_INT_HI.lsb+:16];

    c.phm.auto_en = w[widx(RAIL_PHM_CTRL)][RAIL_PHM_CTRL_AUTO_EN.lsb+:1];
    c.phm.n_max = w[widx(RAIL_PHM_CTRL)][RAIL_PHM_CTRL_N_MAX.lsb+:5];
    c.phm.n_min = w[widx(RAIL_PHM_CTRL)][RAIL_PHM_CTRL_N_MIN.lsb+:5];
    c.phm.dwell = w[widx(RAIL_PHM_CTRL)][RAIL_PHM_CTRL_DWELL.lsb+:8];
    c.phm.add_level = w[widx(RAIL_PHM_LEVEL)][RAIL_PHM_LEVEL_ADD_LEVEL.lsb+:12];
    c.phm.drop_level = w[widx(RAIL_PHM_LEVEL)][RAIL_PHM_LEVEL_DROP_LEVEL.lsb+:12];
    c.phm.light_en = w[widx(RAIL_PHM_LIGHT)][RAIL_PHM_LIGHT_LIGHT_EN.lsb+:1];
    c.phm.de_ratio = w[widx(RAIL_PHM_LIGHT)][RAIL_PHM_LIGHT_DE_RATIO.lsb+:8];
    c.phm.light_entry = w[widx(RAIL_PHM_LIGHT_LEVEL)][RAIL_PHM_LIGHT_LEVEL_LIGHT_ENTRY.lsb+:12];
    c.phm.light_exit = w[widx(RAIL_PHM_LIGHT_LEVEL)][RAIL_PHM_LIGHT_LEVEL_LIGHT_EXIT.lsb+:12];

    c.atr.enable = w[widx(RAIL_ATR_CTRL)][RAIL_ATR_CTRL_ENABLE.lsb+:1];
    c.atr.blank_low = w[widx(RAIL_ATR_CTRL)][RAIL_ATR_CTRL_BLANK_LOW.lsb+:1];
    c.atr.exit_band = w[widx(RAIL_ATR_CTRL)][RAIL_ATR_CTRL_EXIT_BAND.lsb+:8];
    c.atr.ins_level = w[widx(RAIL_ATR_LEVEL)][RAIL_ATR_LEVEL_INS_LEVEL.lsb+:8];
    c.atr.ins_slope = w[widx(RAIL_ATR_LEVEL)][RAIL_ATR_LEVEL_INS_SLOPE.lsb+:8];
    c.atr.unl_level = w[widx(RAIL_ATR_LEVEL)][RAIL_ATR_LEVEL_UNL_LEVEL.lsb+:8];
    c.atr.unl_slope = w[widx(RAIL_ATR_LEVEL)][RAIL_ATR_LEVEL_UNL_SLOPE.lsb+:8];
    c.atr.max_time = w[widx(RAIL_ATR_TIME)][RAIL_ATR_TIME_MAX_TIME.lsb+:12];
    c.atr.lockout = w[widx(RAIL_ATR_TIME)][RAIL_ATR_TIME_LOCKOUT.lsb+:12];

    c.prot.ovp_level = w[widx(RAIL_PROT_VOLT)][RAIL_PROT_VOLT_OVP_LEVEL.lsb+:12];
    c.prot.uvp_level = w[widx(RAIL_PROT_VOLT)][RAIL_PROT_VOLT_UVP_LEVEL.lsb+:12];
    c.prot.ocp_level = w[widx(RAIL_PROT_OCP)][RAIL_PROT_OCP_OCP_LEVEL.lsb+:12];
    c.prot.cbc_count = w[widx(RAIL_PROT_OCP)][RAIL_PROT_OCP_CBC_COUNT.lsb+:8];
    c.prot.tocp_level = w[widx(RAIL_PROT_TOCP)][RAIL_PROT_TOCP_TOCP_LEVEL.lsb+:16];
    c.prot.pgood_band = w[widx(RAIL_PROT_TOCP)][RAIL_PROT_TOCP_PGOOD_BAND.lsb+:8];
    c.prot.latch_off = w[widx(RAIL_PROT_RESP)][RAIL_PROT_RESP_LATCH_OFF.lsb+:1];
    c.prot.ovp_low = w[widx(RAIL_PROT_RESP)][RAIL_PROT_RESP_OVP_LOW.lsb+:1];
    c.prot.retries = w[widx(RAIL_PROT_RESP)][RAIL_PROT_RESP_RETRIES.lsb+:4];
    c.prot.hiccup_time = w[widx(RAIL_PROT_RESP)][RAIL_PROT_RESP_HICCUP_TIME.lsb+:16];
    c.prot.pgood_delay = w[widx(RAIL_PROT_PGOOD)][RAIL_PROT_PGOOD_DELAY.lsb+:12];
    c.prot.pgood_filter = w[widx(RAIL_PROT_PGOOD)][RAIL_PROT_PGOOD_FILTER.lsb+:12];
    return c;
  endfunction

  function automatic block_t glb_cfg_words(glb_cfg_t c);
    block_t w;
    w = '0;
    w[widx(GLB_AFE_VT)][GLB_AFE_VT_VT_INTERVAL.lsb+:16] = c.afe.vt_interval;
    w[widx(GLB_AFE_VIN)][GLB_AFE_VIN_VIN_GAIN.lsb+:12] = c.afe.vin_gain;
    w[widx(GLB_AFE_VIN)][GLB_AFE_VIN_VIN_OFFSET.lsb+:10] = c.afe.vin_offset;
    w[widx(GLB_AFE_TEMP)][GLB_AFE_TEMP_TEMP_OFFSET.lsb+:10] = c.afe.temp_offset;
    w[widx(GLB_BAL_CTRL)][GLB_BAL_CTRL_ENABLE.lsb+:1] = c.bal.enable;
    w[widx(GLB_BAL_CTRL)][GLB_BAL_CTRL_GAIN_SHIFT.lsb+:4] = c.bal.gain_shift;
    w[widx(GLB_BAL_CTRL)][GLB_BAL_CTRL_TRIM_LIMIT.lsb+:12] = c.bal.trim_limit;
    w[widx(GLB_BAL_TEMP)][GLB_BAL_TEMP_TEMP_KNEE.lsb+:12] = c.bal.temp_knee;
    w[widx(GLB_BAL_TEMP)][GLB_BAL_TEMP_DERATE_SLOPE.lsb+:8] = c.bal.derate_slope;
    w[widx(GLB_PROT_OTP)][GLB_PROT_OTP_OTP_LEVEL.lsb+:12] = c.prot_glb.otp_level;
    w[widx(GLB_PROT_OTP)][GLB_PROT_OTP_OTP_CLEAR.lsb+:12] = c.prot_glb.otp_clear;
    w[widx(GLB_PROT_UVLO)][GLB_PROT_UVLO_UVLO_ON.lsb+:12] = c.prot_glb.uvlo_on;
    w[widx(GLB_PROT_UVLO)][GLB_PROT_UVLO_UVLO_OFF.lsb+:12] = c.prot_glb.uvlo_off;
    w[widx(GLB_TLM_CFG)][GLB_TLM_CFG_VOUT_SHIFT.lsb+:4] = c.tlm.vout_shift;
    w[widx(GLB_TLM_CFG)][GLB_TLM_CFG_IOUT_SHIFT.lsb+:4] = c.tlm.iout_shift;
    w[widx(GLB_TLM_CFG)][GLB_TLM_CFG_POUT_SHIFT.lsb+:4] = c.tlm.pout_shift;
    w[widx(GLB_I2C_CFG)][GLB_I2C_CFG_ADDR.lsb+:7] = c.i2c_addr;
    w[widx(GLB_I2C_CFG)][GLB_I2C_CFG_TIMEOUT.lsb+:16] = c.i2c_timeout;
    w[widx(GLB_FVID_CFG)][GLB_FVID_CFG_TIMEOUT.lsb+:16] = c.fvid_timeout;
    return w;
  endfunction

  function automatic glb_cfg_t glb_cfg_fields(block_t w);
    glb_cfg_t c;
    c.afe.vt_interval = w[widx(GLB_AFE_VT)][GLB_AFE_VT_VT_INTERVAL.lsb+:16];
    c.afe.vin_gain = w[widx(GLB_AFE_VIN)][GLB_AFE_VIN_VIN_GAIN.lsb+:12];
    c.afe.vin_offset = w[widx(GLB_AFE_VIN)][GLB_AFE_VIN_VIN_OFFSET.lsb+:10];
    c.afe.temp_offset = w[widx(GLB_AFE_TEMP)][GLB_AFE_TEMP_TEMP_OFFSET.lsb+:10];
    c.bal.enable = w[widx(GLB_BAL_CTRL)][GLB_BAL_CTRL_ENABLE.lsb+:1];
    c.bal.gain_shift = w[widx(GLB_BAL_CTRL)][GLB_BAL_CTRL_GAIN_SHIFT.lsb+:4];
    c.bal.trim_limit = w[widx(GLB_BAL_CTRL)][GLB_BAL_CTRL_TRIM_LIMIT.lsb+:12];
    c.bal.temp_knee = w[widx(GLB_BAL_TEMP)][GLB_BAL_TEMP_TEMP_KNEE.lsb+:12];
    c.bal.derate_slope = w[widx(GLB_BAL_TEMP)][GLB_BAL_TEMP_DERATE_SLOPE.lsb+:8];
    c.prot_glb.otp_level = w[widx(GLB_PROT_OTP)][GLB_PROT_OTP_OTP_LEVEL.lsb+:12];
    c.prot_glb.otp_clear = w[widx(GLB_PROT_OTP)][GLB_PROT_OTP_OTP_CLEAR.lsb+:12];
    c.prot_glb.uvlo_on = w[widx(GLB_PROT_UVLO)][GLB_PROT_UVLO_UVLO_ON.lsb+:12];
    c.prot_glb.uvlo_off = w[widx(GLB_PROT_UVLO)][GLB_PROT_UVLO_UVLO_OFF.lsb+:12];
    c.tlm.vout_shift = w[widx(GLB_TLM_CFG)][GLB_TLM_CFG_VOUT_SHIFT.lsb+:4];
    c.tlm.iout_shift = w[widx(GLB_TLM_CFG)][GLB_TLM_CFG_IOUT_SHIFT.lsb+:4];
    c.tlm.pout_shift = w[widx(GLB_TLM_CFG)][GLB_TLM_CFG_POUT_SHIFT.lsb+:4];
    c.i2c_addr = w[widx(GLB_I2C_CFG)][GLB_I2C_CFG_ADDR.lsb+:7];
    c.i2c_timeout = w[widx(GLB_I2C_CFG)][GLB_I2C_CFG_TIMEOUT.lsb+:16];
    c.fvid_timeout = w[widx(GLB_FVID_CFG)][GLB_FVID_CFG_TIMEOUT.lsb+:16];
    return c;
  endfunction

  function automatic block_t phase_cfg_words(phase_cfg_t [NUM_PHASES-1:0] c);
    block_t w;
    w = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      w[p*4+int'(widx(PHASE_CTRL))][PHASE_CTRL_ENABLE.lsb+:1] = c[p].enable;
      w[p*4+int'(widx(PHASE_CTRL))][PHASE_CTRL_RAIL.lsb+:1] = c[p].rail;
      w[p*4+int'(widx(PHASE_IADC))][PHASE_IADC_IADC_OFFSET.lsb+:10] = c[p].iadc_offset;
      w[p*4+int'(widx(PHASE_IADC))][PHASE_IADC_IADC_GAIN.lsb+:12] = c[p].iadc_gain;
      w[p*4+int'(widx(PHASE_BAL))][PHASE_BAL_BAL_WEIGHT.lsb+:8] = c[p].bal_weight;
      w[p*4+int'(widx(PHASE_BAL))][PHASE_BAL_BAL_GAIN.lsb+:10] = c[p].bal_gain;
    end
    return w;
  endfunction

  function automatic phase_cfg_t [NUM_PHASES-1:0] phase_cfg_fields(block_t w);
    phase_cfg_t [NUM_PHASES-1:0] c;
    for (int p = 0; p < NUM_PHASES; p++) begin
      c[p].enable = w[p*4+int'(widx(PHASE_CTRL))][PHASE_CTRL_ENABLE.lsb+:1];
      c[p].rail = w[p*4+int'(widx(PHASE_CTRL))][PHASE_CTRL_RAIL.lsb+:1];
      c[p].iadc_offset = w[p*4+int'(widx(PHASE_IADC))][PHASE_IADC_IADC_OFFSET.lsb+:10];
      c[p].iadc_gain = w[p*4+int'(widx(PHASE_IADC))][PHASE_IADC_IADC_GAIN.lsb+:12];
      c[p].bal_weight = w[p*4+int'(widx(PHASE_BAL))][PHASE_BAL_BAL_WEIGHT.lsb+:8];
      c[p].bal_gain = w[p*4+int'(widx(PHASE_BAL))][PHASE_BAL_BAL_GAIN.lsb+:10];
    end
    return c;
  endfunction

  // ---------------------------------------------------------------------
  // LEGAL RANGES, CHECKED ON THE MERGED WORD
  // ---------------------------------------------------------------------

  function automatic logic rail_word_legal(word_idx_t index, word_t w);
    logic legal;
    legal = 1'b1;
    case (index)
      widx(
          RAIL_PWM_PERIOD
      ): begin
        legal = w[RAIL_PWM_PERIOD_PERIOD.lsb+:11] >= COARSE_W'(PERIOD_MIN) &&
            w[RAIL_PWM_PERIOD_PERIOD.lsb+:11] <= COARSE_W'(PERIOD_MAX);
      end
      widx(
          RAIL_PWM_DEAD
      ): begin
        legal = w[RAIL_PWM_DEAD_DEAD_RISE.lsb+:8] >= DT_W'(DEAD_TIME_MIN) &&
            w[RAIL_PWM_DEAD_DEAD_FALL.lsb+:8] >= DT_W'(DEAD_TIME_MIN);
      end
      widx(
          RAIL_REF_TARGET
      ): begin
        legal = w[RAIL_REF_TARGET_SLEW.lsb+:6] >= 6'(SLEW_MIN) &&
            w[RAIL_REF_TARGET_SLEW.lsb+:6] <= 6'(SLEW_MAX) &&
            w[RAIL_REF_TARGET_SS_SLEW.lsb+:6] >= 6'(SLEW_MIN) &&
            w[RAIL_REF_TARGET_SS_SLEW.lsb+:6] <= 6'(SLEW_MAX);
      end
      widx(
          RAIL_AFE
      ): begin
        legal = w[RAIL_AFE_STALE_WINDOW.lsb+:8] >= 8'(STALE_WINDOW_MIN);
      end
      widx(
          RAIL_COMP_INT
      ): begin
        legal = $signed(w[RAIL_COMP_INT_INT_LO.lsb+:16]) <=
            $signed(w[RAIL_COMP_INT_INT_HI.lsb+:16]);
      end
      widx(
          RAIL_PHM_CTRL
      ): begin
        legal = w[RAIL_PHM_CTRL_N_MIN.lsb+:5] >= 5'd1 &&
            w[RAIL_PHM_CTRL_N_MAX.lsb+:5] <= PHASE_CNT_W'(NUM_PHASES) &&
            w[RAIL_PHM_CTRL_N_MIN.lsb+:5] <= w[RAIL_PHM_CTRL_N_MAX.lsb+:5];
      end
      widx(
          RAIL_PHM_LEVEL
      ): begin
        legal = w[RAIL_PHM_LEVEL_DROP_LEVEL.lsb+:12] < w[RAIL_PHM_LEVEL_ADD_LEVEL.lsb+:12];
      end
      widx(
          RAIL_PHM_LIGHT_LEVEL
      ): begin
        legal = w[RAIL_PHM_LIGHT_LEVEL_LIGHT_EXIT.lsb+:12] >
            w[RAIL_PHM_LIGHT_LEVEL_LIGHT_ENTRY.lsb+:12];
      end
      widx(
          RAIL_PROT_VOLT
      ): begin
        legal = w[RAIL_PROT_VOLT_UVP_LEVEL.lsb+:12] < w[RAIL_PROT_VOLT_OVP_LEVEL.lsb+:12];
      end
      default: legal = 1'b1;
    endcase
    return legal;
  endfunction

  function automatic logic glb_word_legal(word_idx_t index, word_t w);
    logic legal;
    legal = 1'b1;
    case (index)
      widx(
          GLB_BAL_CTRL
      ): begin
        legal = w[GLB_BAL_CTRL_TRIM_LIMIT.lsb+:12] <= 12'(TRIM_LIMIT_MAX);
      end
      widx(
          GLB_PROT_OTP
      ): begin
        legal = $signed(w[GLB_PROT_OTP_OTP_CLEAR.lsb+:12]) <
            $signed(w[GLB_PROT_OTP_OTP_LEVEL.lsb+:12]);
      end
      widx(
          GLB_PROT_UVLO
      ): begin
        legal = w[GLB_PROT_UVLO_UVLO_OFF.lsb+:12] < w[GLB_PROT_UVLO_UVLO_ON.lsb+:12];
      end
      widx(
          GLB_FVID_CFG
      ): begin
        legal = w[GLB_FVID_CFG_TIMEOUT.lsb+:16] >= 16'(FVID_TIMEOUT_MIN);
      end
      default: legal = 1'b1;
    endcase
    return legal;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
