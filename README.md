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
- I2C target at up to 1 MHz with a glitch filter, CRC-8 PEC and the SMBus bus
  timeout on the same register map, APB first when both write in one cycle
  (`host_serial`, `top_host_i2c`, `top_host_i2c_timeout`, `top_host_reset`).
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
  `top_prot_global`). A rail that starts on a charged output is preloaded with
  Vout/Vin from a restoring divider, and again with the duty of its target less
  the load-line droop when soft start ends and the phases leave diode
  emulation. The integrator then holds for up to 12.8 us, until the target moves
  or the error settles. A start near its boot target takes its first preload
  only once a load pulls the output 8 mV below it, and a start that ends with
  light load still applied takes its regulate preload from the DAC code once
  the phases leave diode emulation. A later exit from light load in regulate
  is preloaded from the DAC code as well when a transient event ran in light
  load, so the handback after a load step resumes from the forced-CCM duty,
  and an exit on current keeps the present duty (`ref_smoke`, `top_restart_loaded`,
  `top_restart_charged`, `top_prot_random`, `top_findings_near_target`,
  `top_light_restart`, `top_review_target_wait`).
- Compensator (PID with two extra poles) on one fast path for both rails, bit-exact
  against the reference model, with anti-windup, integrator bounds, preload,
  freeze and handback, and a period change prepared ahead of the wrap. A KEEP
  preload met by a transient event, or made before the first frame after it,
  is dropped so that the handback stands, and so is a phase-manager DUTY
  pending or requested in the first cycle of an event (`comp_unit`, `comp_smoke`,
  `comp_float`, `top_bank_swap`, `top_swap_wrap`, `top_light_keep_event`,
  `top_review_keep_exit`).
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
  `top_findings_atr_regulate`).
- Phase manager with adds that jump in one table to the count the rail current
  needs, drops one phase at a time after a dwell, light load with pulse skipping
  and diode emulation and an exit to the full count, and interleaved offsets
  round(kP/N) for every period and count (`phm_offsets`, `top_phm_add_jump`,
  `top_phm_slow_ramp`, `top_phm_fast_ramp`, `top_phm_add_drop`,
  `top_phm_light`, `top_phm_light_load`, `top_phm_add_period`,
  `top_phm_freq_add`, `top_phm_range16`, `top_phm_range8x2`,
  `top_phm_two_rails`, `top_phm_drop_unload`, `top_phm_step_share`). A
  light-load entry preloads the duty of the minimum pulse while its light
  request stands, and a skipped period in light load ends a rest on the low
  side, so diode emulation starts without the forced-CCM duty
  (`top_light_entry_0a`, `top_light_entry_2a`, `top_light_entry_10a`,
  `top_vid_down_light`). The phase
  balance note gives the rules a user follows for automatic mode: the balance
  gains from the plant, and N_MIN from the ramp rate and, without the engine,
  from the largest load step.
- Current balance with per-phase integrators on I_k Sum(w) - w_k Sum(I), a
  proportional term, gain correction and thermal derating, trims of up to 2047
  fine steps, and no part for a rail that is not in regulation (`bal_unit`,
  `top_bal_target`, `top_bal_derate`, `top_bal_weight`, `top_phm_balance`,
  `top_phm_balance_derate`, `top_phm_balance_weight`, `top_bal_hold_drop`).
  The proportional term must hold the on-time step that one error LSB gives,
  so the phase balance note bounds the gain shift from above by the
  compensator's kf, the period and the deviation allowed.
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
  `top_pgood_fault`, `top_findings_cut_short`).
- Telemetry: averaged Vout, Iout and Pout with programmable windows, peaks,
  valleys and a saturating energy count (`top_tlm_average`, `top_tlm_peak`,
  `top_tlm_energy`, `top_host_tlm_cfg`, `tlm_avg_unit`, `tlm_energy_unit`).
- Both rails in closed loop against the plant model through load steps, VID
  steps and reversals with the load line, lost and coincident samples, period
  changes, reset in mid-traffic and random traffic (`top_closed_loop`,
  `top_load_step`, `top_vid`, `top_lost_sample`, `top_coincident`,
  `top_freq_change`, `top_reset`, `top_random_1` to `top_random_3`), with a
  bit-exact check of every edge register against the reference model.

