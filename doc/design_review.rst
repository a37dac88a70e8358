Design review
=============

The plan was reviewed before any design work. Each finding below is a fault shown
by a concrete case worked through the plan step by step. A second review of the
revised plan added DR-12 to DR-17. Every finding of these two reviews was fixed in
the plan before the RTL was written, and each one is covered by a test or a run.
Where a covering test fails today, the README lists it with its reason.

.. list-table::
   :header-rows: 1
   :widths: 6 8 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - Balance compared N I_k with w_k Sum(I). The errors then sum to
       Sum(I) (N - Sum(w)), so a derate above the temperature knee, or one base
       weight below 1.0, drove every trim to its limit together and the DCR spread
       came back (about 10% against 4%).
     - The error is I_k Sum(w) - w_k Sum(I), which sums to zero over the active
       phases. The trims are kept zero-mean per rail.
     - ``top_bal_target``, ``top_bal_derate`` (every weight derated above the
       knee) and ``top_bal_weight`` (one base weight at 0.75), the directed runs
       ``top_phm_balance_derate`` and ``top_phm_balance_weight``, ``bal_unit``, and the
       assertion in the bound checker of ``vgv_bal`` that the active errors sum to
       zero, which runs in every test.
   * - DR-2
     - high
     - A period change from 1067 to 160 reached the compensator at once but the
       modulator one long period later, and P S was still formed with the old P
       after the wrap. The phases ran at 1% duty for 3.3 us and then overshot, and
       phase 0 lost 85% of its first pulse.
     - One period per rail, switched for every consumer at the wrap where the
       modulator applies the phase table. The compensator prepares P kf, P S and the
       limits for the new period beforehand, and every edge register of the rail is
       reloaded for it in the same cycle.
     - ``comp_unit`` (period change in both directions through the table
       handshake), ``dpwm_unit`` (table apply with edge reload) and
       ``top_freq_change`` (160, 1067 and 640 cycles under load, with the duty
       of every pulse after the wrap checked). ``top_phm_freq_add`` changes the period
       and the phase count in one commit, with the edges checked bit for bit across the
       table and no round at the pins running one change without the other.
   * - DR-3
     - high
     - In soft start from 0 V an on-time near 0 was raised to min on, so every phase
       ran at 5% duty, the output ran ahead of the ramp, the error saturated negative
       and unload or OVP tripped.
     - An on-time below the minimum pulse is skipped in every mode and build, and
       the compensator treats the skip as a clamp at zero.
     - ``comp_unit`` and ``dpwm_unit`` (skip cases), ``top_closed_loop``
       (soft start of both rails in both builds) and ``top_phm_light`` (a rail at
       no load in light load, where on-times fall below the minimum pulse and are
       skipped).
   * - DR-4
     - high
     - The protection override acted at the output mux only. On hiccup release the
       hidden gate state was mid-pulse, so the pins went from LOW to HIGH with no
       dead time. A stage flag that cleared restarted the cut pulse in the same
       period.
     - The override drives the dead-time state of the gate. After release the phase
       stays off until its next leading edge and turns on through TRI. A pulse cut
       by the phase's own stage flag is not restarted in its period, also not by a
       forced turn-on of the transient engine. Only that phase waits for its next
       scheduled edge, and every other phase is forced as before.
     - ``dpwm_unit`` (safe override and release with the dead-time checker, and
       stage flags around forced turn-ons on phases in the mask and shed),
       ``top_prot_random`` (random fault set and release under traffic with the
       dead-time checker on), ``top_prot_stage_each`` (a stage flag pulsed mid
       on-time, the cut pulse not restarted in its period), ``top_cbc_force_cut``
       and ``top_cbc_shed_cut`` (flags before and inside insertion events), and
       ``top_bal_hold_drop`` (a phase held since reset is forced).
   * - DR-5
     - high
     - A restart after hiccup or latch-off reused compensator and transient state
       that had wound up while the rail was off, so the first pulses ran at the old
       or the maximum duty and every retry tripped again.
     - While a rail is off its compensator and transient state are held cleared. A
       restart preloads the duty Vout / Vin of the output it finds (0 from 0 V),
       and the transient engine is armed only after soft start.
     - ``comp_unit`` (rail off and restart) and ``top_prot_short`` (a short that
       clears after the first retry, and the rail returns through a normal soft
       start).
   * - DR-6
     - medium
     - The mid-on current trigger was an equality on a moving edge. An update of two
       fine steps moved half the edge past the local count (a missed sample) or back
       (two samples).
     - The trigger is armed at the leading edge and fires once, at or past half the
       present edge, or at the trailing edge.
     - ``dpwm_unit`` (one trigger per pulse under random duty dither), the bound
       checker of ``vgv_afe`` (one request or drop per trigger) and
       ``top_closed_loop`` (one current request per pulse at the pins).
   * - DR-7
     - medium
     - Min on and min off were applied before dead time. With a dead time of 48 and
       a min on of 64 fine steps the stage saw a pulse of 1.5 cycles, and a short
       on-time put two command changes into one cycle.
     - The edge is clamped to min on plus dead time, the off interval to min off
       plus dead time, and the diode-emulation low interval to dead time plus one
       cycle.
     - ``dpwm_unit`` and ``dpwm_dead`` (pin intervals at the extremes of dead time,
       min on and min off), the gate checker (one command change per cycle) and the
       pin checker of every top-level test.
   * - DR-8
     - medium
     - Error samples stopped during a force-on. The exit band and OVP were blind, and
       only the maximum duration ended the event, by which time each phase had
       gained tens of amperes.
     - A stale flag during an event ends it at once, and the phases return to their
       held edges.
     - ``top_atr_lost_sample`` (samples lost after the entry of an insertion, an
       unload and an unload with the low side on, with only the stale flag allowed
       to end the event and the edges held), ``top_atr_stale_pins`` (samples kept
       away with a maximum time of 4000 cycles, and every forced pulse ended or
       every blanked phase firing again at the pins before any sample returns). ``top_lost_sample`` covers the loop alone.
   * - DR-9
     - medium
     - The 2-LSB bound of the float model broke at a clamp. The float value 0.3 LSB
       inside the limit integrated while the fixed-point value 0.2 LSB outside held,
       and the integrators parted for good (about 42 LSB).
     - The float model takes every clamp, anti-windup and bound decision from the
       bit-exact model, and w carries about 17 guard bits.
     - ``comp_float``, over random coefficients and inputs, including runs that hit
       the clamps.
   * - DR-10
     - medium
     - A stage of two adds and a compare takes 3.2 to 3.3 ns at the slow corner
       before flop overhead, against a cycle of 3.125 ns.
     - One carry-propagate add or one multiply per stage. Multi-operand sums are
       carry-save, and compares are formed in parallel with the add.
     - Synthesis and timing of the full design at the slow corner (``make synth``),
       with the worst setup slack given in the README. Layout is not run.
   * - DR-11
     - low
     - The plan bounded the DAC code to one step per update. Truncation moves it by
       3 LSB on a 2.5 LSB step, and by one whole LSB every 20 updates at 1 mV/us.
     - The invariant is checked on the internal reference. At the port the bound is
       the step rounded up plus the change of the load-line term.
     - The slew assertion on ``vref_q`` in the bound checker of ``vgv_ref``, and the
       slew monitor of every top-level test, with VID steps and reversals in
       ``top_vid``.
   * - DR-12
     - high
     - Over-voltage was judged from the error alone, and a rail that was off kept its
       DAC at 0. A pre-charged output saturated the error at -256 mV, so protection
       could not see how far above the reference the output was, and a falling ramp
       could push the error past full scale.
     - Over-voltage is an absolute voltage (Vout = DAC - e). While a rail is off its
       DAC tracks the measured output, so soft start begins from the output as it
       is. A falling ramp pauses while the error is below -128 mV (a stop ends
       there instead), and a sample at -256 counts as over-voltage.
     - ``ref_smoke`` (pre-bias tracking and the falling-ramp pause),
       ``top_reset`` (the DAC follows a charged output after reset),
       ``top_restart_charged`` (a stop with no load that ends at the pause, and a
       restart 3 us later from the tracked output) and ``top_vid_down_light`` (a
       50 mV/us step from 1.0 to 0.5 V that the output cannot follow, with every
       reference update checked against the model's pause rule).
       ``top_prot_ovp`` covers over-voltage at full scale, with the low side off
       and on.
   * - DR-13
     - high
     - A restart into a charged output turned the low sides on in the first off
       interval and discharged the output through them before the loop had control.
     - After any off period each phase stays TRI until its first real pulse. Until
       soft start completes every low-side interval is limited as in diode emulation,
       in every build. DR-47 makes an exception for a paused falling ramp.
     - ``dpwm_unit`` (TRI after an off period), ``top_reset`` (soft start
       from a charged output must neither pull it down nor sink current) and
       ``top_restart_charged`` (no phase LOW before its first pulse after the stop,
       every low interval of the stop and the restart within the diode-emulation
       limit, and no phase current below its forced-CCM trough at the entry, as
       the test plan bounds it, from its first pulse of the stop).
       A restart that finds the output at its boot target ends soft start at
       once. From duty 0 in forced CCM the output fell to 0.67 V under 20 A, so
       every start is now preloaded with Vout / Vin, and ``top_restart_loaded``
       bounds the sag of a hiccup restart at no load, 60 A and 120 A.
   * - DR-14
     - medium
     - The transient handback preloaded the total duty into the integrator with the
       PD history cleared. The PD part of the last duty stayed in the integrator for
       good, and a nonzero error at exit gave a derivative kick.
     - The handback restores the integrator saved at entry, and the PD filter runs
       on the samples of the event. Phase-count and mode preloads keep the present
       output and seed the PD history from the present error.
     - ``comp_unit`` (handback and preload), and at the top level every transient
       test, where the edge checker runs the frozen frames and checks the first
       on-time after each exit bit for bit (``top_atr_bank_swap`` on a new bank).
   * - DR-15
     - medium
     - A write to a shadow between a commit and the wrap that applied it reached the
       units in part, and a write to the inactive bank while a swap was pending
       changed the bank as it became active. A commit written just before a wrap
       could split across two wraps.
     - A commit or swap takes effect at the first wrap at least ``COMMIT_SETUP``
       cycles after its write. Until then writes to the affected shadows, or to the
       bank about to become active, are refused with an error, and a pending bit can
       be read.
     - ``host_directed`` and ``host_random`` (commit and swap one cycle short of
       ``COMMIT_SETUP``, writes while pending) and ``top_bank_swap``.
   * - DR-16
     - medium
     - In diode emulation the mid-on sample sees the peak of a pulse whose current
       returns to zero before the period ends, so the average phase current was
       overstated, and a skipped period was not counted at all.
     - A sample in diode emulation is scaled by conduction time over the period, and
       a skipped period counts as zero current.
     - ``top_phm_light_load`` and ``top_phm_light`` reach diode emulation and
       skipped periods, and ``top_phm_light`` leaves light load at 40 A on the
       scaled current. No test checks the scaled or zeroed currents by value.
   * - DR-17
     - medium
     - A forced pulse (a transient force-on that ended soon after it began) ended
       before min on, because min on was timed from the scheduled leading edge only.
     - Min on is timed in each phase from the actual high-side turn-on, whatever
       caused it, and only blanking and protection cut it short. A requested on-time
       below min on plus dead time is skipped.
     - ``dpwm_unit`` (min on at the pins) and ``top_atr_short_force`` (events of
       one cycle, min on checked at the pins).

Review of the start preload, power good, current sampling and serial recovery
------------------------------------------------------------------------------

Four later changes altered the plan: the start preload of Vout / Vin with the
shaped end of soft start, the power-good delay and filter, the current trigger
ahead of mid on-time, and the I2C bus timeout with the fast-VID glitch filter.
Their specification was reviewed in the same way, from the requirements and the
specification alone, before the changes were merged. Findings still open are in
the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 8 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-18
     - high
     - At the reset values the power-good filter (400 samples) outlasts the
       assertion delay (1,024 cycles). After one in-band sample and then samples
       at -60 mV, ``pgood`` rose 1,026 cycles later on an output that had been
       out of band for 127 samples, and the retry count was cleared.
     - The filter applies only once ``pgood`` is high. During the delay an
       out-of-band sample ends the qualification at once.
     - The power-good checker (an out-of-band sample in the delay ends the
       qualification) and ``top_pgood_delay``.
   * - DR-19
     - medium
     - During the 12.8 us integrator hold after the regulate preload only the
       PD path acts, with a loop gain of about 3 on the eight-phase set. A
       load-line step of 60 mV leaves about 15 mV of error, and a +200 mV
       fast-VID step at power good leaves 49 mV, above the insertion level.
     - The hold is driven by the reference unit and ends on a target write, on
       a droop move of more than 8 codes, after 64 samples in a row within
       4 mV, or when the rail leaves regulate. The regulate preload is the duty
       of the target less the droop.
     - ``ref_smoke`` (each way of ending the hold, a regulate preload with
       droop), the reference checker in every test, ``comp_unit`` (random hold
       windows), ``top_restart_loaded`` (the 120 A band) and
       ``top_move_settle`` (a load-line step and a fast-VID step in the
       hold, each repeated after it). That test fails, because every move,
       inside the hold and after it, settles slower than its 10 us bound
       (known issues of the README).
   * - DR-20
     - medium
     - A start no more than 16 codes below the boot target gets no soft-start
       preload and runs from duty 0 until regulate, which is 6.4 to 25.7 us
       with the taper. A 20 A load with the shortest off time falls in this
       window.
     - A soft start that made no request at its entry requests the preload
       once the measured output falls more than 16 codes below the boot
       target, so an unloaded output is not pumped up and a loaded one gets its
       duty after a sag of about 8 mV.
     - ``ref_smoke`` (starts on a sag), the reference checker in every test,
       and ``top_restart_near_target`` (restarts at 20, 8 and 4 A, at least
       one within 16 codes of the boot target).
   * - DR-21
     - medium
     - The sag bound of a loaded restart gave no off time. At the reset off time
       of 1 ms a 60 A load drains the output to 0 V, and the bound cannot fail.
     - The bound is stated for ``hiccup_time`` 4 (3.2 us).
     - ``top_restart_loaded``.
   * - DR-22
     - medium
     - A pulse cut before its trigger gives no current sample, so a rail whose
       every pulse is cut keeps its last reading. A soft start into a short with
       ``cbc_count`` 0 leaves averaged and total OCP blind for the whole soft
       start.
     - A pulse cut by its stage flag fires its current trigger at the cut, and a
       request that meets the flag is kept until the ADC accepts it. The reading
       is the stage current 2 cycles after the turn-off, at or near the stage's
       limit, so averaged and total OCP act on it. Telemetry and balance read the
       same true sample, high by at most half the ripple in a flagged period.
     - ``dpwm_unit`` (trigger at the flag), ``afe_smoke`` (kept requests and
       their readings), the bound checkers of vgv_dpwm and vgv_afe in every
       test, the proofs ``dpwm_phase`` and ``afe_iadc``, and
       ``top_start_into_short`` (a soft start into a short with
       ``cbc_count`` 0).
   * - DR-23
     - low
     - A bus timeout in the acknowledge of the PEC byte leaves the write made while
       the master sees no acknowledge, so a repeated one-shot write acts twice.
     - The interface specification states the outcome and tells software to read
       back before it repeats such a write.
     - ``top_host_i2c_timeout`` (a hang in the acknowledge of the PEC byte keeps
       the write).
   * - DR-24
     - low
     - A transient event within 26 cycles of regulate entry keeps the start preload
       pending, and its DUTY frame after the event clears the PD history that the
       handback relies on.
     - A frozen frame takes a pending DUTY preload into the integrator and runs
       the PD filter as usual, so the handback resumes from the preloaded duty
       with the history of the event. A KEEP preload that meets the event is
       dropped, because the handback stands in for it.
     - ``comp_unit`` (start and KEEP preloads just before and inside events,
       bit-exact against the model), the compensator checker and
       ``top_atr_regulate_entry`` (an insertion within 26 cycles of regulate
       entry, with the eight on-times after it against the model).
   * - DR-25
     - low
     - The soft-start request flag ``M < boot_target - 16`` wraps for a boot
       target below 16 if read as a 12-bit difference.
     - The note writes it as ``M + 16 < boot_target`` without wrap, as the design
       compares it.
     - No test sets a boot target below 16.
   * - DR-26
     - low
     - With edge plus dead time exactly 96 fine steps the sample lands 16 fine
       steps after the centre, outside the stated window, and a dead-time commit
       at a wrap moves the centre of a pulse that spans it.
     - The modulator note says "at most 96". Each phase keeps the turn-on delay
       of its pulse by the gate's rule once the gate has turned it on, so a
       commit inside a pulse leaves its trigger on the centre. A commit between
       the trigger and the turn-on of a short pulse with a long dead time still
       moves the centre.
     - ``dpwm_unit`` (dead-time commits a few cycles after leading edges) and
       ``vgv_sample_checker`` in every top-level test, which judges a pulse
       that spans a commit and leaves out only the case above. No top-level
       test commits a dead time while the rail runs.
   * - DR-27
     - low
     - A test-plan row still checked power good against the samples two cycles
       earlier, and the checker text left the rise cycle ambiguous.
     - Row and text give the rise at n + 2 + 256 x DELAY.
     - ``top_pgood_delay``.
   * - DR-28
     - low
     - At 25 MHz and 40% duty a 6.25 ns fast-VID glitch in a 16 ns half period is
       rejected only within 0.375 ns of an edge, and the filter test places its
       glitches in 30 ns halves only.
     - The interface specification says a glitch must leave 9.4 ns of level on
       one side, so in a 16 ns half a 6.25 ns glitch starts at most 0.35 ns after
       the opening edge or ends at most 0.35 ns before the closing one. The filter
       test now places its glitches there as well.
     - ``top_host_fvid_filter`` (16 ns halves at 40% and 60% duty, on the clock,
       on data and on both, 0.1 and 0.35 ns from either edge).

Review of the integrator hold, the light-load wait and the cut-pulse sample
---------------------------------------------------------------------------

Three later changes were reviewed in the same way after they were merged:

- the integrator hold that the reference unit drives, with the regulate
  preload of the target less the droop and the frozen frames that take a
  start preload,
- the wait of the regulate preload for a table without light load, and the
  KEEP preload dropped in a transient event,
- the current sample of a pulse cut by its stage flag.

The cut-pulse sample gave no finding. DR-31 was found while the light-load
wait was checked, and it does not depend on the changes. DR-29, DR-30 and
DR-31 are fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 8 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-29
     - medium
     - A restart ends soft start at 0.8 V with light load still applied, and
       a target of 1.0 V is written in the wait for the table without light
       load, which lasts up to one period. The late request preloads the duty
       of 1.0 V while the reference, at the reset slew of 10 mV/us, is still
       about 180 mV below it. Its hold counts only writes after the request,
       so it keeps the integrator for the full 12.8 us. With the PD path
       alone (loop gain about 3) the output heads for a quarter of that
       offset, about 45 mV above the reference and past the unload level, and
       the error stays out of the 4 mV band for the whole hold.
     - A late request takes M from the DAC code of its cycle (the reference
       less the droop), and a target write from the regulate entry to the
       late request gives no hold, as a write in the cycle of the request does.
     - ``ref_smoke`` (a register and a fast-VID write in the wait, with the
       late preload, its duty and the hold against the model) and the
       reference checker in every test. ``top_light_target_wait`` makes the
       case at the top level with a register and a fast-VID write.
   * - DR-30
     - low
     - A KEEP request is dropped only in a cycle with ``active`` high. When
       the full-count table of an insertion from light load or a shed count is
       applied at a wrap in the last cycle x - 1 of the event, or in the
       cycles before the first sample after it (x to x + 6 after an exit by
       the band), the KEEP request of the cycle after the ack is latched. The
       first frame after the event then runs as KEEP instead of the handback,
       which moves the PD part of the event into the integrator and seeds the
       PD history from one sample, the case the KEEP rule was meant to remove.
       At P = 640 this window is about 1% of such events.
     - A KEEP request is also ignored, and a pending one cleared, from the end
       of an event up to and including the cycle in which the first frame
       after it starts, so that frame is always the handback.
     - ``comp_unit`` (KEEP requests at every offset from the last cycle of an
       event to 20 cycles after it, against the model, with one ignored after
       the event, one in the cycle of the first frame and one taken later
       required) and the compensator checker in every test, which asserts
       that the first frame after an event is never KEEP.
       ``top_light_keep_exit`` applies the full-count table of an insertion
       from light load across that window at the top level.
   * - DR-31
     - medium
     - The wait for a table without light load keeps the forced-CCM duty
       out of diode emulation only at a restart. A light-load entry gets a
       KEEP preload, which keeps that duty, and it then pumps the output up
       in the same way. With eight
       phases at 2 A, ``light_en`` set, ``auto_en`` 0, the reset light levels
       and dwell, a matched ``de_ratio`` and the eight-phase set, the output
       rose to 54 mV above the DAC code within 15 us of the light-load apply,
       42 us after regulate entry. The charge current of about 30 A then
       passed the exit level, forced CCM took the output to 80 mV below the
       DAC code, and power good fell 32 us after the apply. The same start with
       ``light_en`` clear stays within 32 mV above and 4 mV below.
     - A light-load entry requests a DUTY preload of the minimum pulse at the
       period of the table instead of KEEP, so every phase fires once in
       diode emulation and the integrator winds up from below the duty that
       the load needs. In light load a skipped leading edge also ends a LOW
       rest. A DUTY preload of 0 had been tried alone. Its skipped on-times
       left the phases that last fired in forced CCM on their low sides, the
       output fell 19 mV at 0 A and ended 8.9 mV high after the integrator
       caught up, and in ``top_vid_down_light`` those phases sank the charge
       of the falling ramp, so it no longer paused. With both changes the
       output stays within 23.1 mV below and 10.3 mV above the DAC
       code at 0, 2 and 10 A, power good holds, and over the last 50 us the
       output is within 4.8 mV of it.
     - ``top_light_entry_0a``, ``top_light_entry_2a`` and
       ``top_light_entry_10a`` (default build), ``top_vid_down_light``, the
       phase-manager checker in every test (kind and duty of every preload),
       ``top_light_restart`` (the edge checker takes the DUTY preload of the
       entry) and ``dpwm_unit`` (a skip in light load ends in TRI).

Review of the light-load entry preload and the shaped regulate ramps
--------------------------------------------------------------------

Two later changes were reviewed in the same way:

- the DUTY preload of the minimum pulse at a light-load entry, with the
  skipped leading edge that ends a LOW rest in light load, after it was
  merged,
- the shaped regulate ramps with their own taper shift (``vid_taper``),
  before they were merged.

We worked the entry through acks around the start and the end of a transient
event, a bank swap, a period change and a ``min_on`` or ``dead_rise`` commit at
the ack, a stop from light load, a fault or hiccup with the preload pending and
load steps in the periods after the entry. A trial bench outside the suite
stepped the load at set offsets from the offer of the light table. The bank
swap, the period change, the commit (which lands at the wrap of the ack and is
seen only after it), the stop and the reset gave no finding. The shaped ramps
were worked through writes from both sources and a reversal inside the taper,
the falling-ramp pause, a load-line move, a ``vid_taper`` commit in a ramp, a
stop from a shaped ramp, every shift, and ``ramp_busy``, ``settled`` and power
good over the added time. Only the larger shifts gave a finding. DR-33 was
found while the entry was checked, and it does not depend on the changes.
DR-32 to DR-35 are fixed, and the edge checker of the top-level bench
follows the exit preload of DR-33 and drops a phase-manager DUTY that an
event start clears.

.. list-table::
   :header-rows: 1
   :widths: 6 8 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-32
     - high
     - Eight phases at 2 A, ``light_en`` set, ``auto_en`` 0, the reset light
       levels and dwell, the engine armed at its reset levels and P = 640.
       The light request is taken at a wrap W and its table is offered. A
       250 A step 20 to 500 cycles after the offer starts an insertion that
       ends by the band within 100 cycles, before the ack at W + 640. The
       event has cleared the requested light flag, but ``active`` is low at
       the ack, so the request is DUTY with the minimum pulse (513). Its
       frame sets the integrator to 0.78% and clears the PD history of the
       event, and the rail runs a period in diode emulation under the new
       load before the full-count table follows. In the trial bench all seven
       step times got the DUTY and 4 to 7 insertions, and in four of them
       averaged OCP at its reset level shut the rail down 23 to 43 us after
       the step. With the step at 560 or 600 cycles the event covers the ack,
       the request is KEEP and the rail recovers after one insertion. An event
       that starts between the DUTY request and its frame does the same
       through the first frozen frame, which takes a pending DUTY.
     - Phase manager fixed. An entry requests DUTY only when its ack comes
       with ``active`` low and the requested light flag is still set in the
       cycle after the ack, so an exit on current or any other exit condition
       in the ack cycle gives KEEP (Phase manager, Compensator preload). The
       checker and the model take the same rule. Before the compensator
       half, a step 1 to 3 cycles before the ack, with the event from 5 to
       7 cycles after the request, still tripped averaged OCP 33 to 43 us
       after the step in the trial bench. Steps from 20 to 500 cycles after
       the offer, and 5 cycles before the ack with the event covering it,
       get KEEP and one insertion. Compensator fixed as well. In the cycle
       in which ``active`` rises, a pending phase-manager DUTY is cleared and
       a phase-manager DUTY request is ignored, while a start preload stands
       (Compensator, Preload).
     - ``top_light_step_offer`` (steps 20 to 500 cycles after the offer),
       the preload-kind assertion of the phase-manager checker in every
       top-level test, and the light-load tests. ``comp_unit`` and
       ``comp_smoke`` make the event start before, at and after a
       phase-manager DUTY, with and without a start preload pending, and
       the compensator checker asserts that the next frame takes no dropped
       DUTY. ``top_light_step_ack`` steps the load 3, 2 and 1 cycles before
       the ack. Error samples come every 8 cycles, and the sample that starts
       an event runs a normal frame before ``active`` rises, so only a sample
       in the cycle before the request can start an event that meets a
       pending DUTY (the 3 and 2 cycle steps). At 1 cycle the DUTY frame runs
       before the event, and the exit preload of DR-33 repairs the handback.
       Each step gives one insertion with power good held.
   * - DR-33
     - high
     - The same rail with a 250 A step from 5 cycles to 100 us after the light
       table has applied. The integrator that the event holds and hands back
       is the duty of diode emulation, and after every exit the on-time
       restarts from 230 to 360 fine steps, against about 1450 that the load
       needs in forced CCM. The output sags back to the insertion level within
       about 10 us and the engine fires again. Over 14 step times the engine
       fired 3 to 10 times, and in nine of them averaged OCP shut the rail
       down 26 to 52 us after the step and power good fell. The same step
       without light load gave one insertion. A 60 A step gave 15 insertions
       in 80 us, against none without light load. Because the entry now
       preloads the minimum pulse, this holds from the first period after
       the entry.
     - Fixed. A light-load exit of a rail in regulate requests a DUTY preload
       of the DAC code over Vin from the divider of the start preload, 19
       cycles after the KEEP of the phase manager, when ``active`` was high
       in at least one cycle since the light table was applied. The first frame after the
       request takes it, frozen or not, so the handback resumes from that
       duty (Sense, reference and phase table, Start preload). Every step of
       the case now gives one insertion, with power good held and the output
       within 6 mV of the DAC code 30 to 50 us after the step. Any other
       exit, on current or by the host, keeps the KEEP. At the exit on
       current one phase in diode emulation holds the output 29 to 38 mV
       low, and a DUTY frame there cleared the PD history and overshot into
       averaged OCP on that phase.
     - ``top_light_step_after`` and ``top_light_step_ack`` (exits after an
       event, one insertion per step), and ``top_phm_light`` and
       ``top_phm_light_load`` (exits on current). ``ref_smoke`` makes exits
       in regulate with an event, without one and with ``active`` high only
       outside light load, an exit again within 18 cycles and a stop at the
       exit, and the reference checker asserts the request rule in every
       test.
   * - DR-34
     - low
     - An entry acked in cycle a with ``active`` low, with an event that
       starts from a + 1 up to the first frame after the request. The
       compensator takes the DUTY in the first frozen frame. The light tests
       take the kind from the event state of the request cycle a + 1 and
       report a request at the edge of an event as an error, and the edge
       checker lets only a frame that is not frozen take a phase-manager
       preload. Such a run fails although the design follows the
       specification.
     - Fixed. The light tests take the kind from ``active`` at the ack and
       from the requested light flag after it, and follow a DUTY whether or
       not an event starts. A frozen frame of the edge checker takes a
       phase-manager DUTY as it takes a start preload, and since the
       compensator clears such a DUTY at the start of an event (DR-32), the
       edge checker drops it in the cycle in which ``active`` rises.
     - ``top_light_entry_0a``, ``top_light_entry_2a``,
       ``top_light_restart``, ``top_light_keep_event``,
       ``top_light_keep_exit`` and ``top_light_step_ack``.
   * - DR-35
     - low
     - ``vid_taper`` takes 0 to 15, but the added time is given for 6 only.
       The shaped step starts about 2^k steps before the target and never
       falls below s / 16, so a ramp ends up to about 2.8 x 2^k updates
       later, and at most 16 times slower than the plain ramp. Recomputed
       from the rule at ``vid_taper`` = 15, a 100 mV register ramp at the
       reset slew of 10 mV/us takes 160 us instead of 10 us, a 50 mV ramp at
       1 mV/us runs at 0.0625 mV/us for 803 us, and a 100 mV fast-VID move
       at 50 mV/us takes 32 us instead of 2 us. At 9 the register ramp takes
       45 us. ``ramp_busy``, ``settled`` and the fast-VID alert follow that
       time. ``ss_taper`` has the same range.
     - Fixed. A value above 8 acts as 8 for both shifts (Registers, Sense,
       reference and phase table).
     - ``ref_smoke`` runs a register ramp, a fast-VID ramp and a soft start
       at a shift of 15 and expects the updates of a shift of 8.
       ``ref_vid_taper`` times regulate ramps at shifts 0, 1, 6, 8, 9 and 15
       and soft starts at 0, 8 and 15 against the reference model. The
       reference checker asserts the limit in every cycle of every test.

Review of the paths between units in layout
-------------------------------------------

The first layout of the modulator alone failed setup on a path that no unit
test or full-size synthesis shows, because the full block has no port delays
between units. We listed every interface signal that its sender forms in logic
and checked that no such signal is used in logic by a unit that passes it on
in the same cycle. Only ``pwm.mid_on`` did so. The first layout of the
compensator then failed on a signal that the sender formed in logic and the
receiver used deep in its own logic (DR-37).

.. list-table::
   :header-rows: 1
   :widths: 6 8 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-36
     - medium
     - ``vgv_dpwm`` laid out alone with the SDC of the project. The modulator
       formed ``pwm.mid_on`` from ``safe.safe`` in the same cycle, and
       ``safe.safe`` is formed in logic in protection, so one path ran through
       logic in protection, modulator and front end. With half of the cycle
       on each side of an interface signal formed in logic, the modulator had
       no time for it and failed setup by 333 ps at WC. A 40/20/40 split of
       the cycle then left protection 5 ps short at WC.
     - Fixed. The modulator forms ``mid_on`` without ``safe``, and the front
       end, which sees ``safe`` and ``cut`` itself, ignores a trigger under
       ``safe`` without ``cut`` and does not count it as a drop (Modulator,
       Sense, reference and phase table). The SDC gives every signal formed
       in logic half of the cycle on each side again.
     - ``make pnr-dpwm``, ``make pnr-prot`` and ``make pnr-afe``, the
       modulator and front-end properties of ``make formal`` with the
       deliberate fault F35, ``dpwm_unit`` (safe without cut in the cycle of
       a due trigger) and ``afe_smoke``.
   * - DR-37
     - medium
     - ``vgv_comp`` laid out alone. The reference unit decoded ``rail.run``
       from its state register, so the SDC gave it half of the cycle on each
       side, and the compensator gates the operands of its multiply lane with
       ``run`` ahead of the product and the sum. That path failed WC setup by
       30.4 ps from ``rail_if.run[1]`` to the low half of the lane.
     - Fixed. The reference unit drives ``run`` and ``ss_done`` from flops
       loaded with the decode of the next state, so both change in the same
       cycles as before, and the SDC lists only ``rail.hold`` among the
       reference outputs formed in logic.
     - ``make pnr-comp`` and ``make pnr-ref``, and every test that checks the
       edge registers bit-exactly against the model (the run flag gates the
       lane in each of them).

Findings of later simulation runs
---------------------------------

A run made to explain the lowest phase current of a stop showed a fault that
the reviews above had missed, because it needs a fast stop ramp and the
forced-CCM rest of the phases that fire last in a period (DR-38). The balance
test at ``gain_shift`` 7 had failed since it was written (DR-39). A sweep of
every top-level test over seven other draws of the bench plant found one gap
in the design (DR-40), which is fixed. Its other failures were bounds of the
bench that the test plan now derives. Stating the rule of a hiccup restart
into a short showed that a retry limit lowered below the count never latched
(DR-41).

.. list-table::
   :header-rows: 1
   :widths: 6 8 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-38
     - medium
     - Default build, bench plant, one-pole default set. Rail 0 at no load in
       forced CCM is stopped at ``ss_slew`` 50. The skip flag rises 281 to 297
       cycles into the stop, while phases 4 to 7 are still in the forced-CCM
       low interval that they began in regulate. A skipped period ended a LOW
       rest only in light load, so these phases kept their low sides on for
       the whole stop and sank -23 to -28 A, and the output fell from 0.800 V
       to 0.747 V. ``top_restart_charged`` did not see it, because it counts a
       phase current only after the first trailing edge of the phase in the
       stop and checks the output only after the restart.
     - Fixed. A skipped leading edge in DE mode (soft start, stop and light
       load) ends a LOW rest, and the phase is TRI from the next cycle
       (Modulator and output stage, Off states). In the same run phases 4 to 7
       go TRI at -6.6 to -9.3 A, and the output stays at 0.798 V. The
       ``light`` input of the phase scheduler is no longer used and was
       removed.
     - ``top_stop_fast`` (without the fix phases 4 to 6 stay LOW through
       their skipped periods and reach -25.1 A, with it the lowest phase
       current is -11.2 A and the output falls by 4.3 mV), ``dpwm_unit``
       (a stop entered with the phases LOW from forced CCM), the assertion
       ``a_skip_ends_rest`` of the phase checker, and the proof
       ``p_skip_rest`` with its deliberate fault F36.
   * - DR-39
     - medium
     - ``top_phm_balance_gain7``, both builds. At ``gain_shift`` 7 the worst
       phase was 4.26% from its share in one period between 400 us and 1 ms
       (bound 4%). A one-LSB toggle of the error sample moves every pending
       trailing edge by q_v, about 39 fine steps, and the toggles stay on the
       same phases for about 170 us, longer than the balance integral needs to
       answer, so only the proportional term held them.
     - Fixed. The modulator reports the deviation of each pulse from the
       rail's mean on-time, and the balance filters it over 16 rounds into a
       third term of the trim (Phase balance, "On-time offset filter").
       The trims of a rail then sum to at most 3 N_a + 4 in magnitude.
     - ``top_phm_balance_gain7`` (2.06% at 400 us, worst period 2.34%, both
       builds), ``bal_unit`` against an integer model checked from the note
       alone, ``dpwm_unit`` (every pulse deviation against a model), and the
       bound on the trim sum in the balance checker.
   * - DR-40
     - medium
     - ``top_light_step_after``, default build, four of seven other plant draws.
       A 250 A step five cycles after a light-load table applies starts an
       event that ends about 0.4 us later, before the full-count table
       applies, so the handback resumes from the diode-emulation duty and the
       exit preload of DR-33 arrives only about 2 us after the step. The
       output sags again, a second insertion fires (bound one), and the output
       leaves its 6 mV band by up to 1.5 mV. On the suite's draw the sag stops
       6 mV short of the insertion level.
     - Fixed. The reference unit requests the forced-CCM duty (DAC code over
       Vin) in the first cycle of an event of a rail in regulate with the
       light table applied, and a frozen frame takes it, so the handback
       resumes from it (Sense, reference and phase table, Start preload).
       The exit that follows makes no request, and the compensator ignores
       its KEEP while the new ``event_preload`` flag is high (Compensator,
       Preload). With the DUTY of DR-33 kept at that exit, a 60 A step
       overshot by up to 30 mV and left the 6 mV band 30 us later on three
       of four draws, the suite's among them. With only the KEEP it fired
       the engine five to seven times. Each 250 A step now gives one
       insertion with at most 4 mV of overshoot on all eight draws.
     - ``top_light_step_after`` on the suite's draw and on seeds 2 to 4 of
       the suite's bench and 1 to 4 of a ``COVERAGE=0`` bench (one
       insertion per step, band held), ``top_light_step_after_plant1`` and
       ``_plant2``, ``ref_smoke`` (directed cases of the event request and
       its cancellation against the model), the edge checker, which expects
       every start strobe of the rule in every top test, and the reference
       and compensator checkers, which assert the event request,
       ``event_preload`` and the ignored KEEP in every test.
   * - DR-41
     - medium
     - Hiccup with ``retries`` 0 on a fault that stays, so the retry count
       climbs, and PROT_RESP committed with ``retries`` 2 once the count has
       reached 5. The latch compared the count with ``retries`` for
       equality, so the count never met the new limit and the rail retried
       without end until power good or a fault clear.
     - Fixed. A shutdown latches when ``retries`` is not 0 and the count is
       at or above it (Protection, Responses). The notes now also state what
       a restart into a fault or into the current that a short left does
       (a new counted and logged shutdown) and how to choose the off time
       against the decay of a short.
     - ``prot_unit_retry`` (the limit lowered in an off time, at its end and
       after the count has stopped at 15) and ``top_prot_retry_lower``, both
       of which fail with the equality, the retry assertions of the
       protection checker, and ``top_prot_short`` on three plant draws.

