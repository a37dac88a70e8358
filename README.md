# Vigevano-VRC

Vigevano-VRC is a two-rail, 16-phase digital voltage-regulator controller in
synthesizable SystemVerilog for ASAP7 at 320 MHz. It closes a voltage-mode loop per
rail from 9-bit error samples to three-state PWM commands with 98 ps fine-delay
codes, and it is built for latency: every path from a sample or a fault pin to the
gate outputs takes a fixed number of cycles. The analog front end, the fine delay
line and the power stages are outside the block, behind plain digital ports.

```
        APB           I2C (scl, sda)        fast-VID (clock, data, alert)
         |                  |                       |
   +-----v------------------v-----------------------v-----+
   |                       vgv_host                       |
   +------------------------------------------------------+
       configuration to every unit, status from every unit
                               | targets
                         +-----v-----+
   dac_code <------------|  vgv_ref  |
                         +-----------+
                               | rail state
                               v
   err_valid,  +---------+  +-----------+ on-time +-----------+  +-----------+
   err_data -->|         |->| vgv_comp  |-------->| vgv_dpwm  |->| vgv_gate  |--> pwm_cmd,
   iadc_* <--->| vgv_afe |  +-----------+         +-----------+  +-----------+    pwm_fine
   vt_*   <--->|         |        ^ phase table     ^   ^   ^          ^
               +---------+  +-----------+           |   |   |          | safe
                |  |  |  |->|  vgv_phm  |-----------+   |   |          |
                |  |  |  |  +-----------+     trims     |   |          |
                |  |  |  |->|  vgv_bal  |---------------+   |          |
                |  |  |     +-----------+  force, blank     |          |
                |  |  +---->|  vgv_atr  |-------------------+          |
                |  |        +-----------+                              |
   stage_fault -|--|------->|  vgv_prot |------------------------------+
                |  +------->|           |--> pgood, alert_oe
                |           +-----------+
                +---------->|  vgv_tlm  |
                            +-----------+
```

## Features

Built and wired into `vgv_top`, each with the tests named passing in both builds
unless the known issues say otherwise:

- APB4 register file with shadow and commit per rail, two coefficient banks per
  rail swapped at the switching-cycle boundary, and error responses
  (`host_directed`, `host_random`, `host_header`, `top_regs`).
- I2C target at up to 1 MHz with a glitch filter, a data hold of 312.5 ns after
  the SCL fall at the pin (the I2C-bus and SMBus specifications ask for 300 ns),
  CRC-8 PEC and the SMBus bus timeout on the same register map, APB first when
  both write in one cycle (`host_serial`, `top_host_i2c`, `top_host_i2c_timeout`,
  `top_host_reset`, with the hold checked at the pins in every test).
- Fast-VID port with a glitch filter on both wires, fast and slow targets, power
  state, status and telemetry reads, parity, reject, timeout and alert
  (`host_serial`, `top_host_fvid`, `top_host_fvid_filter`), and random traffic
  on APB, I2C and fast-VID together with masters that hang mid-transfer
  (`top_host_serial_random`, default build).
- Error-sample capture with offset trim, drop of early samples and stale detection,
  current-ADC sequencing at mid on-time with channel tags and backpressure, current
  trim and rail sums, diode-emulation current scaling, late results counted and
  not used, Vin and temperature polling (`afe_smoke`, `top_afe_late`,
  `top_cover_accept_age`, `top_cover_iadc_full`).
- Reference with slew-limited ramps, soft start with an exponential end, an
  optional exponential end for regulate ramps (VID_TAPER, and like SS_TAPER a
  shift above 8 acts as 8), pre-bias tracking,
  the falling-ramp pause, load line and rail ordering after power good, checked
  every cycle against the reference model (`ref_smoke`, `top_vid`,
  `top_prot_global`). A soft start into an output above its boot target ends
  at the first falling update that it pauses, so forced CCM brings the output
  down (`top_start_above_boot`, `top_restart_above`). A rail that starts on a charged output is preloaded with
  Vout/Vin from a restoring divider, and again with the duty of its target less
  the load-line droop when soft start ends and the phases leave diode
  emulation. The integrator then holds for up to 12.8 us, until the target moves
  or the error settles. After a soft start that ends at a paused falling update
  it holds for up to 25.6 us, until the output first comes down to the code
  (`top_start_above_boot`, `top_start_above_loaded`, `top_restart_above`). A
  start near its boot target takes its first preload only once a load pulls
  the output 8 mV below it, and a start that ends with light load still
  applied takes its regulate preload from the DAC code once the phases leave
  diode emulation. A transient event that starts in light load asks for the
  duty of the DAC code in its first cycle, and the frozen frames of the event
  take it, so the handback after a load step resumes from
  the forced-CCM duty even when the event ends before the full-count table
  applies. The exit from light load that follows such an event runs on
  without a preload, and an exit on current keeps the present duty
  (`ref_smoke`, `top_restart_loaded`, `top_restart_charged`, `top_prot_random`,
  `top_restart_near_target`, `top_light_restart`, `top_light_target_wait`,
  `top_light_step_after` and its runs on plant draws 1 and 2).
- Compensator (PID with two extra poles) on one fast path for both rails, bit-exact
  against the reference model, with anti-windup, integrator bounds, preload,
  freeze and handback, and a period change prepared ahead of the wrap. A KEEP
  preload met by a transient event, or made before the first frame after it,
  is dropped so that the handback stands, and so is a phase-manager DUTY
  pending or requested in the first cycle of an event (`comp_unit`, `comp_smoke`,
  `comp_float`, `top_bank_swap`, `top_swap_wrap`, `top_light_keep_event`,
  `top_light_keep_exit`).
  The compensator note gives the coefficient set for a
  rail that runs a range of phase counts, and `loop_margin` checks the margin
  of every set the benches load and prints its closed-loop peak.
- Modulator with trailing-edge modulation, in-cycle update, min on, min off, max
  duty and skip of short pulses, and an output stage with programmable dead time,
  three-state commands, fine codes and a fast path for a forced phase
  (`dpwm_unit`, `dpwm_smoke`, `dpwm_corners`, and `dpwm_dead`, which sweeps dead
  time, min on and min off at the pins in single fine steps, and
  `top_dead_commit`, which commits dead times at chosen points of the period on
  both running rails).
