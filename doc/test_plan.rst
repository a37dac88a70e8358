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
     - Ramps, soft start with its shaped end, shaped regulate ramps (a fast and
       a register ramp and a reversal inside the taper), pre-bias tracking,
       falling-ramp pause, load line, sequencing. In every cycle the reference and the DAC
       code of both rails are compared with the reference model's ramp,
       load-line and DAC functions, and the start request and its duty with the
       model's Vout/Vin. Vin is driven so that the duty is exact, saturated and
       0, and a second entry before the request replaces it. Requests on a sag
       in soft start and a regulate preload with droop must be seen. Two
       restarts run into an output that soft start cannot pull down, 150 and
       100 mV above the boot target. The first must end soft start at the
       first paused falling update, one update after a walk of the shaped
       ramp reaches the code whose sample reads -129, with ``ramp_busy`` set
       until the regulate ramp reaches the target. The second must end at the
       target. Both must make the regulate preload for the target. The
       integrator hold is compared with the model in every cycle, and each way
       of ending it (write, droop move, settled error, time, leaving regulate)
       must be seen. Two restarts end soft start with a light table applied.
       The first must make its regulate preload and start its hold only after
       a table without light load is acknowledged, and the second stops first
       and must make none. Two more write a target 200 mV up in that wait, by
       register and by fast-VID, so the late preload must take the DAC code of
       its cycle while the reference ramps, and must start no hold (design
       review DR-29). Five light-load exits in regulate follow, and in the
       first three ``active`` is high for 8 cycles while the light table is
       applied. Each of these must request the duty of the DAC code 19 cycles
       after the first cycle of ``active``, and its exit must request nothing.
       The second enters light load again 6 cycles after its exit with a
       one-cycle event of its own and leaves it 4 cycles later, so the request
       of that event must come 15 cycles after the second exit, and the third
       stops the rail in the cycle after the exit ack. The fourth has no event,
       and in the fifth ``active`` is high only up to the entry ack and from
       the cycle after the exit ack. Neither may request. No exit may start a
       hold (DR-33). Directed event cases follow (DR-40), each of which must
       see exactly the requests given, counted in a 60-cycle window:

       - an event in light load (one request 19 cycles after its first
         cycle), a second event in the same light load (none) and the exit
         (none);
       - an event with the light flag clear (none);
       - an event that is still running when the light table applies (one,
         decided in the first cycle with the flag set), and its exit (none);
       - an event from the ack cycle of the exit (one, 19 cycles after the ack
         cycle, because the exit in the next cycle decides nothing);
       - a one-cycle event whose exit comes in the next cycle and a new entry
         with its own event 3 cycles after the first (only the second
         request), then its exit (none);
       - an event whose first cycle has the enable low (none), and a restart
         with light load still applied whose first exit makes the late
         regulate request and starts the hold, with a new entry acked in the
         next cycle and an event in its first cycle (only the event request,
         and the hold stays high), then its exit (none);
       - an event whose first cycle has ``shutdown`` high (none), and the same
         restart with its first exit (one, with the hold).

       Then 8,000 cycles drive random table applies (light flag toggled on
       each), ``active``, Vin results and target writes on rail 0 in
       regulate, so that events, exits and target moves meet in every order.
       The per-cycle model check covers the whole run. Over the bench, at
       least 20 event requests must be made, 5 cancelled by a later decision
       and 5 of them taken from a DAC code or Vin that differs in the cycle
       before or after, one late request must be cancelled by an event
       request, 3 exits must follow an event request, and the 2 event starts
       with the rail leaving regulate must be seen. ``rail.event_preload``
       is compared with the model's event-request flag in every cycle. A
       register ramp and a fast-VID ramp at ``vid_taper`` 15 and a soft
       start at ``ss_taper`` 15 must take the updates of a shift of 8
       (DR-35).
   * - ``ref_vid_taper``
     - both
     - The reference bench with ``+vid_taper``. Register writes and fast-VID
       moves, up and down, and a reversal inside the taper, at ``vid_taper``
       0, 1, 6, 8, 9 and 15, and soft starts from a fault at ``ss_taper`` 0,
       8 and 15 with ``vid_taper`` at 6. Each ramp must end at exactly the
       update count of the reference model, with ``settled`` for one cycle
       and ``ramp_busy`` high until then, and the per-cycle model check of
       ``ref_smoke`` runs throughout. Shift writes in and just before an
       update cycle and a stop at ``vid_taper`` 8 (plain step) are included.
       ``fall_hold`` is compared with the model in every cycle. A falling
       ramp in regulate takes it through a pause, a resume and the end of the
       ramp, where it must stay high, then through an error outside the hold
       band (still high), 8 samples inside it (still high) and 64 (low). A
       paused ramp in light load must make one start request at the exit
       from light load, and a second paused ramp is ended by a stop.
   * - ``phm_offsets``
     - both
     - round(kP/N) for every P from 160 to 1067 and N from 1 to 16, against exact
       integer arithmetic. In the default build rail 0 at no load enters light
       load, and ``fall_hold`` is raised between two wraps. The light request
       must fall in the next cycle, exactly one table without light load must
       apply, with one KEEP preload, and no light request may rise while the
       flag stays high. With the flag lowered just after a wrap, the light
       request must rise again at the DWELL-th wrap. A light request in any
       cycle after one with the flag high fails the test.
   * - ``comp_smoke``
     - default
     - Compensator bring-up, and a phase-manager DUTY pending at the start of
       an event, requested in its first cycle (both dropped), requested with a
       start preload pending (the start preload is taken) and requested in
       its second cycle (taken by the frozen frame).
   * - ``comp_unit``
     - both
     - Compensator bit for bit against the model: coincident samples, clamp, skip,
       anti-windup, bounds, bank swap (also in the cycle of a transient entry),
       period change both ways, preload, handback, rail off and restart, reset in
       traffic, fast-path latency. Start preloads come alone, in the cycle of a
       phase-manager request (the start preload is taken), while run is low
       (ignored), just before and inside a transient event (taken by a frozen
       frame), and each kind must be seen. Phase-manager KEEP preloads come just
       before and inside transient events, and both a request ignored in an
       event and a pending one cleared by an event must be seen. KEEP requests
       also come at every offset from the last cycle of an event to 20 cycles
       after it, and one ignored after the event, one in the cycle of the first
       frame after it and one taken later must be seen (design review DR-30).
       The integrator hold of the reference unit comes in windows of random
       length. Phase-manager DUTY preloads come 1 to 9 cycles before a
       transient event, in its first cycle alone and with a start preload
       pending, and in its second cycle. A request ignored in the first cycle,
       a pending one cleared there and a start preload kept there must all be
       seen (DR-32).
   * - ``comp_float``
     - default
     - Fixed point against floating point over random coefficients and inputs,
       including clamped runs. Prints the largest error.
   * - ``loop_margin``
     - default
     - The averaged loop of the bench plant with the range set: at least 45
       degrees of phase margin at every count from one to eight and at periods
       160, 640 and 1067. Every set of ``dv/tests/cases/random_coefficients.txt``,
       the file that the random tests load, must keep the same 45 degrees at
       eight phases and P = 640, where those tests run (62 to 64 degrees today).
   * - ``atr_unit``
     - default
     - Transient engine alone against its rules, stepped in the testbench, over 250,000
       cycles of random samples, stale gaps, arming changes and settings, with a reset
       in traffic, including the re-arm of the levels and the settle output. It fails
       unless every entry kind, every exit cause, a held lockout, a level held for the
       re-arm, a maximum time of 0, blanking low and a saturated counter are seen.
   * - ``dpwm_smoke``
     - default
     - Modulator and gate bring-up, with a skip under ``fall_hold`` that rests
       a phase that has not fired LOW (``fall_low``) and its low side at the
       pins after ``dead_fall``.
   * - ``dpwm_corners``
     - both
     - Skip flag written at a table apply with the on-time at, below and above
       min_edge, edges after the apply and one period of leading edges, all
       against the model. A lone phase scheduler held running and active
       through three resets, one of them mid-pulse, fires only on a crossing.
   * - ``dpwm_unit``
     - both
     - Modulator and gate against the edge model: edge values and timing, in-cycle
       update, min on and off with dead time at their extremes, max duty, skip,
       mid-on trigger under duty dither, offsets, table apply with edge reload, off
       states, a stop entered with the phases LOW from forced CCM and the on-time
       below min_edge, where every skip must end the LOW rest, dead time, safe
       override and release, and stage flags before and inside forced turn-ons
       on phases in the mask and on shed phases. In the default build rail 1
       leaves light load with its on-time below min_edge, so that its phases
       skip in forced CCM from a TRI rest. Every skip in forced CCM of a phase
       that has fired must rest it LOW, at least one of them from TRI. A skip
       of a phase that has not fired since ``run`` rose must leave its state
       while ``fall_hold`` is low, and rest it LOW with ``fall_low`` while
       ``fall_hold`` is high, after which the gate must turn its low side on
       once ``dead_fall`` has passed, unless safe, a low enable or the cut
       flag holds it.
   * - ``dpwm_dead``
     - both
     - Dead time, min on and min off at the pins, against the testbench's own model of
       the scheduler and gate rules. Forced turn-ons of a shed phase are placed at
       every fine distance from its last turn-off, for 23 values of ``dead_rise`` from
       32 to 255 (multiples of 32 and their neighbours). Normal pulses then end with
       every fine code for the same 23 values of both dead times. On-times are walked
       in fine steps across min_edge and across the length at which min off delays the
       next leading edge, with min on and min off at 0, 1 and 255 and both dead times
       at 32 and 255. Every command and fine code is compared in every cycle, and
       the model rests a phase LOW at a skipped leading edge once it has fired
       since ``run`` rose. On the stage timeline we check the dead time, the high,
       low and not-high intervals, and, where min on and min off are at least one
       cycle, that no two changes of a phase fall within one cycle. Passes in both builds and kills M41. With min on at
       0, a pulse whose edge register is less than one cycle longer than ``dead_rise``
       never turns the high side on, as the gate rules give, and the test counts these
       pulses (132).
   * - ``host_directed``
     - both
     - Reset values, access types, unmapped addresses, ranges and strobes, phase
       assignment, commit and swap at the wrap, commands and events, status,
       reset in mid-transfer.
   * - ``host_random``, ``host_random_b``
     - both
     - 20,000 random APB accesses each, on two seeds, against the register model.
   * - ``host_serial``
     - both
     - Bring-up of the I2C target and the fast-VID port in ``vgv_host``: I2C reads
       and writes with the PEC formed bit by bit in the bench, wrong PEC, another
       target address, refused write and read, 15-cycle glitches on both wires, and
       APB access cycles at n+18, n+19 and n+20 against an I2C write. Fast-VID
       targets with both slews, NACK, the three REJECT causes, SET_POWER, alert set
       by a settled ramp and released by READ_STATUS, a telemetry read and a
       timeout. The I2C bus timeout on a read and a write hung with ``sda`` held
       by the target, with the release cycle, the event and its clear, the count,
       a master that carries on after the timeout, low phases of exactly L and
       L+1 cycles, the timeout off, an idle bus and a lowered ``TIMEOUT``, each
       followed by a correct transfer. In the build without I2C, the removed
       fields. The fast-VID filter delay at edges 23 and 24, frames at 25 MHz
       with 40% and 60% duty, frames with 9.7 ns high or low phases, 2-cycle
       glitches on both wires in every phase, and 2-cycle clock pulses on an
       idle port. The top-level tests of both ports (``top_host_i2c``,
       ``top_host_fvid``, ``top_host_reset``) are written from the specification.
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
   * - ``top_swap_wrap``
     - both
     - Ten bank swaps per rail on wraps that fall one cycle before, on, and one
       cycle after a sample of the compensator, with coincident samples of both
       rails and periods of 643 and 645 cycles. The edge checker switches banks
       at exactly the sample that the wrap decides.
   * - ``top_freq_change``
     - both
     - Period change to 160, 1067 and 640 cycles under load.
   * - ``top_sample_blank_cut``
     - default
     - Phase 1 of rail 0 with its coarse edge six cycles after its leading
       edge L and its trigger at local count 2, blanked by an unload event
       from L + 5. Exactly one current request must come at the cycle that
       the mid-on trigger rule gives, with no assertion of the sample checker,
       which leaves out a pulse ended by blank, run or a disable after its
       trigger.
   * - ``top_sample_dead_commit``
     - default
     - Rail 0 in a stop at 1 mV/us with min on 4 and a PWM_DEAD commit that
       raises ``dead_rise`` from 32 to 59 at the wrap W, with phase 0 leading
       in W + 1 and meeting the compare there (the commit is undone and made
       again until a pulse does). The request must follow the compare of the
       old ``dead_rise`` and be accepted in W + 3, and the turn-on must be at
       (W + 2) * 32 + 59, with exactly one request and no assertion of the
       sample checker.
   * - ``top_dead_commit``
     - both
     - Both rails at 30 to 40 A and after a load step to 80 and 100 A, with 56
       PWM_DEAD commits of both dead times, up and down, in small and large
       steps, placed at random points of the period, in a wrap cycle, in the
       last cycle that still takes a wrap and the first that misses it, and a
       few cycles after a leading edge. Each rail takes these five placements
       in a new random order in every five of its commits. Rail 0 runs at 160
       cycles and rail 1 at 643. Every turn-on at the pins is judged against the dead time in force
       (see "Dead-time commits" below), the error samples stay in the power-good
       band, power good stays high, and the telemetry averages stay within
       "Telemetry tolerances". ``+seed`` moves the commits.
   * - ``top_reset``
     - both
     - Reset in mid-traffic, an access in the first cycle after it, pre-bias
       tracking and a restart into the charged output.
   * - ``top_reset_one_cycle``
     - both
     - Resets of exactly one rising edge: after a commit of PWM_MIN 6/6 and a
       bank swap, and three times with both rails regulating under APB and
       I2C traffic (in an APB write, while the target pulls SDA, in an APB
       read). Each is followed by an access in the first cycle after it, a
       check of every register against its reset value and a restart. No
       bound checker may compare a value from before a reset with one after.
   * - ``top_regs``
     - both
     - The register map at the top level.
   * - ``top_tlm_average``
     - both
     - Telemetry averages against the plant at three loads and two window
       settings, within the bounds of "Telemetry tolerances" below.
   * - ``top_tlm_peak``
     - both
     - Vout valley and Iout peak after a load step, and the valley after a
       clear, within the bounds of "Telemetry tolerances".
   * - ``top_tlm_energy``
     - both
     - The energy count over 400 us against the plant's output energy, within
       the bounds of "Telemetry tolerances".
   * - ``tlm_energy_unit``
     - default
     - The energy count of one rail alone against a 64-bit reference count, over
       random, negative and largest products at the multiplier rate and back to
       back, clears with and without a reading, and 42 runs into saturation. The
       count takes about an hour at full scale to reach the top, so the testbench
       loads both halves by force after a clear and lets real readings carry out.
   * - ``top_atr_steps``
     - both
     - Load insertion and release on each rail at 150, 250 and 320 A, with the
       load ramped in 0, 0.3 and 1.5 us. Every step must fire the engine.
   * - ``top_atr_both_rails``
     - both
     - The same 240 A step on both rails at once, samples of both rails in the
       same cycle.
   * - ``top_atr_unload_tri``, ``top_atr_unload_low``
     - both
     - Unload events with the blanked phases TRI and LOW, checked at the pins in
       the middle of each event.
   * - ``top_atr_bank_swap``
     - both
     - A bank swap whose wrap falls one, two and three cycles after the entry
       sample (the entry itself is at n+2). The edge checker follows the frozen
       frames and the handback bit for bit on the new bank.
   * - ``top_atr_lost_sample``
     - both
     - Samples stop after the entry of an insertion, an unload and an unload with
       the low side on. Only the stale flag may end the event, and the edges
       must hold until samples return.
   * - ``top_atr_soft_start``
     - both
     - Samples past the thresholds during soft start, in regulation, and again
       after a stop and restart. The engine must fire only in regulation.
   * - ``top_atr_short_force``
     - both
     - Events with MAX_TIME 1 at a period of 160 cycles, so each forced pulse
       ends by its edge register right after it began. Min on must hold.
   * - ``top_phm_slow_ramp``, ``top_phm_fast_ramp``
     - both
     - Automatic add and drop on eight members under ramps of 150 us and 3 us
       between 10, 230, 100 and 160 A.
   * - ``top_phm_range16``, ``top_phm_range8x2``
     - both
     - From N_MIN to 16 phases on rail 0, and from N_MIN to eight on each rail
       together, with N_MIN from the ramp rate.
   * - ``top_phm_drop_unload``
     - both
     - A release that starts a long unload event while the drop condition holds,
       then an insertion from a low count.
   * - ``top_phm_step_share``
     - reduced
     - One-cycle steps of 100, 150 and 220 A from 10 A on every count from the
       lowest that fits the OCP level to eight. The phase current at the step
       rule's count must stay below 60 A at every current sample.
   * - ``top_phm_freq_add``
     - both
     - A new period and a new phase count in one commit, three times.
   * - ``top_phm_light``
     - both
     - Light-load entry at 2 A, pulse skipping at no load, exit on current and on
       an insertion. The engine is not armed before the exit on current, so
       that exit must make no forced-CCM request and no ``rail.start`` strobe.
       The insertion must make exactly one event request and the exit after
       it none, and the ``rail.start`` strobes must equal the requests due
       (the requests counted by the edge checker from the rule below).
   * - ``top_bal_target``, ``top_bal_derate``, ``top_bal_weight``
     - both
     - The balance target, the same with every weight derated above the
       temperature knee, and with one base weight at 0.75.
   * - ``top_atr_directed``
     - both
     - Transient engine bring-up. The engine rules, stepped on the engine's inputs,
       are compared every cycle with its outputs while both rails are armed on low
       levels through a restart, then on insertion and release steps, unload with the
       low side off and on, exit by maximum time and by a stale window, both rails
       together and a restart of rail 0. Every enabled phase of the rail is checked at
       n+4 with the dead-time and min-off extensions counted apart, and the event
       counters are read back. In the reduced build the ATR registers read 0.
       The low levels (3 mV, band 1 mV) cut events at 24 cycles, because a band
       below the 1.7 mV span of the sampled error at 20 A is not a user setting,
       and with 640 cycles the event at the end of soft start forced 370 A into
       the 20 A load.
   * - ``bal_unit``
     - both
     - Balance rounds against an integer model of the phase manager note: spread
       currents and pulse deviations on both rails, drop and add, transient
       holds, uniform derate, unequal weights, the integrator bound and the trim
       limit, deviations near the ends of their range, balance off.
   * - ``top_phm_balance``
     - both
     - The current-balance target: 12 phases at 600 A with a DCR spread of plus
       and minus 10%, every phase within 4% of its share 400 us after reset.
   * - ``top_phm_balance_gain7``, ``top_phm_balance_gain7_filtered``
     - both
     - The same run at ``gain_shift`` 7, checked at 400 us and in every period
       up to 1 ms, with the default coefficient set and with its second pole
       at 1 MHz.
   * - ``top_phm_balance_derate``, ``top_phm_balance_weight``
     - default
     - The same run with a uniform derate above the temperature knee, and with
       one phase at half weight.
   * - ``top_phm_add_drop``
     - both
     - Slow and fast load ramps over the full range from one phase to 16 on one
       rail, with the count after each ramp against the add and drop rule.
   * - ``top_phm_two_rails``
     - default (min returns at once)
     - Eight and eight phases across two rails ramped in opposite directions.
   * - ``top_phm_offer_members``
     - both
     - Both rails off. PHASE_CTRL of phase 6 is written with ENABLE and RAIL 0,
       and 40 cycles later, while the table of {6} is on offer, phase 1 is
       added. The table of {6} must apply at its wrap and the table of {1, 6}
       at the next, with offsets 0 and P/2, and PHM_STAT must follow.
   * - ``top_phm_offer_moved``
     - default
     - A phase moved to rail 1 while a table of rail 0 that holds it is on
       offer. Both tables must apply and rail 0 must drop the phase at the
       next wrap.
   * - ``top_light_entry_nmax``
     - default
     - Rail 1 at seven phases in automatic mode with light load enabled, and
       a commit of N_MAX 1 and N_MIN 1 that applies at the wrap that
       completes the entry dwell. The table offered after it must have one
       phase with the light flag set, and it must apply.
   * - ``top_phm_add_period``
     - both
     - A period commit that lands on the wrap of an add decision, which must
       apply as one table.
   * - ``top_phm_light_load``
     - both
     - Light-load entry at 2 A, diode emulation and skipped periods at the pins,
       exit on a step to 40 A. Without ``LIGHT_LOAD_EN`` the rail must stay out.
       The exit follows no event, so it must make no forced-CCM request and no
       ``rail.start`` strobe.
   * - ``top_phm_add_jump``
     - both
     - A ramp from 5 A to 220 A in 8 us on eight members. At every wrap the add
       count is formed by the model from its own copy of the filter and the
       rail sum, and the table at the next wrap must carry it. At least one
       table must add several phases.
   * - ``top_phm_slow_ramp_balanced``
     - both
     - The ramps of ``top_phm_slow_ramp`` with every add checked against the
       model as in ``top_phm_add_jump``.
   * - ``prot_unit``, ``prot_unit_b``
     - both
     - vgv_prot against the cycle model of protection on two seeds, compared in
       every cycle: safe and safe_low, shutdown, pgood, alert_oe, the status
       record and the fault log. Random flags, samples, currents, Vin and
       temperature, stops of a rail, and reset in traffic. The power-good DELAY
       (0 in three settings of four, else 1 or 2) and FILTER (0 to 8) step
       with each new setting, outside the random stream. Every
       cause, a latch, a hiccup end, a low-side safe state, a log overflow, a
       pop and a full-scale sample in stop must be reached. The rails hold
       power good only for short spells in this traffic (2 to 20 rises in
       200,000 cycles over the seeds and builds), so the samples held and
       dropped by the filter are only counted here and are placed by
       ``top_pgood_filter``. The runs also print the latches at a count above
       a ``retries`` lowered under it, which the random settings reach only by
       chance (one latch in each of three of the six runs of ``prot_unit``,
       ``prot_unit_b`` and ``prot_unit_vin`` over both builds), so
       ``prot_unit_retry`` places them.
   * - ``prot_unit_vin``
     - both
     - The same comparison on a third seed with ``CTRL.ENABLE`` driven from the
       random rail enables, so that after each reset an enabled rail meets the
       Vin wait. The two runs above keep the enables at 0, as before the Vin wait
       existed, so that their random traffic is unchanged.
   * - ``prot_unit_retry``
     - both
     - The unit against the model in every cycle (``+retry_lower`` instead of the
       random traffic). Rail 0 hiccups with ``hiccup_time`` 1 on full-scale
       samples that stay, and its ``retries`` is lowered below the count: from 0
       to 2 in the off time of the sixth shutdown, to 3 in the cycle in which
       the fifth off time ends, and to 1 in an off time once the count has
       stopped at 15. The rail must latch at the next shutdown, after 7, 6 and
       17 shutdowns with RETRY_COUNT 6, 5 and 15. A fourth case keeps
       ``retries`` at 2 from a count of 0 and latches after 3 shutdowns. The
       bench also keeps its own count by the retry rules (Protection,
       Responses) and checks every shutdown against it: ``shutdown`` high in d
       to d+256 and low at d+257 for a hiccup, the count one higher from d+257,
       LATCHED from d+1 exactly when the count in cycle d is at or above a
       ``retries`` that is not 0, the latch held until ``fault_clear``, cause
       OVP and the alert from d+1, then every log entry with its decision cycle
       as the time stamp (16 held and 1 dropped in the last case).
   * - ``prot_unit_slot``
     - default
     - The unit against the model in every cycle (``+log_slot``). A Vin result
       below ``uvlo_off`` takes both rails down in cycle d, so the entry of
       rail 1 waits through d+1, and a ``fault_clear`` of rail 1 in d+1 starts
       a new shutdown of that rail. Its entry must be dropped and counted: two
       entries of UVLO stamped d (rail 0, then rail 1), DROPPED 1, and cause
       and flag UVLO on rail 1. The reduced build has no rail 1.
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
     - A short of 0.2 mOhm on a rail that regulates at 20 A, with
       ``hiccup_time`` 8 (T = 2048 cycles) and stage limits of 90 A. On rail 0,
       with ``retries`` 3, the short is removed in the off time after the
       first retry has tripped. Each later restart meets the current that the
       short left, which decays far more slowly than T (protection note,
       "Choosing the off time"), so it may trip again. The rail must then
       return to power good, or latch at the shutdown that finds the count at
       3 and return after a fault clear. The other rail (rail 0 again in the
       reduced build), with ``retries`` 2, keeps the short and must latch at
       exactly its third shutdown, then return after a fault clear. Every
       shutdown is held to "Retry into a fault" of the protection note. Its
       decision d is the first cycle with ``shutdown`` high and must be the
       time stamp of its log entry. A hiccup must release at d + T + 1 with
       the rail off at d + T + 2 and in soft start with ``run`` high at
       d + T + 3, and from d + 1 to the release every phase of the rail must
       be TRI and ``pgood`` low. The bench keeps the retry count of the rule
       (one up at each release, 0 at a rise of ``pgood`` and at a fault
       clear), which decides the shutdown that latches. PROT_STAT must then
       show LATCHED, RETRY_COUNT equal to ``retries``, the cause of the last
       shutdown and the flag of every cause logged. Each log entry needs an
       input that decides it in d: for OCP a result of the logged phase above
       ``ocp_level`` at the port in d - 5 (trimmed by the rule of the sense
       note), for TOCP a rail sum above ``tocp_level`` in d - 7 (phases not
       measured since the restart count as 0), for CBC a stage flag of the
       phase within ``cbc_count`` + 1 periods, and for UVP a rail in
       regulate. The other way round, a result above ``ocp_level`` at the
       port in cycle m of a running rail must take it down by m + 5 with the
       phases safe at m + 6, and a sum above ``tocp_level`` by m + 7. The slew
       monitor takes the code of the rail state in each update (50 in off
       and fault, ``ss_slew`` in soft start, ``slew`` in regulate), as the
       reference note's table of updates gives it.
   * - ``top_prot_retry_lower``
     - both
     - Rail 0 hiccups with ``retries`` 0 and ``hiccup_time`` 8 on a -400 mV
       offset of its error samples, which stays, until RETRY_COUNT reads 5 or
       more. ``retries`` 2 is then committed inside the next off time, and the
       count c read there must not change before the off time ends. The next
       shutdown must latch: LATCHED 1, cause OVP, FLAGS with the OVP bit alone,
       RETRY_COUNT c + 1, c + 2 shutdowns in all, every off time 2049 cycles of
       ``shutdown`` high, c + 2 log entries of OVP on rail 0 phase 0 stamped
       with their decision cycles, the alert high and ``pgood`` low. The latch
       must hold through three off times with every phase of the rail TRI, and
       a fault clear must bring the rail back to power good with PROT_STAT 0.
   * - ``top_prot_global_order``
     - both
     - OTP and UVLO take both rails down by three cycles after the decision, log
       one entry per rail and bring the rails back in order.
   * - ``top_prot_random``
     - both
     - Random stage flags and over-voltage samples under load and target traffic,
       with the dead-time checker on. Both rails must return to regulation. The
       registered seed is 1 (``+seed=1``). The test seeds its own process from
       ``+seed``, so the plant spread of draw 0 (Plant draws), the OVP safe
       state and every fault, load,
       target and wait follow it, and the log prints a fingerprint of the drawn
       sequence. ADC latencies, backpressure and APB idle cycles come from the
       simulator seed, which the run script fixes.
   * - ``top_random_1`` to ``top_random_3``
     - both
     - Random loads, VID steps and reversals with the load line, bank swaps to
       one of the three sets of the case file, lost samples and status reads,
       with the edge checker on, then regulation within 5 mV. The registered
       seeds are 1, 2 and 3, and every choice of the test's own process follows
       ``+seed`` as in ``top_prot_random``.
   * - ``top_restart_loaded``
     - both
     - Each rail is taken down by a full-scale over-voltage sample and restarts
       after an off time of 4 x 256 cycles, at no load, 60 A and 120 A held
       through the off time. From the first cycle of run until 40 us after
       regulate the output must stay above V0 less 10, 40 and 70 mV, and from 20
       to 30 us after regulate within 6 mV of the DAC code (the reference note,
       "Restart under load"). The edge checker follows every restart from its
       first sample, with the start preload taken by the first frame 18 cycles
       after the entry, the pin and protection monitors stay on, and power good,
       PROT_STAT and the log are checked before a fault clear.
   * - ``top_restart_charged``
     - both
     - Rail 0 regulates at no load, and the plant gives the average current of
       each of its phases over the 10 us before the stop. The rail is then
       disabled, with rail 1 running in the default build. From the entry into
       stop until soft start reaches the boot target, every low interval that
       begins in DE mode must end within the limit of the modulator note (Off
       states). The rail must reach off within 60 us, its DAC code must follow
       the charged output within 4 mV, and no phase may drive while it is off.
       It is enabled again 3 us after it reaches off. No phase may go LOW
       before its first pulse, soft start must keep its reference within 8
       codes and the output within 10 mV below the output at the start, every
       phase must fire once a 20 A load is applied, and both rails must then
       regulate within 4 mV (design review DR-12 and DR-13). The firing order
       and the strict edge-change check of rail 0 are off from the stop until
       the load is applied.

       From its first trailing edge in the stop until soft start reaches the
       boot target, the current of each phase k must stay above a bound B_k.
       The notes give none, so we derive it:

       - By the modulator note (Off states) a phase is lowest at its first
         crossing after the entry, at the forced-CCM trough that it carried
         into the stop. A phase whose forced-CCM pulse trails at the entry is
         watched through the rest of that low interval, down to the trough. A
         pulse in DE mode that starts at the trough rises by (Vin - Vout) t / L
         and its low interval of D_ratio cycles, about t at the reset
         ``de_ratio``, takes back Vout t / L, so it ends above its start. With
         ``min_on`` 4 and dead times of 32 fine steps D_ratio is at least 4
         cycles and D_min at most 3, so D_min never sets D. After that pulse
         the phase goes TRI and every later pulse of the stop and of soft start
         starts from zero and ends its low interval at or above zero.
       - The trough of phase k is I_k - dI_k / 2, with I_k its average before
         the stop and dI_k = (Vin - Vout) D_k P t_clk / L_k its ripple, where
         D_k = (Vout + I_k DCR_k) / Vin and Vout is the output at the entry.
       - The last forced on-time can differ from the phase's mean by the
         compensator's answer to one LSB of error dither. The l1 gain of the
         eight-phase set (PD section and one integral step) is 59,733 x 2^-24
         duty per mV, 1.87 kf, which is 7.1 ns at P = 640 and moves the trough
         by Vin x 7.1 ns / L_k, 0.90 A at 95 nH. We take 1 A.

       So B_k = min(I_k - dI_k / 2, 0) - 1 A. Over the ranges of the bench
       plant (L_k of 95 to 105 nH, Vin 12 V, Vout 0.8 V, P = 640) dI_k / 2 is
       7.86 to 7.11 A, and a phase that averages 0 A has B_k of -8.86 to
       -8.11 A.
       The count of phases enters only through the share of the load, which is
       zero here. The average of a single phase is not bounded by the notes
       with the balance off, so the test takes it from the plant. A phase left
       LOW through a skipped period would fall by Vout P t_clk / L, about 16 A
       per period, and break the bound.
   * - ``top_stop_fast``
     - both
     - Rail 0 with ``ss_slew`` 50 runs at no load in forced CCM, and the lowest
       current of each of its phases over the 10 us before the stop is taken as
       that phase's trough. The rail is then disabled. From the entry into stop
       until 1 us after off, every phase must leave LOW in the cycle after a
       skipped leading edge, no LOW interval at the pins may last more than
       P + 8 cycles, and at least one skipped leading edge must meet a LOW
       phase. By the modulator note (Off states) a phase reaches its lowest
       current in the stop near its own trough, so it must stay above that
       trough less 1 A. The output must stay above its value at the entry less
       a bound F formed from the troughs. A phase whose trough, taken 1 A
       deeper, is -I can still draw I^2 L / 2 (1 / Vout + 1 / (Vin + Vout))
       from the output on its way down to the trough and back to zero through
       the body diode, and I (2 t_on + 3 t_clk) in one DE pulse and its low
       interval at the reset ``de_ratio``, with t_on = 1.25 Vout P t_clk / Vin.
       F is the sum of these charges over C, plus the ESR times the sum of the
       I and 1 mV for the ripple at the entry. The edge checker and the pin,
       loop, transient and protection monitors stay on, with the firing order
       and the strict edge-change check of rail 0 off in the stop as in
       ``top_restart_charged``. Rail 1 must then regulate within 4 mV (design
       review DR-38).
   * - ``top_move_settle``
     - both
     - Rail 0 alone with a load line of 0.6 mOhm (``r_ll`` 154) at 10 A. Half a
       microsecond after the first regulate entry, inside the integrator hold, the
       load ramps to 110 A in 1 us, a load-line step of 60 mV by the droop rule
       of the reference note (the droop at 110 A is checked at the end of the
       window as in ``top_vid``). After a restart, a SET_TARGET_FAST of +200 mV
       is sent as ``pgood`` rises. Each move is repeated 40 us later, after the
       hold, as a control. For every move the engine must not fire (its monitor
       counts no event), and the output must stay within 6 mV of the DAC code
       (the band of the reference note, "Restart under load") from 10 us after
       the end of the ramp, over a 30 us window. The notes give no settle time.
       We take 10 us, about one and a half time constants of the integral path
       (ki against a PD gain of about 3 at low frequency and 12 V, some 7 us),
       and the control moves must meet it too (design review DR-19).
   * - ``top_restart_near_target``
     - both
     - The restart of ``top_restart_loaded`` on rail 0 with ``hiccup_time`` 4 at
       20, 8 and 4 A, with the measured output at the soft-start entry printed.
       At least one restart must find its output within 16 codes of the boot
       target, where no preload is made at soft-start entry. On the bench plant
       20 A discharges the output by about 16 mV in the off time, so only the
       lighter loads fall in that window. The sag bound S of the reference note
       is interpolated linearly between its loads (20, 14 and 12 mV here). The
       band of 6 mV from 20 to 30 us after regulate, power good, PROT_STAT and
       the log are checked as in ``top_restart_loaded`` (design review DR-20).
   * - ``top_start_above_boot``
     - both
     - Rail 0 with eight phases and no load is enabled into an output charged
       to 0.95 V, above its boot target of 0.8 V, once Vin is known and
       pre-bias tracking has settled. Diode emulation cannot take the output
       down, so soft start must end at the first falling update that the
       error pauses (``err`` <= -129), with the reference left where it is,
       near code 1643. This must come within the bound of the reference note
       (Reference and updates), the last 128 mV of a soft start plus two
       updates, which is 43.3 us at the reset ``ss_slew`` and ``ss_taper`` and
       24.1 us at the testbench ``ss_slew`` of 20 mV/us, and the test derives
       a tighter bound from its own start. ``ramp_busy`` must
       stay set until the regulate ramp reaches the target, and the rail must
       reach power good with PROT_STAT 0 within its derived bound. The
       reference, DAC code, ``ss_done``, ``ramp_busy``, ``settled`` and the
       rail state are compared with the reference model in every cycle, and
       the output must hold the sag and the 6 mV band of a restart (Restart
       under load).
   * - ``top_start_above_loaded``
     - both
     - As ``top_start_above_boot`` with 2 A of load from the enable and, in
       the default build, rail 1 with ``seq_after`` set, which must enter soft
       start 257 cycles after the first cycle of ``pgood[0]``.
   * - ``top_start_range_1ph``
     - both
     - The start of ``top_start_above_boot`` (rail 0 alone, no load, output
       charged to 0.95 V, boot target 0.8 V, the reference model compared in
       every cycle) on phase 0 alone, with the range set of the compensator
       note swapped in, SLEW 20 mV/us and SS_SLEW, SS_TAPER, MIN_ON,
       DEAD_RISE and OVP_LEVEL at reset. At -129 mV the PD term of this set
       outweighs the regulate preload, so no on-time reaches the minimum
       pulse and only the LOW rests under ``fall_hold`` can take the output
       down (Modulator and output stage, Off states). Soft start must end at
       a paused falling update within the bound that ``top_start_above_boot``
       derives. The first update in regulate must pause, ``fall_hold`` must
       rise in the cycle after it, and it may fall only after ``settled``.
       The first command of every phase at the pins after ``run`` rose must
       be LOW, at most one period and 4 cycles after ``fall_hold`` rose.
       ``settled`` must pulse, and STATUS.RAMP_BUSY must read 0 from it
       (within 4 cycles), within the plain regulate ramp from the reference
       at the entry plus 20 us, the margin of a paused falling ramp in the
       reference note (Reference and updates). It covers one phase, whose
       first skip under the flag comes within one period (2 us), after which
       the ramp needs the output some 22 mV lower, and one phase resting LOW
       at 0.9 V across 105 nH takes that from 5 mF in about 5 us. Power good
       must rise within that bound plus 10 us (the settle time of
       ``top_move_settle``) and the assertion delay, with the DAC code at the
       boot target and the output within the 50 mV band of it, and it must
       stay high to the end. From 19 us after power good (one and a half
       time constants of the integral corner, as in
       ``top_light_keep_event``) the output must stay within 6 mV of the DAC
       code for 10 us. No phase may sink 1 A in soft start, PROT_STAT must
       read 0 with no shutdown, and the edge checker and the pin, loop and
       protection monitors stay on. The log prints the soft-start end, the
       flag, ``settled`` and power good against their bounds, and the first
       command of each phase.
   * - ``top_start_range_2ph``
     - both
     - As ``top_start_range_1ph`` on phases 0 and 1.
   * - ``top_start_range_8ph``
     - both
     - As ``top_start_range_1ph`` on phases 0 to 7.
   * - ``top_start_range_light``
     - both
     - As ``top_start_range_2ph`` with a count of 2 and the light load of
       ``top_light_fall_idle`` (N_MIN 1, DWELL 1, DE_RATIO 112, entry 10 A,
       exit 25 A) committed before the enable. ``fall_hold`` keeps light load
       away until the ramp has ended and the error has settled (Phase
       manager, light load and current balance, Entry and exit), so every
       bound of ``top_start_range_1ph`` applies. In the default build the
       light table must then apply, after ``fall_hold`` has fallen and within
       150 us of ``settled`` (the time that ``top_light_entry_0a`` allows
       from regulate entry), and the edge checker follows its preload.
       Cycles of the 10 us window in light load are held to the 50 mV
       power-good band, because the notes give no band for diode emulation,
       and in the default build the window can fall wholly in light load. The
       reduced build has no light load and runs the case in forced CCM.
   * - ``top_restart_above``
     - both
     - Rail 0 alone at no load, with PROT_RESP set for hiccup with ``ovp_low``
       clear, 15 retries and ``hiccup_time`` 4, regulates at a TARGET of 0.95 V,
       above its boot target of 0.8 V. One error sample of -256 mV starts a
       hiccup, and the restart finds the output near 0.95 V, so soft start runs
       down to the boot target and V0 is the boot target. With the sample at the
       port in cycle n and d = n + 2, ``pgood`` must fall at n + 3, ``run`` must
       fall at d + 1 and rise at d + T + 3 with soft start (Protection, Retry
       into a fault), and every phase of the rail must stay TRI in between. From
       the first cycle of run until 40 us after regulate the output must stay
       above V0 less 10 mV, and from 20 to 30 us after regulate it must be
       within 6 mV of the DAC code (the reference note, "Restart under load"),
       with the DAC code at the boot target. Soft start must
       end within the bound of the reference note (Reference and updates), the
       last 128 mV of a soft start plus two updates, and within the tighter
       bound that ``top_start_above_boot`` derives from the output at the entry.
       Power good must follow within the bound derived there. PROT_STAT must
       show cause OVP, the OVP flag alone and a retry count of 1 in soft start
       and 0 after power good, the log must hold one OVP entry of rail 0 stamped
       with cycle d, and ``run`` must rise exactly once.
   * - ``top_restart_above_loaded``
     - both
     - As ``top_restart_above`` at 60 A, held through the off time and the
       restart, so S is 40 mV.
   * - ``top_restart_range_hiccup``
     - both
     - As ``top_restart_above`` at no load, on two phases with the range set
       of the compensator note, ``slew`` 10 and the reset ``ss_slew`` of
       5 mV/us. At 20 mV/us the soft start from 0 V would charge 5 mF with
       50 A in each phase, near the OCP level. The restart finds the output
       near 0.95 V. Soft start must end within the bounds of
       ``top_restart_above``, at an update whose sample register holds -129
       or below, with the reference above the boot target. ``fall_hold`` must
       rise 8 cycles after the regulate entry, at the first update in
       regulate. The range set asks for no pulse while the error is below
       -66 mV (a PD gain of 0.0012 duty per mV at DC against a preload below
       0.08), so the first command of every phase in regulate must be LOW
       (Modulator and output stage, Off states). ``settled`` must pulse once,
       with the reference at the boot target and ``ramp_busy`` set until then,
       within a bound R of the regulate entry. R is the sum of 8 cycles for
       the first update, one period and 2 cycles for every phase to meet a
       leading edge, the fall of the output with every phase LOW from its
       value at the entry to the boot target plus 128 mV, and the regulate
       ramp from the reference at the entry plus two updates. The fall is
       found by stepping the bench plant with the highest L and DCR of the
       rail on every phase. Power good must follow within R, 10 us of
       settling (as in ``top_start_above_boot``), the assertion delay and 10
       cycles, and the output must be within ``pgood_band`` of the boot target
       at its rise and for 20 us after it, with the DAC code at the boot
       target. PROT_STAT must show cause OVP with the OVP flag alone and a
       retry count of 1 in soft start and 0 after power good, the log one OVP
       entry stamped with cycle d, and after the fault clear PROT_STAT must
       read 0 and ``run`` must have risen once.
   * - ``top_restart_range_clear``
     - both
     - As ``top_restart_range_hiccup`` with ``latch_off`` set. The
       over-voltage sample latches the rail, so PROT_STAT must show cause OVP,
       LATCHED and the OVP flag with a retry count of 0, and every phase must
       stay TRI for 10 us. A fault clear then restarts the rail. Its strobe is
       high in the access cycle or the completion cycle c of the CMD write,
       so ``run`` must rise with soft start at c + 2 or c + 3. From then on
       PROT_STAT must read 0 and ``alert_oe`` must be low. The end of soft
       start, the ramp, power good and the log are checked as in
       ``top_restart_range_hiccup``.
   * - ``top_start_range_rail1``
     - default
     - Rail 0 starts from 0 V on eight phases with the eight-phase set. Rail 1
       on two phases with the range set, ``seq_after`` and ``seq_delay`` 1, is
       enabled first onto an output charged to 0.95 V, once Vin is known and
       tracking has settled. It must stay in wait until 257 cycles after the
       first cycle of ``pgood[0]`` and then enter soft start. Its soft start,
       ramp and power good are checked as in ``top_restart_range_hiccup``, and
       both rails must end with power good, PROT_STAT 0 and an empty log. The
       reduced build has no rail 1.
   * - ``top_start_into_short``
     - both
     - Rail 0 alone, with ``cbc_count`` 0 and latch-off, is enabled into a short
       of 20 uOhm that holds each of its eight phase currents at 85 A, above a
       stage limit of 75 A, so the stage flag is high at every leading edge and no
       pulse reaches the pins. The rail must go down with cause OCP or TOCP
       within 2 P + 64 cycles of ``run`` rising. The protection note gives no
       bound, so we derive it: every phase has a leading edge within the first
       period, a cut pulse must give its reading by the end of its period, and
       the reading path (request, conversion of up to 12 cycles, trim, rail sum
       and decision) takes under 32 cycles. Every phase must then stay TRI while
       the rail is latched (design review DR-22).
   * - ``top_atr_regulate_entry``
     - default
     - Rail 0 alone at 20 A with the engine armed from the end of soft start. The
       load steps to 270 A four updates before the reference reaches the boot
       target, so that the insertion begins within 26 cycles of regulate entry
       (checked). From the edge checker's reading after the last frozen frame,
       the on-times of the eight samples after the event are formed with the
       reference model, with the PD history of the event kept and the
       integrator either as saved at entry or at the start preload duty (the
       handback of the transient note). One of the two readings must match every
       edge register of the eight, within one fine step plus the integral steps
       of the samples so far, so a preload that lands after the event shows as a
       bump. The step must
       give exactly one insertion and no unload, and the rail must regulate
       within 8 mV 60 us later (design review DR-24).
   * - ``top_light_restart``
     - default
     - Rail 0 alone in automatic mode with the range set, ``n_min`` 1, light
       load on (``de_ratio`` matched, entry 3 A, exit 15 A), ``ss_slew`` 50 and
       latch-off, restarted twice at 6 A. A full-scale over-voltage sample stops
       the rail about 8 cycles after a wrap, and a fault clear 40 cycles after
       that wrap restarts it. Leaving regulate ends light load at once and the new
       table applies at the next wrap, so soft start must end inside that
       period. The first restart runs from forced CCM at one phase as a
       control. Before the second the rail enters light load at 2 A and stays
       in it at 6 A, inside the hysteresis. The first PHM_STAT read that begins
       in regulate must show the light flag of each case (checked), and where
       the reference ramps, it must reach the boot target in the cycle of the
       regulate entry. ``rail.start`` must pulse 19
       cycles after the regulate decision and ``hold`` must rise in the cycle
       after it. The decision is the last cycle of soft start in the control
       and the cycle after the apply in the second case (the reference note,
       "Start preload" and "Integrator hold after soft start"). The edge
       checker follows both restarts, with the preload of every apply in
       regulate (DUTY or KEEP as in "Compensator preload" of the phase
       manager note). The output must meet the bounds of "Restart under load": the
       sag bound interpolated at 6 A (13 mV) from run until 40 us after
       regulate, 6 mV of the DAC code from 20 to 30 us, and power good within
       20 us of regulate entry, held to the end. The note states them for
       eight phases, ``ss_slew`` 20, a 3.2 us hiccup and light load off. At
       20 mV/us the last 8 mV of soft start take 6.4 us, and a load step past
       the exit level sags the output by more than soft start can make up in
       one period, so the exit comes from the restart itself.

       After the restarts the drops take the rail back to one phase at 6 A.
       PHM_STAT must then show count 1 and the light flag clear, no table may
       apply after the one-phase table, and from 26 us after its apply the
       output must stay within 6 mV of the DAC code for 10 us. The window is
       in forced CCM, because 6 A lies between the entry and exit levels, so
       diode emulation plays no part in it, and the notes give no band for
       light load anyway. We derive the settle time for the 6 mV band:

       - One phase at 95 nH carries 15.7 A of ripple, 3.1 mV peak to peak
         across the ESR and 0.8 mV across C, so the output stays within
         2.0 mV of its mean. The integrator holds the mean of the rounded
         error samples at zero, within 0.5 mV. That leaves 3.5 mV for the
         transient.
       - Every drop applies with a KEEP preload (phase balance note,
         "Compensator preload"), which moves the PD part of the on-time into
         the integrator (compensator note, "Preload"). The PD section passes
         the output ripple at its high-frequency gain of 72 / Vin, so the
         integrator takes a step of up to 72 (e_r + 0.5 mV) in switch-node
         volts, where e_r is half the output ripple before the drop. On two
         phases e_r is 1.6 mV (14.6 A of summed ripple at 95 nH), which gives
         154 mV.
       - Only the integral mode removes that step. Its corner lies at
         12.7 kHz (compensator note, "Coefficients and the phase count"), and
         by the averaged loop of ``loop_margin.py --settle`` (range set, one
         phase, P = 640) a 1 V step of the switch node peaks at 0.0485 V after
         13.4 us and still leaves 0.023 V at 25 us. Taken with the same
         sign and adding the earlier drops, 10 us apart (dwell 4 plus the
         apply) on the loop of their own counts, the sum falls within 3.5 mV
         25.3 us after the last drop. The PD answer to a slow error moves into
         the integrator as well, but with the sign that reduces that error, so
         we leave it out.
       - Soft start lands on its target in these restarts instead of ending
         at a paused update, so the integrator hold after soft start ends at
         most 12.8 us after the exit request, long before the last drop, and no event or preload
         follows it.

       We therefore start the window 26 us after the apply. By the same
       figures a window that starts 21 us after it can reach about 9 mV above
       the DAC code. ``top_light_restart_seed2`` and
       ``top_light_restart_seed3`` run the test on two other draws of the bench
       plant (simulator seeds 2 and 3). The reduced build has no light load.
   * - ``top_light_keep_event``
     - default
     - Rail 0 alone in automatic mode with the range set, ``n_min`` 3 and the
       engine armed, at 20 A on three phases. The balance stays off, because
       the edge checker needs equal trims, so the phases that ran before the
       add keep their surplus and OCP is set to 100 A per phase as in the
       balance runs. The load steps to
       270 A 40 cycles before a wrap, so the insertion begins about 33 cycles
       before it, the phase manager asks for every member and the table applies
       at that wrap. Its KEEP request must fall inside the event (checked
       against the entry and exit of the transient monitor) and must be
       ignored (the compensator note, "Preload"), so the edge checker follows
       the handback with no preload and every edge register must match. A
       control repeats the step at full count. Each step must give exactly one
       insertion, no edge register may reach max on after the settle limit of
       4 x MAX_TIME cycles, and the output must stay within 6 mV of the DAC
       code from 27 us after the exit, checked over 60 us. The notes give no
       settle time. We take the settle limit of the transient note (8 us) and
       one and a half time constants of the integral corner (19 us), which the
       compensator note places at 0.63 times the resonance at eight phases
       (12.7 kHz). The reduced build has no engine.
   * - ``top_light_entry_0a``, ``top_light_entry_2a``,
       ``top_light_entry_10a``
     - default
     - Rail 0 alone starts from 0 V into 0, 2 or 10 A with eight phases in a
       fixed count (``auto_en`` 0), ``light_en`` set, ``de_ratio`` matched to
       the plant, the reset dwell and light levels and the engine not armed.
       At 10 A the reset entry level (10 A) would leave the entry to the
       current noise, so that case raises the levels to 12 and 24 A. The
       light table must be applied within 150 us of regulate entry, and from
       that apply for 200 us the rail must stay in light load (PHM_STAT, read
       every 200 cycles, since a new entry takes 16 periods), the engine
       monitor must count no event, ``pgood`` must stay high, and the output
       must stay within 50 mV of the DAC code (the reset power-good band of
       the protection note). Over the last 50 us it must be within 6 mV of
       the DAC code (the band of the reference note, "Restart under load").
       The notes give no settle time in diode emulation, where the plant gain
       falls with the load, so we take 150 us, which leaves room for one slow
       swing of the loop after the entry (design review DR-31). The reduced
       build has no light load.
   * - ``top_light_step_offer``
     - default
     - Rail 0 alone as in ``top_light_entry_2a`` (eight phases at 2 A,
       ``light_en`` set, ``auto_en`` 0, the reset light levels and dwell, P =
       640), with the engine armed at its reset levels and the reset
       protection levels. The load steps at once to 250 A 20, 100, 300 and
       500 cycles after the light table is offered (request high with the
       light flag and no ack), so that the event falls between the offer and
       the apply. The block is reset and programmed once. Each step then runs
       from a stopped rail, as a user restarts one: the rail is disabled, STATUS
       must show OFF within 200 us, and the plant is preset to 0 V at 2 A before
       the enable. The loop checks are off the rail from the disable to the
       enable. Each step is watched for 100 us.
       The notes give no bounds for this case, so we derive them:

       - ``pgood`` must stay high and the rail must not be shut down (no
         shutdown request, PROT_STAT cause 0). At the reset OCP_LEVEL of 60 A,
         250 A on eight phases (31.25 A each) leaves 28.75 A per phase, a
         factor of 1.92, and the rail is a factor of 3.2 below the reset
         TOCP_LEVEL of 800 A.
       - The output may leave the power-good band of 50 mV around the DAC
         code, but never for longer than the reset filter of 400 samples
         (10 us), which is how the protection note carries load steps.
       - From 30 to 50 us after the step the output must be within 6 mV of
         the DAC code. As in ``top_light_keep_event`` we take the settle limit
         of the transient note (8 us) and one and a half time constants of the
         integral corner (19 us), and add one period (2 us) for the full-count
         table that ends light load.
       - A step may give at most one insertion and no unload. With every
         phase forced on, the rail current of the bench plant rises at about
         900 A/us. It passes 250 A within 0.3 us and makes up the charge of
         the sag in about as long again, well inside MAX_TIME (2 us), so the
         event ends by the exit band. A sample at or below EXIT_BAND
         (10 mV) is inside both levels (40 mV), so the engine is re-armed,
         ``settle`` does not rise and the first frame resumes from the saved
         integrator and PD history without a bump (the transient note,
         "Compensator freeze and handback"). A second insertion needs the
         error to climb back past a level or a slope with the load held,
         which that handback excludes, so the note does not support a bound
         of two.

       The case is design review DR-32. The reduced build has no light load.
   * - ``top_light_step_after``
     - default
     - The same rail, restarts and bounds with a 250 A step 5 cycles, 1 us,
       10 us and 100 us after the light table applies, and a 60 A step 10 us
       after it (design review DR-33). A step that fires the engine while the
       light table is applied requests the forced-CCM duty of the DAC code 19
       cycles after the first cycle of the event (DR-40), so the exit from
       light load after it makes no request, and the compensator ignores the
       KEEP of that exit. For every step the ``rail.start`` strobes in
       regulate must match the requests that the edge checker derives from
       the rule, and the log prints the event and exit requests decided. The
       reduced build has no light load.
   * - ``top_light_step_ack``
     - default
     - The same rail, restarts and bounds with a 250 A step 3, 2 and 1 cycles
       before the ack a of the light table, which comes at the wrap after the
       offer. The entry is acked with ``active`` low, so the phase manager
       requests the minimum-pulse DUTY in q = a + 1. Before the offer the
       error samples are delayed one cycle at a time until a port sample falls
       in a - 1. A step that this sample sees fires the engine on it, so
       ``active`` rises in q and the compensator must ignore the DUTY (the
       compensator note, "Preload"). On the bench plant the 3- and 2-cycle
       steps are seen by it. The 1-cycle step is first seen by the sample in
       a + 7, whose frame is the first after the request and takes the DUTY
       with ``active`` still low, and the event starts in a + 9. The
       case must be made (checked): the ack at the predicted wrap, an
       insertion on the step, the request DUTY by the rule of the phase
       balance note ("Compensator preload"), taken from the requested light
       flag in q by hierarchical name, and ``active`` rising in q or later. At
       least one step must start its event in q. The steps make the open
       case of design review DR-32. The reduced build has no light load.
   * - ``top_light_target_wait``
     - default
     - The second restart of ``top_light_restart`` (light table applied when
       soft start ends at 0.8 V, 6 A), with the engine armed at its default
       levels and the dwell raised to 255 periods while each case is watched,
       so that no drop changes the count. A target of 1.0 V is written in the
       wait for the table without light load: by a TARGET write in the first
       cycle seen in regulate, and by a SET_TARGET frame placed to arrive 24
       cycles before the apply. The case must be made (checked): the light
       table at the entry, the apply at the next wrap after the entry, and the
       write (the first APB access cycle m, arriving at m + 1, or n + 5 and
       n + 6 for edge 23 at n) between the entry and the late request, the
       cycle after the apply. ``rail.start`` must pulse 19 cycles after the
       request and ``hold`` must stay low throughout, both read by hierarchical
       name. The edge checker follows the late preload from the DAC code of its
       cycle, and the preload of every other apply in regulate as in
       ``top_light_keep_exit``. The target register takes the write at the end of its arrival
       cycle and an update shows its move one cycle after it reads the
       register, so the reference must first move 2 to 9 cycles after the
       arrival, and then by exactly one step of 10 x 3277 per update until it
       lands on 1.0 V (800 updates). The engine monitor must count no event
       (ATR_STAT is read back against it), every error sample from the entry on
       must be within the power-good band of 50 mV, and ``pgood`` must be up
       within 20 us of the entry and stay up. From the restart note we take the
       sag bound at 6 A (13 mV) from run until 40 us after regulate, and 6 mV
       of the DAC code for 10 us from 20 us after the reference reaches its
       target. The note counts those 20 us from the regulate entry, where soft
       start has just landed the reference on the boot target, so we count them
       from the update that lands it on 1.0 V, about 20 us after the write. The
       notes give no bound for a ramp in regulate. The power-good band is the
       one the rail must keep for ``pgood``, and the unload level of 40 mV is
       the tighter bound above the reference, where the fault of the finding
       left the output about 45 mV high (design review DR-29). The reduced
       build has no light load.
   * - ``top_light_keep_exit``
     - default
     - Rail 0 alone as in ``top_light_target_wait``, with the dwell at 1, in
       light load at 2 A on one phase. A step to 200 A puts 40 mV across the
       0.2 mOhm ESR at the next sample, past the slope level of 20 mV, so the
       engine fires on the sample after the step and the phase manager asks for
       the full count without light load. That table applies at the first wrap
       at which it is ready, at least 27 cycles after the entry sample by the
       build, offer and ready rules of the reference and compensator notes, and
       entries closer than 32 cycles to the wrap are skipped. Error samples
       come every 8 cycles and the period of 640 is a multiple of 8, so the
       apply falls from the last cycle x - 1 of the event to the first frame
       after it exactly when the exit sample is the last sample before the
       wrap. A first step measures the event length, and then eight passes
       place the entry sample one sample early, on that point and one sample
       late, each from the length of the step before. Each pass delays the
       error samples of the rail by one cycle (one interval of 9 cycles, inside
       the stale window of 12), so the passes move the apply through the eight
       cycles of the window. The bench decides the fate of every KEEP request
       q, the cycle after an apply that changes the count or the light flag in
       regulate, by the compensator note ("Preload"), from the engine monitor's
       event (active from n + 2 to x - 1) and the accepted port samples:
       ignored in the event, ignored from x up to the cycle in which the first
       frame after the event starts (its port sample plus one), taken otherwise
       by the first frame that starts at or after q, or cleared if that frame
       is frozen. The edge checker is given that one frame only, so a KEEP
       frame where the handback belongs is a mismatch at the next on-time. A light-load entry acked
       outside an event is a DUTY request instead, of the minimum-pulse duty
       of the phase balance note ("Compensator preload"). The bench computes
       the duty from the formula of the note, the first frame that starts at
       or after q must take it, and the edge checker is given that frame only.
       When that frame is frozen, the event started in q or later and cleared
       the DUTY, so no frame takes it. These requests are counted apart from
       the KEEP requests, and both tests must see at least one taken. The KEEP
       request of the full-count table after an insertion is unchanged. Every
       step starts an event in light load, so the edge checker also follows
       the forced-CCM DUTY of the reference unit that comes 19 cycles after
       the first cycle of the event, which a frozen frame takes (DR-40). The
       exit after that request makes none, and a KEEP in a cycle in which the
       event-request flag of the model is set is ignored (the compensator
       note, "Preload"), so the bench gives that KEEP no frame. The KEEP of
       the full-count table comes in the cycle of the exit, where the flag is
       still set, so every such KEEP is ignored, and the bench still places
       and counts it by the window above. In a
       trial run outside the suite, with the bench told to expect the KEEP at
       that frame instead, the first such step gave a mismatch of 22 fine
       steps. At least one step must apply the table at the exit, and the log
       prints how many did and at which cycles of the window. Each step must
       give exactly one insertion and no unload while the load is held (2 us),
       its table must have the full count and no light flag, and the rail must
       return to light load within 300 us. After the steps the rail runs 60 us
       at 20 A and must then stay within 6 mV of the DAC code for 10 us, and
       ATR_STAT is read back against the monitor (design review DR-30). The
       reduced build has neither the engine nor light load, so the case cannot
       be made there.
   * - ``top_light_fall_idle``
     - default
     - Rail 0 alone on phases 0 and 1 at a fixed count of 2, with the set for
       one to eight phases, a period of 640, boot target 0.8 V and a slew of
       20 mV/us. Soft start runs at the reset SS_SLEW of 5 mV/us, because at
       20 mV/us the two phases carry 50 A each into the 5 mF of the plant and
       a first run tripped averaged OCP 7 us into soft start. Light load
       (DWELL 1, DE_RATIO 112, entry 10 A, exit 25 A), the engine off and
       UVP at 0.4 V are committed before the enable, and the rail runs with
       no load. Once it regulates with PHM_STAT.LIGHT set, the
       fast-VID alert is released, EVENT.SETTLED is cleared and 0.55 V is
       written to TARGET. Diode emulation cannot pull the unloaded output
       down, so the falling ramp must pause (the sample register at -129 mV or
       below, modelled from the port samples as in ``top_vid_down_light``) and
       the paused update must end light load. The table without light load
       must apply after the first paused update and before settled, and no
       table with light load may apply again before settled. PHM_STAT and
       STATUS are read in turn from the write on. No read that ends before the
       pause may show LIGHT at 0, and one must show it before settled.
       ``settled``, taken as the cycle before ``fvid_alert_oe`` rises, must
       come within 250 mV / 20 mV/us + 20 us = 32.5 us of the write with the
       DAC code at 1100 (the load line is off). RAMP_BUSY must read 1 after
       the write and 0 from settled on, both within 4 cycles of settled, and
       EVENT.SETTLED must be set. PROT_STAT must read 0 with no shutdown and
       no exit from regulate. If ``pgood`` falls, it must rise again within
       2 + 256 DELAY cycles of the in-band sample that starts the next
       qualification (Protection, Power good and alert), and it must be high
       at the end. From 20 us after settled the output must stay within the
       50 mV power-good band of the DAC code for 10 us, and the slew monitor
       must see no step above 20 x 3277. The log prints the write-to-settled
       time, the exit, the lowest and highest output and the offset 20 us
       after settled. The reduced build has no light load.
   * - ``top_light_fall_armed``
     - default
     - As ``top_light_fall_idle``, with the engine armed at the default
       levels of the engine tests except UNL_LEVEL at 200 mV, so that the
       paused error of about -129 mV fires no unload and light load ends by
       the pause alone. ATR_STAT is read back against the engine monitor at
       the end. The reduced build has neither the engine nor light load.
   * - ``top_light_fall_loaded``
     - default
     - As ``top_light_fall_idle`` with a constant load of 2 A on rail 0,
       placed once the rail regulates with ``pgood`` high and before light
       load is entered. 2 A is below the entry level of 10 A, so the rail
       enters light load at it, and far below the exit level of 25 A. In
       diode emulation only the load takes the output down, 2 A into 5 mF or
       0.4 mV/us against the 20 mV/us of the reference, so the output falls by
       under 3 mV before the error reaches -129 mV, and the ramp must pause
       as in ``top_light_fall_idle``. Every bound and check of that test
       applies unchanged, with the 32.5 us from the write to settled.
   * - ``top_light_fall_rail1``
     - default
     - The case of ``top_light_fall_idle`` on rail 1, on phases 8 and 9,
       with rail 0 set up in the same way on phases 0 and 1. Both rails are
       enabled together, both must show PHM_STAT.LIGHT at 0.8 V with no load,
       and then only rail 1 gets the TARGET write of 0.55 V. Rail 1 must meet
       every bound of ``top_light_fall_idle``. Rail 0 must apply no table
       without light load from the write to the end of the window, read
       PHM_STAT.LIGHT 1 and PROT_STAT 0 at the end and keep ``pgood[0]``
       high. EVENT.SETTLED of rail 0 must stay clear, which also shows that
       the fast-VID alert taken as settled came from rail 1. The reduced
       build has no rail 1.
   * - ``top_light_fall_small``
     - default
     - As ``top_light_fall_idle`` with a TARGET of 0.78 V, a fall that must
       not pause. Diode emulation cannot sink current and the plant has no
       load, so the output stays within a few millivolts of 0.8 V, and a
       pulse only raises it. The error after the write therefore ends near
       -20 mV and stays over 100 mV above the pause level of -129 mV. No
       update may be paused by the bench's model of the pause. No table without light load may apply from the write to
       the end of the window, 30 us after settled, and STATUS and PHM_STAT
       are read in turn until 20 us after settled, with no read of
       PHM_STAT.LIGHT at 0. Settled must come within 20 mV / 20 mV/us +
       20 us = 21 us of the write with the DAC code at 1560. RAMP_BUSY,
       PROT_STAT, ``pgood``, the slew steps and the 50 mV band of the output
       from 20 us after settled are checked as in ``top_light_fall_idle``.
       Nothing in light load takes the output down to the new target, so the
       band is the only bound on it.
   * - ``top_ccm_skip_low``
     - both
     - Rail 0 alone on its eight phases with no load, boot target 0.6 V, MIN_ON
       36 cycles, SLEW at the highest code of 50 mV/us, OVP at 1.2 V, UVP at
       0.4 V, and light load and the engine at their reset values (off), so
       the rail is in forced CCM from the end of soft start in both builds.
       The shortest pulse then puts 12 V on the switch node for 36 of 640
       cycles, 0.675 V on average, so at 1.0 V every period can fire and at
       0.6 V the rail must skip pulses to regulate. 30 us after power good
       1.0 V is written to TARGET, and 30 us after that ramp has settled 0.6 V
       is written. The fast-VID alert is released before each write. A pin
       monitor decodes every phase of the rail from ``pwm_cmd`` in every
       cycle from reset, with the rail state taken from the probes two cycles
       late (the requested state and the gate register). It holds the pins to
       these rules of Modulator and output stage (Off states, Output stage):

       - with ``run`` low every phase is TRI;
       - a phase is never LOW before its first HIGH since ``run`` rose,
         except after a skip in forced CCM with ``fall_hold`` high in the
         cycle X of the skip, and such a phase that is TRI must turn LOW in
         cycle X + 2, or in the first later cycle in which ``dead_fall`` has
         passed since its last turn-off, with the rest of the dead time as
         its fine code;
       - in forced CCM a phase rested LOW this way leaves LOW only for a
         leading edge, TRI for at most
         max(1, ceil((``dead_rise`` - 31) / 32)) cycles before HIGH;
       - in forced CCM (regulate, ``ss_done`` high and the light flag of the
         applied table clear) a phase that has fired is TRI only for a dead
         time, at most ceil(``dead_fall`` / 32) cycles after a HIGH run and
         max(1, ceil((``dead_rise`` - 31) / 32)) cycles before one, which is
         one cycle each at the bench dead times of 32;
       - a TRI rest carried over from diode emulation ends at the first
         crossing in forced CCM, at most P + 1 + 4 cycles after the first
         cycle of forced CCM at the pins;
       - in diode emulation a LOW rest ends within P + 4 cycles, at T + D or
         at the next skipped leading edge.

       The 4 cycles cover the alignment of probes and pins, since at these
       duties min off never holds a leading edge. For a phase that has not
       fired the monitor follows the period counter from ``wrap`` and the
       mask and offsets of each applied table. The pulse example puts the
       state HIGH in the cycle whose count is the offset, so X is the cycle
       before it, and a crossing in X that fires shows HIGH at the pins by
       X + 2 + max(1, ceil((``dead_rise`` - 31) / 32)). A skipped period is a
       slot of a fired phase, a whole number of periods after its last leading
       edge, with no HIGH at the pins 6 cycles after it. The regulate preload
       at 0.6 V is the duty 0.6 / 12 (32 cycles), below the shortest edge
       register of 37 cycles (MIN_ON and the dead time), so the first
       crossing of each phase in forced CCM after soft start is skipped
       unless the output is more than 4 mV below the reference, and every
       phase then still rests TRI from diode emulation. At least one
       such rest must turn LOW at a skip. After the falling write at least
       one skipped period in forced CCM must be seen and at least one rest of
       a fired phase checked. ``settled``, taken as the cycle before
       ``fvid_alert_oe`` rises, must come within 400 mV / 50 mV/us + 20 us =
       28 us of each write with the DAC code at the target. From 20 us after
       the settled of the fall the output must stay within the 50 mV
       power-good band of the DAC code for 10 us, and no reference step may
       exceed 50 x 3277. PROT_STAT must read 0 with no shutdown and no exit
       from regulate over both ramps, and ``pgood`` must be high at the end.
       The log prints the skipped periods, the rests and LOW cycles checked,
       the settle time and the lowest output.
   * - ``top_ccm_skip_prebias``
     - both
     - The start of ``top_start_above_boot`` (rail 0 alone, no load, output
       charged to 0.95 V, boot target 0.8 V, the reference model compared in
       every cycle) under the pin monitor of ``top_ccm_skip_low``. Soft start
       must end on a paused update, after which the PD answer keeps every
       on-time below the minimum for about 2.2 us (derived in
       ``top_start_above_boot``), longer than the period of 2 us. Every phase
       therefore meets a skipped crossing in forced CCM. ``fall_hold`` must
       rise at the first update in regulate, exactly 8 cycles after forced
       CCM begins at the modulator. A phase that has not fired must stay TRI
       at a skip before that and turn LOW at a skip after it, within the
       bound of ``top_ccm_skip_low``, and one that pulsed in soft start and
       rests TRI must turn LOW. Only a crossing in those 8 cycles meets a skip
       before ``fall_hold``, and with the offsets 80 cycles apart at most one
       of the eight phases can, so that case is checked where it happens and
       not required. At least one phase that has not fired must be rested
       LOW under ``fall_hold``, and at least one rest of a fired phase must
       be checked in forced CCM. Power good must rise within
       the bound that ``top_start_above_boot`` derives, and 20 us later
       PROT_STAT must read 0 with no shutdown and ``pgood`` high. The log
       prints the phases that fired in soft start, the rests turned LOW at a
       skip, the phases that stayed TRI through a skip before their first
       pulse, those rested LOW under ``fall_hold`` and the rests checked.
   * - ``top_prot_during``
     - both
     - Stage flags during load steps, a transient event, a phase add and a bank
       swap. The phase add runs with the set for one to eight phases, the
       balance gains and the ramp N_MIN of the phase balance note.
   * - ``top_prot_each_fault``
     - both
     - Averaged OCP on every active phase of each rail, total OCP and UVP on each
       rail, each alone on a rail in regulation. The pins are timed from the
       current-ADC response or the error sample, and the cause, phase and rail are
       read back from PROT_STAT and the log before a fault clear restarts the rail.
   * - ``top_prot_start_vin``
     - both
     - Rails enabled right after the phase assignment, with the first Vin poll
       about 50 us after reset. No gate leaves TRI and the rails stay in fault before the
       Vin result, then start through soft start with no flag or log entry. After a
       second reset a first result below ``uvlo_off`` keeps the rails down with the
       UVLO flag, cause and log entries that the reference model gives, and the
       rails start when Vin recovers.
   * - ``top_prot_start_tocp``
     - both
     - Total OCP at 150 A with hiccup, first from a load step to 200 A and then
       from a full-scale reading of one phase. Each overload is gone in the off
       time (load cut to 5 A, reading restored). The restart reaches power good
       without a second shutdown, and the rail shows one log entry and cause TOCP
       with a retry count of 0. In the second case the stale reading alone is
       above the level.
   * - ``top_host_i2c``
     - both
     - I2C reads and writes both ways, a wrong PEC, a wrong target address, refused
       writes and reads, and 46 ns pulses on both wires on an idle bus and inside
       every bit of a read and a write. APB accesses are placed from n+18 to n+21
       against the register access of an I2C write or read (n the last SCL rising
       edge of the PEC or address + R byte). Up to an APB write in n+19 the I2C
       value remains and from n+20 the APB value. An APB read in n+19 returns the
       old value and one in n+20 the new, and an I2C read returns an APB write made
       in n+19 but not one made in n+20. Two registers written in n+19 both land,
       and every APB access keeps its one wait state. Every change of ``sda_oe``
       must come 100 cycles after the SCL fall at the pin before it, with SCL low
       in between, and a read and a write run at the minimum SCL low time, and
       writes with shorter low phases keep ``sda_oe`` through the high phase.
       Everything is observed at the pins and through the registers.
   * - ``top_host_i2c_timeout``
     - both
     - With ``I2C_CFG.TIMEOUT`` at 2 (L = 512 cycles), the bus hung with SCL low
       in a read while the target sends a 0 and in a write while it sends an A
       (n the falling SCL edge at the pin). ``sda_oe`` must be asserted from
       n+100, stay asserted up to n+18+L and be released in n+19+L, ``I2C_STAT.TIMEOUTS`` and
       ``EVENT.I2C_TIMEOUT`` must not have moved in n+19+L and must have in
       n+20+L. The master then carries on without a start and gets no acknowledge
       and no data, the write is dropped without a PEC error, and a correct
       transfer follows. Also: SCL pulses that the filter removes inside the hang,
       two stretched bits in a row 4 cycles short of the timeout (no timeout), SCL
       low on an idle bus, one timeout in a low period of three lengths even
       after a shorter ``TIMEOUT`` is written, a hang in the A of the PEC byte
       (the write stays and the master sees N), ``TIMEOUT`` at 0, a ``TIMEOUT``
       written in a low period already longer (taken in w+1), the W1C clear,
       reset in a low period (the count restarts), and no alert. In the reduced build the I2C fields read 0 and ignore writes.
   * - ``top_host_fvid_filter``
     - both
     - Fast-VID frames at 25 MHz with 40% and 60% duty, and with data setup or
       hold of 6.25 ns. Frames with 6.25 ns pulses, the widest that the filter
       always removes, against the clock level in the middle of every 30 ns half
       period, and against the data level across every request edge, ending 1 ns
       before it or starting 1 ns after it, and clock and data pulses together.
       Frames clocked with 9.4 ns high or low pulses, the narrowest that always
       pass, at a 40 ns period. Frames at 25 MHz with 40% and 60% duty whose
       16 ns half holds a 6.25 ns pulse on the clock, on data or on both, starting
       0.1 or 0.35 ns after the edge that opens the half or ending 0.35 or 0.1 ns
       before the edge that closes it. At 0.35 ns exactly 9.4 ns of the level
       remain, the limit of the glitch rule, and the clock pulse sits at the same
       place in the 24 ns half as well. Every frame must be acknowledged, set the
       target, and read it back as ``DAC.VREF`` after the ramp, with no error
       counted.
   * - ``top_host_fvid``
     - both
     - Fast-VID targets at both slews, a reversal with the load line active,
       parity errors, rejects, a timeout, the alert set and released, SET_POWER,
       and a ``TARGET`` write in n+4, n+5 and n+6 against a SET_TARGET frame whose
       edge 23 is at the pin in n. The fast-VID target wins up to n+5 (the same
       cycle) and the register target in n+6.
   * - ``top_host_reset``
     - both
     - Reset in mid-transfer on APB, I2C and fast-VID, and a transfer on each port
       that starts in the first cycle after reset.
   * - ``top_host_tlm_cfg``
     - both
     - TLM_CFG written over APB while the rails regulate at 40 A: every shift
       lowered from 12 to 2 inside a running window of 2^12 readings, then raised
       to 10, then held at 15, the longest window, for 1.8 ms. A shift change
       takes effect when the running window ends, so every average is the block
       average of one window. Each VOUT, IOUT and POUT read, polled every 1 us
       (10 us at 15), must lie between the valley and the peak read after it,
       and the bound checker of every average asserts the same at the end of
       each window.
   * - ``top_host_serial_random``
     - default
     - Random traffic on the three host ports, with both rails regulating at
       40 A, from one seed (``+seed``, printed, 1 in the suite). APB writes with
       random strobes and reads, refused accesses, and reads of ID and BUILD.
       I2C writes with the right PEC, a wrong PEC or none, and reads with and
       without the PEC, any of which may hang with SCL low in a random bit for L
       plus 40 to 1000 cycles (``TIMEOUT`` 2 to 4), with or without SCL pulses
       that the filter removes. Every kind, a hang in a read, a hang in a write
       and a hang in the A of the PEC byte run at least once. Fast-VID frames of
       every command, NACK, REJECT and cut frames, at 40, 50 and 60% duty. The
       register pool (AFE_VT, BAL_TEMP and PHASE_BAL, with the balance off) has
       one owning port per register, so every read has one right value. A hung write is made only when its PEC byte had come in, and a
       write with a wrong PEC or none is not. We check the acknowledges, the read
       data (bits from the hung bit on read 1), ``sda_oe`` through each hang
       (as the hung bit demands from n+100 up to n+18+L, released from n+19+L and not pulled
       again in that transfer), I2C_STAT and both event bits after every
       transaction, a read of the register after every hang, ``TARGET`` and
       FVID_STAT after every frame, and ``DAC.VREF`` over fast-VID once a ramp
       ends. The reduced build has no I2C target.
   * - ``top_cover_drop_in_unload``
     - both
     - Rail 0 holds 150 A on eight phases with a drop level of 27.5 A and a dwell
       of two wraps, and the load is released to 5 A as soon as the first drop
       applies. The dwell then completes inside the unload event, and the next
       drop must apply at the wrap after the first wrap outside the event
       (without the engine, at the wrap after the dwell). No table may apply
       inside the event, and the rail must settle at its lowest count.
   * - ``top_cover_softstart_stop``
     - both
     - Each rail is disabled at half its boot target in soft start. It must enter
       stop, its reference must fall by the model's ``ss_slew`` step every eighth
       cycle until it reaches 0 or a falling update pauses, and the rail must be
       off with its phases tri-stated. A later enable must reach regulation.
   * - ``top_cover_stop_fault``
     - both
     - A full-scale sample early in an ordered stop of each rail, with OVP_LEVEL
       at 0.9 V, so that the lower bound of the output trips OVP. The rail must go
       to fault with cause OVP, pgood low, the alert set, its phases tri-stated
       and one log entry, and it must stay off after the hiccup until it is
       enabled again.
   * - ``top_cover_commit_setup``
     - both
     - Commit writes of rail 0 that complete 5 to 12 cycles before a wrap. Each
       must apply at that wrap when the distance is at least COMMIT_SETUP, and at
       the next wrap otherwise. The completion cycle is the cycle with PREADY
       high, sampled as the wrap is. Passes in both builds (it failed on the 7
       cycle case while it took the return of the bus model, one cycle later, as
       the completion).
   * - ``top_cover_accept_age``
     - both
     - The error converter of each rail is moved one cycle later right after
       a sample, eight times, so eight samples come 9 cycles after the last
       accepted one. The bench counts the gaps at the port, and every such
       sample must be accepted, so the drop and stale counts of the rail must
       not move. The edge checker follows the same samples bit for bit.
   * - ``top_cover_iadc_full``
     - both
     - The current ADC answers 2000 cycles after each request for 40 us, which
       is longer than 16 trigger intervals in either build. Counted at the
       ports, accepted requests without a result (a result frees its tag in
       the next cycle) plus the one presented must never exceed 16 and must
       reach 16. Triggers must be dropped meanwhile, with no tag mismatch, every pulse must end in one request or one counted drop,
       and the rails must regulate once the converter is fast again.

   * - ``top_pgood_delay``
     - both
     - With the reset DELAY of 4, ``pgood`` of each rail must rise exactly once,
       at n + 2 + 1024, where n is the first accepted sample inside the band
       with n + 1 at or after the end of soft start. The end of soft start is
       the cycle before the DAC code reaches the boot target, with no load line.
       A sample outside the band up to n + 1024 ends the qualification, and n
       is then the next sample inside the band.
   * - ``top_pgood_step``
     - both
     - The load profile of ``top_load_step`` (150 A and 200 A on rail 0, 100 A
       on rail 1, and the releases) with the reset FILTER of 400. Some samples
       of every rail must leave its band, no run may be longer than FILTER, and
       ``pgood`` must stay high throughout. The 100 A step of rail 1 stays
       inside 50 mV and the bench has no larger step for that rail, so rail 1
       runs with PGOOD_BAND at 30 mV, committed once ``pgood`` is high. Then,
       with FILTER 0, one sample 40 mV out must take ``pgood[1]`` low exactly at
       n + 2, which shows that the design uses the narrower band.
   * - ``top_pgood_filter``
     - both
     - With FILTER 8 and DELAY 1, the error converter of each rail is offset to
       read 20 mV past the band for 7, 8 and 9 consecutive samples, each bounded
       by samples inside the band. After 7 and 8 ``pgood`` must stay high.
       After 9 it must fall exactly at n + 2 of the ninth and rise exactly at
       n' + 2 + 256 for the first sample n' inside the band. Two more
       excursions of 9 are each followed by a single sample outside the band
       during the delay, at n' + 32 and at n' + 256 (in the cycle in which the
       timer reaches 0). ``pgood`` must not rise at n' + 2 + 256, and must rise
       exactly once, at n'' + 2 + 256 for the next sample n'' inside the band.
   * - ``top_pgood_fault``
     - both
     - Two lost samples of each rail: ``pgood`` must fall exactly 14 cycles
       after the last sample (stale rises after the 12-cycle window) and rise
       again 2 + 1024 cycles after the next sample. Then a full-scale sample:
       ``pgood`` must fall exactly at n + 3, inside the protection bound, and
       the rail must return to power good after the hiccup. The edge checker,
       the loop timing and the pulse-length checks of the rail are off from the
       over-voltage until 10 us after power good, as in the other hiccup tests.