The build parameters `RAIL1_EN`, `ATR_EN`, `LIGHT_LOAD_EN` and `I2C_EN` (all 1 by
default) remove the second rail, the transient engine, the light-load modes and
the I2C target.

## Running

```
make lint test coverage elab formal mutants
```

CI runs the same command through `.ci/run`, after installing NumPy, SciPy and
ccache. Lint runs Verilator `-Wall` and slang on the default build and on the
build with all four parameters at 0. Test builds each testbench once per build,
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

We use Verilator 5.052 with verilator_coverage, slang, Yosys with its built-in
`read_slang` front end, SymbiYosys with Yices and ABC, eqy, and the OpenROAD flow
for synthesis. The floating-point compensator model needs
NumPy and SciPy, which the CI script installs from PyPI with pip.

## Release status

This landing is not release 1.0. Every feature of the requirements is built and
wired into `vgv_top`, but the block is not signed off:

| Item | State on this landing |
| --- | --- |
| Lint, test, coverage, elaboration, formal and mutants, both builds | run by `.ci/run` on this landing (figures below), with the failing tests of the known issues |
| Layout unit by unit (`make pnr`) | seven of eleven units run (layout table under Measured results). `vgv_bal`, `vgv_gate`, `vgv_tlm` and `vgv_atr` pass at both corners. `vgv_phm` passes on its second run, on the RTL before this landing's change to the light-load entry. `vgv_dpwm` routed with no DRC and no unrouted net but failed setup on its first run through a path from `safe.safe` to `pwm.mid_on` that the SDC gave no time, and its second run, with the SDC that splits that path and the RTL of this landing, had not finished when this landing was made. `vgv_prot` routed clean but failed WC setup on its first run, which took an SDC that wrongly put `safe.safe_low` on that path as well. `vgv_afe`, `vgv_ref`, `vgv_comp` and `vgv_host` were not run |
| Full-size synthesis (`make synth`) | run on the RTL of this landing before its last phase-manager change (the DUTY entry preload only while the light request stands): 198,422 cells and +517.2 ps worst setup slack at the WC corner |
| Gate-level run from X (`make gls`) | passed on the netlist of that synthesis: every control output known in each of 30,958 cycles after reset, and the same pin signature as the RTL run |
| Design review of the later changes | DR-18 to DR-35 of the design review. DR-32, DR-33 and DR-35 are fixed, the edge checker still has to follow the exit preload and drop a phase-manager DUTY that an event start clears (DR-34), and the findings that the failing tests below name are open |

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
| Linear loop, sample to edge register, both rails active | at most 6 cycles | 5 cycles over the passing tests (4 without a coincident sample), and one update of 7 cycles in the failing `top_light_step_offer` (known issues) | `make test` (`top_*`) |
| Transient engine, sample to all phases high or blanked | at most 4 cycles plus min off and dead time | 4 cycles | `make test-top_atr_bank_swap`, `top_atr_lost_sample`, `top_atr_unload_low` |
| Protection, fault pin or over-voltage sample to safe state | at most 3 cycles | 3 cycles | `make test-top_prot_stage_each`, `top_prot_ovp`, `top_prot_short`, `top_cbc_force_cut` |
| Current balance, 12 phases at 600 A, DCR spread 10% | within 4% of the mean after 400 us | 0.90% | `make test-top_bal_target` |
| Compensator against the floating-point model | at most 2 LSB | 0.5 LSB over 71,116 on-times | `make test-comp_float` |
| Line coverage of the RTL, both builds merged | at least 90% | 99.2% | `make coverage` |
| Branch coverage of the RTL, both builds merged | at least 90% | 97.9% | `make coverage` |
| Formal proofs | every proof closes | 7 of 7 full proofs, 34 of 34 deliberate faults caught | `make formal`, `make formal-faults` |
| Timing after synthesis, slow corner, default build | 320 MHz, no negative setup slack | +517.2 ps worst slack | `make synth` |
| Cells after synthesis, default build | 50,000 to 70,000 expected by the architecture | 198,422 | `make synth` |
| Layout per unit, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack | five of eleven units pass (vgv_phm on the RTL before this landing), see the table below | `make pnr-UNIT` |
| Synthesized netlist started from X in Icarus, control outputs from the first cycle after reset | every one known | every one known in each of 30,958 cycles | `make gls` |
| Synthesized netlist in closed loop, one rail soft-started to 0.8 V | in band, safe state at n+3 | 0.7983 to 0.8009 V at no load, at most 34.7 mV above the DAC code after the enable (bound 50 mV), stage flag to tri-state at n+3, pin signature equal to the RTL run | `make gls` |

