Test plan
=========

The block is verified against one transaction-level reference model, a
SystemVerilog package of functions for the reference ramp, the compensator, edge
scheduling and the protection decisions. The model and the tests are written from
the specification alone, without reference to the RTL. The compensator must match
the model bit for bit, and a NumPy and SciPy model of the same coefficients bounds
the fixed-point error at 2 LSB.

We test at three levels:

- Smoke tests of single units, to bring each unit up.
- Unit testbenches for the hardest units (``vgv_comp``, and ``vgv_dpwm`` with
  ``vgv_gate``) against the model, and for the APB register file against a table
  typed from the register map.
- A top-level testbench with a behavioral multiphase buck plant, ADC and delay-line
  models, and bus-functional models for APB, I2C and fast-VID. The plant runs in
  real arithmetic, stepped every clock, with per-phase inductance, DCR and stage
  delay, output capacitance with ESR, and scripted load profiles from
  ``dv/tests/cases/``. One testbench serves every top-level test, selected by a
  plusarg (``top_closed_loop`` runs ``+test=closed_loop``).

Every testbench is module-based SystemVerilog with a cycle watchdog. Tests start
from random initial state, run on fixed seeds with assertions on, and print
``TEST PASSED`` as their last line. The bound checkers in ``dv/check/`` carry the
concurrent assertions of handshakes and invariants in every test that instantiates
their unit. Each test runs in the default build and in the build with ``RAIL1_EN``,
``ATR_EN``, ``LIGHT_LOAD_EN`` and ``I2C_EN`` at 0, unless its registration names one
build. In the reduced build the top-level tests check that rail 1 stays off and that
its registers read as 0.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Test
     - Builds
     - Content
   * - ``afe_smoke``
     - default
     - Sample trim and drop, stale and sense fault, current requests under
       backpressure, tag check, trim, Vin and temperature.
   * - ``ref_smoke``
     - both
     - Ramps, soft start, pre-bias tracking, falling-ramp pause, load line,
       sequencing.
   * - ``phm_offsets``
     - both
     - round(kP/N) for every P from 160 to 1067 and N from 1 to 16, against exact
       integer arithmetic.
   * - ``comp_smoke``
     - default
     - Compensator bring-up.
   * - ``comp_unit``
     - both
     - Compensator bit for bit against the model: coincident samples, clamp, skip,
       anti-windup, bounds, bank swap (also in the cycle of a transient entry),
       period change both ways, preload, handback, rail off and restart, reset in
       traffic, fast-path latency.
   * - ``comp_float``
     - default
     - Fixed point against floating point over random coefficients and inputs,
       including clamped runs. Prints the largest error.
   * - ``dpwm_smoke``
     - default
     - Modulator and gate bring-up.
   * - ``dpwm_unit``
     - both
     - Modulator and gate against the edge model: edge values and timing, in-cycle
       update, min on and off with dead time at their extremes, max duty, skip,
       mid-on trigger under duty dither, offsets, table apply with edge reload, off
       states, dead time, safe override and release.
   * - ``host_directed``
     - both
     - Reset values, access types, unmapped addresses, ranges and strobes, phase
       assignment, commit and swap at the wrap, commands and events, status,
       reset in mid-transfer.
   * - ``host_random``, ``host_random_b``
     - both
     - 20,000 random APB accesses each, on two seeds, against the register model.
   * - ``host_header``
     - default
     - The C header regenerated from the register package matches the committed
       copy and compiles.
   * - ``plant_model``, ``adc_model``, ``apb_bfm``
     - default
     - The plant, the ADC models and the APB master on their own.
   * - ``top_closed_loop``
     - both
     - Both rails from soft start to regulation, then under load, with one current
       request per pulse.
   * - ``top_load_step``
     - both
     - Load steps from a profile, with the peak deviation printed.
   * - ``top_vid``
     - both
     - VID steps and a reversal mid-ramp with the load line active.
   * - ``top_lost_sample``
     - both
     - Error samples of a rail stop, during a ramp and in regulation.
   * - ``top_coincident``
     - both
     - Samples of both rails in the same cycle on every period.
   * - ``top_bank_swap``
     - both
     - Coefficient-bank swap at the wrap, with the pending rules.
   * - ``top_freq_change``
     - both
     - Period change to 160, 1067 and 640 cycles under load.
   * - ``top_reset``
     - both
     - Reset in mid-traffic, an access in the first cycle after it, pre-bias
       tracking and a restart into the charged output.
   * - ``top_regs``
     - both
     - The register map at the top level.
   * - ``prot_unit``, ``prot_unit_b``
     - both
     - vgv_prot against the cycle model of protection on two seeds, compared in
       every cycle: safe and safe_low, shutdown, pgood, alert_oe, the status
       record and the fault log. Random flags, samples, currents, Vin and
       temperature, stops of a rail, and reset in traffic. Every cause, a latch, a
       hiccup end, a low-side safe state, a log overflow, a pop and a full-scale
       sample in stop must be reached.
   * - ``top_prot_stage_each``
     - both
     - A stage flag in mid on-time on every active phase. The pulse is cut by n+3,
       it is not restarted before the next leading edge, and STAGE_SEEN shows every
       flagged phase.
   * - ``top_prot_ovp``
     - both
     - Over-voltage on each rail, from the output and from a full-scale sample,
       with both safe states. Status, alert, pgood and log, then hiccup and
       restart.
   * - ``top_prot_sequence``
     - default
     - Rail 1 waits for rail 0 power good, leaves wait on a disable, starts
       ``seq_delay`` x 256 + 1 cycles after power good and stops before rail 0.
   * - ``top_prot_short``
     - both
     - A short that clears after the first retry, so the rail returns through soft
       start, and one that stays until latch-off and a fault clear.
   * - ``top_prot_global_order``
     - both
     - OTP and UVLO take both rails down by three cycles after the decision, log
       one entry per rail and bring the rails back in order.
   * - ``top_prot_random``
     - both
     - Random stage flags and over-voltage samples under load and target traffic,
       with the dead-time checker on. Both rails must return to regulation.
   * - ``top_prot_during``
     - both
     - Stage flags during load steps, a transient event, a phase add and a bank
       swap.
   * - ``top_host_i2c``
     - both
     - I2C reads and writes both ways, a wrong PEC, a wrong target address, refused
       writes and reads, glitches below the filter, and an APB and an I2C write to
       one register in the same cycle (the I2C value remains).
   * - ``top_host_fvid``
     - both
     - Fast-VID targets at both slews, a reversal with the load line active,
       parity errors, rejects, a timeout, the alert set and released, SET_POWER,
       and a fast-VID and a register target in the same cycle (fast-VID wins).
   * - ``top_host_reset``
     - both
     - Reset in mid-transfer on APB, I2C and fast-VID, and a transfer on each port
       that starts in the first cycle after reset.