The power-good tests gave the figures below in the runs that narrowed the band of
rail 1 in ``top_pgood_step``, and the cover-point tests in an earlier run:

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 50

   * - Test
     - Default
     - Reduced
     - Figure
   * - ``top_pgood_delay``
     - pass
     - pass
     - rises at exactly n + 2 + 1024 on every rail
   * - ``top_pgood_step``
     - pass
     - pass
     - rail 0: 489 samples outside 50 mV, longest run 211 against the filter of
       400, peak 71 mV (reduced build 463, 208 and 70 mV). Rail 1 with its
       30 mV band: 284 samples out, longest run 148, peak 37 mV. No fall, and
       with FILTER 0 one sample 40 mV out took ``pgood[1]`` low at n + 2. Before
       the band was narrowed rail 1 stayed inside 50 mV, which failed the
       test's own demand that every rail leaves its band
   * - ``top_pgood_filter``
     - pass
     - pass
     - held through 7 and 8 samples, fell at n + 2 of the ninth, rose again at
       n' + 2 + 256, and after a sample out in the delay only at n'' + 2 + 256.
       Against the previous rule both delay cases failed on rail 0, in the test
       and in the power-good check of the bench
   * - ``top_pgood_fault``
     - pass
     - pass
     - fell 14 cycles after the last sample before the loss and at n + 3 of the
       full-scale sample
   * - ``top_cover_accept_age``
     - pass
     - pass
     - ``c_accept_age_8`` hit 16 and 8 times
   * - ``top_cover_iadc_full``
     - pass
     - pass
     - 16 requests in use at the peak, ``c_iadc_sixteen_outstanding`` hit 3359
       and 2591 times