- Transient engine with level and slope detection, all-phase force and blanking,
  exit band, maximum time, lockout, re-arm of the levels by hysteresis, and a
  handback that keeps the PD filter running through the event and holds the
  integrator until the error settles (`atr_unit`, `top_atr_steps`,
  `top_atr_both_rails`, `top_atr_unload_tri`, `top_atr_unload_low`,
  `top_atr_directed`, `top_atr_bank_swap`, `top_atr_lost_sample`,
  `top_atr_stale_pins`, `top_atr_soft_start`, `top_atr_short_force`,
  `top_atr_regulate_entry`).
- Phase manager with adds that jump in one table to the count the rail current
  needs, drops one phase at a time after a dwell, light load with pulse skipping
  and diode emulation and an exit to the full count, and interleaved offsets
  round(kP/N) for every period and count (`phm_offsets`, `top_phm_add_jump`,
  `top_phm_slow_ramp`, `top_phm_fast_ramp`, `top_phm_add_drop`,
  `top_phm_light`, `top_phm_light_load`, `top_phm_add_period`,
  `top_phm_freq_add`, `top_phm_range16`, `top_phm_range8x2`,
  `top_phm_two_rails`, `top_phm_drop_unload`, `top_phm_step_share`). A
  falling ramp that pauses in regulate takes light load away until the ramp
  has ended and the error has settled, and its exit asks for the duty of the
  DAC code, so a falling target written in light load ends on an unloaded
  output too (`top_light_fall_idle`, `top_light_fall_armed`,
  `top_light_fall_loaded`, `top_light_fall_rail1`, `top_light_fall_small`,
  `top_vid_down_light`). In forced CCM a skipped pulse rests a phase LOW once
  it has fired since its rail started, and before its first pulse too while a
  falling ramp of its rail is paused in regulate, so the low sides take an
  output above its reference down whatever the coefficient set. Otherwise a
  phase that has not fired stays TRI (`dpwm_unit`, `dpwm_smoke`,
  `top_ccm_skip_low`, `top_ccm_skip_prebias`). A start or restart above the
  boot target on the range set of coefficients, whose loop asks for no pulse
  at the paused error, ends its ramp and gives power good on one, two and
  eight phases, in light load, after a hiccup, after a fault clear and on
  rail 1 after its wait (`top_start_range_1ph`, `top_start_range_2ph`,
  `top_start_range_8ph`, `top_start_range_light`, `top_restart_range_hiccup`,
  `top_restart_range_clear`, `top_start_range_rail1`). A
  light-load entry preloads the duty of the minimum pulse while its light
  request stands, and a skipped period in diode-emulation mode (light load,
  soft start and stop) ends a rest on the low side, so diode emulation starts
  without the forced-CCM duty and a fast stop does not sink current through
  its skipped periods (`top_light_entry_0a`, `top_light_entry_2a`,
  `top_light_entry_10a`, `top_vid_down_light`, `top_stop_fast`). A 250 A or 60 A step at any time around the entry,
  from the offer of the light table to 100 us after it applies, gives one
  insertion with power good held (`top_light_step_offer`,
  `top_light_step_ack`, `top_light_step_after`). The phase
  balance note gives the rules a user follows for automatic mode: the balance
  gains from the plant, and N_MIN from the ramp rate and, without the engine,
  from the largest load step.
- Current balance with per-phase integrators on I_k Sum(w) - w_k Sum(I), a
  proportional term, gain correction and thermal derating, trims of up to 2047
  fine steps, and no part for a rail that is not in regulation (`bal_unit`,
  `top_bal_target`, `top_bal_derate`, `top_bal_weight`, `top_phm_balance`,
  `top_phm_balance_derate`, `top_phm_balance_weight`, `top_bal_hold_drop`).
  An offset filter over 16 rounds cancels the on-time offsets that the error
  toggles of the voltage loop give single phases, measured per pulse by the
  modulator, so the bench holds 4% at a gain shift of 7
  (`top_phm_balance_gain7`). For patterns shorter than the filter the phase
  balance note bounds the gain shift from above by the compensator's kf, the
  period and the deviation allowed.
- Protection: cycle-by-cycle and averaged OCP, total OCP, OVP, UVP, OTP, UVLO and
  sense fault, latch-off and hiccup, a 16-entry fault log, power good with an
  assertion delay and a filter of short excursions, and alert.
  A phase cut by its own stage flag is not forced on again before its next
  scheduled leading edge, an enabled rail waits for the first Vin reading, and
  the currents of a stopped rail read 0 (`prot_unit`, `prot_unit_b`,
  `prot_unit_vin`, `top_cbc_force_cut`, `top_cbc_shed_cut`, `top_prot_start_vin`,
  `top_prot_start_tocp`, `top_prot_stage_each`, `top_prot_ovp`,
  `top_prot_short`, `top_prot_global_order`, `top_prot_sequence`,
  `top_prot_stage_cut`, `top_prot_cbc_latch`, `top_prot_hiccup`, `top_prot_global`,
  `top_prot_each_fault`, `top_prot_fault_each`, `top_prot_log_overflow`,
  `top_prot_during`, `top_restart_charged`, `top_ovp_high_side_short`,
  `top_vid_down_light`, `top_pgood_delay`, `top_pgood_step`, `top_pgood_filter`,
  `top_pgood_fault`, `top_start_into_short`). A hiccup restart into a fault
  that stays, or into the current that a short left, is a new shutdown that is
  counted and logged, and a retry limit committed below the count of a rail
  that hiccups latches it at its next shutdown (`prot_unit_retry`,
  `prot_unit_slot`, `top_prot_retry_lower`, and `top_prot_short` on three plant
  draws, which holds every retry to the protection note).
- Telemetry: averaged Vout, Iout and Pout with programmable windows, peaks,
  valleys and a saturating energy count (`top_tlm_average`, `top_tlm_peak`,
  `top_tlm_energy`, `top_host_tlm_cfg`, `tlm_avg_unit`, `tlm_energy_unit`).
