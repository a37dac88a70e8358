// RESETS OF ONE CYCLE
int reset_check_resets = 0;  // rising edges that sampled rst_n low
bit reset_check_stop = 1'b0;  // ends the I2C traffic

always @(posedge clk) if (!rst_n) reset_check_resets++;

// Called at a rising edge. One rising edge samples rst_n low, and the task
// returns at the falling edge in the first cycle after it, where an APB setup
// phase can start.
task automatic one_cycle_reset();
  rst_n <= 1'b0;
  @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
endtask

// APB read with its setup phase in the first cycle after reset
task automatic reset_check_first_read(logic [11:0] address, logic [31:0] expected);
  logic [31:0] data;
  bit error;
  longint done;
  apb.read_status(address, data, error);
  done = (apb.completion_ps - CLOCK_OFFSET_PS) / CLOCK_PERIOD_PS - 1;
  if (error || data != expected || done != reset_end_cycle + 2)
    tb_error($sformatf(
             "read of 0x%03x from the first cycle after reset: 0x%08x, error %0d, ready in cycle %0d; expected 0x%08x in cycle %0d",
             address,
             data,
             error,
             done,
             expected,
             reset_end_cycle + 2
             ));
endtask

// REGISTER MAP AFTER RESET
// Reset values of the register map. With a charged output, pre-bias tracking,
// telemetry and the ADC counters move as soon as reset ends, so their words are
// read only when the output is at 0 V and the ADC ports were idle at the reset.
task automatic reset_check_registers(bit quiet_plant);
  reset_value_t global_values[$];
  reset_value_t rail_values[$];
  reset_value_t live_values[$];
  global_values = '{
      '{REG_ID, 32'h5647_0001},
      '{REG_BUILD, 32'h0000_1000 | {28'd0, I2C_EN, LIGHT_LOAD_EN, ATR_EN, RAIL1_EN}},
      '{REG_CMD, 32'h0},
      '{REG_EVENT, 32'h0},
      '{REG_STAGE_SEEN, 32'h0},
      '{REG_STAGE_FAULT, 32'h0},
      '{REG_ERR_INFO, 32'h0},
      '{REG_LOG_COUNT, 32'h0},
      '{REG_LOG_LO, 32'h0},
      '{REG_LOG_HI, 32'h0},
      '{REG_AFE_VT, 32'd3200},
      '{REG_AFE_VIN, 32'd1024},
      '{REG_AFE_TEMP, 32'h0},
      '{REG_BAL_CTRL, 32'h0040_0040},
      '{REG_BAL_TEMP, 32'd800},
      '{REG_PROT_OTP, 32'h0348_03E8},
      '{REG_PROT_UVLO, 32'h0384_03E8},
      '{REG_TLM_CFG, 32'h0000_0666},
      '{REG_I2C_CFG, I2C_EN ? 32'h7A12_0060 : 32'h0},
      '{REG_I2C_STAT, 32'h0},
      '{REG_FVID_CFG, 32'd320},
      '{REG_FVID_STAT, 32'h0}
  };
  rail_values = '{
      '{R_CTRL, 32'h0},
      '{R_CMD, 32'h0},
      '{R_TARGET, 32'h0},
      '{R_STATUS, 32'h0},
      '{R_PWM_PERIOD, 32'h00C0_0280},
      '{R_PWM_MIN, 32'h0000_0404},
      '{R_PWM_DEAD, 32'h0000_2020},
      '{R_REF_TARGET, 32'h050A_0640},
      '{R_REF_LL, 32'h0003_0000},
      '{R_REF_SEQ, 32'h0080_0000},
      '{R_AFE, 32'h0008_0C00},
      '{R_COMP_INT, 32'h3000_0000},
      '{R_PHM_CTRL, 32'h1001_0800},
      '{R_PHM_LEVEL, 32'h00A0_00F0},
      '{R_PHM_LIGHT, LIGHT_LOAD_EN ? 32'h0000_0800 : 32'h0},
      '{R_PHM_LIGHT_LEVEL, LIGHT_LOAD_EN ? 32'h00A0_0050 : 32'h0},
      '{R_ATR_CTRL, ATR_EN ? 32'h0000_0A00 : 32'h0},
      '{R_ATR_LEVEL, ATR_EN ? 32'h1428_1428 : 32'h0},
      '{R_ATR_TIME, ATR_EN ? 32'h0140_0280 : 32'h0},
      '{R_PROT_VOLT, 32'h04B0_07D0},
      '{R_PROT_OCP, 32'h0004_01E0},
      '{R_PROT_TOCP, 32'h0032_1900},
      '{R_PROT_RESP, 32'h04E2_0030},
      '{R_PROT_PGOOD, 32'h0190_0004},
      '{R_COMP_STAT, 32'h0},
      '{R_PHM_STAT, 32'h0},
      '{R_ATR_STAT, 32'h0},
      '{R_PROT_STAT, 32'h0}
  };
  live_values = '{
      '{R_DAC, 32'h0},
      '{R_AFE_STAT, 32'h0},
      '{R_TLM_VI, 32'h0},
      '{R_TLM_POUT, 32'h0},
      '{R_TLM_VPEAK, 32'h0},
      '{R_TLM_IPEAK, 32'h0},
      '{R_TLM_ENERGY_LO, 32'h0},
      '{R_TLM_ENERGY_HI, 32'h0},
      '{R_TLM_PPEAK, 32'h0},
      '{R_TLM_PVALLEY, 32'h0}
  };

  foreach (global_values[k]) apb.read_expect(global_values[k].address, global_values[k].value);
  if (quiet_plant) begin
    apb.read_expect(REG_AFE_STAT, 32'h0);
    apb.read_expect(12'h034, 32'h0);  // AFE_LATE
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    foreach (rail_values[k])
    apb.read_expect(rail_reg(r, rail_values[k].address),
                    (r == 1 && !RAIL1_EN) ? 32'h0 : rail_values[k].value);
    if (quiet_plant)
      foreach (live_values[k]) apb.read_expect(rail_reg(r, live_values[k].address), 32'h0);
    for (int index = 0; index < 5; index++) begin
      apb.read_expect(bank_reg(r, 0, index), 32'h0);
      apb.read_expect(bank_reg(r, 1, index), 32'h0);
    end
  end
  for (int p = 0; p < NUM_PHASES; p++) begin
    apb.read_expect(phase_reg(p, P_CTRL), 32'h0);
    apb.read_expect(phase_reg(p, P_IADC), 32'h0800_0080);
    apb.read_expect(phase_reg(p, P_BAL), 32'h0200_0080);
  end
endtask

// RAILS AFTER RESET
// The start-up of bring_up without its reset, into regulation. The slew
// monitor takes its step from the rail state, because pre-bias tracking of a
// charged output runs at the largest step until soft start.
task automatic reset_check_start_rails();
  update_checker_settings();
  slew_from_state = rail_used;
  assign_phases();
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    program_rail(r);
    program_prot_shadows(r);
    load_bank(r, 1, coefficients);
    wr(rail_reg(r, R_CMD), (32'b1 << CMD_COMMIT) | (32'b1 << CMD_SWAP));
    bank_active[r] = 1'b1;
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    wait_not_pending(r);
    load_bank(r, 0, coefficients);
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    rail_timed[r] = 1'b1;
    enable_rail(r);
  end
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) wait_regulate(r, 200.0);
  slew_from_state = '0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    slew_code[r] = setup[r].slew;
    edges.started(r);
  end
  order_enable = rail_used;
endtask

// The rail checks that a reset in regulation would break
task automatic reset_check_release_rails();
  for (int r = 0; r < NUM_RAILS; r++) slew_code[r] = SLEW_MAX;
  order_enable = '0;
  rail_timed   = '0;
endtask

// LIGHT I2C TRAFFIC
// Writes and reads of AFE_VT, judged only when no reset fell inside them.
// A reset ends the thread, and the master gives up the cut transfer.
task automatic reset_check_i2c_traffic();
  logic [31:0] value, data;
  bit [7:0] acks;
  bit [3:0] read_acks;
  bit pec_ok;
  int resets = reset_check_resets;
  for (int k = 0; !reset_check_stop; k++) begin
    value = 32'(1600 + 200 * (k % 16));
    i2c.write_register(REG_AFE_VT, value, acks);
    if (reset_check_resets != resets) break;
    if (acks != 8'hff) tb_error($sformatf("I2C write of AFE_VT: acknowledges %b", acks));
    #(2us);
    i2c.read_register(REG_AFE_VT, data, read_acks, pec_ok);
    if (reset_check_resets != resets) break;
    if (read_acks != 4'hf || !pec_ok || data != value)
      tb_error($sformatf("I2C read of AFE_VT: 0x%08x, acknowledges %b, PEC %0d, expected 0x%08x",
                         data, read_acks, pec_ok, value));
    #(3us);
  end
endtask

task automatic reset_check_end_i2c();
  i2c.abort = 1'b1;
  reset_check_stop = 1'b1;
  wait fork;
  i2c.abort = 1'b0;
  i2c.release_bus();
  reset_check_stop = 1'b0;
endtask

// APB transfers of the traffic, BAL_TEMP written with a knee only
task automatic reset_check_apb_traffic(int transfers);
  for (int k = 0; k < transfers; k++) begin
    cycles(40 + 13 * (k % 8));
    case (k % 3)
      0: wr(REG_BAL_TEMP, 32'(700 + k));
      1: apb.read_expect(REG_BAL_TEMP, 32'(700 + k - 1));
      default: apb.read_expect(REG_ID, 32'h5647_0001);
    endcase
  end
endtask

// TEST
task automatic test_reset_one_cycle();
  longint cut_cycle;
  logic [31:0] unused;
  bit error;
  int apb_transfers[3] = '{4, 7, 300};

  // PWM_MIN 6/6 committed on rail 0 with a bank swap, Vin polling off so that
  // no ADC result crosses the reset
  configure_plant();
  update_checker_settings();
  apply_reset(20);
  wr(REG_AFE_VT, 32'h0);
  wr(rail_reg(0, R_PWM_MIN), 32'h0000_0606);
  load_bank(0, 1, coefficients);
  commit(0, 1'b1);
  apb.read_expect(rail_reg(0, R_PWM_MIN), 32'h0000_0606);
  apb.read_expect(rail_reg(0, R_STATUS), 32'b1 << STATUS_BANK_SEL, 32'h0000_0700);
  cycles(8);
  if (vtadc.pending_count != 0 || vt_req_valid) tb_error("Vin/temperature request before the reset");

  @(posedge clk);
  one_cycle_reset();
  reset_check_first_read(rail_reg(0, R_PWM_MIN), 32'h0000_0404);
  reset_check_registers(1'b1);

  // both rails started after it, through soft start into regulation
  reset_check_start_rails();

  // Resets in regulation with APB and I2C traffic: in the access phase of an
  // APB write, between APB transfers while the target pulls SDA (or at a fixed
  // cycle without I2C), and in the access phase of an APB read after an I2C
  // write and in the I2C read that follows it.
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 40.0, 1.0);
  run_us(20.0);
  for (int point = 0; point < 3; point++) begin
    $display("reset of one cycle in traffic, point %0d", point);
    if (I2C_EN)
      fork
        reset_check_i2c_traffic();
      join_none
    reset_check_apb_traffic(apb_transfers[point]);
    reset_check_release_rails();
    if (point == 1) begin
      if (I2C_EN) wait (sda_oe);
      else cycles(1234);
      cycles(8);
      one_cycle_reset();
    end else begin
      fork
        apb.transfer(point == 0, REG_BAL_TEMP, 32'd900, 4'hf, unused, error);
        begin
          do @(posedge clk); while (!(psel && penable));
          cut_cycle = ended_cycle();
          one_cycle_reset();
        end
      join
      if (!apb.aborted)
        tb_error($sformatf("APB transfer not cut by the reset in cycle %0d", cut_cycle));
    end
    case (point)
      0: reset_check_first_read(rail_reg(0, R_REF_TARGET), 32'h050A_0640);
      1: reset_check_first_read(rail_reg(0, R_CTRL), 32'h0);
      default: reset_check_first_read(bank_reg(RAIL1_EN ? 1 : 0, 1, 1), 32'h0);
    endcase
    if (I2C_EN) reset_check_end_i2c();
    reset_check_registers(1'b0);
    reset_check_start_rails();
  end
  run_us(60.0);
  check_regulation(rail_used, 20.0, 5.0, "after the resets");
endtask

`VGV_TEST(reset_one_cycle)