The serial-port tests gave, in the same runs:

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 50

   * - Test
     - Default
     - Reduced
     - Figure
   * - ``top_host_fvid_filter``
     - pass
     - pass
     - every frame acknowledged and read back, 70 frames and no error in the
       default build, with the 48 frames of the 16 ns halves
   * - ``top_host_serial_random``
     - pass
     - not run
     - seed 1 (the suite): 28 I2C transactions with 8 hangs (6 in writes, one
       of them made in the A of its PEC byte, 2 in reads), ``TIMEOUT`` 4, 3353
       APB transfers and 295 fast-VID frames. Seeds 2, 3 and 4 also passed, with
       8, 9 and 6 hangs and ``TIMEOUT`` 2, 4 and 2
   * - ``top_host_tlm_cfg``
     - fail
     - fail
     - the bound checker of the Pout average of rail 0 stops the run at the end
       of the first window of 2^12 products, 102.4 us after TLM_CFG went from 6
       to 12 (known failures)

Every top-level test runs the pin checker (dead time, command encoding, off states,
min on and min off at the stage, one current request per pulse, phase order and
spacing), the loop monitor (linear latency) and the slew monitor (reference step).
Where the I2C target is built, the I2C hold monitor checks every change of
``sda_oe`` at the pins: 300 to 450 ns after the last SCL fall (the data hold of
the I2C-bus and SMBus specifications and the data-valid time of Fast-mode Plus),
with SCL low since that fall, except a release by reset or by the bus timeout
in its cycle. A test with I2C traffic in which it checked no change fails.
The phase manager tests turn the order and spacing check off at each table apply
and on again two periods later, which is the settled rule of the phase manager
note. The balance runs time the loop on one phase per rail, because a new trim
can leave the edge of a phase unchanged while the others move.