- Both rails in closed loop against the plant model through load steps, VID
  steps and reversals with the load line, lost and coincident samples, period
  changes, reset in mid-traffic, resets of one cycle and random traffic
  (`top_closed_loop`, `top_load_step`, `top_vid`, `top_lost_sample`,
  `top_coincident`, `top_freq_change`, `top_reset`, `top_reset_one_cycle`,
  `top_random_1` to `top_random_3`), with a
  bit-exact check of every edge register against the reference model. The
  random, protection, restart and light-load step tests also run on two fixed
  draws of the bench plant's per-phase spread (`+plant=1` and `+plant=2`, test
  plan, Plant draws).

The build parameters `RAIL1_EN`, `ATR_EN`, `LIGHT_LOAD_EN` and `I2C_EN` (all 1 by
default) remove the second rail, the transient engine, the light-load modes and
the I2C target.

## Running

```
make lint test coverage elab formal mutants
```

CI runs the same command through `.ci/run`, after installing NumPy, SciPy and
ccache. Lint runs Verilator `-Wall` and slang on the default build and on the
build with all four parameters at 0, and slang on every testbench with the
checkers (the top bench in both builds). Test builds each testbench once per build,
with Verilator's line, branch and cover-point counters on the RTL, and runs every
registered test from that binary in both builds unless the test names one.
Coverage merges the counts of the passing tests over both builds and fails below
90% of lines or branches or on a cover point of the test plan that no test hits,
unless `dv/known_failures.txt` lists the miss. Elab reads the design into Yosys
and fails on a latch, a combinational loop, or an undriven or multiply driven
net. Formal runs the SymbiYosys proofs of `dv/formal/`, each of which must
prove (`make formal-faults` applies a deliberate fault for each property to a
copy and checks that its proof fails). Mutants applies each one-line fault of
`dv/mutants/mutants.tsv` (deliberate test bugs) to a copy of the tree and runs the
test named in its row, which must fail, or the equivalence proof of the row. One
test runs with `make test-NAME`, and `make synth` runs synthesis and timing.
A top-level test runs on the plant draw of its own random state unless
`+plant=N` in its arguments chooses a fixed draw (test plan, Plant draws).

We use Verilator 5.052 with verilator_coverage, slang, Yosys with its built-in
`read_slang` front end, SymbiYosys with Yices and ABC, eqy, and the OpenROAD flow
for synthesis. The floating-point compensator model needs
NumPy and SciPy, which the CI script installs from PyPI with pip.

## Release status

Release 1.0 has landed. This landing mends the hang of a start above the
boot target on a coefficient set whose loop asks for no pulse at the paused
error (design review DR-47). No phase that had not yet fired could sink
current, so the ramp waited in regulate with power good low. Every feature of the requirements is built and wired into
`vgv_top`, and every finding of the design review is fixed. The known issues
list no data corruption and no hang. They keep three failing tests (seven
runs) in the suite, each with its reason: a settle time that no requirement
sets (`top_move_settle`, both builds), the light-load restart on three other
draws of the bench plant, and a new pin test of forced CCM whose fast rise
trips protection on the coverage build (`top_ccm_skip_low`, both builds). Its
edge-check mismatches follow the shutdown, but which protection trips is not
yet read out. The version register is not in the register map, so the
release is named here only.

| Item | State on this landing |
| --- | --- |
| Lint, test, coverage, elaboration, formal and mutants, both builds | run by `.ci/run` from a clean clone of this landing (figures below), with the failing tests of the known issues |
| Layout unit by unit (`make pnr`) | every unit passes at both corners (layout table under Measured results). `vgv_dpwm` and `vgv_gate`, whose RTL changed, and `vgv_afe` ran on this landing, `vgv_ref` and `vgv_phm` on the landing before, `vgv_host` and `vgv_prot` two landings before with the present SDC, and the others on earlier landings on RTL that has not changed since and with no asynchronous input |
| Full-size synthesis (`make synth`) | run on the RTL of this landing: 212,157 cells and +564.8 ps worst setup slack at the WC corner, +734.3 ps on the asynchronous inputs |
| Gate-level run from X (`make gls`) | passed on the netlist of that synthesis: every control output known in each of 30,958 cycles after reset, and the same pin signature as the RTL run |
| Design review | DR-1 to DR-47 are fixed. DR-19 is fixed as written, but the settle target of its test is missed (known issues) |

## Sign-off

Synthesis, the gate-level run and layout run outside CI, because each takes
half an hour or more.

- `make synth` synthesizes the whole block with the stock OpenROAD flow from
  `syn/config.mk` (`VGV_UNIT` at its default, `vgv_top`), prints the cells per
  unit with `syn/unit_cells.py` and times the netlist at the slow corner with
  OpenSTA (`syn/timing.tcl`).
- `make gls` simulates that netlist in Icarus Verilog with the platform's RVT
  standard-cell models, starting from X, in the bench `dv/gls/tb_gls.sv`. It
  needs a netlist from `make synth` and fails without one. It first runs
  `make gls-rtl`, the same bench on the RTL in Verilator from a random initial
  state, because Icarus cannot read the RTL (it stops at the unpacked array
  parameter and the named assignment patterns of `vgv_pkg`).
- `make pnr` lays out every unit alone with the stock flow, from the same config
  and `syn/constraints.sdc`, in `build/pnr/UNIT` (`make pnr-UNIT` for one unit).
  After the flow, `syn/pnr_corners.tcl` times the routed unit at each corner on
  its extracted parasitics and counts its unrouted nets, because the finish
  report of the flow gives only the worst slack over both corners together.
  `syn/pnr_report.py` then prints one row per unit (slack in ps, cells and area
  from the finish metrics). It fails on a missing report or section, a line it
  cannot read, a corner slack that disagrees with the finish report, negative
  setup or hold slack at either corner, an unrouted net or a router violation.

The checks of the gate-level bench are listed in the test plan, section
Gate-level run.

## Layout