Cells per unit from `make synth` on this landing, before its last change to
the phase manager: dpwm 37,070, comp 34,836, bal 22,598, host 22,252, afe
16,713, phm 16,687, ref 13,126, tlm 12,179, prot 12,157, gate 7,221 and 3,583 in
the top. That is 2,197 cells above the 196,225 of the run before, most of it in
phm (2,221), which forms the duty of the minimum pulse for a light-load entry.
The counts of units whose RTL did not change move by up to 2% between runs,
because the flow flattens and maps each run anew. The worst path runs from the
reset input to PREADY, which is gated by the reset.

The synthesis figures are from the flow's synthesis and OpenSTA at the WC corner
with an ideal clock and no wire load. `make synth JOBS=2` took 17 minutes on a
machine shared with other jobs. The reduced build was not synthesized.

The gate-level run simulates 30,958 cycles after reset on that netlist, and
`make gls JOBS=2` took 45 minutes in all on the same machine, which was also
running two layouts and the CI run, most of it in Icarus. The RTL reference and
the netlist passed with the same pin signature (6a0df40e).

Layout figures per unit, from `syn/pnr_report.py` after `make pnr-UNIT`
(slack in ps, area in um2):

| Unit | WC setup | WC hold | BC setup | BC hold | Unrouted | DRC | Cells | Area | Result | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| vgv_bal | +514.6 | +30.4 | +603.3 | +1.2 | 0 | 0 | 22,581 | 2979.1 | pass | `make pnr-bal` |
| vgv_phm, first run | +413.9 | +18.6 | +547.7 | -1.1 | 0 | 0 | 16,299 | 2203.7 | fails BC hold | `make pnr-phm` |
| vgv_phm, second run, hold margin 20 ps | +415.4 | +63.8 | +547.7 | +18.4 | 0 | 0 | 16,428 | 2213.1 | pass | `make pnr-phm` |
| vgv_gate, core utilization 20% | +684.4 | +48.6 | +1102.5 | +11.6 | 0 | 0 | 7,673 | 827.3 | pass | `make pnr-gate` |
| vgv_tlm, core utilization 30% | +506.6 | +74.1 | +599.1 | +20.3 | 0 | 0 | 12,624 | 1606.2 | pass | `make pnr-tlm` |
| vgv_atr, core utilization 6% | +480.4 | +59.6 | +592.2 | +17.2 | 0 | 0 | 2,246 | 223.1 | pass | `make pnr-atr` |
| vgv_dpwm, first run | -333.4 | +47.1 | -223.2 | +11.0 | 0 | 0 | 38,091 | 4568.6 | fails WC and BC setup | `make pnr-dpwm` |
| vgv_prot, core utilization 33%, first run | -123.0 | +53.2 | +142.8 | +16.8 | 0 | 0 | 13,216 | 1,690.9 | fails WC setup | `make pnr-prot` |

The first `vgv_phm` run repaired hold at the WC corner only and left one input
path (`cfg.pwm` to the snapshot of the period) 1.1 ps short at BC. The flow now
repairs hold with a margin of 20 ps (`HOLD_SLACK_MARGIN` in `syn/config.mk`),
which is not a relaxed clock. The `vgv_bal` row predates that setting. The
`vgv_phm` rows are of the RTL before this landing's change to the light-load
entry, which added about 2,200 cells to that unit.

The gate, telemetry, transient and protection units have far more pins than
their cells need die edge for at 45% utilization (2,222 to 2,878 pins), so their
first runs stopped at pin placement and the config sets a lower utilization for
each. The `vgv_gate` row predates the SDC change below, which only gives its
`safe` inputs more time.