The edge checker follows the start preload of every start that it watches.
When run rises in cycle s, it forms the duty with the model's Vout/Vin from
the measured output register of cycle s - 1 (sat(dac - 2 err), from the DAC
port and the last accepted sample) and from Vin as the front end shows it
four cycles after its result at the port. The first sample whose port cycle
is s + 17 or later runs a DUTY frame with that duty. The protection tests take
the checker off a rail before a fault, so only ``top_restart_loaded`` checks
a hiccup restart this way, by starting the checker again in the off time.
It follows a request on a sag in soft start and the regulate preload of the
target less the droop in the same way, with a frozen frame that takes a start
preload. A regulate entry with the applied light flag set makes no request.
A light-load exit in regulate requests the duty of the DAC code instead, in a
cycle c with regulate in c + 1, the applied flag clear in c and set in c - 1,
if it is the first such cycle after that entry, or if ``atr`` ``active`` of the
rail was high in a cycle with the flag set since the flag last rose and no
event request was made since then. The
checker keeps that event flag per rail from ``active`` and the applied flag of
every cycle. An exit on current or by the host after no event gets only the
KEEP of the phase manager. A cycle c in regulate, with regulate in c + 1,
the applied flag set, the event flag clear and ``active`` high, is the start
of an event in light load and requests the duty of the DAC code of cycle c
(design review DR-40). It sets the event-request flag of the rail, which the
checker keeps from the applied flag and its own decisions, which clears with
the applied flag, and which ``rail.event_preload`` must equal in every cycle
of every top-level test. An exit with that flag set makes no request after an
event, and the tests that follow KEEP requests take it from the checker,
because the compensator ignores a KEEP in a cycle with the flag set. Every
decision, a regulate entry with the applied flag set included, cancels a
request decided up to 18 cycles before it. In every cycle
in regulate the checker compares ``rail.start`` with the request due, and a
difference is a mismatch in every top-level test. It counts the event requests, the
exit requests after an event and the strobes in regulate, so that a test can
check the requests that its case must make. The first frame after a DUTY request of the
phase manager takes it only if that frame runs. A frozen one means that an event
started in the request cycle or later, which clears the request. It holds the integrator of a sample whose frame starts with
``rail.hold`` high, and the reference checker asserts that signal in every
cycle against its own copy of the rule.

