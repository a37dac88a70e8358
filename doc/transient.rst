Transient engine
================

Design
------

vgv_atr watches the trimmed error sample of each rail and acts on the phases
directly when the error or its slope crosses a threshold. A load insertion
forces every enabled phase of the rail high. An unload blanks every enabled
phase of the rail. While an event lasts the compensator of the rail is frozen,
and after it ends the compensator takes the loop back without a bump. The two
rails have separate engines with no shared state.

The engine reads the one trimmed sample register of vgv_afe, the same register
that the compensator reads, and registers its decision one cycle later. The
modulator and the output stage turn the decision into pin commands within two
more cycles, so the whole path from the port sample to the pins is 4 cycles.

We use the conventions of Modulator and output stage. Cycle n is the cycle in
which ``err_valid`` is high at the port, and the sample is in
``sample_if.err[r]`` with ``sample_if.valid[r]`` high in cycle n+1. For rail r,
an enabled phase of the rail is a phase k with ``cfg.phase[k].enable`` set and
``cfg.phase[k].rail`` equal to r, whether or not it is in the rail's active
mask. Settings come from ``cfg.atr[r]`` of the cycle in which they are used.
The length of an event is the exception. It is fixed by MAX_TIME of the cycle
before the event starts (n+1 for an event that starts in n+2), so a commit of
MAX_TIME that first shows in the start cycle or later does not change it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``clk``, ``rst_n``
     - in
     - clock, synchronous active-low reset
   * - ``sample_if`` (vgv_sample_if.sink)
     - in
     - ``valid``, ``err`` and ``stale`` per rail
   * - ``rail_if`` (vgv_rail_if.sink)
     - in
     - ``run`` and ``ss_done`` per rail
   * - ``cfg_if`` (vgv_cfg_if.unit)
     - in
     - ``atr`` record per rail
   * - ``atr_if`` (vgv_atr_if.atr)
     - out
     - ``force_on``, ``blank``, ``blank_low``, ``active``, ``full_phases``
       and ``settle`` per rail, each straight from a register
   * - ``stat_if`` (vgv_stat_if.atr_out)
     - out
     - ``atr`` status record per rail

The parameter ``RAIL1_EN`` removes the engine of rail 1, whose outputs are then
0.

Registers
---------

The settings sit in the shadowed registers ATR_CTRL, ATR_LEVEL and ATR_TIME of
each rail block and reach the engine at a commit. The event counters are in
ATR_STAT. Bit positions and reset values are given in Register map.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Unit
     - Use
   * - ATR_CTRL.ENABLE
     -
     - The engine of the rail can be armed.
   * - ATR_CTRL.BLANK_LOW
     -
     - Blanked phases are LOW (low side on). At 0 they are TRI.
   * - ATR_CTRL.EXIT_BAND
     - mV
     - An event ends on a sample within this band.
   * - ATR_LEVEL.INS_LEVEL
     - mV
     - Insertion when the error is above it.
   * - ATR_LEVEL.INS_SLOPE
     - mV per sample
     - Insertion when the error rises by more than it.
   * - ATR_LEVEL.UNL_LEVEL
     - mV
     - Unload when the error is below its negative.
   * - ATR_LEVEL.UNL_SLOPE
     - mV per sample
     - Unload when the error falls by more than it.
   * - ATR_TIME.MAX_TIME
     - cycles
     - Longest event.
   * - ATR_TIME.LOCKOUT
     - cycles
     - Time after an event in which no event can start.
   * - ATR_STAT.INS_EVENTS
     -
     - Insertion events, saturating at 255.
   * - ATR_STAT.UNL_EVENTS
     -
     - Unload events, saturating at 255.

Every level, slope and band is an unsigned 8-bit magnitude. We expect
EXIT_BAND to be set below INS_LEVEL and UNL_LEVEL, which gives the hysteresis
between entry and exit. The engine does not check it.

Arming
------

The engine of rail r is armed in a cycle in which ``cfg.atr[r].enable``,
``rail_if.run[r]`` and ``rail_if.ss_done[r]`` are all high. Since ``ss_done``
is high only in the regulate state, the engine never fires during soft start,
during an ordered stop or while the rail is off.