The first `vgv_dpwm` run failed setup on 16 paths, all from `safe.safe` through
a few gates to `pwm.mid_on` (233 ps of logic), because the SDC gave a signal
formed in logic half of the cycle on each side and so left nothing for a unit
that passes such a signal on in the same cycle. The path runs through logic in
protection, modulator and front end, and the SDC now splits it 40/20/40. Timed
again with that SDC on the same routed design, the first run gives +282.5 ps at
WC and +401.8 ps at BC with hold unchanged, but it is of the RTL before this
landing's change to the skip rule of light load, so it is not counted. The second
run, with the SDC and the RTL of this landing, had not finished when this
landing was made.

The first `vgv_prot` run took a version of that SDC which gave protection 40%
of the cycle for `safe.safe_low` and `safe.shutdown` too, which are not on the
three-unit path, and it failed WC setup by 123 ps from `cfg.fault_clear` to
`safe.safe_low`. Timed again with the SDC of this landing, the same layout
still misses WC setup by 5.1 ps, on `safe.safe` from the same input. The path
from a flop of the host through protection, modulator and front end is
therefore too long for the budget that a unit-by-unit layout gives it. We
will move the protection mask of `pwm.mid_on` from the modulator into the front
end, which sees `safe` and `cut` itself, so that no path crosses three units,
and lay out dpwm, prot and afe again. The afe, ref, comp and host units were
not laid out.

Coverage counts Verilator's line and branch points in `rtl/` over the passing
tests of both builds. Verilator counts procedural statements only, so continuous
assignments are not in the line figure, and a failing test adds no counts. The
cover points of the test plan are listed with their counts by `make coverage`.

`.ci/run` from a clean clone with an empty HOME took 21 minutes on an 8-core
machine that was running two layouts and a gate-level run at the same time:
lint 6 s, test 1066 s (the two top benches take most of it to build), coverage
3 s, elaboration 12 s, formal 11 s and mutants 162 s. It passed, with 226
passing tests and the six known failing tests reported. `make formal-faults`,
which is outside CI, caught 34 of 34 deliberate faults on this RTL.

## Known issues

Failing tests, listed in `dv/known_failures.txt` and reported by `make test`
without failing it:

- `top_phm_balance_gain7` (both builds): at GAIN_SHIFT 7 the worst period
  from 400 us to 1 ms is 4.26% from the share against the 4% bound, while the
  spread at 400 us is 1.74%. An error that toggles by one LSB in step with the
  ripple moves the on-time of some phases by 39 fine steps, which the
  proportional term alone must hold, so the phase balance note bounds the gain
  shift at 5 on the bench plant. The bench's eight-phase coefficient set uses
  one of the two extra poles only, so a one-LSB toggle reaches the edges at the
  full high-frequency gain. With its second pole at 1 MHz the same run gives
  0.80% (`top_phm_balance_gain7_filtered`, passing), but a full run with such
  a set as the bench default broke eight other runs (phase balance note), so
  the default set is unchanged. A faster integral and an on-time carry in the
  modulator were tried as well and are described in the note.
- `top_findings_hold_step` (both builds): every load-line and fast-VID move
  settles after 25 to 30 us against the 10 us that the test plan derives, inside
  the integrator hold and after it alike, and in the default build the fast-VID
  +200 mV move at 50 mV/us fires the transient engine two or three times by
  level. The hold is not the cause, and neither the load line nor the missing
  feed-forward explains the load-line moves: with the load line off, the load
  step alone took 17 and 25 us to come within 6 mV. The eight-phase coefficient
  set that the test runs peaks at about 1.38 near 34 kHz in closed loop (about
  10 us of decay), and no reference, load-line or preload change shortens that
  ring. In trial runs outside the suite the range set settled the load-line
  steps within 1 us, and a feed-forward of the reference move into the
  integrator settled the first fast-VID move in 2.3 us with the range set and a
  regulate taper, but it fought the load line, which counts the charge current
  of a ramp as load. The feed-forward is not in this landing. The regulate
  taper (`VID_TAPER`) is, and resets to 0, so the test runs without it. The
  test plan takes its 10 us as 1.5 time constants of the integral path, which
  brings an error down to 22% only, so the bound holds only for moves that
  leave less than about 27 mV.