Plant draws
~~~~~~~~~~~

The top-level bench draws the spread of its plant for each phase when it sets
the plant up:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Value
     - Range
     - Step
   * - inductance
     - 95 to 105 nH
     - 0.1 nH
   * - DCR
     - 0.19 to 0.21 mOhm
     - 0.2 uOhm
   * - stage delay
     - 0 to 8 fine steps
     - 1
   * - current-sense gain error
     - -3% to +3%
     - 0.01%
   * - current-sense offset error
     - -4 to +4 ADC codes
     - 0.1

The plusarg ``+plant=N`` chooses the draw. Draw 0, the default, takes the
values from the random state of the test's own process, so they change with
``+seed`` in the random tests and with the simulator seed, which the run script
fixes. Every registration without ``+plant`` runs on draw 0. A draw N of 1 or
more takes each value from a hash of N and the index of the value alone, so it
is the same plant in every test and build and for every seed. The process
draws are made for every N, so the traffic that a test draws after the plant
does not change with the draw. Every top-level test that sets the plant up
prints its draw as one line, ``plant draw N, checksum C:`` followed by the
values of phases 0 to 15.

Thirteen tests run again on draws 1 and 2, registered as NAME_plant1 and
NAME_plant2 in the builds of the test: ``top_random_1`` to ``top_random_3``,
``top_prot_random``, ``top_prot_short``, ``top_restart_charged``,
``top_restart_above``, ``top_restart_above_loaded`` and
``top_start_above_boot`` in both builds, and ``top_light_step_after``,
``top_light_restart``, ``top_light_fall_idle`` and ``top_light_fall_armed``
in the default build, with the bounds of draw 0. The tests that pause a
falling ramp in regulate or skip pulses in forced CCM run on draws 1 and 2 as
well: ``top_vid_down_light``, ``top_atr_unload_tri``, ``top_atr_unload_low``,
``top_restart_near_target``, ``top_restart_loaded`` and
``top_phm_drop_unload`` in both builds, and ``top_light_keep_exit``,
``top_light_keep_event`` and ``top_light_target_wait`` in the default build.
A draw test that fails stays registered and is listed in
``dv/known_failures.txt``. The random tests draw the same traffic on every
draw (same event counts and fault fingerprints as on draw 0). On this landing
the draws gave:

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 10 46

   * - Test
     - Draw
     - Default
     - Reduced
     - Figure
   * - ``top_random_1`` to ``top_random_3``
     - 0, 1, 2
     - pass
     - pass
     - settled within 5 mV on every draw
   * - ``top_prot_random``
     - 0, 1, 2
     - pass
     - pass
     - both rails back in regulation
   * - ``top_prot_short``
     - 0
     - pass
     - pass
     - default: 3 shutdowns on rail 0 (UVP, OCP into the short, OCP on the
       current it left) and 3 on rail 1 with the latch. Reduced: 2 and 3
   * - ``top_prot_short``
     - 1
     - pass
     - pass
     - 2 shutdowns with the short cleared, 3 with the latch, in both builds
   * - ``top_prot_short``
     - 2
     - pass
     - pass
     - default: 3 and 3, as on draw 0. Reduced: 2 and 3
   * - ``top_restart_charged``
     - 0
     - pass
     - pass
     - lowest phase current -3.99 A (reduced -0.04 A), bound -5 A
   * - ``top_restart_charged``
     - 1
     - fail
     - pass
     - lowest phase current -6.11 A (reduced -1.67 A), bound -5 A
   * - ``top_restart_charged``
     - 2
     - fail
     - pass
     - lowest phase current -6.60 A (reduced -1.87 A), bound -5 A
   * - ``top_restart_above``
     - 0, 1, 2
     - pass
     - pass
     - from 20 to 30 us after regulate within 4.09, 3.84 and 3.19 mV of the
       DAC code (band 6 mV), lowest 0.7926 to 0.7932 V (bound 0.790 V)
   * - ``top_restart_above_loaded``
     - 0, 1, 2
     - pass
     - pass
     - at 60 A within 2.10 to 2.65 mV of the DAC code, lowest 0.7887 to
       0.7902 V (bound 0.760 V), soft start at its derived bound to within
       one cycle
   * - ``top_start_above_boot``
     - 0, 1, 2
     - pass
     - pass
     - soft start 3,996 cycles (bound 4,008), power good 8.34 to 8.39 us
       after regulate (bound 18.4 us)
   * - ``top_light_step_after``
     - 0, 1, 2
     - pass
     - not run
     - one insertion per step, 30 to 50 us after each step within -5.00 to
       4.49 mV of the DAC code
   * - ``top_light_restart``
     - 0
     - pass
     - not run
     - final window 0.8000 to 0.8031 V at a DAC code of 0.8000 V, band 6 mV
   * - ``top_light_restart``
     - 1
     - fail
     - not run
     - final window 0.8021 to 0.8068 V, 6.8 mV above the DAC code
   * - ``top_light_restart``
     - 2
     - pass
     - not run
     - final window 0.8001 to 0.8040 V
   * - ``top_light_fall_idle``
     - 0, 1, 2
     - pass
     - not run
     - settled 17.84, 17.81 and 17.78 us after the write (bound 32.5 us),
       lowest 0.5337 to 0.5355 V, from 20 to 30 us after settled within
       -7.31 to -1.52 mV of the DAC code (band 50 mV)
   * - ``top_light_fall_armed``
     - 0, 1, 2
     - pass
     - not run
     - the figures of ``top_light_fall_idle`` on each draw, with no engine
       event

Dead-time commits
~~~~~~~~~~~~~~~~~

In ``top_dead_commit`` a commit completed in cycle c takes the first wrap w of
the rail with w >= c + 8, and the new dead times are in force from cycle w + 1.
The gate decides a turn-on one cycle before the pins show it, so a turn-on shown
in cycle Y is judged against the dead time in force in cycle Y - 1. Wraps are
taken from the leading edge of the rail's first phase at the pins.

- Every turn-on follows the last turn-off at the pins by at least the dead time
  of its side in force in Y - 1.
- A high-side turn-on after a leading edge (LOW to TRI with fine code 0) and a
  low-side turn-on after a trailing edge (HIGH to TRI) are timed exactly. From
  the cycle X0 that shows the turn-off, need(X) is the dead time in force in X
  less the fine steps from the turn-off to the end of X, and the first X with
  need(X) < 32 turns the phase on at (X + 1) * 32 + max(need(X), 0). With one
  setting this is the turn-off plus the dead time. Turn-ons inside a transient
  event are left out.
- COMMIT_PENDING reads 1 before w and 0 after it, and the wrap seen at the pins
  stays on the predicted grid.

The order and spacing check pauses for one period after w, because a new
``dead_rise`` moves every high-side turn-on of the rail.

A step of d fine steps in ``dead_rise`` moves the mean switch-node voltage by
up to Vin d / (32 P). It moves it by that much when the phase current is
positive at the leading edge, because the low-side diode then holds the node low
through the dead time. When the current is negative there, the high-side diode
takes the node to Vin and the step has almost no effect. We keep a step of
``dead_rise`` to P / 5 fine steps (32 at 160 cycles, 128 at 643), which is about
75 mV at 12 V, so that the loop can hold the error samples inside the 50 mV
power-good band. ``dead_fall`` steps go up to 223. They do not move the mean
voltage while the current is positive at the trailing edge. Every error sample
must stay inside the band, except in the 20 us after the load step.

Each group of commits ends with a 10 us window in which the output must lie
within 5 mV of the DAC code. The window opens 60 us after the last commit of the
group, because the loop answers a dead-time step slowly. The output capacitor
and the default coefficients put the response near the LC resonance, so the
output error after a step of the switch-node voltage peaks at 0.17 of the step
about 9 us later and rings at about 25 kHz. From 60 us after the step its total
variation is at most 0.0045 of the step, at P = 160 and at 643 with eight phases
(``python3 dv/model/loop_margin.py 20 32000 -31899 63992 0 --counts 8
--periods 160 643 --settle 60``, the averaged loop of the compensator note
stepped every clock). ``dead_rise`` stays between 32 and 255, so the mean
switch-node voltage moves within a range of 223 Vin / (32 P), which is 0.52 V
at P = 160. Whatever the order and size of the steps, the output 60 us after
the last one is therefore within 0.52 * 0.0045 = 2.4 mV of its settled value,
which leaves 2.6 mV of the window for the ripple. A window that opens sooner sees
the response itself. In the first runs the window opened 3 us after the last
commit. On rail 0 of the reduced build, after steps of -22, +1 and -25 fine
steps within 7 us, it saw the first peak of the ring (0.8206 V). The averaged
loop, driven by the same commits, gives 0.8205 V there and the following trough
within 0.1 mV.

Transient engine, phase manager and balance
-------------------------------------------

We predict every transient event from the samples at the error port with the
engine model of the reference model package, which follows the detection,
exit, lockout and arming rules of Transient engine. The model is armed when
the reference of the rail reaches its boot target in soft start, which is the
cycle in which ``ss_done`` rises. The pass criteria are:

- For each predicted insertion, every enabled phase of the rail shows HIGH at
  the pins no later than the cycle that Transient engine gives for its state
  in the cycle of its leading edge (n+4 from TRI, later only for min off and
  the dead time). For each unload, no enabled phase is HIGH from n+4 on. The
  worst latency less the allowed extension is printed as
  ``MEASURE transient_latency <cycles> cycles bound 4``.
- ATR_STAT at the end of each test equals the model's counts of insertions
  and unloads. In the build without the engine the ATR registers read 0 and
  no cycle shows every phase of a rail HIGH together, which only a forced
  turn-on can give with eight interleaved phases below 7/8 duty.
- The edge checker runs a frozen frame for each sample that the model places
  inside an event and expects the edge registers to hold, and it holds the
  integrator of each sample that the model places in the settle interval after
  an event. The first on-times after every exit are therefore checked bit for
  bit against the handback.
- The edge checker applies the acceptance rule of the front end. A port
  sample within 7 cycles of the last accepted one is dropped and moves no
  model state. The bank-swap test makes such samples when it moves the
  converter grid onto the wrap.
- From 60 us after the last stimulus (a load step or an injected sample) the
  output stays within 8 mV of the DAC voltage over a 10 us window.

Events are placed on a chosen port cycle by moving one sample with the
converter offset of the error-ADC model, which is how the bank-swap,
lost-sample, soft-start and short-force tests time their entries.