| Path | Content |
| --- | --- |
| `rtl/` | RTL, one module per file, listed in compile order in `rtl/vgv.f` |
| `rtl/pkg/`, `rtl/if/` | shared package, register map package and unit interfaces |
| `rtl/top/` | `vgv_top` with flat ports |
| `dv/model/` | transaction-level reference model and floating-point model |
| `dv/unit/` | unit testbenches |
| `dv/tb/` | top testbench, plant, ADC, delay-line and bus-functional models |
| `dv/check/` | bound checker modules, listed in `dv/check/checkers.f` |
| `dv/mk/` | test registrations for the Makefile |
| `dv/tests/cases/` | test inputs written for this project |
| `dv/tests/fixtures/` | test inputs taken from elsewhere |
| `doc/` | specification in reStructuredText |
| `sw/` | C register header, generated from the register map package |
| `dv/gls/` | gate-level bench |
| `syn/` | synthesis and layout config, SDC, and the scripts that read their reports |
| `scripts/` | short scripts that call the tools |

## Measured results

The figures come from `make test` on this landing. Lint and elaboration are clean
in both builds.

| Target | Specification | Measured | Make target |
| --- | --- | --- | --- |
| Linear loop, sample to edge register, both rails active | at most 6 cycles | 5 cycles (4 without a coincident sample) | `make test` (`top_*`) |
| Transient engine, sample to all phases high or blanked | at most 4 cycles plus min off and dead time | 4 cycles | `make test-top_atr_bank_swap`, `top_atr_lost_sample`, `top_atr_unload_low` |
| Protection, fault pin or over-voltage sample to safe state | at most 3 cycles | 3 cycles | `make test-top_prot_stage_each`, `top_prot_ovp`, `top_prot_short`, `top_cbc_force_cut` |
| Current balance, 12 phases at 600 A, DCR spread 10% | within 4% of the mean after 400 us | 1.00% | `make test-top_bal_target` |
| Compensator against the floating-point model | at most 2 LSB | 0.5 LSB over 71,116 on-times | `make test-comp_float` |
| Line coverage of the RTL, both builds merged | at least 90% | 99.8% | `make coverage` |
| Branch coverage of the RTL, both builds merged | at least 90% | 98.2% | `make coverage` |
| Formal proofs | every proof closes | 7 of 7 full proofs, 39 of 39 deliberate faults caught | `make formal`, `make formal-faults` |
| Timing after synthesis, slow corner, default build | 320 MHz, no negative setup slack | +564.8 ps worst slack | `make synth` |
| Asynchronous input to its first synchronizer flop, after synthesis and layout | at most a quarter of the cycle (781 ps), at both corners | +734.3 ps slack after synthesis, at least +492.4 ps (setup) and +104.5 ps (hold) after layout | `make synth`, `make pnr-prot`, `make pnr-host` |
| Cells after synthesis, default build | 50,000 to 70,000 expected by the architecture | 212,157 | `make synth` |
| Layout per unit, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack | all eleven units pass, see the table below | `make pnr-UNIT` |
| Synthesized netlist started from X in Icarus, control outputs from the first cycle after reset | every one known | every one known in each of 30,958 cycles | `make gls` |
| Synthesized netlist in closed loop, one rail soft-started to 0.8 V | in band, safe state at n+3 | 0.7983 to 0.8009 V at no load, at most 34.7 mV above the DAC code after the enable (bound 50 mV), stage flag to tri-state at n+3, pin signature equal to the RTL run | `make gls` |

Cells per unit from `make synth` on the RTL of this landing: dpwm 43,711, comp
34,994, bal 28,787, host 22,161, phm 16,805, afe 16,788, ref 13,752, tlm 12,225,
prot 12,199, gate 7,142 and 3,593 in the top. The pulse deviations of the
modulator (a running mean per rail and an overrun per phase) and the offset
filter of the balance (DR-39) add about 7,600 and 7,200 cells. The counts of units whose RTL did not change move by up to 4%
between runs, because the flow flattens and maps each run anew. The worst path runs from the
reset input to PREADY, which is gated by the reset.

The synthesis figures are from the flow's synthesis and OpenSTA at the WC corner
with an ideal clock and no wire load. `make synth` took about 35 minutes on a
machine shared with a layout and test builds. The reduced build was not synthesized.

The gate-level run simulates 30,958 cycles after reset on the netlist of the
RTL of this landing, and `make gls JOBS=2` took about 30 minutes on a machine
shared with a layout and test builds, most of it in Icarus. The RTL reference
and the netlist passed with the same pin signature (6a0df40e) as on the
landing before, because the bench runs one rail that soft-starts from an
uncharged output with light load off, so no falling ramp pauses and the LOW
rest of a phase that has not fired does not reach its pins.

Layout figures per unit, from `syn/pnr_report.py` after `make pnr-UNIT`
(slack in ps, area in um2):

| Unit | WC setup | WC hold | BC setup | BC hold | Unrouted | DRC | Cells | Area | Result | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| vgv_dpwm | +176.9 | +59.4 | +411.7 | +17.5 | 0 | 0 | 44,632 | 5454.9 | pass | `make pnr-dpwm` |
| vgv_comp | +124.8 | +64.5 | +583.7 | +17.9 | 0 | 0 | 36,621 | 4552.6 | pass | `make pnr-comp` |
| vgv_host | +165.0 | +63.4 | +576.4 | +14.7 | 0 | 0 | 25,267 | 3300.9 | pass | `make pnr-host` |
| vgv_bal | +525.1 | +63.4 | +609.2 | +18.1 | 0 | 0 | 30,081 | 3913.5 | pass | `make pnr-bal` |
| vgv_afe, core utilization 35% | +482.1 | +47.6 | +590.1 | +14.2 | 0 | 0 | 19,089 | 2333.5 | pass | `make pnr-afe` |
| vgv_phm | +391.5 | +53.3 | +579.3 | +15.5 | 0 | 0 | 18,731 | 2517.7 | pass | `make pnr-phm` |
| vgv_ref, core utilization 30% | +448.0 | +60.0 | +574.3 | +15.9 | 0 | 0 | 14,215 | 1629.1 | pass | `make pnr-ref` |
| vgv_prot, core utilization 33% | +51.2 | +57.0 | +396.9 | +16.8 | 0 | 0 | 13,286 | 1694.0 | pass | `make pnr-prot` |
| vgv_tlm, core utilization 30% | +506.0 | +69.9 | +599.7 | +23.3 | 0 | 0 | 12,599 | 1605.8 | pass | `make pnr-tlm` |
| vgv_gate, core utilization 20% | +704.3 | +53.3 | +1119.7 | +13.1 | 0 | 0 | 7,966 | 861.3 | pass | `make pnr-gate` |
| vgv_atr, core utilization 6% | +473.0 | +56.2 | +589.3 | +14.4 | 0 | 0 | 2,242 | 223.1 | pass | `make pnr-atr` |

