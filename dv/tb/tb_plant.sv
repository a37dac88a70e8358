module tb_plant;
  import vgv_pkg::*;
  import vgv_tb_pkg::*;

  logic clk = 1'b0;
  pwm_cmd_e [NUM_PHASES-1:0] pwm_cmd;
  fine_t [NUM_PHASES-1:0] pwm_fine;
  real vout[NUM_RAILS];
  real phase_current[NUM_PHASES];

  always begin
    #1562ps clk = 1'b1;
    #1563ps clk = 1'b0;
  end

  vgv_plant plant (
      .clk,
      .pwm_cmd,
      .pwm_fine,
      .vout,
      .phase_current
  );

  // OPEN-LOOP MODULATOR
  // Every phase of the rail runs TRI, HIGH, TRI, LOW per period with the
  // transitions placed to the fine step, one change per cycle at most.
  int period = 640;
  int phases = 4;
  int on_fine = 2048;
  int dead_fine = 32;
  bit drive = 1'b0;
  pwm_cmd_e hold_state = PWM_TRI;  // used while drive is low
  longint cycle = 0;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!drive || p >= phases) begin
        pwm_cmd[p]  <= (p < phases) ? hold_state : PWM_TRI;
        pwm_fine[p] <= '0;
      end else begin
        automatic longint offset = longint'(p * period / phases);
        automatic longint position = (((cycle - offset) % period + period) % period) * 32;
        automatic longint marks[4] = '{0, dead_fine, dead_fine + on_fine, 2 * dead_fine + on_fine};
        automatic pwm_cmd_e states[4] = '{PWM_TRI, PWM_HIGH, PWM_TRI, PWM_LOW};
        pwm_fine[p] <= '0;
        for (int m = 0; m < 4; m++) begin
          if (marks[m] >= position && marks[m] < position + 32) begin
            pwm_cmd[p]  <= states[m];
            pwm_fine[p] <= fine_t'(marks[m] - position);
          end
        end
      end
    end
    cycle++;
  end

  // MEASUREMENT HELPERS
  real vout_sum;
  longint vout_samples;
  real current_min;
  real current_max;

  always @(negedge clk) begin
    vout_sum += vout[0];
    vout_samples++;
    for (int p = 0; p < phases; p++) begin
      if (phase_current[p] < current_min) current_min = phase_current[p];
      if (phase_current[p] > current_max) current_max = phase_current[p];
    end
  end

  task automatic restart_window();
    vout_sum = 0.0;
    vout_samples = 0;
    current_min = 1.0e9;
    current_max = -1.0e9;
    plant.restart_averages();
  endtask

  function automatic real window_vout();
    return (vout_samples > 0) ? vout_sum / real'(vout_samples) : 0.0;
  endfunction

  task automatic run_us(real microseconds);
    repeat (int'(microseconds * CYCLES_PER_US)) @(posedge clk);
  endtask

  // CHECKS
  task automatic check_close(string what, real seen, real expected, real tolerance);
    $display("check %s %.6f expected %.6f", what, seen, expected);
    if (seen > expected + tolerance || seen < expected - tolerance)
      tb_error($sformatf("%s %.6f, expected %.6f within %.6f", what, seen, expected, tolerance));
  endtask

  initial begin
    real duty, expected, step_vsw, base_vsw, delta;
    pwm_cmd = '{default: PWM_TRI};
    pwm_fine = '0;
    vout_sum = 0.0;
    vout_samples = 0;
    current_min = 0.0;
    current_max = 0.0;

    // Damped train so that the LC settles inside the run
    for (int p = 0; p < phases; p++) begin
      plant.rail_of[p] = 0;
      plant.dcr[p] = 1.0e-3;
    end
    plant.capacitance[0] = 1.0e-3;
    plant.esr[0] = 1.0e-3;
    plant.set_load(0, 100.0);

    // Open loop at 10% duty from 0 V
    drive = 1'b1;
    run_us(350.0);
    restart_window();
    run_us(40.0);
    duty = real'(on_fine) / real'(period * 32);
    expected = plant.vin * duty - (100.0 / phases) * 1.0e-3;
    check_close("open-loop vout", window_vout(), expected, 2.0e-3);
    check_close("switch node average", plant.average_switch_node(1), plant.vin * duty, 0.2e-3);
    check_close("phase current", plant.phase_current[2], 25.0, 6.0);

    // One fine step of on-time moves the switch node by Vin / (32 P)
    restart_window();
    repeat (20 * period) @(posedge clk);
    base_vsw = plant.average_switch_node(0);
    on_fine  = on_fine + 1;
    repeat (period) @(posedge clk);
    restart_window();
    repeat (20 * period) @(posedge clk);
    step_vsw = plant.average_switch_node(0);
    delta = step_vsw - base_vsw;
    check_close("fine step switch-node delta", delta, plant.vin / real'(period * 32), 0.03e-3);

    // Stage delay shifts edges but keeps the volt-seconds
    plant.stage_delay[0] = 45;
    repeat (period) @(posedge clk);
    restart_window();
    repeat (20 * period) @(posedge clk);
    check_close("delayed stage switch node", plant.average_switch_node(0), step_vsw, 0.03e-3);
    plant.stage_delay[0] = 0;

    // Tri-state with positive current: low-side diode, current stops at zero
    plant.set_load(0, 0.0);
    hold_state = PWM_TRI;
    drive = 1'b0;
    restart_window();
    run_us(20.0);
    for (int p = 0; p < phases; p++)
    if (plant.phase_current[p] != 0.0)
      tb_error($sformatf("phase %0d current %.3f after tri-state", p, plant.phase_current[p]));
    if (current_min < 0.0)
      tb_error($sformatf("current went negative (%.3f) in tri-state", current_min));

    // Low side on drives the current negative, tri-state returns it to zero
    hold_state = PWM_LOW;
    run_us(2.0);
    if (plant.phase_current[0] >= -1.0)
      tb_error($sformatf("low side on, current %.3f not negative", plant.phase_current[0]));
    hold_state = PWM_TRI;
    restart_window();
    run_us(10.0);
    if (plant.phase_current[0] != 0.0)
      tb_error($sformatf("negative current %.3f did not stop at zero", plant.phase_current[0]));
    if (current_max > 0.0) tb_error($sformatf("current overshot zero (%.3f)", current_max));

    // Load profile from a case file
    plant.load_profile("dv/tests/cases/plant_profile.txt");
    run_us(1.0);
    check_close("profile load at 1 us", plant.load[0], 0.0, 1.0e-6);
    run_us(1.5);
    check_close("profile step at 2.5 us", plant.load[0], 200.0, 1.0e-6);
    run_us(1.0);
    check_close("profile ramp midpoint at 3.5 us", plant.load[0], 100.0, 1.0);
    run_us(1.0);
    check_close("profile release at 4.5 us", plant.load[0], 0.0, 1.0e-6);
    check_close("profile rail 1 at 4.5 us", plant.load[1], 50.0, 1.0e-6);
    if (!plant.profile_done()) tb_error("load profile not finished");
    if (plant.queue_overflows != 0 || plant.illegal_commands != 0)
      tb_error($sformatf(
               "plant saw %0d queue overflows and %0d illegal commands",
               plant.queue_overflows,
               plant.illegal_commands
               ));
    tb_finish();
  end

  // WATCHDOG
  initial begin
    repeat (400_000) @(posedge clk);
    tb_error("watchdog expired");
    tb_finish();
  end

endmodule