In a cycle in which the engine is not armed, an event in progress ends (the
outputs are 0 in the next cycle), the lockout count and the previous sample
are cleared, and no event starts. The event counters are kept. They are
cleared only by reset. A restart after a fault therefore begins with a clear
engine, which is armed again once soft start completes.

Detection
---------

Let e be the sample of rail r in cycle n+1 (signed 9 bits, in mV, positive
when the output is low). The previous sample p is the last sample of the rail
seen while the engine was armed. It exists only when no cycle with
``sample_if.stale[r]`` high and no cycle in which the engine was not armed
has passed since that sample. A slope is evaluated only when p exists, so the
first sample after arming and the first sample after a stale window are
judged by level alone.

The compares are exact integer compares on signed values with the thresholds
taken as non-negative:

- level insertion: e > INS_LEVEL,
- level unload: e < -UNL_LEVEL,
- slope insertion: p exists and e - p > INS_SLOPE,
- slope unload: p exists and e - p < -UNL_SLOPE.

A level result takes precedence over a slope result, and a level may start an
event only while the engine is re-armed (see Exit and lockout). The sample is
an insertion when the level insertion holds with the engine re-armed, or when
the level unload does not hold and the slope insertion holds. It is an unload
when the level unload holds with the engine re-armed, or when the level
insertion does not hold and the slope unload holds. At most one of the two can
be true. With the engine re-armed this is the plain rule that a level result
wins over a slope result.

The sample starts an event when it is an insertion or an unload, the engine is
armed in cycle n+1, no event is in progress in cycle n+1 and the lockout count
is 0 in cycle n+1. The level and slope compares are formed in parallel and
registered together, so the event begins in cycle n+2.

Event timing
------------

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Cycle
     - Unit
     - Event
   * - n
     - port
     - ``err_valid`` with the sample past a threshold
   * - n+1
     - vgv_afe
     - trimmed sample registered, compares formed
   * - n+2
     - vgv_atr
     - ``force_on`` (insertion) or ``blank`` (unload) high, ``active`` high,
       counter incremented
   * - n+3
     - vgv_dpwm
     - requested state HIGH, or TRI or LOW on blanking, for every enabled
       phase of the rail
   * - n+4
     - vgv_gate
     - ``pwm_cmd`` HIGH, or no longer HIGH on blanking

During an event exactly one of ``force_on[r]`` and ``blank[r]`` is high, and
``active[r]`` is high. ``full_phases[r]`` is high in the same cycles as
``force_on[r]``. ``blank_low[r]`` is high in the same cycles as ``blank[r]``
when BLANK_LOW was set in cycle n+1, and 0 otherwise.

Exit and lockout
----------------

An event in progress in cycle x-1 ends, and every output of the rail is 0 from
cycle x, when in cycle x-1 any of these holds:

- a sample of the rail is valid and within the exit band. For an insertion
  that is e <= EXIT_BAND, and for an unload e >= -EXIT_BAND (signed compares,
  so a sample that has overshot to the other side also ends the event);
- ``sample_if.stale[r]`` is high;
- the event has been high for M cycles, where M is MAX_TIME of the cycle
  before the event started (n+1 for an event that starts in n+2), or 1 when
  that MAX_TIME is 0. An event that starts in cycle n+2 and ends by time alone
  is high in cycles n+2 to n+1+M;
- the engine is not armed.

The sample that starts an event is not tested against the exit band. A
sample in a later cycle of the event can only end it. It never starts a second
event or turns an insertion into an unload.

After an exit by the band, by time or by a stale flag, the lockout count is
loaded with LOCKOUT in cycle x and counts down by one per cycle. A sample in
cycle c can start a new event only when c >= x + LOCKOUT. With LOCKOUT at 0 a
sample in cycle x can start one. An exit by disarming clears the lockout count
instead.

The level compares are re-armed by hysteresis. An exit in cycle x leaves the
engine re-armed only when the sample of cycle x-1 is valid and past neither
level (-UNL_LEVEL <= e <= INS_LEVEL). Otherwise the engine is re-armed by the
first later valid sample past neither level, and that sample can itself start
an event by slope. Until then a level alone starts no event, while a slope
still can. The engine is re-armed in every cycle in which it is not armed, and
after reset.

We added the re-arm because an exit by time or by a stale flag can leave the
error past a level for a long time. On the bench plant a release to 20 A with
the blanked phases TRI leaves the output about 80 mV high for some 20 us,
since the phase currents stop at zero and only the load discharges the output.
Without the re-arm the engine blanked again at the end of every lockout, and
each blank stopped the low-side current with which the loop was pulling the
output down. With the re-arm one blank is followed by the linear loop.