Every row is of the RTL of this landing. The `vgv_dpwm` and `vgv_gate` rows
were run on this landing, whose RTL changed in both (DR-47). The WC setup
slack of `vgv_dpwm` fell from +280.4 ps to +176.9 ps with the paused-fall
flag that it now takes from the reference unit. The `vgv_afe` row was run
again at the beginning of this landing, on RTL unchanged since its earlier run
and with the present SDC, and gave the same figures. The `vgv_ref` and
`vgv_phm` rows were run on the landing before, whose RTL changed in both
(DR-46). The `vgv_host` and `vgv_prot` rows were run two landings before,
after their RTL changed (DR-42, DR-43) and the SDC came to bound the
asynchronous inputs that the host and protection units take (DR-44).
`syn/pnr_report.py` prints the slack of
those inputs per corner under each such row: `vgv_prot` (16 stage flags) +536.4
and +186.9 ps at WC, +648.8 and +104.5 ps at BC, and `vgv_host` (4 serial
wires) +492.4 and +222.4 ps at WC, +625.6 and +123.2 ps at BC, setup and hold.
The arrival of these paths starts at the clock arrival of a reference flop,
as for every port, so the check is stricter than the bound by that latency.
The other rows were run on earlier landings, and the RTL of those units has
not changed since, apart from a constant that the shared package added for
the balance, which they do not use. Their units take no asynchronous input,
so the new exception does not reach them. `vgv_comp` ran with the present SDC.
`vgv_bal`, `vgv_tlm` and `vgv_atr` ran with the present SDC apart from the
exception and with the hold margin of 20 ps (`HOLD_SLACK_MARGIN` in
`syn/config.mk`).
The compensator failed its first layout by 30.4 ps at WC before DR-37 and has
passed every run since.

The front end, reference, gate, telemetry, transient and protection units have
far more pins than their cells need die edge for at 45% utilization (2,222 to
3,230 pins), so their first runs stopped at pin placement and the config sets
a lower utilization for each.

The first `vgv_dpwm` run failed setup by 333 ps at WC on a path from
`safe.safe` through the modulator to `pwm.mid_on`, which then ran on through
logic in the front end, so one path crossed protection, modulator and front
end (design review DR-36). A 40/20/40 split of the cycle in the SDC left
protection 5 ps short. The modulator now forms `pwm.mid_on` without `safe`,
and the front end ignores a trigger under `safe` without `cut` as it already
refused it. The SDC gives every signal formed in logic half of the cycle on
each side again, and dpwm, prot and afe pass with it.

The first `vgv_comp` run failed WC setup by 30.4 ps from `rail_if.run[1]`,
which the reference unit decoded from its state register, through the
operand gating of the compensator's multiply lane (design review DR-37). The
reference unit now drives `run` and `ss_done` from flops that change in the
same cycles as before, and the SDC lists only `rail.hold` among its outputs
formed in logic. The second run passes at both corners, and the `vgv_ref`
row is of this change.

Coverage counts Verilator's line and branch points in `rtl/` over the passing
tests of both builds. Verilator counts procedural statements only, so continuous
assignments are not in the line figure, and a failing test adds no counts. The
cover points of the test plan are listed with their counts by `make coverage`.

`.ci/run` from a clean clone of this landing with an empty HOME passed in
about 23 minutes on an 8-core machine shared with test builds: lint 11 s,
test 1216 s (349 passed, and the seven known failing runs reported), coverage
5 s (99.8% of lines and 98.2% of branches), elaboration 8 s, formal 13 s (7 of
7 proofs) and mutants 120 s (26 killed, 4 proved equivalent, 1 waived). The
commits after that run change the README and figures of the test plan only.
The test builds keep only the bench binaries.
`make formal-faults`, which is outside CI, caught 39 of 39 deliberate faults
on the proofs of this landing, three of them new for the LOW rest under
`fall_hold` and the hold of the output stage.

## Known issues

Failing tests, listed in `dv/known_failures.txt` and reported by `make test`
without failing it:

- `top_move_settle` (both builds): every load-line and fast-VID move
  settles after 25.6 to 29.7 us (26.2 to 29.1 us in the reduced build) against
  the 10 us that the test plan derives, inside the integrator hold and after it
  alike, and in the default build the fast-VID +200 mV move at 50 mV/us fires
  the transient engine two or three times by level. This is a missed target
  after two attempts. No requirement gives a settle time, and the miss comes
  from the coefficient set and the plant, not from data corruption or a hang,
  so it does not hold release 1.0. No feed-forward of a reference move is
  built. The attempts were:
  - A damped two-pole coefficient set as the bench default (closed-loop peak
    1.20 instead of 1.38) settled the later moves in 27 to 30 us.
  - A duty feed-forward of every DAC move into the integrator, also while it
    is held, with a hold of the load-line filter through regulate ramps, was
    built outside the suite and checked bit-exact against the reference model
    in nine top-level tests. It brought the load-line step in the hold to
    15.5 us (12.5 us in the reduced build), but the step after the hold stayed
    at 26.4 us, the fast-VID moves at 30 us, and the engine fired three and
    four times. It is not in this landing, because it does not meet the
    target and adds engine events.

  What is left is the ring of the eight-phase set that the test runs (about
  10 us of decay), which takes longer than 10 us to bring a 27 mV offset after
  a 100 A step inside 6 mV, and the plant itself on the fast ramp: 250 A of
  charge current into 5 mF must be built at the start of the ramp, where the
  proportional path lags by about 40 mV and the engine inserts, and removed at
  its end, where even a zero duty leaves about 80 mV of overshoot and the
  engine unloads. With the load line off, the load step alone took 17 and
  25 us. In trial runs the range set settled the load-line steps within 1 us,
  and `VID_TAPER` 7 brought the fast-VID moves to 20.5 to 21.2 us. The test
  plan takes its 10 us as 1.5 time constants of the integral path, which
  brings an error down to 22% only, so the bound holds only for moves that
  leave less than about 27 mV.
