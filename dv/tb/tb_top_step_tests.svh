// ONE-CYCLE STEPS ON THE LOWEST COUNT
// The rail settles at 10 A on N_MIN phases with the automatic-mode settings
// of the ramp tests, then the load steps in one cycle and the highest plant
// phase current is kept for 40 us. The OCP and UVP levels are moved out of
// the way for this run, because a trip would end the sweep at its first
// failing case.
localparam real STEP_BASE_AMPS = 10.0;

real step_peak = 0.0;  // plant current, any cycle
real step_sampled = 0.0;  // plant current at an accepted ADC request
bit step_watch = 1'b0;

always @(posedge clk)
  if (step_watch) begin
    for (int p = 0; p < NUM_PHASES; p++)
    if (setup[0].phases[p] && phase_current[p] > step_peak) step_peak = phase_current[p];
    if (iadc_req_valid && iadc_req_ready && setup[0].phases[iadc_req_chan] &&
        phase_current[iadc_req_chan] > step_sampled)
      step_sampled = phase_current[iadc_req_chan];
  end

task automatic step_case(real step_amps, int count, output real peak, output real sampled);
  phm_status_t status;
  phm_settings[0].n_min = count;
  write_phm(0);
  commit(0);
  plant.set_load(0, STEP_BASE_AMPS, 20.0);
  run_us(80.0);
  read_phm(0, status);
  if (status.count != count)
    tb_error($sformatf("rail 0 runs %0d phases at 10 A with N_MIN %0d", status.count, count));

  step_peak = 0.0;
  step_sampled = 0.0;
  step_watch = 1'b1;
  plant.set_load(0, STEP_BASE_AMPS + step_amps);
  run_us(40.0);
  step_watch = 1'b0;
  peak = step_peak;
  sampled = step_sampled;
endtask

task automatic test_phm_step_share();
  real steps[3] = '{100.0, 150.0, 220.0};
  real only_step = 0.0;
  void'($value$plusargs("step_amps=%f", only_step));
  phm_settings[0] = default_phm_setup();
  phm_settings[0].dwell = 1;
  ramp_user_setup(0);
  prot_setup[0].ocp_level = 1600;
  prot_setup[0].tocp_level = 12800;
  prot_setup[0].uvp_level = 400;
  bring_up();
  ramp_user_start();
  plant.set_load(0, STEP_BASE_AMPS, 1.0);
  start_auto(0);
  // While the overshoot is worked off the on-time before the trim can fall
  // below the minimum as a leading edge fires, and the rail then skips that
  // pulse, so a round may start above the lowest phase.
  pins.allow_skips[0] = 1'b1;
  run_us(40.0);

  foreach (steps[k]) begin
    real load = STEP_BASE_AMPS + steps[k];
    int rule_count = step_n_min(load, STEP_BASE_AMPS, setup[0].n_max);
    if (only_step > 0.0 && steps[k] != only_step) continue;
    for (int count = int'($ceil(load / STEP_OCP_AMPS)); count <= setup[0].n_max; count++) begin
      real peak;
      real sampled;
      real share = load / real'(count);
      step_case(steps[k], count, peak, sampled);
      $display("step %.0f A at %0d phases: share %.1f A, peak %.1f A, sampled %.1f A, %.3f of the step",
               steps[k], count, share, peak, sampled, (sampled - share) / steps[k]);
      if (count == rule_count) begin
        $display("MEASURE step %.0f A sampled phase current at N_MIN %0d %.1f A bound %.0f",
                 steps[k], count, sampled, STEP_OCP_AMPS);
        if (sampled >= STEP_OCP_AMPS)
          tb_error($sformatf("a %.0f A step on N_MIN %0d takes a phase to %.1f A at a sample",
                             steps[k], count, sampled));
      end
    end
  end
endtask

`VGV_TEST(phm_step_share)
