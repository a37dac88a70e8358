package host_ref_pkg;

  typedef enum int {
    RW,
    SH,
    BK,
    RO,
    W1C,
    W1
  } acc_t;

  typedef enum int {
    ALWAYS,
    GATE_ATR,
    GATE_LIGHT,
    GATE_I2C
  } gate_t;

  // Error causes as ERR_INFO reports them
  localparam int C_NONE = 0;
  localparam int C_UNMAPPED = 1;
  localparam int C_READ_ONLY = 2;
  localparam int C_PENDING = 3;
  localparam int C_ACTIVE_BANK = 4;
  localparam int C_RAIL_ON = 5;
  localparam int C_RANGE = 6;

  localparam int GLOBAL = -1;  // block of a register
  localparam int PHASE = -2;

  typedef struct {
    string       name;
    int          addr;
    int          offset;  // within its block
    int          block;   // GLOBAL, PHASE or the rail index
    int          phase;
    acc_t        acc;
    gate_t       gate;
    logic [31:0] mask;    // bits that exist
    logic [31:0] reset;
  } reg_t;

  reg_t table_q[$];
  int by_addr[int];

  // One register with its fields as {lsb, width, reset} triples
  function automatic void add(string name, int offset, int block, int phase, acc_t acc, gate_t gate,
                              int fields[$]);
    reg_t r;
    r.name = name;
    r.offset = offset;
    r.block = block;
    r.phase = phase;
    r.addr = block == GLOBAL ? offset : block == PHASE ? 'h800 + 'h10 * phase + offset :
        'h400 + 'h100 * block + offset;
    r.acc = acc;
    r.gate = gate;
    r.mask = '0;
    r.reset = '0;
    for (int i = 0; i < fields.size(); i += 3) begin
      for (int b = 0; b < fields[i+1]; b++) r.mask[fields[i]+b] = 1'b1;
      r.reset |= 32'(fields[i+2]) << fields[i];
    end
    by_addr[r.addr] = table_q.size();
    table_q.push_back(r);
  endfunction

  // REGISTER TABLE
  function automatic void build();
    table_q.delete();
    by_addr.delete();

    add("ID", 'h000, GLOBAL, 0, RO, ALWAYS, '{0, 32, 'h56470001});
    add("BUILD", 'h004, GLOBAL, 0, RO, ALWAYS, '{0, 4, 0, 8, 5, 16});
    add("CMD", 'h008, GLOBAL, 0, W1, ALWAYS, '{0, 2, 0});
    add("EVENT", 'h00C, GLOBAL, 0, W1C, ALWAYS, '{0, 12, 0});
    add("STAGE_SEEN", 'h010, GLOBAL, 0, W1C, ALWAYS, '{0, 16, 0});
    add("STAGE_FAULT", 'h014, GLOBAL, 0, RO, ALWAYS, '{0, 16, 0});
    add("ERR_INFO", 'h018, GLOBAL, 0, RO, ALWAYS, '{0, 12, 0, 16, 3, 0, 24, 8, 0});
    add("LOG_COUNT", 'h020, GLOBAL, 0, RO, ALWAYS, '{0, 5, 0, 16, 16, 0});
    add("LOG_LO", 'h024, GLOBAL, 0, RO, ALWAYS, '{0, 32, 0});
    add("LOG_HI", 'h028, GLOBAL, 0, RO, ALWAYS, '{0, 32, 0});
    add("AFE_STAT", 'h02C, GLOBAL, 0, RO, ALWAYS, '{0, 16, 0, 16, 16, 0});
    add("AFE_LATE", 'h034, GLOBAL, 0, RO, ALWAYS, '{0, 16, 0});
    add("AFE_VT", 'h040, GLOBAL, 0, RW, ALWAYS, '{0, 16, 3200});
    add("AFE_VIN", 'h044, GLOBAL, 0, RW, ALWAYS, '{0, 12, 1024, 16, 10, 0});
    add("AFE_TEMP", 'h048, GLOBAL, 0, RW, ALWAYS, '{0, 10, 0});
    add("BAL_CTRL", 'h04C, GLOBAL, 0, RW, ALWAYS, '{0, 1, 0, 4, 4, 4, 16, 12, 64});
    add("BAL_TEMP", 'h050, GLOBAL, 0, RW, ALWAYS, '{0, 12, 800, 16, 8, 0});
    add("PROT_OTP", 'h054, GLOBAL, 0, RW, ALWAYS, '{0, 12, 1000, 16, 12, 840});
    add("PROT_UVLO", 'h058, GLOBAL, 0, RW, ALWAYS, '{0, 12, 1000, 16, 12, 900});
    add("TLM_CFG", 'h05C, GLOBAL, 0, RW, ALWAYS, '{0, 4, 6, 4, 4, 6, 8, 4, 6});
    add("I2C_CFG", 'h060, GLOBAL, 0, RW, GATE_I2C, '{0, 7, 'h60, 16, 16, 31250});
    add("I2C_STAT", 'h064, GLOBAL, 0, RO, GATE_I2C, '{0, 32, 0});
    add("FVID_CFG", 'h068, GLOBAL, 0, RW, ALWAYS, '{0, 16, 320});
    add("FVID_STAT", 'h06C, GLOBAL, 0, RO, ALWAYS, '{0, 32, 0});

    for (int r = 0; r < 2; r++) begin
      add("CTRL", 'h00, r, 0, RW, ALWAYS, '{0, 1, 0});
      add("RCMD", 'h04, r, 0, W1, ALWAYS, '{0, 3, 0});
      add("TARGET", 'h08, r, 0, RW, ALWAYS, '{0, 12, 0});
      add("STATUS", 'h0C, r, 0, RO, ALWAYS, '{0, 7, 0, 8, 3, 0});
      add("DAC", 'h10, r, 0, RO, ALWAYS, '{0, 12, 0, 16, 12, 0});
      add("PWM_PERIOD", 'h20, r, 0, SH, ALWAYS, '{0, 11, 640, 16, 8, 192});
      add("PWM_MIN", 'h24, r, 0, SH, ALWAYS, '{0, 8, 4, 8, 8, 4});
      add("PWM_DEAD", 'h28, r, 0, SH, ALWAYS, '{0, 8, 32, 8, 8, 32});
      add("REF_TARGET", 'h2C, r, 0, SH, ALWAYS, '{0, 12, 1600, 16, 6, 10, 24, 6, 5});
      add("REF_LL", 'h30, r, 0, SH, ALWAYS, '{0, 10, 0, 16, 4, 3});
      add("REF_SEQ", 'h34, r, 0, SH, ALWAYS, '{0, 16, 0, 16, 1, 0, 20, 4, 8, 24, 4, 0});
      add("AFE", 'h38, r, 0, SH, ALWAYS, '{0, 8, 0, 8, 8, 12, 16, 8, 8});
      add("COMP_INT", 'h3C, r, 0, SH, ALWAYS, '{0, 16, 0, 16, 16, 12288});
      add("PHM_CTRL", 'h40, r, 0, SH, ALWAYS, '{0, 1, 0, 8, 5, 8, 16, 5, 1, 24, 8, 16});
      add("PHM_LEVEL", 'h44, r, 0, SH, ALWAYS, '{0, 12, 240, 16, 12, 160});
      add("PHM_LIGHT", 'h48, r, 0, SH, GATE_LIGHT, '{0, 1, 0, 8, 8, 8});
      add("PHM_LIGHT_LEVEL", 'h4C, r, 0, SH, GATE_LIGHT, '{0, 12, 80, 16, 12, 160});
      add("ATR_CTRL", 'h50, r, 0, SH, GATE_ATR, '{0, 1, 0, 1, 1, 0, 8, 8, 10});
      add("ATR_LEVEL", 'h54, r, 0, SH, GATE_ATR, '{0, 8, 40, 8, 8, 20, 16, 8, 40, 24, 8, 20});
      add("ATR_TIME", 'h58, r, 0, SH, GATE_ATR, '{0, 12, 640, 16, 12, 320});
      add("PROT_VOLT", 'h5C, r, 0, SH, ALWAYS, '{0, 12, 2000, 16, 12, 1200});
      add("PROT_OCP", 'h60, r, 0, SH, ALWAYS, '{0, 12, 480, 16, 8, 4});
      add("PROT_TOCP", 'h64, r, 0, SH, ALWAYS, '{0, 16, 6400, 16, 8, 50});
      add("PROT_RESP", 'h68, r, 0, SH, ALWAYS, '{0, 1, 0, 1, 1, 0, 4, 4, 3, 16, 16, 1250});
      add("PROT_PGOOD", 'h6C, r, 0, SH, ALWAYS, '{0, 12, 4, 16, 12, 400});
      for (int b = 0; b < 2; b++) begin
        for (int c = 0; c < 5; c++) begin
          add($sformatf("BANK%0d_%0d", b, c), 'h80 + 'h20 * b + 4 * c, r, 0, BK, ALWAYS,
              '{0, 18, 0});
        end
      end
      add("COMP_STAT", 'hC0, r, 0, RO, ALWAYS, '{0, 19, 0});
      add("PHM_STAT", 'hC4, r, 0, RO, ALWAYS, '{0, 5, 0, 8, 1, 0, 16, 16, 0});
      add("ATR_STAT", 'hC8, r, 0, RO, GATE_ATR, '{0, 16, 0});
      add("PROT_STAT", 'hCC, r, 0, RO, ALWAYS, '{0, 5, 0, 8, 4, 0, 16, 9, 0});
      add("RAFE_STAT", 'hD0, r, 0, RO, ALWAYS, '{0, 32, 0});
      add("TLM_VI", 'hD4, r, 0, RO, ALWAYS, '{0, 32, 0});
      add("TLM_POUT", 'hD8, r, 0, RO, ALWAYS, '{0, 24, 0});
      add("TLM_VPEAK", 'hDC, r, 0, RO, ALWAYS, '{0, 32, 0});
      add("TLM_IPEAK", 'hE0, r, 0, RO, ALWAYS, '{0, 32, 0});
      add("TLM_ENERGY_LO", 'hE4, r, 0, RO, ALWAYS, '{0, 32, 0});
      add("TLM_ENERGY_HI", 'hE8, r, 0, RO, ALWAYS, '{0, 16, 0});
      add("TLM_PPEAK", 'hEC, r, 0, RO, ALWAYS, '{0, 24, 0});
      add("TLM_PVALLEY", 'hF0, r, 0, RO, ALWAYS, '{0, 24, 0});
    end

    for (int p = 0; p < 16; p++) begin
      add("PHASE_CTRL", 'h0, PHASE, p, RW, ALWAYS, '{0, 1, 0, 1, 1, 0});
      add("PHASE_IADC", 'h4, PHASE, p, RW, ALWAYS, '{0, 10, 128, 16, 12, 2048});
      add("PHASE_BAL", 'h8, PHASE, p, RW, ALWAYS, '{0, 8, 128, 16, 10, 512});
    end
  endfunction

  function automatic int unsigned bits(logic [31:0] w, int lsb, int width);
    return int'((w >> lsb) & ((64'd1 << width) - 1));
  endfunction

  function automatic int sbits(logic [31:0] w, int lsb, int width);
    int v;
    v = int'(bits(w, lsb, width));
    if (v >= (1 << (width - 1))) v -= (1 << width);
    return v;
  endfunction

  // LEGAL RANGES
  function automatic bit legal(string name, logic [31:0] w, bit rail1_en);
    case (name)
      "PWM_PERIOD": return bits(w, 0, 11) >= 160 && bits(w, 0, 11) <= 1067;
      "PWM_DEAD": return bits(w, 0, 8) >= 32 && bits(w, 8, 8) >= 32;
      "REF_TARGET":
      return bits(
          w, 16, 6
      ) >= 1 && bits(
          w, 16, 6
      ) <= 50 && bits(
          w, 24, 6
      ) >= 1 && bits(
          w, 24, 6
      ) <= 50;
      "AFE": return bits(w, 8, 8) >= 8;
      "COMP_INT": return sbits(w, 0, 16) <= sbits(w, 16, 16);
      "PHM_CTRL":
      return bits(w, 8, 5) <= 16 && bits(w, 16, 5) >= 1 && bits(w, 16, 5) <= bits(w, 8, 5);
      "PHM_LEVEL": return bits(w, 16, 12) < bits(w, 0, 12);
      "PHM_LIGHT_LEVEL": return bits(w, 16, 12) > bits(w, 0, 12);
      "PROT_VOLT": return bits(w, 16, 12) < bits(w, 0, 12);
      "BAL_CTRL": return bits(w, 16, 12) <= 2047;
      "PROT_OTP": return sbits(w, 16, 12) < sbits(w, 0, 12);
      "PROT_UVLO": return bits(w, 16, 12) < bits(w, 0, 12);
      "FVID_CFG": return bits(w, 0, 16) >= 16;
      "PHASE_CTRL": return rail1_en || !w[1];
      default: return 1'b1;
    endcase
  endfunction

endpackage