The pin checker learns the firing set and the period of a rail from the rounds
it sees at the pins when a test lets the count change. A round starts at each
return to a lower phase index, and it must start at the lowest member of the
rail. A round may start higher only when the pulses of the members below were
skipped (an on-time below min_edge, in any mode) or held off by protection.
Those members must have fired in the round before, unless that round was the
first one seen, and every member of that round from the start phase up must
fire before the next round begins, so a reordered or lost phase still fails. A
test that runs light load may turn the start check off, because a phase can
skip many periods in a row there. Spacing is checked once two whole rounds
agree on the set and the length, which is the "Settled spacing" rule of the
phase manager note. The order check pauses for one period after each predicted
event, because forced pulses are not in order.

The phase-count checks compare PHM_STAT.COUNT with the counts at which the
model of the add and drop rule neither adds nor drops for the plant load,
with 3% margin for the current trim, and with the set seen at the pins, which
must be the lowest members. ADD_EVENTS and DROP_EVENTS must account for every
count change.

An add applies two to three periods after the rail current crosses its
level, because the rail sum is up to one period old, the decision waits for
the next wrap, and the table applies at the wrap after it. At P = 640 this is
4 to 6 us. Three effects limit the ramps that the phase manager can follow:

- While an add is pending, the phases that run carry the whole rise of the
  load, and the loop drives them above the load while it recovers the sag.
  From one phase with the range set, the add to two applied at 130 us in
  ``top_phm_two_rails`` (3.8 A/us) with phase 0 at 44 A, and phase 0 rose for
  another period while the new phase picked up. In ``top_phm_range16`` with
  N_MIN 1 (8.6 A/us) phase 0 was at 65 A before any add applied.
- An added phase starts from zero current, and with equal on-times the phases
  take equal shares of the rest of the ramp. The DCR alone moves the surplus
  over L/DCR = 500 us. The balance at its reset gains (GAIN_SHIFT 4,
  TRIM_LIMIT 64) moves about 0.75 A per period between phases, which is
  enough only for the 150 us ramps of ``top_phm_slow_ramp_balanced``.
- In ``top_phm_fast_ramp`` the load rises at 73 A/us (10 A to 230 A in 3 us).
  One phase passes 60 A 0.7 us after the start, before the first wrap (up to
  2 us away) and well before the fastest add applies. The same holds for the
  5 us ramps of ``top_phm_add_drop`` (79 A/us) and the one-cycle step of
  ``top_phm_drop_unload``.

The ramp tests therefore program the rail as a user who runs it from N_MIN to
its full count would:

- the range set for one to eight phases, which keeps 49 degrees of margin at
  one phase, 57 at eight and 54 at 16 on the bench plant,
- the current balance by the rule under "Gains for automatic mode" in the
  phase balance note, which gives GAIN_SHIFT 5 and TRIM_LIMIT 960 for the
  bench plant at P = 640 and the 30 A add level,
- the transient engine armed at its default levels in the default build,
- N_MIN from the ramp rate for the full-range ramps, and in the reduced build
  also from the fastest step.

For a ramp, the rise during the 6 us of an add must fit in the 18 A per phase
between the 30 A add level and 48 A, so N_MIN is the rate times 6 us over
18 A, rounded up. This gives 3 for ``top_phm_range16`` and 3 and 2 for the
two rails of ``top_phm_range8x2``, in both builds. The engine does not replace
this rule, because it fires on the output error, and a ramp of a few A/us
raises the error slowly. With N_MIN 1 the insertion in ``top_phm_range16``
came with the output 37 mV low and phase 0 above 60 A, and in
``top_phm_range8x2`` the engine had not fired when averaged OCP tripped.
``top_phm_two_rails`` keeps N_MIN 1, although its 3.8 A/us ramp is above the
3 A/us that this rule allows one phase. It passes with little margin: at the
132 us wrap phase 0 starts its pulse at 51.6 A, which with the ripple puts its
average within a few amperes of the 60 A level.

N_MIN for a ramp of a few microseconds in the reduced build is the load
divided by 48 A, rounded up. This keeps one fifth of the 60 A OCP level for
the recovery overshoot and the balance spread. It gives 5 for the 3 us ramp
of ``top_phm_fast_ramp`` and 9 for the 5 us ramps of ``top_phm_add_drop``,
which raises N_MIN only before them because its slow ramps rise at 2 A/us or
less. The default build keeps N_MIN at 1 for these and relies on the engine.

A one-cycle step follows the step rule under "Add and drop" in the phase
balance note, which ``top_phm_step_share`` measured in the reduced build. The
first phases to fire pass their share by up to 0.16 of the step, so the
220 A step of ``top_phm_drop_unload`` has no count up to eight that meets
the rule, and that test runs all eight phases in the reduced build. At eight phases the highest sampled phase current was 57.6 A.

The checks of these tests are unchanged with three exceptions that follow the
add rule of the phase manager note. A range a ramp must cover starts at
N_MIN. An add table may take several phases, so the event counts must show
one phase per drop and at least one per add. After a step faster than any
add, the count may settle anywhere from the lowest count the add rule gives
to the highest the drop rule keeps, because an insertion takes the rail to
N_FULL and the rail sum of the recovery runs above the load.

The balance tests measure the average current of each phase over two periods
that end 400 us after reset, with the plant DCR spread from -10% to +10% and
the inductance from -5% to +5% over the 12 active phases. Phase 12 is an
enabled member outside the mask, so its edge register is the bare on-time,
and the other edge registers less it are the trims. Each trim must stay within
TRIM_LIMIT and their sum within 2 N + 2 fine steps. The balance errors formed
by the model from the measured currents must sum to zero. The worst
deviation from the weighted share is printed as
``MEASURE balance_spread <percent> % bound 4``.

Two checks are off where the design legitimately hides their timing. The
edge checker does not follow a rail whose count changes automatically,
because the KEEP preload falls on a frame that the table handshake decides,
and the balance tests switch it off because of the trims. The linear-loop
latency is not timed in those tests, because a trim round can move some
edges of a rail without the others. ``top_phm_freq_add`` keeps the edge
checker on, with the one preload of its commit placed by search.