Findings of a later review of the ports and constraints
-------------------------------------------------------

A review of the start from a charged output, of the I2C timing against the
bus specifications and of the SDC found three faults that no test had shown.
The tests written for the first of them then showed a fourth (DR-45), the
same cause in light load showed a fifth (DR-46), and the same start on the
range coefficient set a sixth (DR-47).

.. list-table::
   :header-rows: 1
   :widths: 6 8 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-42
     - high
     - Rail 0 with eight phases, boot target 0.8 V, no load, output charged
       to 0.95 V, enabled once pre-bias tracking has settled. Soft start
       ramped the reference down until the error reached -129 mV, then
       skipped every falling update. Diode emulation cannot sink current,
       so the rail stayed in soft start with ``pgood`` low and no fault for
       as long as the output stayed charged, and a rail 1 sequenced after it
       waited with it.
     - Fixed. A falling update paused in soft start ends soft start, as the
       same update ends a stop, so forced CCM and the falling pause of
       regulate take the output down (Sense, reference and phase table,
       Reference and updates, Sequencing).
     - ``top_start_above_boot`` and ``top_start_above_loaded`` in both
       builds, which fail on the old rule at the end of soft start (their
       6 mV band after regulate is missed, known issues), ``ref_smoke`` and
       the reference checker.
   * - DR-43
     - medium
     - Any acknowledge or changed read bit of the I2C target. ``sda_oe``
       changed 19 cycles (59.4 ns) after the SCL fall at the pin, while the
       I2C-bus and SMBus specifications ask for a data hold of at least
       300 ns, so on a bus whose SCL falls slowly another device could take
       the change for a start or stop.
     - Fixed. ``sda_oe`` changes 100 cycles (312.5 ns) after the SCL fall at
       the pin, below the 0.45 us data-valid time of Fast-mode Plus, and the
       minimum SCL low time is 108 cycles (Interface, I2C target, Sampling
       and timing).
     - ``host_serial``, which checks every ``sda_oe`` change at the pins,
       the I2C hold monitor of the top bench in every test with the I2C
       target, and the I2C checker.
   * - DR-44
     - medium
     - The SDC made the stage-fault, I2C and fast-VID pins false paths with
       no bound, so synthesis and layout checked no delay from them and
       could give ``fvid_clk`` and ``fvid_data_in`` any skew and a stage flag
       any delay to its first flop.
     - Fixed. Each of these pins must reach its first synchronizer flop
       within a quarter of the cycle (781 ps) at every corner, as a
       datapath-only maximum delay, with a minimum delay of 0 (Interface).
     - ``make pnr-prot`` and ``make pnr-host`` (asynchronous pin slack per
       corner) and ``make synth``.
   * - DR-45
     - medium
     - Rail 0 with eight phases regulating at 0.95 V (TARGET 1900) with no
       load. One error sample of -256 mV starts a hiccup (LATCH_OFF 0,
       OVP_LOW 0, HICCUP_TIME 4). The restart finds the output at 0.949 V,
       and soft start ends at its paused falling update with the reference
       about 129 mV below the output. The integrator hold of 4,096 cycles
       ended with the output still about 14 mV above the DAC code, the
       integrator then wound down, and the output fell to about 0.793 V and
       was up to 6.9 mV from the DAC code from 20 to 30 us after regulate,
       against the 6 mV band of a restart. A soft start into an output
       charged above the boot target missed the band in the same way.
     - Fixed. The hold after a soft start that ended at a paused falling
       update lasts up to 8,192 cycles and also ends at the first sample
       with ``err`` >= 0, so the integrator keeps the duty of the target
       until the output has come down to the DAC code (Sense, reference and
       phase table, Integrator hold after soft start).
     - ``top_start_above_boot``, ``top_start_above_loaded`` and
       ``top_restart_above`` in both builds, the hold cases of ``ref_smoke``
       and the reference checker.
   * - DR-46
     - high
     - Rail 0 on phases 0 and 1, P = 640, regulating 0.8 V with no load and
       the light table applied (PHM_CTRL AUTO_EN 0, N_MAX 2, N_MIN 1, DWELL 1,
       PHM_LIGHT LIGHT_EN 1, DE_RATIO 112, light levels 80 and 200). TARGET
       is written to 1100 at a slew of 20 mV/us. Diode emulation cannot sink
       current, so the output stays at 0.802 V, the reference pauses at code
       1346 with the error at -129 mV, and nothing ends light load. The ramp
       never ends, ``settled`` never pulses and power good stays low. The
       same happens with the transient engine armed at an unload level of
       200 mV.
     - Fixed. A falling update paused in regulate raises ``fall_hold`` of
       the rail, which stays until the ramp has ended and the error has
       settled in the hold band. The phase manager leaves light load under
       it as at a transient event and makes no light request while it is
       high, and the exit asks for the duty of the DAC code (Sense, reference
       and phase table, Reference and updates). Ending light
       load alone was not enough, because the phases leave diode emulation
       resting TRI and every on-time at that error is below the minimum
       pulse, so no phase switched. In forced CCM a skipped leading edge now
       rests a phase LOW once it has fired since ``run`` rose, so the low
       sides take the output down (Modulator and output stage, Off states).
       DR-47 extends this to phases that have not fired while ``fall_hold``
       is set.
       Ending light load at the start of every falling ramp did not help, and
       a fast loaded fall then undershot into UVP. With the KEEP at the exit,
       or with the flag ending at the first sample inside the band,
       ``top_vid_down_light`` undershot into UVP or returned to light load
       with the output 8 to 15 mV high.
     - ``top_light_fall_idle``, ``top_light_fall_armed``,
       ``top_light_fall_loaded``, ``top_light_fall_rail1``,
       ``top_light_fall_small``, ``top_vid_down_light`` and their plant draws,
       ``ref_smoke`` (the flag through a pause, a resume, the end of the
       ramp, an error outside the band and settling inside it, a light-load
       exit under the flag, and a stop), ``phm_offsets`` (the exit under the
       flag and no light request while it is high), ``dpwm_unit`` (LOW rests
       at skips in forced CCM right after light load, with the phases resting
       TRI) and ``dpwm_dead`` (its model rests LOW at a skip once the phase
       has fired), with the flag and rest assertions of the reference,
       phase-manager and phase checkers.
   * - DR-47
     - high
     - Rail 0 on phases 0 and 1 (one phase alike) with the range set (ki, b0,
       b1, a1, a2) = (40, 100663, -100409, 64712, 0) swapped in, P = 640,
       boot target 0.8 V, SLEW 20, SS_SLEW 5, light load and the engine off,
       other settings at reset, no load and the output charged to 0.95 V.
       The rail is enabled once Vin is known and pre-bias tracking has
       settled. Soft start ends at its paused falling update about 26 us
       after the enable (code 1643, error -129 mV). In regulate the PD term
       of the range set, whose b0 is about three times that of the
       eight-phase set, outweighs the regulate preload of the duty of 0.8 V
       (about 0.067), so every leading edge is skipped (1,974 in 2 ms). A
       phase that had not fired kept its TRI state at a skip, and the gate
       kept it TRI behind its hold flag, so no phase sank current. The
       output stayed at 0.950 V, and 2 ms after the enable the rail was in
       regulate with ``ramp_busy`` set, no ``settled``, power good low and
       PROT_STAT 0. A rail 1 sequenced after it would wait. Light load on
       (N_MAX 2, N_MIN 1) gave the same. The eight-phase set on four or
       eight phases fires and takes the output down.
     - Fixed. In forced CCM a skipped leading edge also rests a phase that
       has not fired LOW while ``fall_hold`` of its rail is high, and the
       modulator marks that skip with the new strobe ``fall_low``. The gate
       clears its hold flag on ``fall_low`` as on a leading edge, so the low
       side turns on after ``dead_fall``, with safe, a low enable and the
       cut flag still first (Modulator and output stage, Off states,
       Enables and protection). ``fall_hold`` rises at the first paused
       update in regulate, which follows a soft start that ends at a
       paused update (a first enable, a restart after a hiccup or a fault
       clear, rail 1 after its wait), and it ends once the ramp has ended
       and the error has settled, or when the rail leaves regulate (Sense,
       reference and phase table, Reference and updates).
     - ``top_start_range_1ph``, ``top_start_range_2ph``,
       ``top_start_range_8ph``, ``top_start_range_light``,
       ``top_restart_range_hiccup`` and ``top_restart_range_clear`` in both
       builds, ``top_start_range_rail1`` in the default build,
       ``dpwm_unit``, ``dpwm_smoke``, the bound checkers of the phase
       scheduler and the gate, and the proofs of ``vgv_dpwm_phase`` and
       ``vgv_gate_phase``.
