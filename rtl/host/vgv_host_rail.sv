// Register block of one rail: shadow and active settings, banks, commands.
module vgv_host_rail
  import vgv_pkg::*;
  import vgv_regs_pkg::*;
#(
    parameter bit ENABLE = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // ACCESS PORT
    input  reg_req_t   req,
    input  logic       req_valid,
    input  logic       hit,
    output word_t      rdata,
    output err_cause_e cause,

    // UNIT STATUS
    input logic            wrap,
    input rail_state_e     state,
    input logic            run,
    input logic            ss_done,
    input logic            ramp_busy,
    input dac_t            dac,
    input dac_t            vref,
    input logic            pgood,
    input comp_stat_t      comp_stat,
    input phm_stat_t       phm_stat,
    input atr_stat_t       atr_stat,
    input prot_rail_stat_t prot_stat,
    input afe_rail_stat_t  afe_stat,
    input tlm_rail_stat_t  tlm_stat,

    // FAST-VID REQUESTS
    input logic vid_valid,
    input dac_t vid_target,
    input logic power_valid,
    input logic power_on,

    // ACTIVE SETTINGS AND COMMANDS
    output rail_cfg_t         active,
    output coef_bank_t [ 1:0] bank,
    output logic              bank_sel,
    output logic              enable,
    output logic              target_valid,
    output dac_t              target,
    output logic              fault_clear,
    output logic              commit_done,
    output logic              swap_done,
    output logic              rail_off,
    output logic       [10:0] status
);

  localparam logic [BLOCK_WORDS-1:0] BUILT = ENABLE ? rail_words_built(ATR_EN, LIGHT_LOAD_EN) : '0;
  localparam rail_cfg_t SHADOW_RESET = rail_cfg_fields(
      keep_words(rail_cfg_words(RAIL_CFG_RESET), BUILT)
  );
  localparam int unsigned SETUP_W = $clog2(COMMIT_SETUP + 1);

  rail_cfg_t                               shadow_q;
  rail_cfg_t                               active_q;
  block_t                                  shadow_words;
  block_t                                  written;
  logic                                    legal;
  block_t                                  view;

  logic                                    enable_q;
  dac_t                                    reg_target_q;  // last register target, to vgv_ref
  dac_t                                    target_q;  // last target from either source
  logic                                    target_valid_q;
  logic                                    fault_clear_q;
  coef_t     [        1:0][BANK_COEFS-1:0] bank_q;
  logic                                    bank_sel_q;
  logic                                    commit_pending_q;
  logic      [SETUP_W-1:0]                 commit_wait_q;
  logic                                    swap_pending_q;
  logic      [SETUP_W-1:0]                 swap_wait_q;
  logic      [       15:0]                 energy_hold_q;

  word_t                                   mask;
  word_t                                   sel_merged;
  access_e                                 access;
  logic                                    write;
  logic                                    write_ok;
  logic                                    cmd_commit;
  logic                                    cmd_swap;
  logic                                    cmd_fault_clear;
  logic                                    word_bank;
  logic      [        2:0]                 word_coef;
  logic                                    apply_commit;
  logic                                    apply_swap;
  logic                                    unused;

  // SELECTED WORD
  assign unused = ^{req.addr, req.glb, req.rail, req.phase, req.mapped};
  assign mask = byte_mask(req.strb);
  assign access = RAIL_ACCESS[req.word];
  assign write = req_valid && hit && req.write && BUILT[req.word];
  assign sel_merged = (view[req.word] & ~mask) | (req.wdata & mask);
  assign cmd_commit = sel_merged[RAIL_CMD_COMMIT.lsb];
  assign cmd_swap = sel_merged[RAIL_CMD_SWAP.lsb];
  assign cmd_fault_clear = sel_merged[RAIL_CMD_FAULT_CLEAR.lsb];
  assign word_bank = req.word[3];  // bank 1 words sit 8 words above bank 0
  assign word_coef = req.word[2:0];

  // SHADOW MERGE AND RANGE CHECK
  // Only the defined fields are stored, and the word view of them is wiring.
  assign shadow_words = keep_words(rail_cfg_words(shadow_q), BUILT);
  assign legal = rail_word_legal(req.word, sel_merged);

  always_comb begin
    written = shadow_words;
    written[req.word] = sel_merged;
  end

  // ERROR CAUSE
  always_comb begin
    cause = ERR_NONE;
    if (write) begin
      unique case (access)
        ACC_RO:  cause = ERR_READ_ONLY;
        ACC_SH: begin
          if (commit_pending_q) cause = ERR_PENDING;
          else if (!legal) cause = ERR_RANGE;
        end
        ACC_BK: begin
          if (word_bank == bank_sel_q) cause = ERR_ACTIVE_BANK;
          else if (swap_pending_q) cause = ERR_PENDING;
        end
        ACC_W1: begin
          if ((cmd_commit && commit_pending_q) || (cmd_swap && swap_pending_q)) begin
            cause = ERR_PENDING;
          end
        end
        default: cause = ERR_NONE;
      endcase
    end
  end

  assign write_ok = write && cause == ERR_NONE;

  // SHADOW AND ACTIVE COPIES
  assign apply_commit = commit_pending_q && commit_wait_q == '0 && wrap;
  assign apply_swap = swap_pending_q && swap_wait_q == '0 && wrap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= SHADOW_RESET;
      active_q <= SHADOW_RESET;
    end else begin
      if (write_ok && access == ACC_SH) shadow_q <= rail_cfg_fields(written);
      if (apply_commit) active_q <= shadow_q;
    end
  end

  // COMMIT AND SWAP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
      commit_wait_q    <= '0;
      swap_pending_q   <= 1'b0;
      swap_wait_q      <= '0;
      bank_sel_q       <= 1'b0;
    end else begin
      if (write_ok && access == ACC_W1 && cmd_commit) begin
        commit_pending_q <= 1'b1;
        commit_wait_q    <= SETUP_W'(COMMIT_SETUP);
      end else begin
        if (commit_wait_q != '0) commit_wait_q <= commit_wait_q - 1'b1;
        if (apply_commit) commit_pending_q <= 1'b0;
      end

      if (write_ok && access == ACC_W1 && cmd_swap) begin
        swap_pending_q <= 1'b1;
        swap_wait_q    <= SETUP_W'(COMMIT_SETUP);
      end else begin
        if (swap_wait_q != '0) swap_wait_q <= swap_wait_q - 1'b1;
        if (apply_swap) begin
          swap_pending_q <= 1'b0;
          bank_sel_q     <= !bank_sel_q;
        end
      end
    end
  end

  assign commit_done = apply_commit;
  assign swap_done   = apply_swap;

  // COEFFICIENT BANKS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q <= '0;
    end else if (write_ok && access == ACC_BK) begin
      bank_q[word_bank][word_coef] <= sel_merged[RAIL_BANK_COEF.lsb+:COEF_W];
    end
  end

  // IMMEDIATE REGISTERS AND STROBES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q       <= 1'b0;
      reg_target_q   <= '0;
      target_q       <= '0;
      target_valid_q <= 1'b0;
      fault_clear_q  <= 1'b0;
      energy_hold_q  <= '0;
    end else begin
      if (power_valid) begin
        enable_q <= power_on;
      end else if (write_ok && req.word == widx(RAIL_CTRL)) begin
        enable_q <= sel_merged[RAIL_CTRL_ENABLE.lsb];
      end

      target_valid_q <= write_ok && req.word == widx(RAIL_TARGET);
      if (write_ok && req.word == widx(RAIL_TARGET)) begin
        reg_target_q <= sel_merged[RAIL_TARGET_TARGET.lsb+:DAC_W];
      end

      // Readback follows the arrival order at vgv_ref, where fast-VID wins a tie.
      if (vid_valid) target_q <= vid_target;
      else if (target_valid_q) target_q <= reg_target_q;

      fault_clear_q <= write_ok && access == ACC_W1 && cmd_fault_clear;

      if (req_valid && hit && !req.write && req.word == widx(RAIL_TLM_ENERGY_LO)) begin
        energy_hold_q <= tlm_stat.energy[47:32];
      end
    end
  end

  // READ VIEW
  always_comb begin
    view = shadow_words;
    view[widx(RAIL_CTRL)][RAIL_CTRL_ENABLE.lsb] = enable_q;
    view[widx(RAIL_TARGET)][RAIL_TARGET_TARGET.lsb+:DAC_W] = target_q;

    view[widx(RAIL_STATUS)][RAIL_STATUS_STATE.lsb+:3] = state;
    view[widx(RAIL_STATUS)][RAIL_STATUS_RUN.lsb] = run;
    view[widx(RAIL_STATUS)][RAIL_STATUS_SS_DONE.lsb] = ss_done;
    view[widx(RAIL_STATUS)][RAIL_STATUS_RAMP_BUSY.lsb] = ramp_busy;
    view[widx(RAIL_STATUS)][RAIL_STATUS_PGOOD.lsb] = pgood;
    view[widx(RAIL_STATUS)][RAIL_STATUS_BANK_SEL.lsb] = bank_sel_q;
    view[widx(RAIL_STATUS)][RAIL_STATUS_COMMIT_PENDING.lsb] = commit_pending_q;
    view[widx(RAIL_STATUS)][RAIL_STATUS_SWAP_PENDING.lsb] = swap_pending_q;
    view[widx(RAIL_DAC)][RAIL_DAC_DAC.lsb+:DAC_W] = dac;
    view[widx(RAIL_DAC)][RAIL_DAC_VREF.lsb+:DAC_W] = vref;

    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < BANK_COEFS; c++) begin
        view[bank_widx(b, c)][RAIL_BANK_COEF.lsb+:COEF_W] = bank_q[b][c];
      end
    end

    view[widx(RAIL_COMP_STAT)][RAIL_COMP_STAT_DUTY.lsb+:16] = comp_stat.duty;
    view[widx(RAIL_COMP_STAT)][RAIL_COMP_STAT_CLAMP_HI.lsb] = comp_stat.clamp_hi;
    view[widx(RAIL_COMP_STAT)][RAIL_COMP_STAT_CLAMP_LO.lsb] = comp_stat.clamp_lo;
    view[widx(RAIL_COMP_STAT)][RAIL_COMP_STAT_INT_BOUND.lsb] = comp_stat.int_bound;
    view[widx(RAIL_PHM_STAT)][RAIL_PHM_STAT_COUNT.lsb+:PHASE_CNT_W] = phm_stat.count;
    view[widx(RAIL_PHM_STAT)][RAIL_PHM_STAT_LIGHT.lsb] = phm_stat.light;
    view[widx(RAIL_PHM_STAT)][RAIL_PHM_STAT_ADD_EVENTS.lsb+:8] = phm_stat.add_events;
    view[widx(RAIL_PHM_STAT)][RAIL_PHM_STAT_DROP_EVENTS.lsb+:8] = phm_stat.drop_events;
    view[widx(RAIL_ATR_STAT)][RAIL_ATR_STAT_INS_EVENTS.lsb+:8] = atr_stat.ins_events;
    view[widx(RAIL_ATR_STAT)][RAIL_ATR_STAT_UNL_EVENTS.lsb+:8] = atr_stat.unl_events;
    view[widx(RAIL_PROT_STAT)][RAIL_PROT_STAT_CAUSE.lsb+:4] = prot_stat.cause;
    view[widx(RAIL_PROT_STAT)][RAIL_PROT_STAT_LATCHED.lsb] = prot_stat.latched;
    view[widx(RAIL_PROT_STAT)][RAIL_PROT_STAT_RETRY_COUNT.lsb+:4] = prot_stat.retry_count;
    view[widx(RAIL_PROT_STAT)][RAIL_PROT_STAT_FLAGS.lsb+:9] = prot_stat.flags;
    view[widx(RAIL_AFE_STAT)][RAIL_AFE_STAT_STALE_COUNT.lsb+:16] = afe_stat.stale_count;
    view[widx(RAIL_AFE_STAT)][RAIL_AFE_STAT_DROP_COUNT.lsb+:16] = afe_stat.drop_count;

    view[widx(RAIL_TLM_VI)][RAIL_TLM_VI_VOUT.lsb+:16] = tlm_stat.vout;
    view[widx(RAIL_TLM_VI)][RAIL_TLM_VI_IOUT.lsb+:16] = tlm_stat.iout;
    view[widx(RAIL_TLM_POUT)][RAIL_TLM_POUT_POUT.lsb+:24] = tlm_stat.pout;
    view[widx(RAIL_TLM_VPEAK)][RAIL_TLM_VPEAK_VOUT_PEAK.lsb+:16] = tlm_stat.vout_peak;
    view[widx(RAIL_TLM_VPEAK)][RAIL_TLM_VPEAK_VOUT_VALLEY.lsb+:16] = tlm_stat.vout_valley;
    view[widx(RAIL_TLM_IPEAK)][RAIL_TLM_IPEAK_IOUT_PEAK.lsb+:16] = tlm_stat.iout_peak;
    view[widx(RAIL_TLM_ENERGY_LO)] = tlm_stat.energy[31:0];
    view[widx(RAIL_TLM_ENERGY_HI)][RAIL_TLM_ENERGY_HI_ENERGY.lsb+:16] = energy_hold_q;

    view = keep_words(view, BUILT);
  end

  assign rdata = hit && !req.write ? view[req.word] : '0;

  // OUTPUTS TO THE UNITS
  assign active = active_q;
  assign bank[0] = '{
          ki: bank_q[0][0],
          b0: bank_q[0][1],
          b1: bank_q[0][2],
          a1: bank_q[0][3],
          a2: bank_q[0][4]
      };
  assign bank[1] = '{
          ki: bank_q[1][0],
          b0: bank_q[1][1],
          b1: bank_q[1][2],
          a1: bank_q[1][3],
          a2: bank_q[1][4]
      };
  assign bank_sel = bank_sel_q;
  assign enable = enable_q;
  assign target_valid = target_valid_q;
  assign target = reg_target_q;
  assign fault_clear = fault_clear_q;
  assign rail_off = !ENABLE || (!enable_q && state == RAIL_OFF);
  assign status = view[widx(RAIL_STATUS)][10:0];

endmodule