Every top-level test runs the pin checker (dead time, command encoding, off states,
min on and min off at the stage, one current request per pulse, phase order and
spacing), the loop monitor (linear latency) and the slew monitor (reference step).
It also runs the protection monitor and a power-good and alert check:

- Every stage flag must put its phase in TRI by n+3 and keep it there while the
  flag is high. Every over-voltage sample (Vout = DAC - 2 err above the level, or
  -256 mV outside a stop) must put every phase of the rail in its safe state by
  n+3 and keep it there for 8 more cycles. The worst case is printed as
  ``protection_latency``.
- A sample outside the power-good band must leave ``pgood`` low two cycles
  later, and ``pgood`` may rise only two cycles after a sample inside the band.
  ``alert_oe`` must stay low in a test that injects no fault.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 36 44 20

   * - Invariant
     - Checked by
     - Status
   * - The high side and the low side are never on together, and the programmed dead
       time holds at the stage.
     - Gate checker, ``dpwm_unit``, and the pin checker with the fine-delay timing in
       every top-level test.
     - In place.
   * - A fault reaches the safe state within its bound.
     - Protection monitor at the pins, for every stage flag and over-voltage
       sample in every top-level test, and for under-voltage, OTP and UVLO in the
       protection tests. ``prot_unit`` compares the safe request in every cycle.
     - In place.
   * - The reference moves at most one slew step per update.
     - Assertion on ``vref_q`` in the checker of ``vgv_ref``, and the slew monitor in
       every top-level test.
     - In place.
   * - After any add or drop, phases fire in order with spacing within one coarse
       count of 360/N once settled.
     - Phase order and spacing in the pin checker, against round(kP/N).
     - In place at a fixed phase count. After add and drop planned.

Targets
-------

