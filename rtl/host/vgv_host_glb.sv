// Global and per-phase register blocks, events and error record.
module vgv_host_glb
  import vgv_pkg::*;
  import vgv_regs_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // ACCESS PORT
    input  reg_req_t   req,
    input  logic       req_valid,
    output word_t      rdata,
    output err_cause_e cause,
    input  err_cause_e final_cause, // cause of the whole access, any block

    // EVENTS AND STATUS
    input logic        [NUM_RAILS-1:0] rail_off,
    input logic        [NUM_RAILS-1:0] commit_done,
    input logic        [NUM_RAILS-1:0] swap_done,
    input logic        [NUM_RAILS-1:0] settled,
    input logic        [NUM_RAILS-1:0] pgood,
    input phase_mask_t                 stage_fault,
    input logic                        log_valid,
    input log_entry_t                  log_head,
    input log_count_t                  log_count,
    input logic        [         15:0] log_dropped,
    input afe_stat_t                   afe_stat,
    input logic                        pec_error,
    input logic        [         15:0] pec_errors,
    input logic                        i2c_timeout,
    input logic        [         15:0] i2c_timeouts,
    input logic        [         15:0] fvid_frames,
    input logic        [         15:0] fvid_errors,

    // SETTINGS AND COMMANDS
    output glb_cfg_t                    cfg,
    output phase_cfg_t [NUM_PHASES-1:0] phase,
    output logic                        tlm_clear,
    output logic                        log_pop
);

  localparam logic [BLOCK_WORDS-1:0] BUILT = glb_words_built(I2C_EN);
  localparam glb_cfg_t GLB_RESET = glb_cfg_fields(keep_words(glb_cfg_words(GLB_CFG_RESET), BUILT));
  localparam phase_cfg_t [NUM_PHASES-1:0] PHASE_RESET = '{default: PHASE_CFG_RESET};
  localparam int unsigned EVENT_W = 12;
  localparam logic [EVENT_W-1:0] EVENT_BUILT = {{2{I2C_EN}}, 2'b11, {4{RAIL1_EN, 1'b1}}};

  glb_cfg_t                     glb_q;
  phase_cfg_t  [NUM_PHASES-1:0] phase_q;
  block_t                       glb_words;
  block_t                       phase_words;
  block_t                       glb_written;
  block_t                       phase_written;
  block_t                       glb_view;
  word_t                        read_word;
  word_t                        merged;
  logic                         glb_legal;

  logic        [   EVENT_W-1:0] event_q;
  logic        [   EVENT_W-1:0] event_set;
  phase_mask_t                  seen_q;
  logic        [ NUM_RAILS-1:0] pgood_q;
  logic        [          31:0] log_hi_q;
  logic                         log_pop_q;
  reg_addr_t                    err_addr_q;
  err_cause_e                   err_cause_q;
  logic        [           7:0] err_count_q;
  logic                         tlm_clear_q;

  word_t                        mask;
  word_t                        clear;
  access_e                      glb_access;
  logic                         glb_write;
  logic                         phase_write;
  logic                         glb_write_ok;
  logic                         phase_write_ok;
  logic                         error;
  err_cause_e                   glb_cause;
  err_cause_e                   phase_cause;
  logic                         unused;

  // SELECTED WORD
  assign unused = ^{req.addr, req.glb, req.rail, req.phase, req.mapped};
  assign mask = byte_mask(req.strb);
  assign clear = req.wdata & mask;
  assign glb_access = GLB_ACCESS[req.word];
  assign glb_write = req_valid && req.glb && req.write && BUILT[req.word];
  assign phase_write = req_valid && req.phase && req.write;

  // Only the defined fields are stored. The word view is wiring, and the
  // range check sees the one merged word.
  assign glb_words = keep_words(glb_cfg_words(glb_q), BUILT);
  assign phase_words = phase_cfg_words(phase_q);
  assign merged = (read_word & ~mask) | (req.wdata & mask);
  assign glb_legal = glb_word_legal(req.word, merged);

  always_comb begin
    glb_written = glb_words;
    glb_written[req.word] = merged;
    phase_written = phase_words;
    phase_written[req.word] = merged;
  end

  // ERROR CAUSE
  always_comb begin
    glb_cause = ERR_NONE;
    if (glb_write) begin
      if (glb_access == ACC_RO) glb_cause = ERR_READ_ONLY;
      else if (glb_access == ACC_RW && !glb_legal) glb_cause = ERR_RANGE;
    end
  end

  always_comb begin
    phase_cause = ERR_NONE;
    if (phase_write && req.word[1:0] == 2'(widx(PHASE_CTRL))) begin
      if (!(&rail_off)) phase_cause = ERR_RAIL_ON;
      else if (!RAIL1_EN && merged[PHASE_CTRL_RAIL.lsb]) phase_cause = ERR_RANGE;
    end
  end

  assign cause = req.glb ? glb_cause : phase_cause;
  assign glb_write_ok = glb_write && glb_cause == ERR_NONE;
  assign phase_write_ok = phase_write && phase_cause == ERR_NONE;

  // SETTINGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      glb_q   <= GLB_RESET;
      phase_q <= PHASE_RESET;
    end else begin
      if (glb_write_ok && glb_access == ACC_RW) glb_q <= glb_cfg_fields(glb_written);
      if (phase_write_ok) phase_q <= phase_cfg_fields(phase_written);
    end
  end

  // EVENTS
  // A flag set in the cycle of its clearing write stays set.
  assign error = req_valid && final_cause != ERR_NONE;
  assign event_set = {
    i2c_timeout, pec_error, error, log_valid, pgood_q & ~pgood, settled, swap_done, commit_done
  } & EVENT_BUILT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_q <= '0;
      seen_q  <= '0;
      pgood_q <= '0;
    end else begin
      pgood_q <= pgood;
      if (glb_write_ok && req.word == widx(GLB_EVENT)) begin
        event_q <= (event_q & ~clear[EVENT_W-1:0]) | event_set;
      end else begin
        event_q <= event_q | event_set;
      end
      if (glb_write_ok && req.word == widx(GLB_STAGE_SEEN)) begin
        seen_q <= (seen_q & ~clear[NUM_PHASES-1:0]) | stage_fault;
      end else begin
        seen_q <= seen_q | stage_fault;
      end
    end
  end

  // FAULT LOG AND ERROR RECORD
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_hi_q    <= '0;
      log_pop_q   <= 1'b0;
      err_addr_q  <= '0;
      err_cause_q <= ERR_NONE;
      err_count_q <= '0;
      tlm_clear_q <= 1'b0;
    end else begin
      if (req_valid && req.glb && !req.write && req.word == widx(GLB_LOG_LO)) begin
        log_hi_q <= log_head[63:32];
      end
      log_pop_q <= glb_write_ok && req.word == widx(GLB_CMD) && clear[GLB_CMD_LOG_POP.lsb];

      if (error) begin
        err_addr_q  <= req.addr;
        err_cause_q <= final_cause;
        if (err_count_q != '1) err_count_q <= err_count_q + 1'b1;
      end

      tlm_clear_q <= glb_write_ok && req.word == widx(GLB_CMD) && clear[GLB_CMD_TLM_CLEAR.lsb];
    end
  end

  // READ VIEW
  always_comb begin
    glb_view = glb_words;
    glb_view[widx(GLB_ID)] = ID_VALUE;
    glb_view[widx(GLB_BUILD)][GLB_BUILD_RAIL1_EN.lsb] = RAIL1_EN;
    glb_view[widx(GLB_BUILD)][GLB_BUILD_ATR_EN.lsb] = ATR_EN;
    glb_view[widx(GLB_BUILD)][GLB_BUILD_LIGHT_LOAD_EN.lsb] = LIGHT_LOAD_EN;
    glb_view[widx(GLB_BUILD)][GLB_BUILD_I2C_EN.lsb] = I2C_EN;
    glb_view[widx(GLB_BUILD)][GLB_BUILD_PHASES.lsb+:5] = 5'(NUM_PHASES);
    glb_view[widx(GLB_EVENT)][EVENT_W-1:0] = event_q;
    glb_view[widx(GLB_STAGE_SEEN)][NUM_PHASES-1:0] = seen_q;
    glb_view[widx(GLB_STAGE_FAULT)][NUM_PHASES-1:0] = stage_fault;
    glb_view[widx(GLB_ERR_INFO)][GLB_ERR_INFO_ADDR.lsb+:12] = err_addr_q;
    glb_view[widx(GLB_ERR_INFO)][GLB_ERR_INFO_CAUSE.lsb+:3] = err_cause_q;
    glb_view[widx(GLB_ERR_INFO)][GLB_ERR_INFO_COUNT.lsb+:8] = err_count_q;
    glb_view[widx(GLB_LOG_COUNT)][GLB_LOG_COUNT_COUNT.lsb+:LOG_COUNT_W] = log_count;
    glb_view[widx(GLB_LOG_COUNT)][GLB_LOG_COUNT_DROPPED.lsb+:16] = log_dropped;
    glb_view[widx(GLB_LOG_LO)] = log_head[31:0];
    glb_view[widx(GLB_LOG_HI)] = log_hi_q;
    glb_view[widx(GLB_AFE_STAT)][GLB_AFE_STAT_TAG_MISMATCH.lsb+:16] = afe_stat.tag_mismatch;
    glb_view[widx(GLB_AFE_STAT)][GLB_AFE_STAT_REQ_DROP.lsb+:16] = afe_stat.req_drop;
    glb_view[widx(GLB_AFE_LATE)][GLB_AFE_LATE_LATE_COUNT.lsb+:16] = afe_stat.late_count;
    glb_view[widx(GLB_I2C_STAT)][GLB_I2C_STAT_PEC_ERRORS.lsb+:16] = pec_errors;
    glb_view[widx(GLB_I2C_STAT)][GLB_I2C_STAT_TIMEOUTS.lsb+:16] = i2c_timeouts;
    glb_view[widx(GLB_FVID_STAT)][GLB_FVID_STAT_FRAMES.lsb+:16] = fvid_frames;
    glb_view[widx(GLB_FVID_STAT)][GLB_FVID_STAT_ERRORS.lsb+:16] = fvid_errors;
    glb_view = keep_words(glb_view, BUILT);
  end

  assign read_word = req.glb ? glb_view[req.word] : phase_words[req.word];
  assign rdata = (req.glb || req.phase) && !req.write ? read_word : '0;

  // OUTPUTS TO THE UNITS
  assign cfg = glb_q;
  assign phase = phase_q;
  assign tlm_clear = tlm_clear_q;
  assign log_pop = log_pop_q;

endmodule
