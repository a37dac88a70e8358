module tb_host
  import vgv_pkg::*;
  import host_ref_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);

  localparam int WATCHDOG = 400000;
  localparam int GLOBAL_EVENT = 'h00C;
  localparam int GLOBAL_ERR_INFO = 'h018;
  localparam int DRIVE = 1;  // drive skew after the rising edge

  logic        clk = 1'b0;
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  vgv_cfg_if cfg ();
  vgv_stat_if stat ();
  vgv_rail_if rail ();
  vgv_safe_if safe ();
  vgv_vid_if vid ();

  vgv_host #(
      .RAIL1_EN     (RAIL1_EN),
      .ATR_EN       (ATR_EN),
      .LIGHT_LOAD_EN(LIGHT_LOAD_EN),
      .I2C_EN       (I2C_EN)
  ) u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .scl    (1'b1),
      .sda_in (1'b1),
      .sda_oe (),
      .fvid_clk(1'b0),
      .fvid_data_in(1'b1),
      .fvid_data_oe(),
      .fvid_alert_oe(),
      .cfg    (cfg),
      .stat   (stat),
      .rail   (rail),
      .safe   (safe),
      .vid    (vid)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  int errors = 0;
  int checks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  function automatic void fail(string what);
    errors++;
    if (errors < 30) $display("ERROR: cycle %0d: %s", cycle, what);
  endfunction

  function automatic void expect_eq(longint actual, longint expected, string what);
    checks++;
    if (actual != expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
  endfunction

  // ---------------------------------------------------------------------
  // STATUS INPUTS
  // ---------------------------------------------------------------------

  task automatic status_clear();
    stat.afe_rail = '0;
    stat.afe = '0;
    stat.comp = '0;
    stat.phm = '0;
    stat.atr = '0;
    stat.prot = '0;
    stat.tlm = '0;
    stat.wrap = '0;
    stat.stage_fault = '0;
    stat.log_valid = 1'b0;
    stat.log_head = '0;
    stat.log_count = '0;
    stat.log_dropped = '0;
    rail.state = '{default: RAIL_OFF};
    rail.run = '0;
    rail.ss_done = '0;
    rail.ramp_busy = '0;
    rail.settled = '0;
    rail.dac = '0;
    rail.vref = '0;
    safe.safe = '0;
    safe.safe_low = '0;
    safe.shutdown = '0;
    safe.pgood = '0;
  endtask

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  // Random unit status; the rail states stay off so phase writes stay legal
  task automatic status_random();
    stat.afe_rail = {$urandom(), $urandom()};
    stat.afe = $urandom();
    stat.comp = {$urandom(), $urandom()};
    stat.phm = {$urandom(), $urandom()};
    stat.atr = $urandom();
    stat.prot = {$urandom(), $urandom()};
    stat.tlm = {rand64(), rand64(), rand64(), rand64(), rand64(), rand64(), rand64()};
    stat.stage_fault = 16'($urandom());
    rail.run = 2'($urandom());
    rail.ss_done = 2'($urandom());
    rail.ramp_busy = 2'($urandom());
    rail.dac = 24'($urandom());
    rail.vref = 24'($urandom());
    safe.pgood = 2'($urandom());
  endtask

  // ---------------------------------------------------------------------
  // APB MASTER
  // Inputs change DRIVE after the rising edge; the transfer completes at
  // the rising edge that ends the cycle with PREADY high.
  // ---------------------------------------------------------------------

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #(DRIVE);
  endtask

  task automatic apb_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  endtask

  int unsigned last_done;  // completion cycle of the last transfer

  task automatic apb(input bit write, input int addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waited;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = write ? wdata : 32'($urandom());
    pstrb = write ? strb : 4'b0000;
    pprot = 3'($urandom());
    tick();
    penable = 1'b1;
    waited  = 0;
    do begin
      tick();
      waited++;
      if (waited > 8) begin
        fail("PREADY never rose");
        break;
      end
    end while (!pready);
    last_done = cycle;
    rdata = prdata;
    err = pslverr;
    tick();
    apb_idle();
  endtask

  task automatic wr(int addr, logic [31:0] data, bit exp_err = 0, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, strb, rdata, err);
    expect_eq(err, exp_err, $sformatf("PSLVERR of write 0x%03h", addr));
  endtask

  task automatic rd(int addr, output logic [31:0] data, input bit exp_err = 0);
    bit err;
    apb(1'b0, addr, '0, '0, data, err);
    expect_eq(err, exp_err, $sformatf("PSLVERR of read 0x%03h", addr));
  endtask

  task automatic rd_expect(int addr, logic [31:0] expected, string what);
    logic [31:0] data;
    rd(addr, data);
    expect_eq(data, expected, what);
  endtask

  function automatic int rail_addr(int r, int offset);
    return 'h400 + 'h100 * r + offset;
  endfunction

  function automatic int phase_addr(int p, int offset);
    return 'h800 + 'h10 * p + offset;
  endfunction

  // ---------------------------------------------------------------------
  // REFERENCE MODEL
  // Updated at every rising edge from what the ports show in the cycle
  // that the edge ends, in the order of the register file: response
  // check, access, wraps, then events.
  // ---------------------------------------------------------------------

  logic        [31:0] m_val           [int];  // RW, SH shadow and BK words by address
  logic        [31:0] m_act           [int];  // SH active words
  bit                 m_commit_pending[2];
  bit                 m_swap_pending  [2];
  int unsigned        m_commit_cycle  [2];
  int unsigned        m_swap_cycle    [2];
  bit                 m_bank_sel      [2];
  logic        [11:0] m_event;
  logic        [15:0] m_seen;
  logic        [11:0] m_err_addr;
  int                 m_err_cause;
  int                 m_err_count;
  logic        [31:0] m_log_hi;
  bit                 m_log_pop;
  logic        [15:0] m_energy_hi     [2];
  logic        [ 1:0] m_pgood_prev;
  logic        [ 1:0] m_target_valid;
  logic        [ 1:0] m_fault_clear;
  logic        [11:0] m_target        [2];
  bit                 m_tlm_clear;

  bit                 sb_waiting;
  bit                 sb_expect;
  logic        [31:0] sb_rdata;
  bit                 sb_err;
  int                 sb_responses;

  function automatic bit gated(reg_t r);
    if (r.block == 1 && !RAIL1_EN) return 1'b1;
    if (r.gate == GATE_ATR && !ATR_EN) return 1'b1;
    if (r.gate == GATE_LIGHT && !LIGHT_LOAD_EN) return 1'b1;
    if (r.gate == GATE_I2C && !I2C_EN) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void model_reset();
    foreach (table_q[i]) begin
      reg_t r = table_q[i];
      if (r.acc == RW || r.acc == SH || r.acc == BK) begin
        m_val[r.addr] = gated(r) ? '0 : r.reset;
        m_act[r.addr] = m_val[r.addr];
      end
    end
    for (int k = 0; k < 2; k++) begin
      m_commit_pending[k] = 0;
      m_swap_pending[k] = 0;
      m_bank_sel[k] = 0;
      m_energy_hi[k] = '0;
      m_target[k] = '0;
    end
    m_event = '0;
    m_seen = '0;
    m_err_addr = '0;
    m_err_cause = 0;
    m_err_count = 0;
    m_log_hi = '0;
    m_log_pop = 0;
    m_pgood_prev = '0;
    m_target_valid = '0;
    m_fault_clear = '0;
    m_tlm_clear = 0;
  endfunction

  function automatic bit rail_on(int r);
    if (r == 1 && !RAIL1_EN) return 1'b0;
    return m_val[rail_addr(r, 'h00)][0] || rail.state[r] != RAIL_OFF;
  endfunction

  // Read value of a register as the register map defines it
  function automatic logic [31:0] model_read(reg_t r, bit capture);
    int k;
    k = r.block;
    if (gated(r)) return '0;
    case (r.acc)
      RW, SH, BK: return m_val[r.addr];
      W1: return '0;
      W1C: return r.name == "EVENT" ? 32'(m_event) : 32'(m_seen);
      default: ;
    endcase
    case (r.name)
      "ID": return 32'h5647_0001;
      "BUILD":
      return 32'(16 << 8) | 32'(I2C_EN) << 3 | 32'(LIGHT_LOAD_EN) << 2 | 32'(ATR_EN) << 1 |
          32'(RAIL1_EN);
      "STAGE_FAULT": return 32'(stat.stage_fault);
      "ERR_INFO": return 32'(m_err_count) << 24 | 32'(m_err_cause) << 16 | 32'(m_err_addr);
      "LOG_COUNT": return {stat.log_dropped, 11'd0, stat.log_count};
      "LOG_LO": begin
        if (capture) m_log_hi = stat.log_head[63:32];
        return stat.log_head[31:0];
      end
      "LOG_HI": return m_log_hi;
      "AFE_STAT": return {stat.afe.req_drop, stat.afe.tag_mismatch};
      "AFE_LATE": return 32'(stat.afe.late_count);
      "I2C_STAT", "FVID_STAT": return '0;
      "STATUS":
      return 32'(rail.state[k]) | 32'(rail.run[k]) << 3 | 32'(rail.ss_done[k]) << 4 |
          32'(rail.ramp_busy[k]) << 5 | 32'(safe.pgood[k]) << 6 | 32'(m_bank_sel[k]) << 8 |
          32'(m_commit_pending[k]) << 9 | 32'(m_swap_pending[k]) << 10;
      "DAC": return 32'(rail.dac[k]) | 32'(rail.vref[k]) << 16;
      "COMP_STAT":
      return 32'(stat.comp[k].duty) | 32'(stat.comp[k].clamp_hi) << 16 |
          32'(stat.comp[k].clamp_lo) << 17 | 32'(stat.comp[k].int_bound) << 18;
      "PHM_STAT":
      return 32'(stat.phm[k].count) | 32'(stat.phm[k].light) << 8 |
          32'(stat.phm[k].add_events) << 16 | 32'(stat.phm[k].drop_events) << 24;
      "ATR_STAT": return 32'(stat.atr[k].ins_events) | 32'(stat.atr[k].unl_events) << 8;
      "PROT_STAT":
      return 32'(stat.prot[k].cause) | 32'(stat.prot[k].latched) << 4 |
          32'(stat.prot[k].retry_count) << 8 | 32'(stat.prot[k].flags) << 16;
      "RAFE_STAT": return {stat.afe_rail[k].drop_count, stat.afe_rail[k].stale_count};
      "TLM_VI": return {stat.tlm[k].iout, stat.tlm[k].vout};
      "TLM_POUT": return 32'(stat.tlm[k].pout);
      "TLM_VPEAK": return {stat.tlm[k].vout_valley, stat.tlm[k].vout_peak};
      "TLM_IPEAK": return {stat.tlm[k].iout_valley, stat.tlm[k].iout_peak};
      "TLM_PPEAK": return 32'(stat.tlm[k].pout_peak);
      "TLM_PVALLEY": return 32'(stat.tlm[k].pout_valley);
      "TLM_ENERGY_LO": begin
        if (capture) m_energy_hi[k] = stat.tlm[k].energy[47:32];
        return stat.tlm[k].energy[31:0];
      end
      "TLM_ENERGY_HI": return 32'(m_energy_hi[k]);
      default: return 'x;
    endcase
  endfunction

  // One access in its first access cycle; returns the expected response
  function automatic void model_access(bit write, int addr, logic [31:0] wdata, logic [3:0] strb,
                                       output logic [31:0] rdata, output bit err);
    reg_t        r;
    int          cause;
    int          k;
    logic [31:0] bytes;
    logic [31:0] merged;

    rdata = '0;
    cause = C_NONE;
    bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};

    if (!by_addr.exists(addr & 'hFFC)) begin
      cause = C_UNMAPPED;
    end else begin
      r = table_q[by_addr[addr&'hFFC]];
      k = r.block;
      if (!write) begin
        rdata = model_read(r, 1'b1);
      end else if (!gated(r)) begin
        merged = ((model_read(r, 1'b0) & ~bytes) | (wdata & bytes)) & r.mask;
        case (r.acc)
          RO: cause = C_READ_ONLY;
          SH: begin
            if (m_commit_pending[k]) cause = C_PENDING;
            else if (!legal(r.name, merged, RAIL1_EN)) cause = C_RANGE;
          end
          BK: begin
            if (((r.offset - 'h80) / 'h20) == int'(m_bank_sel[k])) cause = C_ACTIVE_BANK;
            else if (m_swap_pending[k]) cause = C_PENDING;
          end
          W1: begin
            if (r.name == "RCMD" && ((merged[0] && m_commit_pending[k]) ||
                                     (merged[1] && m_swap_pending[k]))) begin
              cause = C_PENDING;
            end
          end
          RW: begin
            if (r.name == "PHASE_CTRL" && (rail_on(0) || rail_on(1))) cause = C_RAIL_ON;
            else if (!legal(r.name, merged, RAIL1_EN)) cause = C_RANGE;
          end
          default: ;
        endcase

        if (cause == C_NONE) begin
          case (r.acc)
            RW, SH, BK: m_val[r.addr] = merged;
            W1C: begin
              if (r.name == "EVENT") m_event &= ~12'(wdata & bytes);
              else m_seen &= ~16'(wdata & bytes);
            end
            W1: begin
              if (r.name == "CMD") begin
                m_tlm_clear = merged[0];
                m_log_pop   = merged[1];
              end else begin
                if (merged[0]) begin
                  m_commit_pending[k] = 1;
                  m_commit_cycle[k]   = cycle + 1;
                end
                if (merged[1]) begin
                  m_swap_pending[k] = 1;
                  m_swap_cycle[k]   = cycle + 1;
                end
                m_fault_clear[k] = merged[2];
              end
            end
            default: ;
          endcase
          if (r.name == "TARGET") begin
            m_target_valid[k] = 1'b1;
            m_target[k] = merged[11:0];
          end
        end
      end
    end

    err = cause != C_NONE;
    if (err) begin
      rdata = '0;
      m_err_addr = 12'(addr);
      m_err_cause = cause;
      if (m_err_count < 255) m_err_count++;
      m_event[9] = 1'b1;
    end
  endfunction

  // Wraps and events of one cycle
  function automatic void model_cycle();
    for (int k = 0; k < 2; k++) begin
      if (k == 1 && !RAIL1_EN) continue;
      if (stat.wrap[k] && m_commit_pending[k] && cycle >= m_commit_cycle[k] + 8) begin
        m_commit_pending[k] = 0;
        foreach (table_q[i]) begin
          if (table_q[i].block == k && table_q[i].acc == SH) begin
            m_act[table_q[i].addr] = m_val[table_q[i].addr];
          end
        end
        m_event[k] = 1'b1;
      end
      if (stat.wrap[k] && m_swap_pending[k] && cycle >= m_swap_cycle[k] + 8) begin
        m_swap_pending[k] = 0;
        m_bank_sel[k] = !m_bank_sel[k];
        m_event[2+k] = 1'b1;
      end
      if (rail.settled[k]) m_event[4+k] = 1'b1;
      if (m_pgood_prev[k] && !safe.pgood[k]) m_event[6+k] = 1'b1;
    end
    m_pgood_prev = safe.pgood;
    if (stat.log_valid) begin
      m_event[8] = 1'b1;
    end
    m_seen |= stat.stage_fault;
  endfunction

  // Every unit setting against the model, field by field
  function automatic void check_cfg();
    for (int k = 0; k < 2; k++) begin
      logic [31:0] w;
      w = m_act[rail_addr(k, 'h20)];
      expect_eq(cfg.pwm[k].period, bits(w, 0, 11), $sformatf("pwm[%0d].period", k));
      expect_eq(cfg.pwm[k].max_duty, bits(w, 16, 8), $sformatf("pwm[%0d].max_duty", k));
      w = m_act[rail_addr(k, 'h24)];
      expect_eq(cfg.pwm[k].min_on, bits(w, 0, 8), "pwm.min_on");
      expect_eq(cfg.pwm[k].min_off, bits(w, 8, 8), "pwm.min_off");
      w = m_act[rail_addr(k, 'h28)];
      expect_eq(cfg.pwm[k].dead_rise, bits(w, 0, 8), "pwm.dead_rise");
      expect_eq(cfg.pwm[k].dead_fall, bits(w, 8, 8), "pwm.dead_fall");
      w = m_act[rail_addr(k, 'h2C)];
      expect_eq(cfg.refc[k].boot_target, bits(w, 0, 12), "refc.boot_target");
      expect_eq(cfg.refc[k].slew, bits(w, 16, 6), "refc.slew");
      expect_eq(cfg.refc[k].ss_slew, bits(w, 24, 6), "refc.ss_slew");
      w = m_act[rail_addr(k, 'h30)];
      expect_eq(cfg.refc[k].r_ll, bits(w, 0, 10), "refc.r_ll");
      expect_eq(cfg.refc[k].ll_filter, bits(w, 16, 4), "refc.ll_filter");
      w = m_act[rail_addr(k, 'h34)];
      expect_eq(cfg.refc[k].seq_delay, bits(w, 0, 16), "refc.seq_delay");
      expect_eq(cfg.refc[k].seq_after, bits(w, 16, 1), "refc.seq_after");
      expect_eq(cfg.refc[k].ss_taper, bits(w, 20, 4), "refc.ss_taper");
      expect_eq(cfg.refc[k].vid_taper, bits(w, 24, 4), "refc.vid_taper");
      w = m_act[rail_addr(k, 'h38)];
      expect_eq($unsigned(cfg.afe_rail[k].err_offset), bits(w, 0, 8), "afe_rail.err_offset");
      expect_eq(cfg.afe_rail[k].stale_window, bits(w, 8, 8), "afe_rail.stale_window");
      expect_eq(cfg.afe_rail[k].sense_count, bits(w, 16, 8), "afe_rail.sense_count");
      w = m_act[rail_addr(k, 'h3C)];
      expect_eq($unsigned(cfg.comp[k].int_lo), bits(w, 0, 16), "comp.int_lo");
      expect_eq($unsigned(cfg.comp[k].int_hi), bits(w, 16, 16), "comp.int_hi");
      w = m_act[rail_addr(k, 'h40)];
      expect_eq(cfg.phm[k].auto_en, bits(w, 0, 1), "phm.auto_en");
      expect_eq(cfg.phm[k].n_max, bits(w, 8, 5), "phm.n_max");
      expect_eq(cfg.phm[k].n_min, bits(w, 16, 5), "phm.n_min");
      expect_eq(cfg.phm[k].dwell, bits(w, 24, 8), "phm.dwell");
      w = m_act[rail_addr(k, 'h44)];
      expect_eq(cfg.phm[k].add_level, bits(w, 0, 12), "phm.add_level");
      expect_eq(cfg.phm[k].drop_level, bits(w, 16, 12), "phm.drop_level");
      w = m_act[rail_addr(k, 'h48)];
      expect_eq(cfg.phm[k].light_en, bits(w, 0, 1), "phm.light_en");
      expect_eq(cfg.phm[k].de_ratio, bits(w, 8, 8), "phm.de_ratio");
      w = m_act[rail_addr(k, 'h4C)];
      expect_eq(cfg.phm[k].light_entry, bits(w, 0, 12), "phm.light_entry");
      expect_eq(cfg.phm[k].light_exit, bits(w, 16, 12), "phm.light_exit");
      w = m_act[rail_addr(k, 'h50)];
      expect_eq(cfg.atr[k].enable, bits(w, 0, 1), "atr.enable");
      expect_eq(cfg.atr[k].blank_low, bits(w, 1, 1), "atr.blank_low");
      expect_eq(cfg.atr[k].exit_band, bits(w, 8, 8), "atr.exit_band");
      w = m_act[rail_addr(k, 'h54)];
      expect_eq(cfg.atr[k].ins_level, bits(w, 0, 8), "atr.ins_level");
      expect_eq(cfg.atr[k].ins_slope, bits(w, 8, 8), "atr.ins_slope");
      expect_eq(cfg.atr[k].unl_level, bits(w, 16, 8), "atr.unl_level");
      expect_eq(cfg.atr[k].unl_slope, bits(w, 24, 8), "atr.unl_slope");
      w = m_act[rail_addr(k, 'h58)];
      expect_eq(cfg.atr[k].max_time, bits(w, 0, 12), "atr.max_time");
      expect_eq(cfg.atr[k].lockout, bits(w, 16, 12), "atr.lockout");
      w = m_act[rail_addr(k, 'h5C)];
      expect_eq(cfg.prot[k].ovp_level, bits(w, 0, 12), "prot.ovp_level");
      expect_eq(cfg.prot[k].uvp_level, bits(w, 16, 12), "prot.uvp_level");
      w = m_act[rail_addr(k, 'h60)];
      expect_eq(cfg.prot[k].ocp_level, bits(w, 0, 12), "prot.ocp_level");
      expect_eq(cfg.prot[k].cbc_count, bits(w, 16, 8), "prot.cbc_count");
      w = m_act[rail_addr(k, 'h64)];
      expect_eq(cfg.prot[k].tocp_level, bits(w, 0, 16), "prot.tocp_level");
      expect_eq(cfg.prot[k].pgood_band, bits(w, 16, 8), "prot.pgood_band");
      w = m_act[rail_addr(k, 'h68)];
      expect_eq(cfg.prot[k].latch_off, bits(w, 0, 1), "prot.latch_off");
      expect_eq(cfg.prot[k].ovp_low, bits(w, 1, 1), "prot.ovp_low");
      expect_eq(cfg.prot[k].retries, bits(w, 4, 4), "prot.retries");
      expect_eq(cfg.prot[k].hiccup_time, bits(w, 16, 16), "prot.hiccup_time");
      w = m_act[rail_addr(k, 'h6C)];
      expect_eq(cfg.prot[k].pgood_delay, bits(w, 0, 12), "prot.pgood_delay");
      expect_eq(cfg.prot[k].pgood_filter, bits(w, 16, 12), "prot.pgood_filter");

      for (int b = 0; b < 2; b++) begin
        expect_eq($unsigned(cfg.bank[k][b].ki), bits(m_val[rail_addr(k, 'h80+'h20*b)], 0, 18),
                  "bank.ki");
        expect_eq($unsigned(cfg.bank[k][b].b0), bits(m_val[rail_addr(k, 'h84+'h20*b)], 0, 18),
                  "bank.b0");
        expect_eq($unsigned(cfg.bank[k][b].b1), bits(m_val[rail_addr(k, 'h88+'h20*b)], 0, 18),
                  "bank.b1");
        expect_eq($unsigned(cfg.bank[k][b].a1), bits(m_val[rail_addr(k, 'h8C+'h20*b)], 0, 18),
                  "bank.a1");
        expect_eq($unsigned(cfg.bank[k][b].a2), bits(m_val[rail_addr(k, 'h90+'h20*b)], 0, 18),
                  "bank.a2");
      end
      expect_eq(cfg.bank_sel[k], m_bank_sel[k], $sformatf("bank_sel[%0d]", k));
      expect_eq(cfg.rail_enable[k], m_val[rail_addr(k, 'h00)][0], "rail_enable");
      expect_eq(cfg.target_valid[k], m_target_valid[k], "target_valid");
      expect_eq(cfg.target[k], m_target[k], "target");
      expect_eq(cfg.fault_clear[k], m_fault_clear[k], "fault_clear");
    end

    for (int p = 0; p < 16; p++) begin
      logic [31:0] w;
      w = m_val[phase_addr(p, 'h0)];
      expect_eq(cfg.phase[p].enable, w[0], "phase.enable");
      expect_eq(cfg.phase[p].rail, w[1], "phase.rail");
      w = m_val[phase_addr(p, 'h4)];
      expect_eq($unsigned(cfg.phase[p].iadc_offset), bits(w, 0, 10), "phase.iadc_offset");
      expect_eq(cfg.phase[p].iadc_gain, bits(w, 16, 12), "phase.iadc_gain");
      w = m_val[phase_addr(p, 'h8)];
      expect_eq(cfg.phase[p].bal_weight, bits(w, 0, 8), "phase.bal_weight");
      expect_eq(cfg.phase[p].bal_gain, bits(w, 16, 10), "phase.bal_gain");
    end

    expect_eq(cfg.afe.vt_interval, bits(m_val['h040], 0, 16), "afe.vt_interval");
    expect_eq(cfg.afe.vin_gain, bits(m_val['h044], 0, 12), "afe.vin_gain");
    expect_eq($unsigned(cfg.afe.vin_offset), bits(m_val['h044], 16, 10), "afe.vin_offset");
    expect_eq($unsigned(cfg.afe.temp_offset), bits(m_val['h048], 0, 10), "afe.temp_offset");
    expect_eq(cfg.bal.enable, bits(m_val['h04C], 0, 1), "bal.enable");
    expect_eq(cfg.bal.gain_shift, bits(m_val['h04C], 4, 4), "bal.gain_shift");
    expect_eq($unsigned(cfg.bal.trim_limit), bits(m_val['h04C], 16, 12), "bal.trim_limit");
    expect_eq(cfg.bal.temp_knee, bits(m_val['h050], 0, 12), "bal.temp_knee");
    expect_eq(cfg.bal.derate_slope, bits(m_val['h050], 16, 8), "bal.derate_slope");
    expect_eq(cfg.prot_glb.otp_level, bits(m_val['h054], 0, 12), "prot_glb.otp_level");
    expect_eq(cfg.prot_glb.otp_clear, bits(m_val['h054], 16, 12), "prot_glb.otp_clear");
    expect_eq(cfg.prot_glb.uvlo_on, bits(m_val['h058], 0, 12), "prot_glb.uvlo_on");
    expect_eq(cfg.prot_glb.uvlo_off, bits(m_val['h058], 16, 12), "prot_glb.uvlo_off");
    expect_eq(cfg.tlm.vout_shift, bits(m_val['h05C], 0, 4), "tlm.vout_shift");
    expect_eq(cfg.tlm.iout_shift, bits(m_val['h05C], 4, 4), "tlm.iout_shift");
    expect_eq(cfg.tlm.pout_shift, bits(m_val['h05C], 8, 4), "tlm.pout_shift");
    expect_eq(cfg.tlm_clear, m_tlm_clear, "tlm_clear");
    expect_eq(stat.log_pop, m_log_pop, "log_pop");
    expect_eq(vid.valid, 0, "vid.valid");
  endfunction

  // SCOREBOARD
  always @(posedge clk) begin
    if (!rst_n) begin
      expect_eq(pready, 0, "PREADY in reset");
      model_reset();
      sb_waiting = 0;
      sb_expect  = 0;
    end else begin
      check_cfg();
      m_target_valid = '0;
      m_fault_clear = '0;
      m_tlm_clear = 0;
      m_log_pop = 0;

      if (pready) begin
        expect_eq(sb_expect, 1, "PREADY without an access");
        expect_eq(prdata, sb_rdata, $sformatf("PRDATA of 0x%03h", paddr));
        expect_eq(pslverr, sb_err, $sformatf("PSLVERR of 0x%03h", paddr));
        sb_responses++;
      end
      sb_expect = 0;

      if (psel && !penable) begin
        sb_waiting = 1;
      end else if (psel && penable && sb_waiting) begin
        sb_waiting = 0;
        sb_expect  = 1;
        model_access(pwrite, int'(paddr), pwdata, pstrb, sb_rdata, sb_err);
      end

      model_cycle();
    end
  end

  // ---------------------------------------------------------------------
  // DIRECTED TESTS
  // ---------------------------------------------------------------------

  task automatic do_reset(int cycles = 4);
    rst_n = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  // Wrap strobe of one rail in the next cycle only
  task automatic wrap_pulse(int r);
    stat.wrap[r] = 1'b1;
    tick();
    stat.wrap[r] = 1'b0;
  endtask

  function automatic logic [31:0] legal_value(reg_t r);
    logic [31:0] w;
    do begin
      w = $urandom() & r.mask;
    end while (!legal(
        r.name, w, RAIL1_EN
    ));
    return w;
  endfunction

  task automatic test_reset_values();
    logic [31:0] data;
    $display("test: reset values");
    foreach (table_q[i]) begin
      reg_t r = table_q[i];
      if (r.acc == W1 || r.acc == W1C) continue;
      rd(r.addr, data);
      if (gated(r)) expect_eq(data, 0, {"gated ", r.name});
      else if (r.acc != RO) expect_eq(data, r.reset, {"reset of ", r.name});
      else if (r.name == "BUILD")
        expect_eq(data[12:0], {5'd16, 4'b0, I2C_EN, LIGHT_LOAD_EN, ATR_EN, RAIL1_EN}, "BUILD");
      else expect_eq(data, r.reset, {"reset of ", r.name});
    end
  endtask

  task automatic test_access_types();
    logic [31:0] data, w;
    $display("test: access types");
    foreach (table_q[i]) begin
      reg_t r = table_q[i];
      case (r.acc)
        RW: begin
          if (r.name == "CTRL" || r.name == "PHASE_CTRL") continue;
          w = legal_value(r);
          wr(r.addr, w);
          rd_expect(r.addr, gated(r) ? 0 : w, {"RW readback ", r.name});
        end
        SH: begin
          w = legal_value(r);
          wr(r.addr, w);
          rd_expect(r.addr, gated(r) ? 0 : w, {"SH readback ", r.name});
        end
        BK: begin
          w = $urandom() & r.mask;
          wr(r.addr, w, !gated(r) && r.offset < 'hA0);
          rd_expect(r.addr, gated(r) || r.offset < 'hA0 ? 0 : w, {"BK readback ", r.name});
        end
        RO: wr(r.addr, $urandom(), !gated(r));
        W1: rd_expect(r.addr, 0, {"W1 reads 0 ", r.name});
        default: ;
      endcase
    end
  endtask

  task automatic test_unmapped();
    int addrs[$] = '{
        'h01C,
        'h030,
        'h070,
        'h0FC,
        'h100,
        'h3FC,
        'h014 + 'h400,
        'h018 + 'h400,
        'h070 + 'h400,
        'h094 + 'h400,
        'h0BC + 'h500,
        'h0F4 + 'h500,
        'h600,
        'h7FC,
        'h80C,
        'h8FC,
        'h900,
        'hFFC
    };
    logic [31:0] data;
    $display("test: unmapped");
    foreach (addrs[i]) begin
      rd(addrs[i], data, 1);
      expect_eq(data, 0, "refused read data");
      wr(addrs[i], $urandom(), 1);
    end
    rd(GLOBAL_ERR_INFO, data);
    expect_eq(data, {8'(2 * addrs.size()), 5'd0, 3'd1, 4'd0, 12'hFFC}, "ERR_INFO after unmapped");
  endtask

  task automatic test_ranges();
    int a;
    $display("test: ranges and strobes");
    a = rail_addr(0, 'h20);
    wr(a, 159, 1);
    wr(a, 1068, 1);
    wr(a, 160);
    wr(a, 1067);
    wr(a, 32'h0000_0500, 1, 4'b0010);  // merged period 0x52B is out of range
    rd_expect(a, 1067, "period kept after refused partial write");
    wr(a, 32'h00AA_0000, 0, 4'b0100);
    rd_expect(a, 32'h00AA_042B, "max_duty strobe");
    wr(a, 32'h0000_0200, 0, 4'b0010);
    rd_expect(a, 32'h00AA_022B, "period byte strobe");
    wr(a, 32'hFFFF_FFFF, 0, 4'b0000);
    rd_expect(a, 32'h00AA_022B, "no strobe");
    wr(rail_addr(0, 'h28), 32'h2020 - 1, 1);
    wr(rail_addr(0, 'h28), 32'h1F20, 1);
    wr(rail_addr(0, 'h2C), 32'h0101_0640);
    wr(rail_addr(0, 'h2C), 32'h0033_0640 | 32'h0100_0000, 1);
    wr(rail_addr(0, 'h2C), 32'h0001_0640, 1);
    wr(rail_addr(0, 'h38), 32'h0000_0700, 1);
    wr(rail_addr(0, 'h38), 32'h0000_0800);
    wr(rail_addr(0, 'h3C), 32'h0001_0002, 1);
    wr(rail_addr(0, 'h3C), 32'hFFFF_FFFE);
    wr(rail_addr(0, 'h40), 32'h0001_1100, 1);
    wr(rail_addr(0, 'h40), 32'h0000_0400, 1);
    wr(rail_addr(0, 'h40), 32'h0005_0400, 1);
    wr(rail_addr(0, 'h40), 32'h0004_1000);
    wr(rail_addr(0, 'h44), 32'h0064_0064, 1);
    wr(rail_addr(0, 'h44), 32'h0063_0064);
    wr(rail_addr(0, 'h4C), 32'h0064_0064, LIGHT_LOAD_EN);
    wr(rail_addr(0, 'h5C), 32'h0100_0100, 1);
    wr(rail_addr(0, 'h5C), 32'h0000_0001);
    wr('h04C, 32'h0800_0000, 1);
    wr('h04C, 32'h07FF_0000);
    wr('h054, 32'h0100_0100, 1);
    wr('h054, 32'h0FFF_0001);  // signed: -1 below 1
    wr('h054, 32'h0001_0FFF, 1);
    wr('h058, 32'h0100_0100, 1);
    wr('h058, 32'h00FF_0100);
  endtask

  task automatic test_phase_assignment();
    $display("test: phase assignment");
    wr(phase_addr(3, 0), 32'h1);
    wr(phase_addr(4, 0), 32'h3, !RAIL1_EN);
    wr(rail_addr(0, 'h00), 32'h1);
    wr(phase_addr(3, 0), 32'h0, 1);
    wr(phase_addr(3, 4), 32'h0123_0045);  // trims stay writable
    wr(rail_addr(0, 'h00), 32'h0);
    rail.state[0] = RAIL_STOP;
    wr(phase_addr(3, 0), 32'h0, 1);
    rail.state[0] = RAIL_OFF;
    rail.state[1] = RAIL_FAULT;
    wr(phase_addr(3, 0), 32'h0, RAIL1_EN);
    rail.state[1] = RAIL_OFF;
    wr(rail_addr(1, 'h00), 32'h1);
    wr(phase_addr(3, 0), 32'h0, RAIL1_EN);
    wr(rail_addr(1, 'h00), 32'h0);
    wr(phase_addr(3, 0), 32'h0);
  endtask

  // Commit with the wrap one cycle too early, then exactly at the limit
  task automatic test_commit(int r);
    logic [31:0] data;
    int unsigned done;
    $display("test: commit rail %0d", r);
    wr(rail_addr(r, 'h20), 32'h0080_0200);
    expect_eq(cfg.pwm[r].period, r == 0 || RAIL1_EN ? 640 : 0, "active period before commit");
    wr(rail_addr(r, 'h04), 32'h1);
    done = last_done;
    if (r == 1 && !RAIL1_EN) return;
    while (cycle < done + 7) tick();
    wrap_pulse(r);  // one cycle short of COMMIT_SETUP
    expect_eq(cfg.pwm[r].period, 640, "wrap before COMMIT_SETUP ignored");
    rd(rail_addr(r, 'h0C), data);
    expect_eq(data[9], 1, "COMMIT_PENDING");
    wr(rail_addr(r, 'h20), 32'h0080_0300, 1);
    wr(rail_addr(r, 'h04), 32'h1, 1);
    wr(rail_addr(r, 'h04), 32'h4, 0);  // fault clear alone is not pending
    rd_expect(rail_addr(r, 'h20), 32'h0080_0200, "shadow kept while pending");
    wr(rail_addr(r, 'h80), 32'h5, 1);  // active bank
    wr(rail_addr(r, 'hA0), 32'h5);  // spare bank is free
    tick(3);
    expect_eq(cfg.pwm[r].period, 640, "no wrap, no commit");
    wrap_pulse(r);
    expect_eq(cfg.pwm[r].period, 'h200, "period after commit");
    expect_eq(cfg.pwm[r].max_duty, 'h80, "max duty after commit");
    rd(rail_addr(r, 'h0C), data);
    expect_eq(data[9], 0, "COMMIT_PENDING after wrap");

    // Wrap exactly COMMIT_SETUP cycles after the completion cycle
    wr(rail_addr(r, 'h24), 32'h0000_0505);
    wr(rail_addr(r, 'h04), 32'h1);
    done = last_done;
    while (cycle < done + 8) tick();
    stat.wrap[r] = 1'b1;
    expect_eq(cycle, done + 8, "wrap cycle");
    tick();
    stat.wrap[r] = 1'b0;
    expect_eq(cfg.pwm[r].min_on, 5, "commit at c + 8");
    rd(rail_addr(r, 'h0C), data);
    expect_eq(data[9], 0, "COMMIT_PENDING cleared at c + 8");
  endtask

  task automatic test_swap(int r);
    logic [31:0] data;
    int unsigned done;
    $display("test: bank swap rail %0d", r);
    if (r == 1 && !RAIL1_EN) return;
    wr(rail_addr(r, 'hA0), 32'h3_FFFF);
    wr(rail_addr(r, 'hB0), 32'h1_2345);
    wr(rail_addr(r, 'h80), 32'h1, 1);
    wr(rail_addr(r, 'h04), 32'h2);
    done = last_done;
    while (cycle < done + 7) tick();
    wrap_pulse(r);
    expect_eq(cfg.bank_sel[r], 0, "swap before COMMIT_SETUP");
    wr(rail_addr(r, 'hA4), 32'h7, 1);  // bank about to become active
    wr(rail_addr(r, 'h84), 32'h7, 1);  // still active
    wr(rail_addr(r, 'h04), 32'h2, 1);
    wr(rail_addr(r, 'h20), 32'h0080_0280);  // shadows are not blocked by a swap
    rd(rail_addr(r, 'h0C), data);
    expect_eq(data[10:8], 3'b100, "SWAP_PENDING, bank 0 active");
    wrap_pulse(r);
    expect_eq(cfg.bank_sel[r], 1, "bank_sel after swap");
    expect_eq($unsigned(cfg.bank[r][1].ki), 18'h3_FFFF, "bank 1 ki");
    wr(rail_addr(r, 'hA0), 32'h1, 1);
    wr(rail_addr(r, 'h80), 32'h1);

    // Commit and swap on the same wrap
    wr(rail_addr(r, 'h04), 32'h3);
    done = last_done;
    while (cycle < done + 8) tick();
    wrap_pulse(r);
    expect_eq(cfg.bank_sel[r], 0, "bank_sel after second swap");
    expect_eq(cfg.pwm[r].period, 'h280, "commit with swap");
    rd(rail_addr(r, 'h0C), data);
    expect_eq(data[10:8], 3'b000, "nothing pending");
  endtask

  task automatic test_commands_events();
    logic [31:0] data;
    $display("test: commands and events");
    wr(rail_addr(0, 'h08), 32'h0000_0ABC);
    rd_expect(rail_addr(0, 'h08), 32'h0ABC, "TARGET readback");
    wr(rail_addr(1, 'h08), 32'hFFFF_F123);
    wr(rail_addr(0, 'h04), 32'h4);
    wr('h008, 32'h1);
    rd_expect('h008, 0, "CMD reads 0");

    rail.settled = 2'b11;
    safe.pgood   = 2'b11;
    tick();
    rail.settled = 2'b00;
    safe.pgood = 2'b00;
    stat.log_valid = 1'b1;
    stat.log_head = 64'h1122_3344_5566_7788;
    stat.log_count = 5'd1;
    stat.log_dropped = 16'h0203;
    stat.stage_fault = 16'h8001;
    tick();
    stat.log_valid   = 1'b0;
    stat.stage_fault = 16'h0;
    rd(GLOBAL_EVENT, data);
    expect_eq(data[8:4], {1'b1, RAIL1_EN, 1'b1, RAIL1_EN, 1'b1}, "settled, pgood lost, log");
    rd_expect('h010, 32'h8001, "stage seen");
    rd_expect('h028, 0, "LOG_HI before LOG_LO");
    rd_expect('h024, 32'h5566_7788, "LOG_LO");
    stat.log_head = '0;
    rd_expect('h028, 32'h1122_3344, "LOG_HI captured");
    rd_expect('h020, 32'h0203_0001, "LOG_COUNT");
    wr('h008, 32'h2);
    stat.log_count = '0;
    stat.log_dropped = '0;
    wr('h010, 32'h0000_0001);
    rd_expect('h010, 32'h8000, "stage seen cleared bit 0");

    // Set and clear in the same cycle: the flag stays
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h010;
    pwdata = 32'h8000;
    pstrb  = 4'hF;
    tick();
    penable = 1'b1;
    stat.stage_fault = 16'h8000;
    tick();
    stat.stage_fault = 16'h0;
    tick();
    apb_idle();
    rd_expect('h010, 32'h8000, "set wins over clear");
    wr('h00C, 32'h7FF);
    rd(GLOBAL_EVENT, data);
    expect_eq(data[8:0], 0, "events cleared");
  endtask


  task automatic test_status();
    logic [31:0] data;
    $display("test: status readback");
    repeat (4) begin
      status_random();
      foreach (table_q[i]) begin
        if (table_q[i].acc == RO) rd(table_q[i].addr, data);
      end
    end
    status_clear();
  endtask

  // Reset asserted in each phase of a write, then an access at once
  task automatic test_reset_mid_transfer();
    logic [31:0] data;
    bit err;
    $display("test: reset in mid-transfer");
    for (int phase = 0; phase < 3; phase++) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = 12'h040;
      pwdata = 32'h0000_1234;
      pstrb = 4'hF;
      if (phase > 0) begin
        tick();
        penable = 1'b1;
      end
      if (phase > 1) tick();
      rst_n = 1'b0;
      tick();
      expect_eq(pready, 0, "PREADY low in reset");
      apb_idle();
      tick(2);
      expect_eq(pready, 0, "PREADY low in reset");
      rst_n = 1'b1;

      // First cycle after reset: setup phase
      apb(1'b0, 'h040, '0, '0, data, err);
      expect_eq(err, 0, "first access after reset");
      expect_eq(data, 3200, "write abandoned by reset");
    end
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    apb(1'b1, 'h040, 32'h55, 4'hF, data, err);
    rd_expect('h040, 32'h55, "write in the first cycle after reset");
  endtask

  // ---------------------------------------------------------------------
  // RANDOM TRAFFIC
  // ---------------------------------------------------------------------

  task automatic random_traffic(int count);
    logic [31:0] data, w;
    bit   err;
    int   pick;
    reg_t r;
    $display("test: random traffic, %0d accesses", count);
    for (int n = 0; n < count; n++) begin
      // Wraps and status change under the traffic
      for (int k = 0; k < 2; k++) stat.wrap[k] = ($urandom_range(0, 15) == 0);
      if ($urandom_range(0, 31) == 0) status_random();
      rail.settled = 2'($urandom_range(0, 7) == 0);
      stat.stage_fault = $urandom_range(0, 7) == 0 ? 16'($urandom()) : '0;
      stat.log_valid = $urandom_range(0, 15) == 0;
      stat.log_head = rand64();
      stat.log_count = 5'($urandom_range(0, 16));
      stat.log_dropped = 16'($urandom());
      if ($urandom_range(0, 63) == 0) begin
        rail.state[0] = rail_state_e'($urandom_range(0, 5));
        rail.state[1] = $urandom_range(0, 1) ? RAIL_OFF : RAIL_REGULATE;
      end

      pick = $urandom_range(0, 99);
      if (pick < 4) begin
        tick($urandom_range(1, 12));
        continue;
      end
      if (pick < 8) begin
        apb($urandom_range(0, 1), $urandom_range(0, 4095), $urandom(), 4'($urandom()), data, err);
        continue;
      end
      r = table_q[$urandom_range(0, table_q.size()-1)];
      if (r.acc == W1) begin
        w = r.name == "RCMD" ? 32'($urandom_range(0, 7)) : 32'h1;
      end else if ($urandom_range(0, 3) == 0) begin
        w = $urandom();
      end else begin
        w = legal_value(r);
      end
      apb($urandom_range(0, 2) != 0, r.addr, w, $urandom_range(0, 3) == 0 ? 4'($urandom()) : 4'hF,
          data, err);
    end
    stat.wrap = '0;
    rail.settled = '0;
    stat.stage_fault = '0;
    stat.log_valid = 1'b0;
    rail.state = '{default: RAIL_OFF};
  endtask

  // ---------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------

  // Each directed step runs from an initial block of its own, so that the
  // simulator keeps it in a separate function and the bench compiles in parallel.
  int directed_step = 0;

  `define HOST_STEP(NUMBER, CALL) \
  initial begin \
    wait (directed_step == NUMBER); \
    CALL; \
    directed_step++; \
  end

  `HOST_STEP(1, test_reset_values())
  `HOST_STEP(2, test_access_types())
  `HOST_STEP(3, do_reset())
  `HOST_STEP(4, test_unmapped())
  `HOST_STEP(5, test_ranges())
  `HOST_STEP(6, test_phase_assignment())
  `HOST_STEP(7, do_reset())
  `HOST_STEP(8, test_commit(0))
  `HOST_STEP(9, test_commit(1))
  `HOST_STEP(10, test_swap(0))
  `HOST_STEP(11, test_swap(1))
  `HOST_STEP(12, test_commands_events())
  `HOST_STEP(13, test_status())
  `HOST_STEP(14, test_reset_mid_transfer())
  `undef HOST_STEP

  initial begin
    string test;
    int seed;
    int count;

    build();
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 20000;
    void'($urandom(seed));
    $display("tb_host: test %s seed %0d, RAIL1_EN %0d ATR_EN %0d LIGHT_LOAD_EN %0d I2C_EN %0d",
             test, seed, RAIL1_EN, ATR_EN, LIGHT_LOAD_EN, I2C_EN);

    apb_idle();
    status_clear();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;

    if (test == "directed") begin
      directed_step = 1;
      wait (directed_step == 15);
    end else begin
      random_traffic(count);
    end
    tick(4);

    $display("MEASURE host %s: %0d responses and %0d checks compared", test, sb_responses, checks);
    if (sb_responses == 0 || checks == 0) fail("nothing was compared");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