The engine does not check that EXIT_BAND is below the levels. An exit by the
band from such a setting re-arms the engine only when the exit sample is also
past neither level.

Phases during an event
----------------------

Force
~~~~~

With ``force_on[r]`` high in cycle n+2, every enabled phase of the rail that
is not HIGH becomes HIGH in cycle n+3, subject to its min off, as a leading
edge with ``lead``. The skip flag and the active mask are ignored, and a
pending leading edge is used up. A phase that is already HIGH stays HIGH.
While force stays high no phase of the rail ends its pulse by its edge
register, and a crossing of a phase offset is dropped, because the forced
pulse stands for that period's pulse.

The output stage takes a forced leading edge by the command that the phase
shows in the cycle of the leading edge (n+3 without a min-off wait):

- TRI. The command turns HIGH at the time max((n+4) * 32, T + ``dead_rise``)
  in fine steps, where T is the time of the last turn-off, so in cycle n+4
  with fine code 0 when the phase has been TRI for at least ``dead_rise`` by
  the start of cycle n+4. This is the fast path, and it covers shed phases and
  phases at the end of a diode-emulation interval. A phase turned off more
  recently turns on exactly ``dead_rise`` after its turn-off.
- LOW. The command is TRI in cycle n+4 with fine code 0 and HIGH after
  ``dead_rise`` from the start of cycle n+4, which is cycle
  n+4+floor(``dead_rise``/32) with fine code ``dead_rise`` mod 32.

A phase inside its min-off interval takes its leading edge in the first cycle
L >= n+3 in which min off has passed and ``force_on`` of cycle L - 1 is still
high, and the rules above then apply with L in place of n+3. These two waits
(min off and dead time) are the only extensions of the 4-cycle bound. A phase
whose min off outlasts the event is not forced, because a forced edge after the
exit would act against the decision that ended the event. It fires next at its
own offset.

Scheduled leading edges keep the uniform rule of the output stage: the
command passes through TRI for ``dead_rise`` at every scheduled leading edge,
also from a phase that has been TRI for longer.

When force falls, each forced pulse ends by the trailing-edge rule, counted
from its own leading edge with the edge register of the phase. Since edge
registers are never below min on plus ``dead_rise``, a forced pulse that ends
just after it began still lasts min on at the pins. Only blanking and
protection cut a pulse short. A forced pulse is not limited by max on. After
the pulse the phase rests in LOW, or in TRI when it is not in the active mask.

Blank
~~~~~

With ``blank[r]`` high in cycle n+2, every enabled phase of the rail ends its
pulse in cycle n+3 regardless of min on. The requested state is LOW when
``blank_low[r]`` is high and TRI otherwise, for as long as blank stays high.
At the pins a HIGH command is TRI in cycle n+4 with fine code 0. With
``blank_low`` the command then turns LOW once ``dead_fall`` has passed. A
crossing during blanking is dropped, so each phase fires next at its own
offset and the phases do not restart in step. When blank falls, a phase left LOW goes to TRI in the next cycle
if the rail is in diode-emulation mode and stays LOW otherwise.

Protection overrides force and blank at the output stage, as for any other
request. A phase whose pulse was cut by its own stage flag is not forced. The
output stage keeps it off until its next scheduled leading edge, and a forced edge
does not end that cut (Protection, Cycle-by-cycle limit). The phase counts as
forced for the rail, but its pins stay in the safe state, and the 4-cycle bound
applies to the other phases only. Every other phase is forced within the bound,
including a phase that is held off after reset, a disable or a rail restart and
a shed phase whose cut has ended.

Compensator freeze and handback
-------------------------------

The compensator decides the mode of each sample in its port cycle t (cycle
n+1), from ``active[r]`` of that cycle:

- The sample that starts an event has ``active`` low in its cycle, so it is
  handled normally. Its on-time reaches the edge registers at n+4, and these
  are the held edges of the event.
- Every sample with ``active`` high in its cycle, including the one that ends
  an event by the band, runs a frozen frame. It sends no on-time and keeps the
  integrator, and the PD filter runs on its error as in a normal frame. The
  edge registers of the rail therefore do not change during an event, unless a
  phase table is applied.