- `top_light_step_offer` (default build): with the phase-manager fix of
  DR-32, each 250 A step on eight phases at light load, 20 to 500 cycles after
  the light table is offered, gives one insertion with power good held and the
  output back within 4.4 mV of the DAC code 30 us after the step. The test
  still fails. Each case programs and enables rail 0 again and presets the
  plant to 0 V without stopping the running rail, and where the second case
  begins the loop monitor records one edge update 7 cycles after its sample
  (target 6) and the slew monitor reference moves of 2.5 steps. The test must
  stop the rail between cases. We have not found out whether the 7-cycle
  update is the monitor's or the design's, so the linear-loop figure under
  Measured results holds for the passing tests only.
- `top_light_step_after` (default build): with the fix of DR-33 the same
  step 5 cycles to 100 us after the light table applies, and a 60 A step, each
  give one insertion with power good held, no shutdown and the output within
  -5.4 to +4.2 mV of the DAC code 30 to 50 us after the step (before the fix
  5 to 17 insertions, two averaged-OCP shutdowns and about 40 mV low). The
  test still fails with 644 errors, all from the slew monitor, 161 at the
  start of each of cases 2 to 5. Each case resets the design while the 250 A
  load of the case before is still applied. The output drains at about
  50 mV/us, and the reference of the rail, now off, follows it by pre-bias
  tracking at 2.5 codes per update, which the specification allows (slew code
  50 while off), while the monitor already holds the case's slew code of 10.
  The test must remove the load between cases, and `top_light_step_offer`
  must stop the rail between cases.
- `top_review_keep_exit` (default build), which passed before the fix of
  DR-33: 298 edge-check mismatches from cycle 38472 and one more error that
  the print limit hides (before, one KEEP that no reading took). Each step
  of the test fires the transient engine in light load, so the reference
  unit follows its exit with the DUTY preload of Start preload, which the
  edge checker does not model yet (it expects 160 fine steps where the design
  sends 1099). The reference model and the edge checker must take the rule
  of Start preload.

Missed targets:

- Area: 198,422 cells against the 50,000 to 70,000 the architecture expects,
  after two attempts (the register file, then the compensator sums, the balance
  mean and error width and the modulator's reload operands). What remains is in
  the function as specified: the compensator's 18 by 36 lanes, a diode-emulation
  multiply per modulator phase (about 6,000 cells, which a shared multiplier can
  only replace with a change of the specification, because two phases can end in
  one cycle), the balance's normalizing multiply, the shadow and active register
  copies, and the front end's rail sums, which are formed again from all 16 phase
  currents every cycle. Layout past 40,000 cells must run at reduced sizes or
  unit by unit. `make pnr` runs the units, and the units laid out so far are
  in the layout table under Measured results.

Weaknesses:

- No top-level test starts a transient event between the DUTY request of a
  light-load entry and its frame (DR-32). The compensator unit bench makes
  that case, and the edge checker of the top bench still lets a frozen frame
  take such a DUTY (DR-34).
- `make lint` runs slang on the RTL only. slang on the top bench with the
  checkers reports 10 errors that Verilator accepts: identifiers used before
  their declaration in bench files, an import that collides with a local name,
  and a member of a dynamic type outside a procedural context in
  `vgv_afe_tag_fifo_checker`.

- The integrator hold after soft start ends on a settled error only after 64
  samples in a row within 4 mV. A load whose missing share drives the error
  through that band in less than 1.6 us keeps the full 12.8 us hold.
  `top_findings_near_target`, `top_findings_cut_short`,
  `top_findings_atr_regulate`, `top_light_restart` and `top_light_keep_event`
  cover DR-20, DR-22, DR-24 and the light-flag and KEEP rules at the top level.
  A start more than 16 codes above its boot target waits for the sag request.
- A pulse that spans a dead-time commit is rare in `top_dead_commit`, and its
  exact turn-on check assumes forced CCM. A rise in dead time of more than 34
  fine steps can end a pulse before its compare, and that pulse is not sampled.
  Long ADC waits of a cut pulse read a decayed current.
- DR-29 (a target write in the wait for the late regulate preload) and DR-30
  (a KEEP request just after a transient event) are made at the top level in
  the default build only (`top_review_target_wait`, `top_review_keep_exit`),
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
- The review-finding tests read the flags of the rail interface and the table
  handshake by hierarchical name, and `top_findings_cut_short` models the short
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
  `top_restart_charged`, the light request of the phase manager that the
  light-load tests read to tell a DUTY entry preload from a KEEP, and the run
  flags that the edge checker of every top test takes.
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