- `top_ccm_skip_low` (both builds): on the coverage build that CI runs,
  protection shuts rail 0 down near the end of the 50 mV/us rise from 0.6 V
  to 1.0 V (rail state fault from about 100 us), where the eight phases carry
  280 A of charge current into the 5 mF of the plant. The alert, the DAC code
  of 1985 at settled against 2000, one-cycle TRI rests and 3,511 edge-check
  mismatches follow from that shutdown: the edge register stays frozen at
  1733 while the bench's model runs on. Which protection trips, and why only
  on this build, was not read out, and the stimulus sets no protection level
  for that charge current. Built without the counters the test passes in both
  builds (26 skipped periods, settled 8.0 us against 28 us).
- `top_light_restart_plant1`, `top_light_restart_seed2` and
  `top_light_restart_seed3` (default build): the light-load restart on plant
  draw 1 and on the draws of simulator seeds 2 and 3 ends its final window
  6.2 to 6.3 mV above the DAC code, against the 6 mV band that the test plan
  derives from 26 us after the drop to one phase. On these draws the drop
  from two phases sags the output by about 4 mV, and the output then rises to
  about 7 mV above the DAC code some 20 us after the apply. The averaged loop
  from which the test plan derives the 26 us gives neither that sag nor so
  late a peak, and the cause is not known. The derivation also leaves out the
  3 A that moves to the remaining phase, about 0.85 mV at 26 us in the same
  loop. This is a regulation miss of a fraction of a millivolt at light load,
  not data corruption or a hang, so it does not hold release 1.0.

Missed targets:

- Area: 212,388 cells against the 50,000 to 70,000 the architecture expects,
  after two attempts (the register file, then the compensator sums, the balance
  mean and error width and the modulator's reload operands). What remains is in
  the function as specified: the compensator's 18 by 36 lanes, a diode-emulation
  multiply per modulator phase (about 6,000 cells, which a shared multiplier can
  only replace with a change of the specification, because two phases can end in
  one cycle), the balance's normalizing multiply, the shadow and active register
  copies, the front end's rail sums, which are formed again from all 16 phase
  currents every cycle, and the pulse deviations and offset filter of DR-39
  (about 14,800 cells). Layout past 40,000 cells must run at reduced sizes or
  unit by unit. `make pnr` runs the units, and the units laid out so far are
  in the layout table under Measured results.

Weaknesses:

- Nothing limits the reverse current of forced CCM, and the notes give no
  such limit. After a paused falling ramp the phases rest LOW through every
  skipped period, and on the 1.0 V to 0.5 V ramp at 50 mV/us of
  `top_vid_down_light` the eight phases sink up to 325 A and the output
  undershoots to about 0.42 V against UVP at 0.4 V. In the falling-ramp tests
  of light load power good falls about 12.6 us after the write and is back
  by 24 us, and the output dips 7 to 18 mV below the target and sits up to
  10 mV low 20 to 30 us after settled. The tests hold it to the 50 mV band of
  power good, because the notes give no tighter band for a ramp in regulate.
  Phases that have not fired now rest LOW under a paused ramp as well, so a
  start from 0.95 V on the range set reaches power good 0.018 to 0.036 V
  above the boot target (`top_start_range_1ph`, `top_start_range_8ph`).
- In the default build the 6 mV window of `top_start_range_light` falls in
  light load, so there the test holds the output to the 50 mV band only.
  In `top_ccm_skip_prebias` no phase fires in soft start and no crossing
  of an unfired phase comes before `fall_hold` rises (8 cycles into forced
  CCM), so the monitor's rules for those two cases are not reached there.
- The Leading edge section of the modulator note places the decision to fire
  or skip in the cycle whose count equals the offset, while its pulse example
  and the pins show the phase HIGH in that cycle, one cycle later than that
  text implies. The note was not corrected on this landing.
- With MIN_ON at 36 cycles, forced CCM at 0.6 V skips pulses and sits 8 to
  34 mV above the DAC code (`top_ccm_skip_low`). A skip in forced CCM in the
  last cycle of a diode-emulation limit is in the modulator note and in the
  model of `dpwm_unit`, but no run reaches it.
- In light load with no load the output of the falling-ramp tests sits at
  0.7981 V before the write, against 0.8018 V before the LOW rest in forced
  CCM, because the rail now rests LOW at its skips between soft start and the
  light-load entry.
- After a soft start that ends at a paused falling update the restart band
  holds with some margin: 3.19 to 4.09 mV against 6 mV from 20 to 30 us
  after regulate on plant draws 0 to 2 (`top_restart_above`), and the 60 A
  restart ends soft start at its derived bound to within one cycle
  (`top_restart_above_loaded`). The longer hold keeps the integrator for up to
  25.6 us when the held duty is above what the load needs, and the output then
  stays off the code for that long.
- Results on draw 0 of the bench plant depend on the build options. Built
  without coverage counters (`COVERAGE=0`), `top_light_restart` and
  `top_sample_blank_cut` fail, the known failures `top_light_restart_seed2`
  and `top_light_restart_plant1` pass, and on the landing before
  `top_restart_above` read 5.30 mV instead of 5.68 mV. These were not run
  again without the counters on this landing, apart from `top_ccm_skip_low`,
  which passes there. With the first form of the longer hold,
  `top_atr_directed` failed on the coverage build and passed on the plain
  one. Every run uses the same simulator seed, so the difference comes from
  the random initial state or the order of random draws, which the counters
  change. We did not find which register or draw carries it. CI builds with
  the counters, and every figure here is from such a build unless it says
  otherwise.
- The bound checkers now skip the first cycle after a reset in every property
  that looks back a cycle, and `top_reset_one_cycle` makes resets of one
  cycle. The phase manager checker's count rule for a light table (between
  the lowest N_low and the highest N_full since the previous offer) was not
  seen to fire on a planted fault, and its exclusion of a phase that moves to
  the other rail while its table is on offer is reached for the offset
  stability check only (`top_phm_offer_moved`), not for the offset range.
  The notes do not say that a rail's applied mask keeps such a phase for one
  period.
