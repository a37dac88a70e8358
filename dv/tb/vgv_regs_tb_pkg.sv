package vgv_regs_tb_pkg;

  // GLOBAL BLOCK
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CMD = 12'h008;
  localparam logic [11:0] REG_EVENT = 12'h00C;
  localparam logic [11:0] REG_STAGE_SEEN = 12'h010;
  localparam logic [11:0] REG_STAGE_FAULT = 12'h014;
  localparam logic [11:0] REG_ERR_INFO = 12'h018;
  localparam logic [11:0] REG_LOG_COUNT = 12'h020;
  localparam logic [11:0] REG_LOG_LO = 12'h024;
  localparam logic [11:0] REG_LOG_HI = 12'h028;
  localparam logic [11:0] REG_AFE_STAT = 12'h02C;
  localparam logic [11:0] REG_AFE_VT = 12'h040;
  localparam logic [11:0] REG_AFE_VIN = 12'h044;
  localparam logic [11:0] REG_AFE_TEMP = 12'h048;
  localparam logic [11:0] REG_BAL_CTRL = 12'h04C;
  localparam logic [11:0] REG_BAL_TEMP = 12'h050;
  localparam logic [11:0] REG_PROT_OTP = 12'h054;
  localparam logic [11:0] REG_PROT_UVLO = 12'h058;
  localparam logic [11:0] REG_TLM_CFG = 12'h05C;
  localparam logic [11:0] REG_I2C_CFG = 12'h060;
  localparam logic [11:0] REG_I2C_STAT = 12'h064;
  localparam logic [11:0] REG_FVID_CFG = 12'h068;
  localparam logic [11:0] REG_FVID_STAT = 12'h06C;

  // RAIL BLOCK OFFSETS
  localparam logic [11:0] RAIL_BASE = 12'h400;
  localparam logic [11:0] RAIL_STRIDE = 12'h100;
  localparam logic [11:0] R_CTRL = 12'h00;
  localparam logic [11:0] R_CMD = 12'h04;
  localparam logic [11:0] R_TARGET = 12'h08;
  localparam logic [11:0] R_STATUS = 12'h0C;
  localparam logic [11:0] R_DAC = 12'h10;
  localparam logic [11:0] R_PWM_PERIOD = 12'h20;
  localparam logic [11:0] R_PWM_MIN = 12'h24;
  localparam logic [11:0] R_PWM_DEAD = 12'h28;
  localparam logic [11:0] R_REF_TARGET = 12'h2C;
  localparam logic [11:0] R_REF_LL = 12'h30;
  localparam logic [11:0] R_REF_SEQ = 12'h34;
  localparam logic [11:0] R_AFE = 12'h38;
  localparam logic [11:0] R_COMP_INT = 12'h3C;
  localparam logic [11:0] R_PHM_CTRL = 12'h40;
  localparam logic [11:0] R_PHM_LEVEL = 12'h44;
  localparam logic [11:0] R_PHM_LIGHT = 12'h48;
  localparam logic [11:0] R_PHM_LIGHT_LEVEL = 12'h4C;
  localparam logic [11:0] R_ATR_CTRL = 12'h50;
  localparam logic [11:0] R_ATR_LEVEL = 12'h54;
  localparam logic [11:0] R_ATR_TIME = 12'h58;
  localparam logic [11:0] R_PROT_VOLT = 12'h5C;
  localparam logic [11:0] R_PROT_OCP = 12'h60;
  localparam logic [11:0] R_PROT_TOCP = 12'h64;
  localparam logic [11:0] R_PROT_RESP = 12'h68;
  localparam logic [11:0] R_PROT_PGOOD = 12'h6C;
  localparam logic [11:0] R_BANK0 = 12'h80;  // KI, B0, B1, A1, A2 at steps of 4
  localparam logic [11:0] R_BANK1 = 12'hA0;
  localparam logic [11:0] R_COMP_STAT = 12'hC0;
  localparam logic [11:0] R_PHM_STAT = 12'hC4;
  localparam logic [11:0] R_ATR_STAT = 12'hC8;
  localparam logic [11:0] R_PROT_STAT = 12'hCC;
  localparam logic [11:0] R_AFE_STAT = 12'hD0;
  localparam logic [11:0] R_TLM_VI = 12'hD4;
  localparam logic [11:0] R_TLM_POUT = 12'hD8;
  localparam logic [11:0] R_TLM_VPEAK = 12'hDC;
  localparam logic [11:0] R_TLM_IPEAK = 12'hE0;
  localparam logic [11:0] R_TLM_ENERGY_LO = 12'hE4;
  localparam logic [11:0] R_TLM_ENERGY_HI = 12'hE8;
  localparam logic [11:0] R_TLM_PPEAK = 12'hEC;
  localparam logic [11:0] R_TLM_PVALLEY = 12'hF0;

  // PHASE BLOCK OFFSETS
  localparam logic [11:0] PHASE_BASE = 12'h800;
  localparam logic [11:0] PHASE_STRIDE = 12'h010;
  localparam logic [11:0] P_CTRL = 12'h0;
  localparam logic [11:0] P_IADC = 12'h4;
  localparam logic [11:0] P_BAL = 12'h8;

  // FIELDS
  localparam int CMD_COMMIT = 0;
  localparam int CMD_SWAP = 1;
  localparam int CMD_FAULT_CLEAR = 2;
  localparam int STATUS_RUN = 3;
  localparam int STATUS_SS_DONE = 4;
  localparam int STATUS_RAMP_BUSY = 5;
  localparam int STATUS_BANK_SEL = 8;
  localparam int STATUS_COMMIT_PENDING = 9;
  localparam int STATUS_SWAP_PENDING = 10;
  localparam int EVENT_ACCESS_ERR = 9;

  // REFUSAL CAUSES
  localparam int CAUSE_UNMAPPED = 1;
  localparam int CAUSE_READ_ONLY = 2;
  localparam int CAUSE_PENDING = 3;
  localparam int CAUSE_ACTIVE_BANK = 4;
  localparam int CAUSE_RAIL_ON = 5;
  localparam int CAUSE_RANGE = 6;

  function automatic logic [11:0] rail_reg(int rail, logic [11:0] offset);
    return RAIL_BASE + RAIL_STRIDE * 12'(rail) + offset;
  endfunction

  function automatic logic [11:0] phase_reg(int phase, logic [11:0] offset);
    return PHASE_BASE + PHASE_STRIDE * 12'(phase) + offset;
  endfunction

  function automatic logic [11:0] bank_reg(int rail, int bank, int index);
    return rail_reg(rail, (bank == 0) ? R_BANK0 : R_BANK1) + 12'(4 * index);
  endfunction

endpackage