Each target is measured by a monitor on every test that exercises its path, and the
worst case is printed as a ``MEASURE`` line by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 28 48 24

   * - Target
     - Measurement
     - Status
   * - Linear loop, at most 6 cycles with both rails active.
     - Loop monitor, from ``err_valid`` at the port to the cycle in which
       ``edge_q`` of every phase of the rail changes, over every top-level test. An
       edge change without an open sample of its rail is an error.
     - In place.
   * - Transient engine, at most 4 cycles plus min off and dead time.
     - From the sample past threshold to HIGH on every enabled phase of the rail, or
       blanked on unload, with only the two stated extensions allowed.
     - Planned, transient engine not built.
   * - Protection, at most 3 cycles.
     - From the fault pin or over-voltage sample to the safe state on every affected
       gate, under traffic, and from the decision for OTP and UVLO.
     - In place.
   * - Current balance within 4% after 400 us.
     - 12 phases at 600 A with a DCR spread of plus and minus 10% in the plant. Every
       phase current within 4% of the mean at 400 us of simulated time.
     - Planned, balance not built.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Case
     - Stimulus and check
     - Status
   * - Phase drop during an unload transient.
     - Unload blanks the rail while the current falls below the drop level. The drop
       must wait for the end of the event and then apply at a wrap, and the phase
       order must stay clean.
     - Planned, transient engine and phase drop not built.
   * - VID reversal mid-ramp with the load line active.
     - A target write reverses a ramp in progress under load. The reference must
       reverse from its present value within one slew step, and the DAC code must
       show the droop of the load line.
     - ``top_vid``.
   * - Bank swap in the same cycle as transient entry.
     - The swap is timed so that its wrap falls in the cycle of the entry. Both must
       happen, and after the handback the compensator must follow the new bank bit
       for bit.
     - ``comp_unit``, with the event flag driven by the testbench. Top level
       planned.
   * - A lost error sample.
     - Samples of one rail stop for longer than the stale window. The loop and the
       reference must hold, and the rail must resume on the next sample. The same
       during a transient event must end the event.
     - ``top_lost_sample`` without a transient event. With one planned.
   * - A frequency change while a phase is added.
     - A period change and a phase-count change in one commit. One table must carry
       both, every pulse after the wrap must match the new period, and the phase
       order must hold.
     - Period change alone in ``comp_unit``, ``dpwm_unit`` and
       ``top_freq_change``. With an add planned.

Reset
-----

The block has one clock domain and one reset, so every reset test resets the whole
block:

- ``top_reset`` asserts reset in the middle of an APB write, a pulse, a ramp
  and outstanding ADC conversions. It checks the pins during reset, the register
  values after it, the tag mismatches from late ADC responses, and an APB read in
  the first cycle after reset with its single wait state.
- The pin checker checks TRI and fine code 0 on every phase during every reset of
  every top-level test.
- ``top_host_reset`` asserts reset in the middle of an APB write, an I2C write
  and a fast-VID frame, and starts an APB transfer, an I2C start and a fast-VID
  frame in the first cycle after each reset.
- ``prot_unit`` resets vgv_prot at random points of its traffic.
- ``host_directed`` resets the register file in the middle of a transfer, and
  ``comp_unit`` resets the compensator under traffic and presents a sample in the
  first cycle after reset.

Cover points
------------

The coverage run will collect these points, and every one must be hit:

- each rail state and each legal transition, for both rails;
- samples of both rails in the same cycle, and a sample arriving in each cycle of
  the stale window;
- compensator output clamped high, clamped at zero, skipped, and the integrator at
  each bound;
- a commit and a swap on the same wrap, and a commit completed ``COMMIT_SETUP`` - 1,
  ``COMMIT_SETUP`` and ``COMMIT_SETUP`` + 1 cycles before a wrap;
- every error cause of the register file, and a partial write with each strobe
  pattern;
- table apply with a period change, with a count change, and with both;
- a new on-time that moves an edge not yet passed, and one that has already passed;
- the mid-on trigger fired by the half-edge compare and by the trailing edge;
- current-ADC backpressure with 16 requests outstanding, a tag mismatch and a
  dropped request;
- every fault cause, both safe states, hiccup with retries and latch-off;
- transient insertion and unload, exit by band, by maximum time and by a stale
  sample, and an event held off by the lockout;
- phase add and drop, and entry to and exit from light load.

Coverage is not collected yet. ``comp_unit`` counts its own required cases and
fails when one is missed.

Not yet tested
--------------

- ``vgv_atr``, ``vgv_bal`` and ``vgv_tlm``, and the phase add and drop and light
  load of ``vgv_phm``. These are not built.
- Coverage, formal proofs, mutants, synthesis and layout. These are not set up yet.

The results of the present landing are given in the README.
