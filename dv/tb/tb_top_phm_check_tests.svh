// PHASE TABLES WHOSE INPUTS CHANGE WHILE A TABLE IS ON OFFER
localparam int OFFER_WRITE_AT = 700;  // cycles after reset, after the first wrap
localparam int OFFER_GAP = 40;
localparam int ENTRY_PHASES = 7;
localparam int ENTRY_DWELL = 8;
localparam real ENTRY_AMPS = 2.0;

// Dwell counter of rail 1, only to place the commit in the right period
logic [7:0] entry_dwell;

if (RAIL1_EN) begin : g_entry_dwell
  assign entry_dwell = dut.u_phm.g_rail[1].g_on.u_rail.dwell_q;
end else begin : g_no_entry_dwell
  assign entry_dwell = '0;
end

// Wrap cycles of a rail whose period has stayed at its reset value. The
// counter starts at 0 in the first cycle after reset.
function automatic longint reset_wrap(longint from);
  longint period = longint'(PWM_CFG_RESET.period);
  longint count = from - reset_end_cycle;
  return reset_end_cycle + ((count + 1 + period - 1) / period) * period - 1;
endfunction

function automatic bit is_reset_wrap(longint cycle);
  return reset_wrap(cycle) == cycle;
endfunction

// Waits for the next apply of a rail and checks it against the expected table
task automatic expect_apply(int rail, longint at, phase_mask_t mask, int count, bit light,
                            string what, output bit seen);
  seen = 1'b0;
  while (ended_cycle() < at + 2) begin
    @(posedge clk);
    if (!(dut.table_if.ack[rail] && dut.table_if.req[rail])) continue;
    seen = 1'b1;
    $display("%s: rail %0d applied mask %04h, count %0d, light %0b in cycle %0d", what, rail,
             dut.table_if.mask[rail], dut.table_if.count[rail], dut.table_if.light[rail],
             ended_cycle() - reset_end_cycle);
    if (ended_cycle() != at)
      tb_error($sformatf("%s: applied in cycle %0d, expected the wrap in cycle %0d", what,
                         ended_cycle() - reset_end_cycle, at - reset_end_cycle));
    if (dut.table_if.mask[rail] != mask || int'(dut.table_if.count[rail]) != count ||
        dut.table_if.light[rail] != light)
      tb_error($sformatf("%s: table mask %04h count %0d light %0b, expected %04h %0d %0b", what,
                         dut.table_if.mask[rail], dut.table_if.count[rail],
                         dut.table_if.light[rail], mask, count, light));
    break;
  end
  if (!seen) tb_error($sformatf("%s: no table applied by cycle %0d", what, at - reset_end_cycle));
endtask

task automatic expect_phm_stat(int rail, int count, bit light, string what);
  phm_status_t status;
  read_phm(rail, status);
  if (status.count != count || status.light != light)
    tb_error($sformatf("%s: PHM_STAT count %0d light %0b, expected %0d %0b", what, status.count,
                       status.light, count, light));
endtask

