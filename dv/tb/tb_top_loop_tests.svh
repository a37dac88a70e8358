// LINEAR LOOP TESTS

// Pin-observed wraps of each rail. The first phase of a rail has offset 0, so in continuous
// conduction its LOW to TRI change shows two cycles after the wrap.
longint loop_wrap[NUM_RAILS] = '{default: -1};
pwm_cmd_e loop_wrap_cmd[NUM_RAILS] = '{default: PWM_TRI};
int swap_hits[NUM_RAILS][8];  // swaps by sample position before the wrap

function automatic int first_phase(int rail);
  for (int p = 0; p < NUM_PHASES; p++) if (setup[rail].phases[p]) return p;
  return 0;
endfunction

always @(posedge clk) begin
  for (int r = 0; r < NUM_RAILS; r++) begin
    automatic int p = first_phase(r);
    if (!rst_n) loop_wrap[r] = -1;
    else if (pwm_cmd[p] == PWM_TRI && loop_wrap_cmd[r] == PWM_LOW) loop_wrap[r] = ended_cycle() - 2;
    loop_wrap_cmd[r] = pwm_cmd[p];
  end
end

// Swap on a wrap w with a sample at port cycle w - ahead, so that it reaches the compensator in
// cycle w + 1 - ahead. Samples from port cycle w on must use the new bank, earlier ones the old.
task automatic swap_on_wrap(int rail, coefficients_t values, int ahead);
  int period = setup[rail].period;
  int phase = err_adc.sample_phase[rail];
  int spare = bank_active[rail] ? 0 : 1;
  longint wrap;
  longint write_cycle;
  logic [31:0] status;

  load_bank(rail, spare, values);
  if (loop_wrap[rail] < 0) begin
    tb_error($sformatf("rail %0d: no wrap seen at the pins", rail));
    return;
  end

  // the first wrap at least half a period ahead with the asked sample position
  wrap = loop_wrap[rail];
  while (wrap < ended_cycle() + period / 2 || ((wrap - ahead - phase) % 8 + 8) % 8 != 0)
    wrap += period;
  while (ended_cycle() < wrap - period / 2) @(posedge clk);

  bank_active[rail] = !bank_active[rail];
  wr(rail_reg(rail, R_CMD), 32'b1 << CMD_SWAP);
  write_cycle = ended_cycle();
  if (write_cycle + COMMIT_SETUP > wrap) tb_error("swap written too late for its wrap");
  edges.change_at(rail, edge_config(rail), wrap);
  swap_hits[rail][ahead]++;

  wait_not_pending(rail);
  while (ended_cycle() < wrap + 8) @(posedge clk);
  if ((loop_wrap[rail] - wrap) % period != 0)
    tb_error($sformatf("rail %0d: wrap expected in cycle %0d, last seen in %0d", rail, wrap,
                       loop_wrap[rail]));
  rd(rail_reg(rail, R_STATUS), status);
  if (status[STATUS_BANK_SEL] != bank_active[rail])
    tb_error($sformatf("rail %0d: BANK_SEL %0b after the swap", rail, status[STATUS_BANK_SEL]));
endtask

// BANK SWAP AROUND A SAMPLE
// Periods that are not a multiple of the sample spacing let every wrap fall on any cycle
// between two samples. Both rails sample in the same cycle, so rail 1 also waits in stage A.
task automatic test_swap_wrap();
  coefficients_t sets[2];
  int order[5] = '{1, 0, 2, 7, 6};
  sets[0] = '{ki: 10, b0: 24000, b1: -23925, a1: 63992, a2: 0};
  sets[1] = coefficients;
  foreach (swap_hits[r, k]) swap_hits[r][k] = 0;
  err_adc.sample_phase[1] = err_adc.sample_phase[0];
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 100.0 : 0.0, 1.0);
  run_us(30.0);

  // The new period reaches the loop at a table wrap after the commit.
  order_enable = '0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    setup[r].period = 643 + 2 * r;
    wr(rail_reg(r, R_PWM_PERIOD), pwm_period_word(r));
    commit_tracked(r, 1'b0);
  end
  run_us(20.0);
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) edges.change_done(r);
  update_checker_settings();
  order_enable = rail_used;
  run_us(10.0);

  for (int k = 0; k < 2 * $size(order); k++) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!rail_used[r]) continue;
      swap_on_wrap(r, sets[k%2], order[k%$size(order)]);
    end
  end

  check_regulation(rail_used, 20.0, 5.0, "after the swaps");
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    $display("rail %0d: swaps with a sample in the cycle before, of and after the wrap %0d %0d %0d",
             r, swap_hits[r][2], swap_hits[r][1], swap_hits[r][0]);
    if (edges.changes_taken[r] != 2 * $size(order))
      tb_error($sformatf("rail %0d: the edge checker applied %0d of %0d swaps", r,
                         edges.changes_taken[r], 2 * $size(order)));
  end
endtask

`VGV_TEST(swap_wrap)
