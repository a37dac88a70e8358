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

Built in this landing, each with the tests named passing:

- APB4 register file with shadow and commit per rail, two coefficient banks per
  rail with a swap at the switching-cycle boundary, and error responses
  (`host_directed`, `host_header`).
- Error-sample capture with offset trim, drop of early samples and stale detection,
  current-ADC sequencing at mid on-time with channel tags and backpressure, current
  trim and rail sums, Vin and temperature polling (`afe_smoke`).
- Reference with slew-limited ramps, soft start, pre-bias tracking, the falling-ramp
  pause, load line and rail sequencing (`ref_smoke`).
- Phase table with interleaved offsets round(kP/N) for every period and phase count
  (`phm_offsets`).
- Compensator (PID with two extra poles) on one fast path for both rails, with
  anti-windup, integrator bounds, preload and a period change prepared ahead of the
  wrap (`comp_smoke`, `comp_float`).
- Modulator with trailing-edge modulation, in-cycle update, min on, min off, max
  duty and skip of short pulses, and an output stage with programmable dead time,
  three-state commands and fine codes (`dpwm_smoke`).
- Both rails in closed loop against the plant model, from soft start through load
  steps, VID steps and reversals with the load line, lost samples, coincident
  samples, bank swaps, period changes and reset in mid-traffic (`venv_top_*`, apart
  from `venv_top_closed_loop` in the default build).

Not yet built:

- the transient engine (`vgv_atr`);
- current balance (`vgv_bal`);
- protection, fault log, power good and alert (`vgv_prot`);
- telemetry (`vgv_tlm`);
- phase add and drop, and light-load mode, in the phase manager (`vgv_phm`);
- the I2C target and the fast-VID port in `vgv_host`.

The build parameters `RAIL1_EN`, `ATR_EN`, `LIGHT_LOAD_EN` and `I2C_EN` (all 1 by
default) remove the second rail, the transient engine, the light-load modes and
the I2C target.

## Running

```
make lint test elab
```

CI runs the same command through `.ci/run`. Lint runs Verilator `-Wall` and slang
on the default build and on the build with all four parameters at 0, test runs
every registered test in both builds unless the test names one, and elab reads the design into Yosys and
fails on a latch, a combinational loop, or an undriven or multiply driven net. One
test runs with `make test-NAME`.

We use Verilator 5.052, slang, and Yosys with its built-in `read_slang`
front end. The floating-point compensator model needs NumPy and SciPy, which the CI
script installs from PyPI with pip.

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
| `scripts/` | short scripts that call the tools |

## Measured results

The figures come from the last full run of `make lint test elab` on this landing.
Lint and elaboration are clean in both builds.

| Target | Specification | Measured | Make target |
| --- | --- | --- | --- |
| Linear loop, sample to edge register | at most 6 cycles | 5 cycles (4 without a coincident sample) | `make test` |
| Transient engine, sample to all phases high or blanked | at most 4 cycles plus min off and dead time | not yet measured | `make test` |
| Protection, fault to safe state | at most 3 cycles | not yet measured | `make test` |
| Current balance, 12 phases at 600 A, DCR spread 10% | within 4% of the mean after 400 us | not yet measured | `make test` |
| Compensator against the floating-point model | at most 2 LSB | 0.5 LSB | `make test-comp_float` |
| Timing at the slow corner | 320 MHz, no negative slack | not yet measured | `make synth`, not set up yet |

## Known issues

- `vgv_atr`, `vgv_bal`, `vgv_prot` and `vgv_tlm` are not built. The transient,
  protection and current-balance targets are therefore not measured.
- Phase add and drop and the light-load mode of `vgv_phm` are not built. The phase
  count is set by the register map.
- The I2C target and the fast-VID port are not built. Their pins stay released.
- Power good is held low until protection is built, so rail 1 never starts when it
  is set to wait for power good of rail 0.
- `venv_top_closed_loop` fails in the default build. Rail 1 regulates, but the
  loop monitor cannot time any of its samples.
- `comp_unit` and `dpwm_unit` failed in both builds in an earlier run, and the last
  run was stopped before they finished building.
- Synthesis, layout, coverage, formal and mutant runs are not set up yet.