// Phase 6 joins rail 0 after the first wrap, so its table waits for the
// second. Phase 1 joins while that table is on offer. The table of {6} must
// still apply at its wrap, and the table of {1, 6} follows at the next one
// with offsets 0 and P/2.
task automatic test_phm_offer_members();
  longint first_apply;
  longint second_apply;
  longint written;
  bit seen;

  configure_plant();
  apply_reset(20);
  cycles(OFFER_WRITE_AT - int'(ended_cycle() - reset_end_cycle));
  first_apply = reset_end_cycle + 2 * longint'(PWM_CFG_RESET.period) - 1;
  second_apply = first_apply + longint'(PWM_CFG_RESET.period);

  wr(phase_reg(6, P_CTRL), 32'b1);
  assigned[6] = 1'b1;
  written = ended_cycle();
  cycles(OFFER_GAP);
  if (!dut.table_if.req[0] || dut.table_if.mask[0] != 16'h0040)
    tb_error($sformatf("table of {6} not on offer %0d cycles after its write (req %0b mask %04h)",
                       OFFER_GAP, dut.table_if.req[0], dut.table_if.mask[0]));
  wr(phase_reg(1, P_CTRL), 32'b1);
  assigned[1] = 1'b1;
  $display("phase 6 written in cycle %0d, phase 1 in cycle %0d", written - reset_end_cycle,
           ended_cycle() - reset_end_cycle);

  expect_apply(0, first_apply, 16'h0040, 1, 1'b0, "table of {6}", seen);
  if (seen && dut.table_if.offset[6] != '0)
    tb_error($sformatf("table of {6}: offset %0d, expected 0", dut.table_if.offset[6]));
  expect_phm_stat(0, 1, 1'b0, "after the table of {6}");

  expect_apply(0, second_apply, 16'h0042, 2, 1'b0, "table of {1, 6}", seen);
  if (seen && (dut.table_if.offset[1] != '0 ||
               int'(dut.table_if.offset[6]) != int'(PWM_CFG_RESET.period) / 2))
    tb_error($sformatf("table of {1, 6}: offsets %0d and %0d, expected 0 and %0d",
                       dut.table_if.offset[1], dut.table_if.offset[6],
                       int'(PWM_CFG_RESET.period) / 2));
  expect_phm_stat(0, 2, 1'b0, "after the table of {1, 6}");
  cycles(2 * int'(PWM_CFG_RESET.period));
  if (int'(dut.stat_if.phm[0].count) != 2) tb_error("a table applied after the table of {1, 6}");
endtask
`VGV_TEST(phm_offer_members)

// Phases 0 and 1 join rail 0 after the first wrap, and phase 1 moves to rail
// 1 while the table of {0, 1} is on offer. Rail 1 has no open request, so its
// table of {1} is offered at once and writes offset 0 for phase 1. Both rails
// apply at the second wrap, rail 0 still with {0, 1}, and rail 0 applies the
// table of {0} at the wrap after it.
task automatic test_phm_offer_moved();
  longint first_apply;
  longint second_apply;
  bit seen;
  bit seen_rail1;

  if (!RAIL1_EN) return;
  configure_plant();
  apply_reset(20);
  cycles(OFFER_WRITE_AT - int'(ended_cycle() - reset_end_cycle));
  first_apply = reset_end_cycle + 2 * longint'(PWM_CFG_RESET.period) - 1;
  second_apply = first_apply + longint'(PWM_CFG_RESET.period);

  wr(phase_reg(0, P_CTRL), 32'b1);
  wr(phase_reg(1, P_CTRL), 32'b1);
  assigned[1:0] = 2'b11;
  cycles(OFFER_GAP);
  if (!dut.table_if.req[0] || dut.table_if.mask[0] != 16'h0003 ||
      int'(dut.table_if.offset[1]) != int'(PWM_CFG_RESET.period) / 2)
    tb_error($sformatf("table of {0, 1} not on offer (req %0b mask %04h offset %0d)",
                       dut.table_if.req[0], dut.table_if.mask[0], dut.table_if.offset[1]));
  wr(phase_reg(1, P_CTRL), 32'b1 | (32'b1 << 1));

  fork
    expect_apply(0, first_apply, 16'h0003, 2, 1'b0, "rail 0 table of {0, 1}", seen);
    expect_apply(1, first_apply, 16'h0002, 1, 1'b0, "rail 1 table of {1}", seen_rail1);
  join
  if (dut.table_if.offset[0] != '0 || dut.table_if.offset[1] != '0)
    tb_error($sformatf("offsets %0d and %0d at the second wrap, expected 0 and 0",
                       dut.table_if.offset[0], dut.table_if.offset[1]));
  expect_phm_stat(0, 2, 1'b0, "rail 0 after the table of {0, 1}");
  expect_phm_stat(1, 1, 1'b0, "rail 1 after the table of {1}");

  expect_apply(0, second_apply, 16'h0001, 1, 1'b0, "rail 0 table of {0}", seen);
  if (seen && dut.table_if.offset[0] != '0)
    tb_error($sformatf("table of {0}: offset %0d, expected 0", dut.table_if.offset[0]));
  expect_phm_stat(0, 1, 1'b0, "rail 0 after the table of {0}");
  cycles(2 * int'(PWM_CFG_RESET.period));
  if (int'(dut.stat_if.phm[0].count) != 1 || int'(dut.stat_if.phm[1].count) != 1)
    tb_error("a table applied after the table of {0}");
endtask
`VGV_TEST(phm_offer_moved)

// Rail 1 holds seven phases with N_MIN at seven, so only light-load entry can
// change its table. The commit of N_MAX 1 and N_MIN 1 is written in the
// period whose wrap completes the entry dwell, and both reach the table
// builder together. The next table has one phase with the light flag set and
// applies at the wrap after it.
task automatic test_light_entry_nmax();
  longint entry_wrap;
  longint commit_done;
  longint offer = -1;
  longint limit;
  bit seen;

  if (!RAIL1_EN || !LIGHT_LOAD_EN) return;
  rail_used = 2'b10;
  setup[1].phases = 16'h7f00;
  setup[1].n_max = ENTRY_PHASES;
  coefficients = range_coefficients(1, 8);
  follow_tables = 1'b1;
  bring_up();

  phm_settings[1] = default_phm_setup();
  phm_settings[1].n_min = ENTRY_PHASES;
  phm_settings[1].dwell = ENTRY_DWELL;
  phm_settings[1].light_en = 1'b1;
  phm_settings[1].de_ratio = matched_de_ratio(1);
  plant.set_load(1, ENTRY_AMPS, 5.0);
  start_auto(1);
  pins.allow_skips[1] = 1'b1;

  // Find the period whose wrap completes the dwell
  limit = ended_cycle() + longint'(200.0 * CYCLES_PER_US);
  do @(posedge clk);
  while (!(entry_dwell == 8'(ENTRY_DWELL - 1) && !dut.ontime_if.wrap[1]) &&
         ended_cycle() < limit);
  if (ended_cycle() >= limit) begin
    tb_error("the light-load entry dwell never reached its last period");
    return;
  end
  entry_wrap = reset_wrap(ended_cycle());

  wr(rail_reg(1, R_PHM_CTRL), 32'b1 | (32'd1 << 8) | (32'd1 << 16) | (32'(ENTRY_DWELL) << 24));
  wr(rail_reg(1, R_CMD), 32'b1 << CMD_COMMIT);
  commit_done = ended_cycle();
  $display("entry wrap in cycle %0d, commit written in cycle %0d", entry_wrap - reset_end_cycle,
           commit_done - reset_end_cycle);
  if (commit_done + COMMIT_SETUP > entry_wrap) begin
    tb_error("the commit was written too late for the entry wrap");
    return;
  end
  wait_not_pending(1);

  // The first table offered after the entry wrap
  limit = entry_wrap + 2 * longint'(PWM_CFG_RESET.period);
  while (offer < 0 && ended_cycle() < limit) begin
    @(posedge clk);
    if (ended_cycle() > entry_wrap + 1 && dut.table_if.req[1]) offer = ended_cycle();
  end
  if (offer < 0) begin
    tb_error("no table offered after the entry wrap");
    return;
  end
  $display("table offered in cycle %0d: mask %04h count %0d light %0b", offer - reset_end_cycle,
           dut.table_if.mask[1], dut.table_if.count[1], dut.table_if.light[1]);
  if (dut.table_if.mask[1] != 16'h0100 || dut.table_if.count[1] != 5'd1 ||
      !dut.table_if.light[1])
    tb_error($sformatf("table after the entry wrap has mask %04h count %0d light %0b, expected 0100 1 1",
                       dut.table_if.mask[1], dut.table_if.count[1], dut.table_if.light[1]));

  expect_apply(1, entry_wrap + longint'(PWM_CFG_RESET.period), 16'h0100, 1, 1'b1, "light table", seen);
  expect_phm_stat(1, 1, 1'b1, "after the light table");
  run_us(20.0);
  expect_phm_stat(1, 1, 1'b1, "20 us after the light table");
endtask
`VGV_TEST(light_entry_nmax)