- The first sample after the event is handled normally from the integrator
  saved at entry and the PD history of the event, so its duty is kf e + I + R,
  where R is the PD part left by the last frozen frame.
- From the exit on, ``settle[r]`` holds the integrator of every normal frame
  until the error is back inside both levels, for at most 4 M cycles, with M
  the MAX_TIME of cycle x-1. Every exit sets ``settle[r]`` afresh. It rises in
  cycle x unless the sample of cycle x-1 is valid with
  -UNL_LEVEL <= e <= INS_LEVEL, or that MAX_TIME is 0, and an exit that does
  not raise it clears it. It falls in the
  cycle after the first later valid sample in that range, and at the latest in
  cycle x + 4 M. It is 0 while the engine is not armed. The count runs on
  through a new event, and the exit of that event starts it again.

Settle ends at the levels and not at the exit band because a loop whose
integrator holds has a steady error. When the integrator of entry is a few
thousandths of duty away from the duty of the load, that error lies outside a
narrow band, and with settle ending at the band the rail sat 10 to 20 mV high
and fired again and again. The limit of 4 M cycles covers an integrator still
further away, for example after an event that starts just as soft start
completes.

The arithmetic of each frame is given in Compensator (Transient engine). After
an exit by a stale flag no sample arrives until the rail recovers, and the
phases run on the held edges. A coefficient-bank swap whose wrap falls in an
event takes effect at that wrap, so the frozen frames after it and the
handback use the new bank.

Phase manager
-------------

``full_phases[r]`` asks vgv_phm to return rail r to its full phase count, and
``active[r]`` tells it that an event is in progress. The response of the phase
manager is given in its own specification.

Build parameter
---------------

With ``ATR_EN`` at 0 vgv_atr is not generated. ``force_on``, ``blank``,
``blank_low``, ``active``, ``full_phases`` and ``settle`` are 0, the ATR
registers read as 0 and ignore writes, and the linear loop alone moves the
edges. The fast path of the output stage is then never taken, because no
leading edge is forced.

Assertions
----------

The bound checker vgv_atr_checker asserts for each rail:

- ``force_on`` and ``blank`` are never high together,
- ``active`` equals ``force_on`` or ``blank``, ``full_phases`` equals
  ``force_on``, and ``blank_low`` is high only with ``blank``,
- an event starts only in the cycle after a valid sample, with the engine
  armed, and with no event in progress and the lockout count at 0,
- no output is high in the cycle after a cycle in which the engine is not
  armed,
- a stale flag during an event ends it in the next cycle,
- an event lasts at most max(MAX_TIME, 1) cycles,
- a new event starts no earlier than LOCKOUT cycles after the last exit,
- the re-arm state follows its rule, and an entry from a sample past a level
  without the re-arm is a slope entry in the direction of that level,
- ``settle`` is 0 after a cycle in which the engine is not armed, and at an
  exit it is set unless the last sample of the event was inside both levels or
  MAX_TIME is 0,
- each counter moves by at most one per cycle and only at an entry of its
  kind.

Verification status
-------------------

We brought the engine up with two tests. Both step the rules of this note on the
engine's inputs and compare the engine outputs and counters with them in every
cycle.

- ``atr_unit`` (default build) drives vgv_atr alone with random samples, stale
  gaps, arming changes and settings, including a maximum time and a lockout of 0
  and counters past 255.
- ``top_atr_directed`` (both builds) runs the whole block against the plant. It
  also checks the pins of every enabled phase at n+4 on each event, with the
  dead-time and min-off extensions counted apart, and reads the counters back.

The checker above is bound in both. The results of the runs are given in the
README.

The handback against the reference model, the bank swap in the cycle of an entry,
a forced pulse that ends just after its turn-on and the transient latency over the
full set of steps are left to the transient tests written from this note.

After the re-arm and the settle interval were added we ran ``atr_unit``,
``comp_unit``, ``comp_float``, ``comp_smoke``, the nine ``top_atr_*`` tests,
``top_closed_loop``, ``top_load_step``, ``top_bank_swap`` and
``top_phm_fast_ramp``, the top tests in both builds. Every load step and
release of ``top_atr_steps`` now gives one event. Every test passes except
``top_phm_fast_ramp`` in both builds, which is in the known-failure list.