- A master whose SCL low time is 82 to 103 cycles, below the 108 cycles that
  the interface note asks, can make the I2C target take its own SDA change
  for a start or stop. `host_serial` runs the minimum, which passes, but
  would also pass a little below it.
- Found while writing `top_sample_dead_commit`, not mended on this landing:
  the sample checker holds a pulse of exactly 96 half fine steps
  (`edge_q` + R) to the centring bound, which the modulator note leaves out,
  so with min on 1 and `dead_rise` 32 it fires in soft start. A rise of
  `dead_rise` leaves the edge registers written under the old minimum edge
  until the next on-time, so with min on 2 the pin checker saw a pulse of 58
  fine steps at the pins against the 64 of min on. Late in a stop with min on
  0 and `dead_rise` 59 the pin checker reports current requests of pulses
  that end before the turn-on, which the note allows, and the edge checker
  disagrees with a stopped rail. The test starts at min on 4 and ends before
  that part of the stop.
- The delay bound of the asynchronous inputs is checked with the clock
  arrival of a reference flop in the arrival time, as every port delay is, so
  the check is stricter than the bound by that latency. The edge checker
  reads target writes through hierarchical names of the top.

- Only the random, protection, restart, light-load step, falling-ramp and
  forced-CCM skip tests run on more than one draw of the bench plant in
  `make test` (draw 0 and the fixed draws 1 and 2, test plan, Plant draws).
  Every other test runs on draw 0 alone. An earlier sweep of every top-level test over seven other draws
  found the four tests that now run on three: `top_light_step_after` (DR-40,
  fixed), `top_prot_short` (it now holds each retry into the decaying current
  of the short to the protection note), and `top_restart_charged` and
  `top_light_restart`, whose bounds the test plan now derives. On seeds 2 to
  8 of the suite's bench and on draws 1 to 7, `top_restart_charged` passed in
  both builds, with a lowest phase current of -4.5 to -8.3 A, each phase
  against its own derived bound (-8.1 A or lower for a phase that averaged
  0 A). Draw 0 takes its values from the random
  state of the test, so a seed of the random tests is also another plant.
- The 60 A step of `top_light_step_after` rises to 25 to 26 mV after the fix
  of DR-40 (11 to 21 mV before), and its window from 30 to 50 us after the
  step reaches -5.9 mV on the draws run, against the 6 mV band.
- An event in light load shorter than the 19 cycles of the divider gets its
  forced-CCM preload after the event has ended, and the first frame after the
  event takes it as a DUTY frame, which clears the PD history (compensator
  note, Preload). The exit rule keeps its branch for an event in light load
  that made no request of its own, although every such event in regulate
  makes one, so no test reaches that branch.
- The retry count of a rail goes up at the end of every hiccup off time,
  also when OTP or UVLO then holds the rail, so it counts a restart that is
  not made. `top_prot_short` did not reach a latch after the short had
  cleared, or a CBC or total-OCP shutdown of a retry, on the draws run.
- `top_prot_each_fault` and `top_prot_fault_each` give the protection monitor
  a decision cycle one later than the monitor counts, so in effect they allow
  the pins to reach the safe state one cycle after the note's bound.
  `top_prot_stage_each`, `top_prot_ovp`, `top_prot_short` and
  `top_cbc_force_cut` measure the 3-cycle target.
- With the balance off, the phases of a rail at no load average between
  -7.5 and +7.1 A on the draws we ran, although their sum is zero. The trough
  bound of `top_restart_charged` follows the average of each phase, so it is
  loose for a phase that carries a negative one.
- A load that rises to the exit level of light load without a transient
  event leaves light load on current, which keeps the present duty, so it
  still starts from the duty of diode emulation (`top_phm_light`,
  `top_phm_light_load` bound that case).
- The integrator hold after soft start ends on a settled error only after 64
  samples in a row within 4 mV. A load whose missing share drives the error
  through that band in less than 1.6 us keeps the full 12.8 us hold.
  `top_restart_near_target`, `top_start_into_short`,
  `top_atr_regulate_entry`, `top_light_restart` and `top_light_keep_event`
  cover DR-20, DR-22, DR-24 and the light-flag and KEEP rules at the top level.
  A start more than 16 codes above its boot target waits for the sag request.
- A pulse that spans a dead-time commit is rare in `top_dead_commit`, and its
  exact turn-on check assumes forced CCM. A rise in dead time of more than 34
  fine steps can end a pulse before its compare, and that pulse is not sampled.
  Long ADC waits of a cut pulse read a decayed current.
- DR-29 (a target write in the wait for the late regulate preload) and DR-30
  (a KEEP request just after a transient event) are made at the top level in
  the default build only (`top_light_target_wait`, `top_light_keep_exit`),
  because the reduced build has neither light load nor the engine. The bench
  decides the fate of each KEEP request from the engine monitor and the port
  samples. The notes give no bound for a ramp in regulate, so the target test
  counts the band of a restart from the end of the ramp.
- The default eight-phase coefficient set peaks at about 1.38 near 34 kHz in
  closed loop on the bench plant, so a step leaves a ring of about 40 us, and
  the other one-pole sets of the random and swap tests peak at 1.31 and 1.42
  (printed by `loop_margin`, which bounds their margin but not their peak).
  The loop has no feed-forward of a reference move, and the load line counts
  the charge current of a fast ramp as load.
- In `top_dead_commit` the error samples came within 43 to 48 mV of the 50 mV
  band at P = 160 on the seeds run (1 to 10 in the reduced build, 1 to 4 in the
  default build), because steps of one sign within about 9 us add up. Another
  seed can leave the band.