The default coefficient set of the top testbench is tuned for eight phases.
On the default plant it is unstable at one and two phases, has 12 degrees of
margin at three and 32 at four (the compensator note, "Coefficients and the
phase count"). A test that runs a rail below five phases therefore programs
the range set, which the testbench computes from the plant's inductance,
capacitance and Vin for one phase up to the rail's members. A test with
light load also programs DE_RATIO matched to the plant, 8 (Vin - Vout) / Vout
rounded down, because the current scaling of the front end takes the fall
of the inductor current from it. ``top_phm_light`` and
``top_phm_light_load`` do both, and ``top_phm_add_period`` and
``top_phm_freq_add`` program the range set, each with its reason in the test,
and so do the ramp tests above.

The rows below are from ``make test`` on this landing, seed 1. Every add in
``top_phm_add_jump`` and ``top_phm_slow_ramp_balanced`` matches the model,
each load step and release of ``top_atr_steps`` and ``top_atr_both_rails``
gives exactly one event, and the firing-order check flags no round in the
passing runs, or in the failing runs up to their first error. Failing tests
are in the known-failure list with their reasons.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Test
     - Default
     - Reduced
     - Figure
   * - ``top_atr_steps``, ``top_atr_both_rails``, ``top_atr_unload_tri``
     - pass
     - pass
     - latency 4 cycles
   * - ``top_atr_unload_low``, ``top_atr_lost_sample``, ``top_atr_soft_start``
     - pass
     - pass
     - latency 4 cycles
   * - ``top_atr_bank_swap``
     - pass
     - pass
     - latency 4 cycles
   * - ``top_atr_short_force``
     - pass
     - pass
     - latency 4 cycles
   * - ``top_phm_range16``
     - pass
     - pass
     - N_MIN 3, balance GAIN_SHIFT 5 and TRIM_LIMIT 960
   * - ``top_phm_range8x2``
     - pass
     - pass
     - N_MIN 3 and 2
   * - ``top_phm_add_drop``
     - pass
     - pass
     - N_MIN 9 for the 5 us ramps in the reduced build
   * - ``top_phm_two_rails``
     - pass
     - pass (returns at once)
     - from one phase at 3.8 A/us
   * - ``top_phm_drop_unload``
     - pass
     - pass
     - eight phases without adds or drops in the reduced build
   * - ``top_phm_add_jump``
     - pass
     - pass
     - three phases in one table
   * - ``top_phm_slow_ramp_balanced``
     - pass
     - pass
     - 12 adds checked
   * - ``top_phm_slow_ramp``, ``top_phm_fast_ramp``
     - pass
     - pass
     - N_MIN 5 for the fast ramp in the reduced build
   * - ``top_phm_freq_add``, ``top_phm_add_period``, ``top_phm_light``,
       ``top_phm_light_load``
     - pass
     - pass
     - latency 4 cycles
   * - ``top_bal_target``
     - pass
     - pass
     - balance_spread 0.90 %
   * - ``top_bal_derate``
     - pass
     - pass
     - balance_spread 0.90 %
   * - ``top_bal_weight``
     - pass
     - pass
     - balance_spread 1.17 %

It also runs the protection monitor and a power-good and alert check:

- Every stage flag must put its phase in TRI by n+3 and keep it there while the
  flag is high. Every over-voltage sample (Vout = DAC - 2 err above the level, or
  -256 mV outside a stop) must put every phase of the rail in its safe state by
  n+3 and keep it there for 8 more cycles. The worst case is printed as
  ``protection_latency``.
- Power good follows the filter and delay of Protection (Power good and
  alert), counted from the samples that the front end accepts. A sample that
  makes the run of samples outside the band longer than FILTER must leave
  ``pgood`` low two cycles later, and ``pgood`` may rise at t only if the
  sample of cycle t - 2 - 256 DELAY and every sample after it up to t - 2 were
  inside the band, because the filter does not act while ``pgood`` is low.
  The bench takes DELAY and FILTER as the test programmed them, and the reset
  values (4 and 400) otherwise. ``alert_oe`` must stay low in a test that
  injects no fault.

Telemetry tolerances
--------------------

The telemetry tests compare each register with the plant. Every bound is the
plant figure plus the error terms of the path from the plant to the register.
The bench forms the terms in each run from the rules of the sense and telemetry
notes and from the settings of the plant and the converters, and no term is
taken from a result. Bounds are not symmetric, because several terms have one
sign.

A phase reading differs from the period average of the phase current by:

- Converter and trim. The current ADC model gives code = round(s I + o), with
  s = 4 (1 + g) codes per ampere and o = 128 + o_e codes, g within 3% and o_e
  within 4 codes, drawn per phase. The bench programs the offset trim
  128 + round(o_e) and the gain trim round(2048 / (1 + g)). The reading
  floor((code - offset) gain / 1024) in 0.125 A then carries a known residue of
  the offset and gain trims, up to half a code (0.5 gain / 8192, about 0.125 A)
  either way from the rounding of the converter, and up to 0.125 A low from the
  floor.
- Sample position. With the request port free the conversion starts within 16
  fine steps of the centre of the high interval at the stage (Interface,
  Current-ADC port). The plant delays both edges of a phase by its stage delay d
  (0 to 8 fine steps), so the sample lies from 16 + d fine steps before to
  16 - d after the centre of the plant's pulse. In the default build a trigger
  of each rail can fall in one cycle, and one of the two requests then waits a
  cycle and converts 32 fine steps later. Triggers of one rail are a period over
  the phase count apart, so no request waits longer. At the centre of a linear
  rise the current equals its period average, so the error is the offset times
  the on-time slope (Vin - Vout - I R) / L, about 0.012 A per fine step on the
  bench plant (0.19 A for 16 fine steps).
- Negative valley. The high interval at the stage begins ``dead_rise`` after the
  low side turns off at the leading edge. A phase current that is negative
  there flows through the high-side diode, so the switch node is at Vin and the
  current rises from the low-side turn-off. The rise is then ``dead_rise``
  longer than the high interval, and the sample lies ``dead_rise`` / 2 after
  its centre. The reading is high by up to the slope times ``dead_rise`` / 2
  (0.73 A per phase at 134 fine steps). A current that reaches zero inside the
  dead time, or a zero current held there, gives less. The bench adds this term
  to the high bound of every phase whose plant current fell to zero or below in
  the plant window, with the largest ``dead_rise`` in force in that window.

We neglect the bend of the current by the DCR (L/R is 500 us against a 2 us
period). The bench relies on the plant stepping before the ADC model converts
at an edge, which is the order the simulator gives today, so the conversion
sees the current at the edge that accepts the request.

An Iout reading is the sum of these over the phases of the rail. A Vout
reading is within 0.5 mV of the output at its sample, because the error
converter rounds to 1 mV. The plant and the converter step on the same edge, so
the bench takes both of the two cycles the converter may have seen.

For an average the register rounds toward minus infinity, one LSB at most
(0.5 mV, 0.125 A, and 1 mW for the average plus 1 mW for the shift of the
product in Pout). The register window of 2^n readings is not the 20 us of the
plant figure, so the bounds add the largest difference between the plant
figure and a plant average over one register window that can hold the
readings:

- for Iout, the period average of the rail current, over windows ending up to
  two register windows and two periods before the read, because a reading
  holds samples up to a period old;
- for Vout, the mean of the sampled outputs over 2^n samples, over windows
  ending up to one register window before the read, which also takes in the
  ripple at the sample instants.

Pout is a Vout reading times an Iout reading, so its bounds are the products of
their bounds over the Pout window. The energy lies between the run time times
the lowest and the highest product of the run, with the Vout readings within
0.5 mV of the lowest and highest sampled output and the Iout readings at the
lowest and highest period average of the rail current plus their errors, less
one register LSB and one product either way.

The Vout valley lies within 0.5 mV of the lowest sampled output since the
clear. The Iout peak lies below the sum over the phases of the highest phase
current since the clear, converted with its trim and half a code. It also lies
above the largest sum, over the readings made from three periods after the
transient event, of each phase's lowest period average in the four periods
around the reading, less the reading errors. Samples of forced pulses are not
centred, so only readings after the event count for this bound.

The runs below were made with the counters on, seed 1, after merging the
current-trigger and power-good changes of the design. The per-phase figures come
from the current results at the port, trimmed by the bench, against each
phase's plant average over the same 20 us.

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 50

   * - Test
     - Default
     - Reduced
     - Figure
   * - ``top_tlm_average``
     - pass
     - pass
     - Vout within 0.47 mV (bounds 0.66 to 1.45 mV), Iout from 3.32 A low to
       0.00 A (bounds 3.8 to 5.6 A)
   * - ``top_tlm_peak``
     - pass
     - pass
     - valley within 0.5 mV of the lowest sampled output, Iout peak 173 to
       175 A within bounds of about 156 to 236 A
   * - ``top_tlm_energy``
     - pass
     - pass
     - 0.9% low (default) and 3.0% low (reduced), bounds 8.3 to 9.2%

The residual bias that the tests measure is low. On eight phases Iout reads
0.5 to 3.3 A below the plant, and single phases read from 0.55 A low to 0.29 A
high, the same phases low at every load and window. The bounds are wide on the
high side mostly through the one-cycle wait that two rails can cause, and the
energy bound through the ripple extremes of the sampled output and the spread of
the period averages over the run.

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
     - Gate checker, ``dpwm_unit``, ``dpwm_dead``, and the pin checker with the
       fine-delay timing in every top-level test.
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
     - Phase order and spacing in the pin checker, against round(kP/N) at a fixed
       count and, where the count changes, on every settled round it learns. The
       checker of the settled rule in the phase manager tests is separate.
     - In place.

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
     - In place, every transient test.
   * - Protection, at most 3 cycles.
     - From the fault pin or over-voltage sample to the safe state on every affected
       gate, under traffic, and from the decision for OTP and UVLO.
     - In place.
   * - Current balance within 4% after 400 us.
     - 12 phases at 600 A with a DCR spread of plus and minus 10% in the plant. Every
       phase current within 4% of the mean at 400 us of simulated time.
     - ``top_bal_target``, ``top_phm_balance``.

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
     - ``top_phm_drop_unload``.
   * - VID reversal mid-ramp with the load line active.
     - A target write reverses a ramp in progress under load. The reference must
       reverse from its present value within one slew step, and the DAC code must
       show the droop of the load line.
     - ``top_vid``.
   * - Bank swap in the same cycle as transient entry.
     - The swap is timed so that its wrap falls in the cycle of the entry. Both must
       happen, and after the handback the compensator must follow the new bank bit
       for bit.
     - ``comp_unit``, with the event flag driven by the testbench, and
       ``top_atr_bank_swap`` at the top level.
   * - A lost error sample.
     - Samples of one rail stop for longer than the stale window. The loop and the
       reference must hold, and the rail must resume on the next sample. The same
       during a transient event must end the event.
     - ``top_lost_sample`` without a transient event, ``top_atr_lost_sample``
       during insertion and unload events.
   * - A frequency change while a phase is added.
     - A period change and a phase-count change in one commit. One table must carry
       both, every pulse after the wrap must match the new period, and the phase
       order must hold.
     - Period change alone in ``comp_unit``, ``dpwm_unit`` and
       ``top_freq_change``. With an add in ``top_phm_add_period``.
       ``top_freq_change``. With a count change in ``top_phm_freq_add``. A period
       committed inside the 21 cycles of an automatic add's build is not placed
       by any test.

Required cases of the transient engine, phase manager and protection
---------------------------------------------------------------------

The table maps each case that these three units must have to the tests that run
it, and says what is left unchecked where a test covers a case only in part.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Case
     - Test
     - What it checks
   * - Insertion and release at several steps and slew rates on each rail
     - ``top_atr_steps``
     - 150, 250 and 320 A in 0, 0.3 and 1.5 us on each rail. Every step must fire
       the engine, and the output is judged 60 us later.
   * - Both rails firing together
     - ``top_atr_both_rails``
     - 260 A on both rails at once with their samples in the same cycle.
   * - Unload with blanking LOW and TRI
     - ``top_atr_unload_tri``, ``top_atr_unload_low``
     - Pins of every phase in the middle of each unload event.
   * - Bank swap in the cycle of engine entry
     - ``top_atr_bank_swap``, ``comp_unit``
     - Wraps one, two and three cycles after the entry sample. The edge checker
       follows the frozen frames and the handback on the new bank bit for bit.
   * - Lost error sample during an event
     - ``top_atr_lost_sample``, ``top_atr_stale_pins``
     - The model must end the event by the stale flag, and the edges hold. The
       second test keeps the samples away until the pins are judged, with a
       maximum time of 4000 cycles, and requires that every forced pulse ends
       on its held edge, or that every blanked phase fires again within a
       period, before any sample returns.
   * - Engine during soft start and after a restart
     - ``top_atr_soft_start``, ``top_atr_directed``
     - Samples past the thresholds in soft start. A design that fires there is
       caught by ATR_STAT against the model at the end, not at the pins.
   * - Forced pulse that exits just after its turn-on
     - ``top_atr_short_force``
     - MAX_TIME 1 at a period of 160 cycles, with min on checked at the pins.
   * - First on-times after exit, output after exit
     - Edge checker in every transient test
     - The first on-time after every exit bit for bit against the model. The
       output bound is the 8 mV band from 60 us after the last stimulus. No
       bound is placed on the first microseconds after an exit.
   * - 4-cycle latency over every test that fires the engine
     - Transient monitor, ``top_atr_directed``
     - Every test that arms the engine through the monitor prints
       ``transient_latency``. ``top_prot_during`` enables the engine without the
       monitor, so its events are not timed.
   * - Build without the engine
     - ``atr_absent_logic``, every transient test
     - No cell or net under ``u_atr`` after elaboration with ``ATR_EN`` at 0, and
       at least one in the default build. In the reduced build the ATR
       registers read 0 and no cycle has every phase of a rail HIGH.
   * - Add and drop under slow and fast ramps
     - ``top_phm_slow_ramp``, ``top_phm_fast_ramp``, ``top_phm_add_drop``
     - Count against the model of the add and drop rule and against the pins.
   * - Full range, 16 on one rail and 8 and 8 on two
     - ``top_phm_range16``, ``top_phm_range8x2``, ``top_phm_two_rails``
     - From N_MIN to the full count and back, and from one phase in
       ``top_phm_two_rails``.
   * - Phase drop during an unload transient
     - ``top_phm_drop_unload``
     - At most the table offered before the entry applies during the event.
   * - Frequency change while a phase is added
     - ``top_phm_freq_add``, ``top_phm_add_period``
     - A period and a count in one commit, with no round at the pins running one
       change without the other. The coincidence with an automatic add is
       placed and judged on internal signals, not from the ports.
   * - Light-load entry and exit with skipping and diode emulation at the pins
     - ``top_phm_light``, ``top_phm_light_load``
     - TRI rests and skipped periods at the pins, exit on current and on an
       insertion.
   * - Light-load exit at a paused falling ramp
     - ``top_light_fall_idle``, ``top_light_fall_armed``, ``phm_offsets``,
       ``dpwm_unit``
     - The table without light load applies between the pause and settled,
       and none with light load before settled. The LOW rest at a skip in
       forced CCM is checked against the model in ``dpwm_unit`` and asserted
       by the phase checker in every test.
   * - Order-and-spacing checker on
     - Pin checker
     - On in every phase manager test. The balance runs leave it off.
   * - Late current result not used and counted
     - ``top_afe_late``, ``afe_smoke``
     - Requests held at the port by ``iadc_req_ready`` low are classed from the
       pins, and LATE_COUNT must rise by at least the late ones and at most the
       late and undecided ones. That the result is not used is checked in
       ``afe_smoke`` only.
   * - Balance target
     - ``top_bal_target``, ``top_phm_balance``
     - 12 phases at 600 A with a DCR spread of plus and minus 10%,
       ``balance_spread`` at 400 us. ``top_bal_target`` measured 1.05% in a
       13 s run (default build).
   * - Uniform derate and one unequal base weight, errors summing to zero
     - ``top_bal_derate``, ``top_bal_weight``, bound checker of ``vgv_bal``
     - The design's sum is asserted in every round by the bound checker. The sum
       that the tests form is the model's and cannot fail on the design.
   * - Zero trim for dropped and added phases, trims held in an event
     - ``top_bal_hold_drop``, ``bal_unit``
     - Phase 12 is a member outside the mask, so its edge is the bare on-time.
       An unload event placed around one round snapshot must return every trim
       unchanged, and after a drop from 12 to 8 phases the dropped phases must
       show the bare on-time. That an added phase starts from a zero integrator
       is checked in ``bal_unit`` only.
   * - Every fault alone, with its latency
     - ``top_prot_stage_each``, ``top_prot_ovp``, ``top_prot_short``,
       ``top_prot_global_order``, ``top_prot_fault_each``, ``prot_unit``
     - A stage flag on every phase, over-voltage on each rail with both safe
       states, under-voltage, OTP and UVLO timed at the pins.
       ``top_prot_fault_each`` trips OCP on every phase, TOCP and the sense
       fault on each rail, with the decision cycle formed from the current
       results and samples at the ports, and checks cause, phase and log
       entry. The CBC count is timed in ``prot_unit`` only.
   * - Faults under load steps, in an event, in a phase add and a bank swap
     - ``top_prot_during``, ``top_prot_atr_event``
     - Stage flags in each activity. The second test flags a pulse that the
       engine holds on and sends an over-voltage sample inside an insertion,
       with both monitors on, then fires the engine after the hiccup restart.
   * - Random fault set and release with the dead-time checker on
     - ``top_prot_random``
     - Stage flags, over-voltage samples, loads and targets on a fixed seed.
   * - Stage flag pulsed in mid on-time
     - ``top_prot_stage_each``, ``top_prot_stage_cut``
     - The pulse is cut by n+3 and not restarted in its period.
   * - Stage flags around an insertion event
     - ``top_cbc_force_cut``, ``top_cbc_shed_cut``, ``dpwm_unit``
     - One phase is flagged in its last scheduled pulse before the load step and
       another in mid event. Both are safe by n+3, the other phases stay forced,
       and each cut phase turns on again only at its own scheduled leading edge.
       The reduced build has no engine and checks the two cuts alone. A shed
       phase flagged during its forced pulse stays off for six periods and is
       forced at n+4 by the next event (default build only).
   * - Short that clears after the first retry, and one that stays
     - ``top_prot_short``, ``top_prot_hiccup``
     - Return through soft start, and latch-off after the retries.
   * - Retry limit lowered below the count of a hiccuping rail
     - ``top_prot_retry_lower``, ``prot_unit_retry``
     - The next shutdown latches, whether the new limit arrives in an off time
       or in the restart after it, and also once the count has stopped at 15.
   * - OTP and UVLO on both rails
     - ``top_prot_global_order``, ``top_prot_global``
     - Both rails down, one log entry per rail, and the restart in order.
   * - Rail enabled before the first Vin result, and a first result below
       ``uvlo_off``
     - ``top_prot_start_vin``, bound checker of ``vgv_prot``
     - The checker asserts in every test that every enabled rail is down until a
       Vin result at or above ``uvlo_on`` has arrived since reset.
   * - Phase currents of a stopped rail, restart after total OCP
     - ``top_prot_start_tocp``, bound checker of ``vgv_afe``
     - The checker asserts in every test that a phase reads 0 once its rail has
       been stopped for two cycles. The test shows that a reading from before the fault
       cannot trip total OCP at the restart.
   * - Over-voltage of a shorted high side in a VID step down at light load,
       restart into a charged output
     - ``top_ovp_high_side_short``, ``top_restart_charged``, ``top_reset``
     - The plant shorts the high side of phase 0 1.5 us into a 50 mV/us ramp
       in light load, before the error can reach the pause at -129 mV (a
       paused ramp ends light load), with the current limits above full
       scale. The rail must latch
       with cause OVP and one log entry and stay TRI. After the fault clear it
       restarts from an output bled to 0.65 V without pulling it down and
       returns to the power-good band. Default build only, because the reduced
       build has no light load.
   * - Fault log depth and overflow
     - ``top_prot_log_overflow``, ``prot_unit``, ``prot_unit_slot``
     - Eighteen shutdowns keep the oldest sixteen entries with their decision
       cycles as time stamps and count two dropped. The empty log reads 0 and
       ignores a pop. A start that finds the slot of its rail still waiting is
       dropped and counted.
   * - Power good and alert
     - Every top-level test, ``top_prot_ovp``
     - ``pgood`` against the power-good rule (rise at n + 2 + 256 x DELAY after
       the qualifying sample, the filter once high, the immediate drops), and no
       alert in a test without faults.
   * - Rail ordering end to end
     - ``top_prot_sequence``, ``top_prot_global_order``
     - Start after rail 0 power good and the delay, and stop before rail 0.

The tests written for these cases gave the results below in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 34 12 12 42

   * - Test
     - Default
     - Reduced
     - Figure or cause
   * - ``top_atr_stale_pins``
     - pass
     - pass
     - ``transient_latency`` 4 cycles
   * - ``top_prot_atr_event``
     - fail
     - pass
     - ``protection_latency`` 3 and ``transient_latency`` 4 cycles. After the
       hiccup restart the output rings from 0.76 to 0.815 V with the engine
       firing on it, so it misses the 8 mV band.
   * - ``top_cbc_force_cut``
     - pass
     - pass
     - ``cbc_force_cut_latency`` 3 cycles, ``transient_latency`` 4 cycles for the
       phases that were not cut. Both cut phases restarted 20480 fine steps (one
       period) after their last scheduled turn-on. This row and the next are from
       each test's own make target, not from a full run
   * - ``top_cbc_shed_cut``
     - pass
     -
     - ``cbc_shed_cut_latency`` 3 cycles, ``cbc_shed_forced_again`` 4 cycles
       (default build only, as it needs the engine)
   * - ``top_prot_fault_each``
     - pass
     - pass
     - ``protection_latency`` 2 cycles from the decision
   * - ``top_prot_log_overflow``
     - pass
     - pass
     - ``protection_latency`` 3 cycles, 16 entries held and 2 dropped
   * - ``top_ovp_high_side_short``
     - pass
     -
     - ``protection_latency`` 0 cycles, because at light load every phase
       already rests in TRI when the first over-voltage sample arrives
   * - ``top_afe_late``
     - pass
     - pass
     - LATE_COUNT rose by 23 for 22 late and 2 undecided requests, and by 21
       for 20 and 2 in the reduced build
   * - ``top_bal_hold_drop``
     - pass
     - pass
     - 12 trims unchanged across the event (default build only, as it needs
       the engine), largest trim before the drop 39 and 20 fine steps
   * - ``atr_absent_logic``
     - pass
     -
     - runs both elaborations in one test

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
- the mid-on trigger fired by its compare, by the trailing edge and by a stage
  flag, and withheld for a pulse held off;
- current-ADC backpressure with 16 requests outstanding, a tag mismatch and a
  dropped request;
- every fault cause, both safe states, hiccup with retries and latch-off;
- transient insertion and unload, exit by band, by maximum time and by a stale
  sample, and an event held off by the lockout;
- phase add and drop, and entry to and exit from light load.

Each point is a ``cover property`` in a module of ``dv/check/`` that is bound to
the unit beside its checker, and ``make coverage`` prints it as the module name
followed by the label. The corner cases of the requirements have a point each.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Cover points
   * - ``vgv_ref_cover``
     - ``c_rail0_off_softstart``, ``c_rail0_softstart_regulate``,
       ``c_rail0_softstart_stop``, ``c_rail0_regulate_stop``,
       ``c_rail0_stop_off``, ``c_rail0_softstart_fault``,
       ``c_rail0_regulate_fault``, ``c_rail0_stop_fault``,
       ``c_rail0_fault_off``, the same nine for rail 1 (``c_rail1_...``),
       ``c_rail1_off_wait``, ``c_rail1_wait_softstart``, ``c_rail1_wait_off``,
       ``c_vid_reversal_load_line`` (a target on the far side of the
       reference while a ramp runs with a nonzero load-line term), and
       ``c_softstart_paused`` (soft start of either rail ended by a paused
       falling update)
   * - ``vgv_afe_err_cover``
     - ``c_stale_rise`` (a lost error sample), ``c_stale_resume``, and
       ``c_accept_age_0`` to ``c_accept_age_11``, a sample accepted in each
       cycle of the default 12-cycle window. Accepted samples are at least 8
       cycles apart, so ages 0 to 6 need a sample right after a window end.
   * - ``vgv_afe_iadc_cover``
     - ``c_iadc_backpressure`` (request held by ``iadc_req_ready``),
       ``c_iadc_sixteen_outstanding`` (a request waiting with all 16 tags out),
       ``c_iadc_tag_mismatch``, ``c_iadc_late_result``, ``c_iadc_drop``
   * - ``vgv_comp_fast_cover``
     - ``c_coincident_samples``, ``c_ontime_clamp_high``,
       ``c_ontime_clamp_zero``, ``c_ontime_skip``, and ``c_swap_at_entry``
       (the new bank and the freeze of a transient entry registered in the
       same cycle)
   * - ``vgv_comp_rail_cover``
     - ``c_integ_bound_high``, ``c_integ_bound_low``
   * - ``vgv_host_rail_cover``
     - ``c_commit_and_swap``, and ``c_commit_setup_less``,
       ``c_commit_setup``, ``c_commit_setup_more`` for a wrap 7, 8 and 9
       cycles after the commit write
   * - ``vgv_host_cover``
     - ``c_err_unmapped``, ``c_err_read_only``, ``c_err_pending``,
       ``c_err_active_bank``, ``c_err_rail_on``, ``c_err_range``, and
       ``c_strobe_1`` to ``c_strobe_14`` for every partial strobe pattern
   * - ``vgv_dpwm_cover``
     - ``c_apply_period``, ``c_apply_count``, ``c_apply_period_count``, and
       ``c_apply_period_add`` (a new period in the table of a phase add)
   * - ``vgv_dpwm_phase_cover``
     - ``c_edge_move_ahead``, ``c_edge_move_passed``, ``c_mid_on_half``,
       ``c_mid_on_trail``, ``c_mid_on_cut`` (a trigger withheld for a pulse held
       off), ``c_mid_on_flag`` (a trigger at a stage flag) and ``c_mid_on_safe``
       (a trigger in the first cycle of a safe request, which the front end
       refuses), and ``c_fall_low`` (an unfired phase rested LOW at a skip
       under ``fall_hold``)
   * - ``vgv_gate_checker``
     - ``c_fall_low_release`` (a hold of the output stage ended by
       ``fall_low``)
   * - ``vgv_sample_checker``
     - ``c_sample_centred``, a pulse whose current sample is checked against
       the centre of its high interval at the pins
   * - ``vgv_prot_rail_cover``
     - ``c_fault_cbc``, ``c_fault_ocp``, ``c_fault_tocp``, ``c_fault_ovp``,
       ``c_fault_uvp``, ``c_fault_otp``, ``c_fault_uvlo``, ``c_fault_sense``,
       ``c_safe_tri``, ``c_safe_low``, ``c_hiccup_end``, ``c_hiccup_retry``,
       ``c_latch_after_retries``, ``c_latch_off``, ``c_pgood_filter_hold``,
       ``c_pgood_filter_drop``, ``c_pgood_delay_end``, ``c_pgood_down``
   * - ``vgv_atr_rail_cover``
     - ``c_atr_insertion``, ``c_atr_unload``, ``c_atr_lockout_hold``,
       ``c_atr_exit_band``, ``c_atr_exit_time``, ``c_atr_exit_stale``
   * - ``vgv_phm_rail_cover``
     - ``c_phase_add``, ``c_phase_drop``, ``c_light_entry``,
       ``c_light_exit``, and ``c_drop_in_unload`` (a drop due at a wrap while
       an unload event holds it)

Verilator merges the points of one label across the iterations of a generate
loop, so a point that must be hit on each rail has a label per rail.
``comp_unit`` also counts its own required cases and fails when one is missed.

Coverage
--------

Every testbench that ``make test`` builds carries Verilator's line, branch and
user coverage counters (``--coverage-line --coverage-user``), and each simulated
test writes its counts to ``coverage.dat`` in its own directory. ``make
coverage`` then merges the counts of the passing tests with
``verilator_coverage``, first per build and then over both builds, and prints the
line and branch figures per unit, the least covered files, the largest uncovered
blocks and the count of every cover point. The full list of uncovered lines and
branches is written next to the merged data (``coverage/uncovered.txt`` in the
build folder). ``make test COVERAGE=0`` builds the benches without counters, and
``make mutants`` does so for its copies.

The rules of the count:

- Only files under ``rtl/`` are counted. The configuration
  ``dv/coverage/coverage.vlt`` turns the counters off for ``dv/``, which leaves
  the cover statements of the bound modules on.
- A line is covered when a point on it has a count in some passing test. A
  branch is one arm of an ``if`` or of a conditional operator, as Verilator
  places its branch points. Case items count as lines.
- A failing test stops through ``$fatal`` before its counts are written, so it
  adds nothing.
- The reduced build does not generate the logic that its parameters remove. The
  merged figure is the union of both builds, so that logic is counted from the
  default build and the rest from both. The merged figure is the one compared
  with 90%, because it counts every line of the RTL once.
- Each exclusion in ``dv/coverage/exclusions.txt`` gives the file, a text of
  the first line, a text of the last line or the line count (empty for one
  line), and the reason. A text is matched within a line, apart from white
  space, and must occur exactly once in the file, so an edit above the region
  does not move it. An exclusion whose text is missing or repeated, or that no
  longer matches a point, fails the target.
- The target fails when verilator_coverage is missing, when a registered test has
  no result, when a passing test has no data file, or when a line of a data file
  cannot be read. A figure below 90% fails it unless ``dv/known_failures.txt``
  lists ``coverage/lines`` or ``coverage/branches`` with the figure and the
  reason, and a cover point with no hit fails it unless the list names
  ``coverage/<module>.<label>``.

The figures below are from ``.ci/run`` on a clean clone of this landing made
before the commit-setup test was corrected, whose ``make test`` gave 184 passes
and 4 known failures, and from ``make coverage`` over the data of the passing
runs. The final run gave the same totals (99.7% and 98.2% merged). The merged figures are compared
with the 90% bound.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Unit
     - Default lines
     - Default branches
     - Reduced lines
     - Reduced branches
     - Merged lines
     - Merged branches
   * - afe
     - 99.3
     - 96.6
     - 98.5
     - 91.5
     - 99.3
     - 96.6
   * - atr
     - 100.0
     - 100.0
     -
     -
     - 100.0
     - 100.0
   * - bal
     - 99.5
     - 98.6
     - 99.5
     - 98.6
     - 99.5
     - 98.6
   * - common
     - 100.0
     - 83.3
     - 100.0
     - 83.3
     - 100.0
     - 83.3
   * - comp
     - 100.0
     - 100.0
     - 99.2
     - 98.0
     - 100.0
     - 100.0
   * - dpwm
     - 100.0
     - 100.0
     - 98.3
     - 98.1
     - 100.0
     - 100.0
   * - gate
     - 100.0
     - 95.8
     - 100.0
     - 95.8
     - 100.0
     - 95.8
   * - host
     - 99.3
     - 97.9
     - 98.0
     - 98.2
     - 99.3
     - 98.6
   * - phm
     - 99.5
     - 97.7
     - 99.0
     - 96.3
     - 100.0
     - 98.8
   * - pkg
     - 100.0
     -
     - 100.0
     -
     - 100.0
     -
   * - prot
     - 100.0
     - 96.7
     - 100.0
     - 96.7
     - 100.0
     - 96.7
   * - ref
     - 99.0
     - 95.5
     - 98.2
     - 88.6
     - 99.1
     - 95.5
   * - tlm
     - 100.0
     - 100.0
     - 98.1
     - 95.0
     - 100.0
     - 100.0
   * - Total
     - 99.6
     - 97.9
     - 99.0
     - 95.8
     - 99.7
     - 98.2

Note that Verilator places line points on procedural statements only, so
continuous assignments are not counted. The lines still missed in the merged
figure are the Vin clamp at zero
and the temperature clamp of ``vgv_afe_vt``, the Iout and reference readings of
the fast-VID telemetry command, the default arm of the I2C byte counter (a byte
after the PEC), the gain saturation of ``vgv_bal`` and the DAC clamp at full
scale of ``vgv_ref``. Most missed branches are the unused arm of a saturation
or of an enable that the tests never drop. Three cover points were not hit in
that run. A sample accepted at age 8 is now placed by ``top_cover_accept_age``
and 16 current-ADC requests outstanding with another waiting by
``top_cover_iadc_full``. The third, a wrap 9 cycles after a commit write, is
placed by ``top_cover_commit_setup``, which failed in that run and passes in
both builds since its completion cycle was corrected.

The cost was measured on the default top bench, built twice side by side from
an empty compiler cache with two jobs each:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measure
     - Without counters
     - With counters
     - Change
   * - Build, wall time
     - 552 s
     - 570 s
     - +3%
   * - Build, CPU time
     - 700 s
     - 734 s
     - +5%
   * - Generated C++
     - 51.6 MB
     - 53.2 MB
     - +3%
   * - ``top_closed_loop``, CPU time
     - 8.3 s
     - 8.8 s
     - +6%
   * - ``top_vid``, CPU time
     - 11.4 s
     - 11.9 s
     - +4%
   * - ``top_atr_steps``, CPU time
     - 16.4 s, 19.1 s
     - 26.4 s, 25.2 s
     - +32% to +60%

The runs were single runs on a shared machine under load, so the run figures
carry a few percent of noise. A separate coverage run would build every bench a
second time, at about the full build time above per bench. We keep the counters
in every bench of ``make test`` instead, at a few percent of the build and up to
60% of the run time of a test. ``make coverage`` itself takes about 5 s, and
``.ci/run`` with the coverage step was not run.

Gate-level run
--------------

``make gls`` simulates the netlist of ``make synth`` in Icarus Verilog with the
platform's standard-cell models, starting from X, and ``make gls-rtl`` runs the
same bench (``dv/gls/tb_gls.sv``) on the RTL in Verilator from a random initial
state. The bench has a small plant and port models of its own, because the top
bench and its models use constructs that Icarus does not read. It programs rail 0
with phases 0 to 7 and the eight-phase coefficient set over APB, soft-starts it
at 20 mV/us to 0.8 V against an eight-phase buck with the plant figures of the
compensator note, and checks:

- every control output (PWM commands and fine codes, DAC codes, ADC requests,
  power good, alert, PREADY, PSLVERR, PRDATA, SDA and the fast-VID drivers) is 0
  or 1 at every falling edge from the first cycle after reset to the end;
- every APB transfer takes exactly one wait state without an error, and ID,
  BUILD and a rail register read back as expected;
- the rail reaches regulation with soft start done, and 25 us later the output
  stays within 6 mV of the DAC code for 5 us with power good high;
- at the pins, high and low never follow each other without tri-state, each
  dead time holds in fine steps, and phases 8 to 15 stay tri-state;
- a stage flag raised early in a pulse of phase 3 takes it to tri-state in
  cycle n+3, the pulse does not start again in that period, and the output then
  stays within 10 mV;
- every phase of the rail fires;
- from the enable to the end the output never passes the DAC code by more
  than the reset power-good band of 50 mV (protection note), which bounds the
  end of soft start.

The bench drives filler data from fixed generators rather than ``$urandom``, so
both simulators see the same stimulus. It prints a signature of every command
and DAC code change, and ``make gls`` fails unless the netlist and the RTL print
the same one. Verilator has no X, so the check of unknown outputs means
something only in the gate-level run. ``GLS_ARGS`` passes options to both runs: ``+load_step`` adds a 60 A
step with a second settling window, and ``+trace=N`` prints the output every N
cycles.

Not yet tested
--------------

- The light-load current scaling and the late-result counter of ``vgv_afe`` are
  reached by ``top_phm_light`` but not compared with a model.
- Layout of the units that the README's layout table does not list.
- On the netlist: rail 1, the transient engine, the phase manager, I2C and
  fast-VID traffic, and the linear-loop latency.

Formal proofs
-------------

``make formal`` runs SymbiYosys on small harnesses in ``dv/formal/``. Each harness
instantiates one unit module, or the protection unit with the gate stage, with
free inputs. It assumes only what the specification guarantees at those inputs
and states each property as an immediate assertion, which is the form that Yosys
takes. The same properties are written as concurrent assertions in the bound
checkers of ``dv/check/``, so Verilator checks them in every test that
instantiates the unit. A job passes only when sby reports PASS. A failed or
undecided job, or one that runs past 300 s, fails the target.

Every job is a full proof. The smtbmc jobs use k-induction with yices at the depth
given in their ``.sby`` file, and the others use abc pdr. No job is bounded. The
harnesses assume a reset in the first cycle and, where a unit needs them, the
following input rules:

- ``vgv_gate_phase``: the requested state is one of the three legal codes, and
  both dead times are at least 32 fine steps, because the register file refuses
  less. A dead time may change in any cycle, and each change at the pins is
  checked against the setting of the cycle that decided it.
- ``vgv_afe_tag_fifo``: no push into a full queue and no pop from an empty one.
  The credit count of the sequencer provides this, and the ``afe_iadc`` job proves
  it.
- ``vgv_afe_iadc``: the ADC returns one response per accepted request, at least
  one cycle later and in order, as the current-ADC port section of the interface
  specification states.
- ``vgv_host_apb``: the master keeps APB4 outside reset. It may abandon a
  transfer at a reset.

The queue and order properties follow one entry, chosen by a free input when it
is pushed or accepted, and check that it leaves at the position its
predecessors give it. Any entry may be chosen, so the check covers every entry.
The ``afe_iadc`` job also proves ten invariants of the credit count, the tag
queue and the kept requests, read through the hierarchy, which let its induction close in three steps.
The ``prot_gate`` job joins ``vgv_prot`` and ``vgv_gate`` with all 16 phases and
every other input free, so the 3-cycle bound holds whatever else the protection
unit decides in the same cycles. Its harness takes the error samples at the input
of ``vgv_prot``, which is cycle n+1 for a sample at the port. The sample register
of ``vgv_afe`` in front of it is not part of the job.

.. list-table::
   :header-rows: 1
   :widths: 12 20 34 16 18

   * - Job
     - Property
     - Statement
     - Proof
     - Checker assertion
   * - ``gate_phase``
     - ``p_legal``, ``p_through_tri``
     - The command is never 2'b11, and it never goes between HIGH and LOW
       without TRI in between.
     - k-induction, depth 24
     - ``a_legal``, ``a_through_tri``
   * - ``gate_phase``
     - ``p_dead_rise``, ``p_dead_fall``
     - A turn-on from TRI comes at least the dead time after the last turn-off,
       counted in fine steps.
     - k-induction, depth 24
     - ``a_dead_rise``, ``a_dead_fall``
   * - ``gate_phase``
     - ``p_safe_off``, ``p_safe_tri``, ``p_disabled_tri``
     - One cycle after a safe request the command is not HIGH, and it is TRI
       unless the safe state is low. A disabled phase is TRI.
     - k-induction, depth 24
     - ``a_no_high_when_safe``, ``a_safe_tri``, ``a_disabled_tri``
   * - ``gate_phase``
     - ``p_cut_hold``
     - A phase cut by its own stage flag is not turned on before its next
       scheduled leading edge or skipped period, or, outside the mask, before
       the forced pulse is no longer requested. The job also proves that the
       cut register of the gate follows this rule (``p_cut_state``).
     - k-induction, depth 24
     - ``a_cut_until_lead``
   * - ``prot_gate``
     - ``p_stage_safe``
     - A stage-fault pin high in cycle n leaves its phase TRI in cycle n+3.
     - k-induction, depth 4
     - ``a_pin_safe`` with ``a_safe_tri``
   * - ``prot_gate``
     - ``p_ovp_safe``
     - An over-voltage sample at the error port in cycle n leaves no enabled
       phase of its rail HIGH in cycle n+3. The sample is judged by the rule of
       the protection specification, Vout = ``dac`` - 2 ``err`` against
       ``ovp_level`` of cycle n, or a full-scale sample outside stop.
     - k-induction, depth 4
     - ``a_ovp_down``, ``a_full_scale_ovp`` with ``a_rail_safe`` and
       ``a_no_high_when_safe``
   * - ``tag_fifo``
     - ``p_empty``, ``p_in_order``
     - The empty flag follows the count of pushes and pops, and every tag leaves
       in push order with its value (four entries).
     - pdr
     - ``a_empty``, ``a_in_order``, ``a_no_overflow``, ``a_no_underflow``
   * - ``afe_iadc``
     - ``p_hold``
     - A request that is not accepted stays valid with the same channel.
     - k-induction, depth 3
     - ``a_iadc_hold``
   * - ``afe_iadc``
     - ``p_credit``
     - Outstanding and presented requests never exceed the 16 tags.
     - k-induction, depth 3
     - ``a_credit``
   * - ``afe_iadc``
     - ``p_matched``
     - The response of every accepted request is matched to its own tag, in
       order, and never counted as a mismatch.
     - k-induction, depth 3
     - ``a_result_in_order``
   * - ``afe_iadc``
     - ``p_cut_dropped``, ``p_cut_late``, ``p_flag_kept``, ``p_flag_not_late``
     - Unless the stage flag of its phase has been seen since its trigger, no
       request is issued after a safe request of its phase, and a request held
       past such a safe request gives a late result. A request that has met the
       flag is never dropped and never gives a late result.
     - k-induction, depth 3
     - ``a_cut_dropped``, ``a_cut_late``, ``a_flag_not_late``,
       ``a_kept_after_cut``
   * - ``afe_iadc``
     - ``p_safe_not_counted``
     - A trigger in a cycle of a safe request without the stage flag is refused
       without counting a drop.
     - k-induction, depth 3
     - ``a_safe_not_counted``
   * - ``dpwm_phase``
     - ``p_lead_per_crossing``
     - Every leading edge not forced by the transient engine uses up a crossing
       of the phase offset, so a phase fires at most once per period.
     - pdr
     - ``a_lead_per_crossing``
   * - ``dpwm_phase``
     - ``p_one_sample``, ``p_lead_state``
     - The mid-on trigger fires at most once per pulse, and a leading edge
       always shows HIGH.
     - pdr
     - ``a_mid_once``, ``a_lead_from_off``
   * - ``dpwm_phase``
     - ``p_skip_rest``
     - A skipped leading edge in DE mode leaves the phase TRI in the next cycle.
     - pdr
     - ``a_skip_ends_rest``
   * - ``dpwm_phase``
     - ``p_cut_quiet``, ``p_cut_sample``, ``p_sample_by_trail``
     - A pulse held off by a safe request without its stage flag in an earlier
       cycle, or by the gate's cut flag, gives no mid-on trigger. A pulse cut by
       its stage flag gives its trigger in the cycle of the flag, and every other
       pulse gives one by its trailing edge.
     - pdr
     - ``a_mid_not_held``, ``a_mid_at_cut``, ``a_mid_by_trail``
   * - ``host_apb``
     - ``p_no_ready_in_reset``, ``p_one_wait``
     - PREADY is low in reset. A transfer whose setup phase came outside reset
       completes in its second access cycle and in no other cycle, and an
       abandoned transfer never completes.
     - pdr
     - ``a_ready_low_in_reset``, ``a_ready_after_one_wait``,
       ``a_ready_after_access``
   * - ``host_apb``
     - ``p_response``, ``p_one_request``
     - PRDATA and PSLVERR at completion are those of the first access cycle,
       which is the only cycle that sends the request to the register file.
     - pdr
     - ``a_response``, ``a_one_request``
   * - ``host_rail``
     - ``p_commit_copies``, ``p_active_held``, ``p_commit_at_wrap``
     - A commit takes place only at a wrap and copies the whole shadow record to
       the active record in one cycle. The active record changes at no other
       time.
     - k-induction, depth 2
     - ``a_commit_copies``, ``a_active_at_wrap``, ``a_active_is_shadow``
   * - ``host_rail``
     - ``p_shadow_held``, ``p_swap_at_wrap``
     - The shadow record holds while a commit is pending, and the active bank
       flips exactly when a swap is applied.
     - k-induction, depth 2
     - ``a_shadow_frozen_while_pending``, ``a_bank_flips_at_wrap``,
       ``a_swap_flips``

The run of ``make formal`` on this landing, with four jobs in parallel on a
shared machine, took the times below and 26 s in all.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20

   * - Job
     - Engine
     - Result
     - Time (s)
   * - ``afe_iadc``
     - smtbmc yices
     - PASS
     - 5.1
   * - ``dpwm_phase``
     - abc pdr
     - PASS
     - 4.6
   * - ``gate_phase``
     - smtbmc yices
     - PASS
     - 25.4
   * - ``host_apb``
     - abc pdr
     - PASS
     - 3.4
   * - ``host_rail``
     - smtbmc yices
     - PASS
     - 12.1
   * - ``prot_gate``
     - smtbmc yices
     - PASS
     - 12.4
   * - ``tag_fifo``
     - abc pdr
     - PASS
     - 8.5

The ordering of the phase table (offsets round(kP/N) ascending with the mask) has
no formal job, because the build runs through a multiplier over 16 steps. It is
checked for every period and count by ``phm_offsets`` and at the pins by the pin
checker. The averaged fault paths to the gates are measured only in simulation,
by the protection monitor.

Deliberate faults in the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal-faults`` checks that every proof can fail. It applies each row of
``dv/formal/faults.tsv``, a one-line change, to a copy of ``rtl/`` and
``dv/formal/`` and runs the row's job on the copy. A row counts as caught only
when the job fails with a counterexample of the row's property. The copies check
a base case of 24 steps, so that a fault which a short induction would leave
undecided shows a trace. The ``afe_iadc`` copies leave out the ten helper
invariants, so that a fault shows on the property itself. Row F11 needs 17
outstanding requests, which takes smtbmc longer than the 300 s limit, so it runs
with abc pdr. The product is never changed. Every row was caught in the run on
this landing. To see that the checker assertions fire as well, we ran F12 with
``afe_smoke`` and F13 with ``dpwm_unit`` on copies of the tree, and
``a_result_in_order`` and ``a_lead_per_crossing`` stopped the tests.

.. list-table::
   :header-rows: 1
   :widths: 8 20 48 24

   * - Row
     - Module
     - Fault
     - Failed property
   * - F1
     - ``vgv_gate_phase``
     - The low-side turn-on of the safe state drives 2'b11.
     - ``p_legal``
   * - F2
     - ``vgv_gate_phase``
     - A change from HIGH goes to the requested state without TRI.
     - ``p_through_tri``
   * - F3
     - ``vgv_gate_phase``
     - A high-side turn-on is allowed one cycle early.
     - ``p_dead_rise``
   * - F4
     - ``vgv_gate_phase``
     - A low-side turn-on is allowed one cycle early.
     - ``p_dead_fall``
   * - F5
     - ``vgv_gate_phase``
     - A safe request turns off only a phase that is LOW.
     - ``p_safe_off``
   * - F6
     - ``vgv_gate_phase``
     - Every safe state turns the low side on.
     - ``p_safe_tri``
   * - F7
     - ``vgv_gate_phase``
     - The enable is ignored.
     - ``p_disabled_tri``
   * - F8
     - ``vgv_afe_tag_fifo``
     - The write pointer stalls on a push with a pop.
     - ``p_in_order``
   * - F9
     - ``vgv_afe_tag_fifo``
     - A pop does not lower the count.
     - ``p_empty``
   * - F10
     - ``vgv_afe_iadc``
     - A new request may replace one that waits for ready.
     - ``p_hold``
   * - F11
     - ``vgv_afe_iadc``
     - Requests are issued without credit.
     - ``p_credit``
   * - F12
     - ``vgv_afe_iadc``
     - A mismatched response does not retire its tag.
     - ``p_matched``
   * - F13
     - ``vgv_dpwm_phase``
     - A crossing stays pending after its leading edge.
     - ``p_lead_per_crossing``
   * - F14
     - ``vgv_dpwm_phase``
     - The mid-on trigger stays armed after it fires.
     - ``p_one_sample``
   * - F15
     - ``vgv_dpwm_phase``
     - A leading edge goes to the rest state instead of HIGH.
     - ``p_lead_state``
   * - F16
     - ``vgv_host_apb``
     - PREADY is not gated by reset.
     - ``p_no_ready_in_reset``
   * - F17
     - ``vgv_host_apb``
     - PREADY follows PSEL.
     - ``p_one_wait``
   * - F18
     - ``vgv_host_apb``
     - PRDATA takes the write data.
     - ``p_response``
   * - F19
     - ``vgv_host_apb``
     - Every access cycle sends a request.
     - ``p_one_request``
   * - F20
     - ``vgv_host_rail``
     - A commit copies only the modulator fields.
     - ``p_commit_copies``
   * - F21
     - ``vgv_host_rail``
     - The active record follows the shadow while a commit is pending.
     - ``p_active_held``
   * - F22
     - ``vgv_host_rail``
     - A commit does not wait for the wrap.
     - ``p_commit_at_wrap``
   * - F23
     - ``vgv_host_rail``
     - Shadow writes are not refused while a commit is pending.
     - ``p_shadow_held``
   * - F24
     - ``vgv_host_rail``
     - An applied swap does not flip the bank.
     - ``p_swap_at_wrap``
   * - F25
     - ``vgv_prot``
     - The synchronized stage flag does not reach the safe request.
     - ``p_stage_safe``
   * - F26
     - ``vgv_gate_phase``
     - A leading edge takes priority over a safe request.
     - ``p_stage_safe``
   * - F27
     - ``vgv_prot_rail``
     - The over-voltage compare takes the under-voltage margin.
     - ``p_ovp_safe``
   * - F28
     - ``vgv_gate_phase``
     - The cut register no longer holds the phase off.
     - ``p_cut_hold``
   * - F29
     - ``vgv_dpwm_phase``
     - The modulator's copy of the cut flag no longer holds the trigger.
     - ``p_cut_quiet``
   * - F30
     - ``vgv_dpwm_phase``
     - The trailing edge no longer fires a trigger that is still due.
     - ``p_sample_by_trail``
   * - F31
     - ``vgv_afe_iadc``
     - Only the trailing edge drops a pending request.
     - ``p_cut_dropped``
   * - F32
     - ``vgv_afe_iadc``
     - Only the trailing edge marks a presented request late.
     - ``p_cut_late``
   * - F33
     - ``vgv_dpwm_phase``
     - A stage flag holds the trigger instead of firing it.
     - ``p_cut_sample``
   * - F34
     - ``vgv_afe_iadc``
     - A pending request keeps the flag only in the cycle it comes.
     - ``p_flag_kept``
   * - F35
     - ``vgv_afe_iadc``
     - A trigger under a safe request without the flag is counted as a drop.
     - ``p_safe_not_counted``
   * - F36
     - ``vgv_dpwm_phase``
     - A skipped leading edge in DE mode leaves a LOW rest as it is.
     - ``p_skip_rest``

Mutants
-------

``make mutants`` applies every row of ``dv/mutants/mutants.tsv`` to its own copy
of the tree and runs the test that the row names, in the default build. Rows run
in parallel, one per core as far as the free memory allows, and the proofs start
first. All rows draw on one GNU make job pool as large as the core count, so the
compile of a large bench spreads over the cores that the other rows leave idle. A
mutant's bench compiles through the same ccache as ``make test``, so only the C++
of the mutated module is compiled again. A row
is placed by its old text, which must equal a whole line of the file apart from
white space. The line number in the row is only a hint. Where the old text
occurs more than once, the copy nearest the hint is taken, and a line other
than the hint is reported. A row whose old text is missing, or whose two
nearest copies are equally far from the hint, is an error of the table, and the
step fails before any row runs. A row counts as killed only when its test
fails on a check or on the cycle watchdog. A build error, a missing result or a
wall-clock time-out is reported as a failure of the step.

Each row names the fastest test that kills it, a unit testbench where one does.
A row whose fault cannot change the unit's behaviour is named ``eqy`` and carries
an equivalence proof in ``dv/mutants/eqy/``, run on the mutated copy against the
tree. The proof reads only the module that holds the row's line, with its
submodules as black boxes. SAT proves most partitions. A partition on which SAT
has not finished in 5 s goes to ``abc pdr``. This happens on a multiplier, whose
two copies pdr merges at once. A proof that has not
finished after 600 s is undecided, which counts as a failure of the step. At most
two rows are waived, each with its reason in the table. A survivor that is neither
proved nor waived fails the step unless it is listed in ``dv/known_failures.txt``
as ``mutants/<id>``.

``scripts/mutants.py prune`` moves a row with such an error to
``dv/mutants/removed.tsv`` with the reason. ``scripts/mutants.py draw UNIT``
draws the rest of a unit's share with ``shuf`` and only adds rows.

The results of the present landing are given in the README.