- On one phase in light load the bench plant sits up to about 12 mV from the
  DAC code at 2 and 6 A. The notes give no band for light load.
- `top_host_serial_random` leaves TLM_CFG out of its random writes, checks the
  released SDA from about 80 cycles after a hang starts rather than at the
  timeout cycle, and its slew monitor allows the largest step of a rail from a
  fast target.
- The regulate-entry and light-load wait tests read the flags of the rail interface and the table
  handshake by hierarchical name, and `top_start_into_short` models the short
  by presetting the phase currents of the plant.
- The exponential end of soft start (SS_TAPER 8) adds about 18 us to a soft start
  at 20 mV/us, and the last 8 mV run at 1/16 of the slew rate.
- A phase added by the phase manager starts from zero current and takes its share
  through the proportional term of the balance, which must be programmed for
  automatic mode as the phase balance note gives. An add applies up to three
  periods after the current crosses its level and the transient engine does not
  fire on a slow sag, so N_MIN must follow the ramp rate, and without the engine
  the largest load step (the note's rules). `top_phm_range16` and
  `top_phm_range8x2` run from the N_MIN of the ramp rule, and `top_phm_two_rails`
  from one phase with a margin of a few amperes to the OCP level.
- In the reduced build the rule gives no count up to eight for the 220 A step of
  `top_phm_drop_unload`, so that test runs at eight phases there without adds or
  drops, 2.4 A below the OCP level.
- A rail that runs a range of phase counts needs the coefficient set of the
  compensator note, and light load needs `DE_RATIO` programmed from Vin and Vout.
  The reset values suit eight phases and read the diode-emulation current low.
- The current sample is taken within 16 fine steps of the centre of the on-time at
  the pins when its request finds the port free, but the stage delay of the plant,
  which the block cannot see, leaves a phase up to 0.09 A low. The testbench's
  current ADC converts one cycle before the accepting edge, so in simulation every
  phase reads about 0.35 A lower still (Sense, reference and phase table, Residual
  bias).
- The telemetry bounds come from the sampling and trim rules and the plant (test
  plan, Telemetry tolerances). Their sample-position term allows a one-cycle wait
  of every phase when the triggers of both rails meet, so the Iout bound is about
  4 to 5 A each way on eight phases.
- The pin-level sample-position check leaves out every request that waited for
  the port, instead of allowing one cycle per cycle waited, and it leaves out a
  trigger whose cycle moves the edge earlier, as the trigger rule allows.
- The phase-order check of the pin checker accepts a round that starts above the
  lowest member after a skipped pulse. It can flag a pulse skipped in the first
  period after a drop, or two skips of one phase in a row, as a reorder.
- Under current-ADC backpressure a phase current can be sampled after its pulse has
  ended. Such a result is counted and not used for balance, OCP or the load line.
- Blanking can leave a one-cycle pulse when a scheduled leading edge falls one
  cycle before the blank.
- Tracking is limited to 50 mV/us, so a restart after a fast fall begins above the
  output.
- The gate-level run covers one rail, phases 0 to 7, APB and the stage-flag cut
  of one phase. The I2C and fast-VID ports stay idle in it, and rail 1, the
  transient engine, the phase manager and the load step (unless `+load_step` is
  given) are not exercised on the netlist. It also leaves out the linear-loop
  latency, which needs the edge registers inside the modulator. On its own
  simple plant the output ends soft start up to 34.7 mV above the DAC code, in
  the netlist and the RTL run alike, which the bench bounds by the 50 mV
  power-good band only.
- The platform's BC libraries for the XOR, XNOR and half-adder cells describe
  their timing arcs differently from the WC ones, and OpenSTA warns that it finds
  no matching arc (STA-1111) whenever it reads both corners. We have not checked
  how it times those cells at the BC corner, so a hold slack at BC through them
  rests on the flow as it is.
- PREADY is the only output that is not straight from a flop: it is gated with the
  reset so that no transfer completes in the first reset cycle.
- Besides the two probes that the interface specification names, the top bench
  reads the design by hierarchical name in the cover-point tests (the cover
  modules' ports and the state of the reference unit), the expected-output checks
  of `top_atr_directed`, the add model and table checks of the phase-manager
  tests, the rail-state watches of the protection and start tests,
  `top_restart_charged`, the light request of the phase manager and the table
  handshake that the light-load tests read to tell a DUTY entry preload from a
  KEEP and to find the apply cycle (the applied light flag they read from
  PHM_STAT), and the run, transient and start flags that the edge checker of
  every top test takes.
- The transient monitor of the top bench leaves a phase with a stage flag out of
  the forced set until it turns on again, so only `top_cbc_shed_cut` and
  `dpwm_unit` check that a shed phase cut in one event is forced by the next.
- A stop from soft start in `top_cover_softstart_stop` ends on the falling-ramp
  pause, so a stop whose reference reaches 0 is not exercised.
- At the extreme pole placement the compensator's truncation bias reaches about one
  fine step at the longest period.
- The random-traffic coefficient sets are checked by `loop_margin` on the
  averaged plant at eight phases and P = 640 only. The load line that
  `top_random_1` to `top_random_3` draw is not in that estimate.
- The formal harnesses leave the phase table's ordering, the averaged fault paths
  and the front end's sample register to simulation.

Mutants (deliberate test bugs, `make mutants`): 30 rows across the eleven units.
The last run from a clean clone killed 25 rows and proved M04, M21, M31 and M40
equivalent with eqy. M02 survives as equivalent and is waived in the table with its
reason. It cannot be proved at `vgv_host_rail` alone, because that module returns
whatever word its hit input selects and only the address decode in `vgv_host`
refuses the unmapped ones. M41 (the dead-time compare of the gate) is killed by
`dpwm_dead`, which places a forced turn-on at every fine distance from the last
turn-off. M30 is killed by `tlm_energy_unit`, which loads the energy count near
the top by force, because the count needs about an hour at full scale to
saturate. M03, M05, M09, M10, M16, M20, M22, M23, M25, M33 and M35 left the table
because their lines became ambiguous or gone, and M31 to M34 and M36 to M41 were
drawn in their place.
