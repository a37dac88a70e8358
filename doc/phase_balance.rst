Phase manager, light load and current balance
=============================================

vgv_phm decides how many phases each rail runs and whether the rail is in
light load, and hands the result to the table builder described under "Phase
table" in the sense and reference note. vgv_bal turns the phase currents into
a signed on-time trim per phase. The front end scales current samples taken in
diode emulation and drops results that arrive too late to describe their pulse.

Cycle n is the cycle in which an event is present at an input of the unit, and
a result "at n+k" is visible at a register output in cycle n+k. A wrap of rail
r is a cycle with ``ontime_if.wrap[r]`` high (count P - 1). N is the count of
the table applied last, and ``members`` the enabled phases assigned to the
rail. Counters saturate and are cleared only by reset.

Phase count
-----------

Limits
~~~~~~

Every cycle the phase manager forms, per rail:

- N_full = min(``n_max``, number of ``members``),
- N_low = min(max(``n_min``, 1), N_full).

N_full and N_low of cycle c take ``n_max`` and ``n_min`` of cycle c and the
members of cycle c - 1, and set the requested count of cycle c + 1.

While ``auto_en`` is 0, or the rail is not in regulate (``rail_if.ss_done[r]``
low, which covers soft start, stop and off), or ``atr_if.full_phases[r]`` is
high, the requested count is N_full. Otherwise it
follows the add and drop rules below, goes to N_full at a light-load exit
on current, and is held within N_low to N_full. The
requested count and the light flag feed the table builder in place of
``n_max``, so a new request starts a build as any other input change does.

Current filter
~~~~~~~~~~~~~~

At every wrap of rail r the filter state f (18 bits signed, reset 0) takes

``f = f - (f >>> 2) + rail_cur[r]``

with ``rail_cur[r]`` of the wrap cycle, so the filtered current
I_f = f >>> 2 is in 0.125 A and settles with a time constant of about four
periods. The decisions at a wrap use f as it was before that wrap's update.

Add and drop
~~~~~~~~~~~~

Adds are fast and drops are slow. An add follows the current at the next
wrap and may take several phases in one table, so the count keeps up with a
load ramp. Dwell and hysteresis belong to the drop side only, so a short dip
in the load never sheds a phase.

Both decisions compare the count current I_c, the larger of I_f and the
present rail sum ``rail_cur[r]``. The present sum reacts within a period to a
rising load, while I_f lags it by about four periods. At a wrap w, I_c is
formed from ``rail_cur[r]`` of cycle w - 3 and from I_f as it was in that cycle.

At every wrap of a rail in automatic mode the phase manager evaluates:

- add when N_add > N, where N_add is 1 plus the number of k in 1 to
  N_full - 1 with I_c > k * ``add_level``,
- drop when I_c < (N - 1) * ``drop_level`` and N > N_low.

N_add is the lowest count n with I_c <= n * ``add_level``, or N_full if there
is none. The products k * ``add_level`` (k = 1 to 15) are held in registers
and formed by one add each from the product below, so they follow a new
``add_level`` within 16 cycles. The drop product is registered from N and
follows a new table two cycles after its ack. Because the drop test uses
N - 1, the current per phase after a drop is below ``drop_level`` and the rail
does not add back, as long as ``drop_level`` is below ``add_level``.

An add is taken at the first wrap at which its condition holds and sets the
requested count to N_add at once. An add never lowers the requested count, so
an add at the wrap of an apply leaves an N_full set by a transient event as it
is. A drop is taken when its condition has held
at D consecutive wraps, where D is ``dwell`` (0 counts as 1), and sets the
requested count to N - 1. One dwell counter per rail counts these wraps, and
light-load entry shares it. It is cleared by a wrap at which neither the drop
nor the entry condition holds, by a change from one to the other, by an add,
by every table apply and, outside regulate, by every wrap. It does not count
the wrap of an apply.

No decision is evaluated while the requested count differs from N or a table
request is open. The one exception is the wrap that applies a table, at which
an add may be taken against the count of that table, so during a ramp the
count can change at every wrap. A drop is never taken at the wrap of an apply,
so the count falls by one phase per table.

An added phase starts from zero current, and with equal on-times the phases
share a later change of load equally, so the phases that ran before the add
keep their surplus. The DCR alone removes it only over L/DCR (about 500 us on
the bench plant). The proportional term of the current balance moves it within
a few periods, so automatic mode must run with the balance on, programmed as
given under "Gains for automatic mode" below.

From the cycle in which the rail current passes an add level, up to three
periods go by before the added phase fires: the sum is up to one period old,
the decision waits for the next wrap, and the table applies at the wrap after
it. During that time the phases that run carry the whole rise of the load, so
the lowest count must hold a ramp of r A/us for 3 P at its add level without
reaching the OCP level. At P = 640 (2 us) with a 30 A add level and the 60 A
OCP level, one phase follows at most 5 A/us, and the loop drives the phase
currents above the load while it recovers the sag. For a faster ramp the user
raises ``n_min``. The transient engine fires on the output error and does not
replace this rule for ramps of a few A/us.

A load step in one cycle leaves no time for an add, so without the engine the
lowest count carries it alone. The step drops the output by its size times
the ESR, and the PD term of the loop answers at once with a duty step in the
same proportion. The phases that fire first then run long pulses and pass
their share by a part of the step that hardly depends on the count. The user
picks the smallest ``n_min`` for which

``I_load / n_min + 0.16 (I_load - I_base) <= I_OCP``

holds, where I_base is the load before the step and 0.16 the largest
overshoot per ampere of step that we measured on the bench plant at P = 640
with the set for one to eight phases. A step for which no count up to N_full
meets it needs the engine. The figures below are phase currents at their
current-ADC samples, which is what averaged OCP compares, from
``make test-top_phm_step_share`` in the reduced build with the OCP and UVP
levels moved out of the way. The plant current between samples ran 4 to 10 A
higher.

.. list-table::
   :header-rows: 1

   * - Step from 10 A
     - ``n_min`` by the rule
     - Share
     - Highest sampled phase current
     - Largest overshoot per ampere of step, any count
   * - 100 A
     - 3
     - 36.7 A
     - 46.9 A
     - 0.158, at two phases
   * - 150 A
     - 5
     - 32.0 A
     - 48.5 A
     - 0.135, at eight phases
   * - 220 A
     - none up to 8, run at 8
     - 28.8 A
     - 57.6 A
     - 0.131, at eight phases

The 220 A step at eight phases kept 2.4 A below the level, less than the rule
asks, so the reduced build carries it with little margin.

The table builder keeps the mask ascending, so an add enables the lowest
inactive member and a drop removes the highest active one. Offsets follow
round(kP/N) as for any table, and every change reaches the modulator at a wrap
through the table handshake.

Transient events
~~~~~~~~~~~~~~~~

- ``atr_if.full_phases[r]`` sets the requested count to N_full at once,
  without dwell, clears the dwell counter and leaves light load.
- While ``atr_if.active[r]`` is high a drop decision is not taken. The dwell
  counter goes on counting, so a drop whose condition has held for D wraps is
  taken at the first wrap after the event at which the condition still holds.
- A drop whose table was offered before the event is applied at the next
  wrap, because an offered table cannot be withdrawn. The full-count table
  follows at the wrap after it.

Period change during an add
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The builder takes period, count, light flag and members together at the start
of each build, and restarts when any of them changes before the table is
offered. A commit reaches the active period at a wrap, and an add is taken at
a wrap and built well within the period that follows. A period that becomes
active at the wrap at which an add is taken therefore goes into the same table
and applies at one wrap with it. A table already offered carries the old
period, and the new period follows in the next table.

Light load
----------

Light load exists when ``LIGHT_LOAD_EN`` is 1. With it at 0 no logic is built,
the light flag of every table is 0 and the status bit reads 0.

Entry and exit
~~~~~~~~~~~~~~

The rail enters light load (requested light flag 1) at a wrap at which, for D
consecutive wraps, all of these held:

- ``light_en`` is 1 and the rail is in regulate (``ss_done``),
- no transient event (``active`` and ``full_phases`` low),
- no paused falling ramp (``rail_if.fall_hold[r]`` low),
- the requested count equals N and N equals N_low (N_full when ``auto_en``
  is 0),
- I_f < ``light_entry``.

The same dwell counter serves entry. While the requested flag is 1 no add or
drop is evaluated, and the flag returns to 0 at once when any of these holds:

- I_f > ``light_exit`` at a wrap,
- ``atr_if.active[r]`` or ``atr_if.full_phases[r]`` is high,
- ``rail_if.fall_hold[r]`` is high,
- ``light_en`` is 0 or ``ss_done`` is low.

The reference unit raises ``fall_hold`` when a falling ramp in regulate
pauses on a low error, and keeps it until the ramp has ended and the error
has settled near zero (Sense, reference and phase table, Reference and
updates). The exit is handled as an event exit. The table without light load
follows at a wrap through the table handshake, with the KEEP preload of every
light-load exit, and the reference unit asks for the duty of the DAC code at
that exit. The phases then run in forced CCM and rest LOW at their skipped periods
(Modulator and output stage, Off states), which takes the output down. Light
load comes back only by the entry rule above, counted from the first wrap with
the flag low.

An exit because I_f passed ``light_exit`` also sets the requested count to
N_full at once, as a transient event does, and the drops then bring the count
down to the load. We do this because I_f lags a rising load by about four
periods and the loop at one phase in discontinuous conduction is slow, so
with one phase added per dwell a single phase carries the whole step and its
recovery current. In ``top_phm_light`` a 40 A step from no load took phase 0
to 64 A and tripped averaged OCP at 60 A before the second phase came.

Modulator behaviour
~~~~~~~~~~~~~~~~~~~

The light flag of the applied table puts the rail in diode emulation, with
the low interval given under "Off states" in the modulator note (the interval
ends after ``de_ratio``/8 of the on-time and never before the dead time plus
one cycle, then the phase goes tri-state). Pulse skipping below the minimum
pulse holds in every mode, so at light load a short on-time is skipped and
the phase stays tri-state for the period.

Compensator preload
-------------------

When a table is applied whose count or light flag differs from the table
before it, neither table has a count of 0 and the rail is in regulate
(``ss_done``), ``preload.req[r]`` is high in the cycle after the ack. A table
with no phase, or one that follows it, starts or stops the rail, and a table
applied in soft start can only be the first table of the rail's phases, so
neither gets a preload. The kind of the request depends on the change:

- A light-load entry (a table with the light flag set after one without it)
  requests DUTY, with ``use_duty`` 1 and the entry duty below, when its ack
  comes with ``atr_if.active[r]`` low and the requested light flag is still 1
  in the cycle after the ack, which is the cycle of the request.
- Every other change requests KEEP, with ``use_duty`` 0 and ``duty`` 0. This
  is the rule that the compensator also uses to hand back after a transient
  event, so the next on-time continues from the present one without a bump.
  A light-load exit requests KEEP as well. A transient event in light load
  gets the forced-CCM duty from the reference unit at its start, and the
  compensator then ignores the KEEP of the exit that follows. At the first
  exit after a soft start that ended in light load, and after an event that
  made no such request, the reference unit follows 19 cycles later with a
  DUTY preload of the forced-CCM duty, which replaces the KEEP if it is
  still pending (Sense, reference and phase table, Start preload). The event
  would otherwise hand back the duty of diode emulation, which is too low
  for forced CCM. An exit on current keeps the KEEP.

The requested flag is still 1 after the ack only if it was 1 in the ack cycle
and none of the exit conditions under "Entry and exit" held in that cycle,
so an exit on current at the wrap of the ack also gives KEEP. An entry whose
requested flag has been cleared gets KEEP because the full-count table follows
at the next wrap, and the present duty is the one to continue from. This
covers an entry acked during a transient event, whose KEEP the compensator
drops, and an entry whose table was offered before an event that ended before
the ack. A DUTY in that second case would replace the integrator and the PD
history that the event handed back with the minimum pulse. An event that
starts after the DUTY request and before its frame clears the DUTY in the
compensator (Compensator, Preload).

The entry duty is the duty of the minimum pulse at the period of the applied
table, rounded up:

``duty = min(65535, ceil((32 min_on + dead_rise) (recip + 1) / 2^9))``

with ``min_on`` and ``dead_rise`` of the rail's pwm record in force at the ack
and ``recip`` = floor(2^20 / P) of the table. Because P (recip + 1) > 2^20,
the on-time P duty / 2^11 that the compensator forms from it is never below
the minimum pulse, so the first on-time after the preload fires unless the
error is negative. The duty is formed every cycle in three register stages
from the table on offer, which is held from its request to its ack. At
P = 640 with the reset ``min_on`` and ``dead_rise`` it is 513 (0.78%).

Why the minimum pulse
~~~~~~~~~~~~~~~~~~~~~

In forced CCM the loop holds the output with about Vout / Vin. In diode
emulation every pulse starts from zero current, so the charge of a pulse grows
with the square of its on-time and the duty that holds a light load is far
lower and depends on the load. On the bench plant with eight phases at 0.8 V
it is about 1.2% at 2 A and 2.7% at 10 A, against 6.7% in forced CCM. The gain
from duty to output current falls with the load as well, so the loop removes
an excess of duty only slowly, and with no load an overshoot stays, because
diode emulation cannot sink current. A KEEP at the entry therefore pumps the
output up. With eight phases at 2 A it rose 55 mV above the DAC code, the
charge current passed the exit level, forced CCM took the output 87 mV below
the DAC code and power good fell.

The phase manager knows neither the inductance nor the load well enough to
form the duty of diode emulation, so the entry takes the lowest duty that
still fires, which is at or below that duty at every load that fires pulses.
Every phase then fires at its first leading edge after the entry, its low
interval ends by the diode-emulation rule, and the integrator winds up the
rest. A DUTY preload of 0 was tried first. Its on-times were skipped, the
phases that had last fired in forced CCM kept their low sides on through the
skipped periods, and their currents reversed (down to -24 A per phase at no
load). The output fell 19 mV and the integrator wound up on the sag, which
left the unloaded output 8.9 mV high for good. The modulator now ends a LOW
rest at a skipped leading edge in light load (Modulator and output stage, Off
states), which also keeps a falling reference ramp from being followed by
such phases right after an entry.

The CCM ripple still leaves a dip at the entry, because the phases enter
diode emulation at their valley currents, which are negative below half the
ripple. The light-load entry tests (``top_light_entry_0a``, ``_2a`` and
``_10a``) start eight phases on the bench plant with the reset dwell and light
levels (12 A entry for the 10 A case) and gave, from the apply of the light
table over 200 us:

.. list-table::
   :header-rows: 1

   * - Load
     - Preload
     - Output against the DAC code
     - Last 50 us
     - Result
   * - 0 A
     - KEEP
     - -0.20 to +62.48 mV
     - +62.22 mV
     - ``pgood`` fell
   * - 0 A
     - minimum pulse
     - -9.64 to +5.06 mV
     - +4.80 mV
     - ``pgood`` held
   * - 2 A
     - KEEP
     - -86.71 to +54.64 mV
     - -84.88 to +54.21 mV
     - exit on current, ``pgood`` fell
   * - 2 A
     - minimum pulse
     - -6.15 to +3.25 mV
     - -2.16 to +1.33 mV
     - ``pgood`` held
   * - 10 A
     - KEEP
     - -62.39 to +42.60 mV
     - -4.14 to +15.04 mV
     - exit on current
   * - 10 A
     - minimum pulse
     - -23.12 to +10.27 mV
     - -1.73 to +2.97 mV
     - ``pgood`` held

With no load the one pulse per phase and the integrator's answer to the dip
leave the output a few millivolts high, which it keeps.

Phase manager status
--------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``count``
     - N of the applied table
   * - ``light``
     - light flag of the applied table
   * - ``add_events``
     - applied tables with a count above the one before, both counts not 0
   * - ``drop_events``
     - applied tables with a count below the one before, both counts not 0

Settled spacing
---------------

A period of rail r is settled when it starts at a wrap at least two full
periods after the last table apply of the rail, and, from that earlier wrap to
the end of the period, the rail ran (``run``), no transient event was active,
no safe request reached a phase of the rail, and no leading edge of the rail
was skipped or delayed by min off. In a settled period every active phase
fires exactly one leading edge, at count ``offset``, and the edges come in
ascending phase order. Successive edges, including the step from the last to
the first of the next period, are g apart with abs(g N - P) < N, which is one
coarse count of 360/N degrees.

Diode-emulation current scaling
-------------------------------

A mid-on sample in diode emulation sees half the peak of a triangle that lasts
for the on-time and the low interval, not the average over the period. The
front end therefore scales every current result of a pulse that fired in
light load by the conduction time over the period.

Reciprocal of the period
~~~~~~~~~~~~~~~~~~~~~~~~

Each table carries ``recip`` = floor(2^20 / P) (13 bits), formed by the
builder with a bit-serial restoring division of 13 steps. No divide operator
is used. The front end keeps the ``recip`` and the light flag of the table
applied last on each rail.

Scale per rail
~~~~~~~~~~~~~~

Each on-time strobe of rail r in cycle n with on-time T (``ontime_if.ontime``,
fine steps) sets the rail's scale s_r (2^-10, at most 1024) at n+5, with the
``recip`` of the applied table at n+3, ``dead_rise`` of cycle n and
``de_ratio`` of cycle n+1:

- C = T + (((T - ``dead_rise``) * ``de_ratio``) >> 3), with T - ``dead_rise``
  taken as 0 when negative,
- s_r = min(1024, (C * ``recip``) >> 15).

C is the conduction time in fine steps, and 32 P fine steps make one period.
s_r is 1024 after reset.

C takes the fall of the inductor current as ``de_ratio``/8 of the on-time,
which holds only when ``de_ratio`` matches the ratio of fall time to rise
time, 8 (Vin - Vout) / Vout rounded down (112 for 12 V to 0.8 V). The user must
program that value. The same value ends the low interval near zero current.
A lower value opens the low side early, the body diode carries the rest of
the fall, and every light-load current reads low by the ratio of the two
conduction times. With the matched value a phase in continuous conduction
gives C of about 32 P, so s_r is 1024 and the phase reads its full current.
With the reset value 8 at 12 V to 0.8 V, a single phase at 40 A reads about
6 A (I_f of 48), below any useful exit level, and the rail stays in light load.

Use of the scale
~~~~~~~~~~~~~~~~

At a ``mid_on[p]`` that the front end accepts, the phase keeps s_p = s_r if its
rail is in light load, and 1024 otherwise. Each phase keeps one s_p, and a
result takes the s_p of its phase in the cycle in which it is trimmed, which a
later accepted ``mid_on[p]`` may have replaced. The trimmed result is then

``phase_cur[p] = sat12(((c - iadc_offset) * ((iadc_gain * s_p) >> 10)) >>> 10)``

which equals the normal trim when s_p is 1024. The gain product is formed in
the stage that forms c - ``iadc_offset``, so the result timing is unchanged.

A ``skipped[p]`` strobe in cycle n while the rail of phase p is in light load
writes ``phase_cur[p]`` = 0 with ``phase_valid[p]`` at n+1, and the rail sum
follows as for a result. If a result of phase p is written in the same cycle,
the zero is kept. Zeros are not serialized, so ``phase_valid`` can carry
several bits in one cycle: any number of zeros, and at most one result.

Dropped phases
~~~~~~~~~~~~~~

A phase that leaves the mask of its rail at a table apply in cycle w gets
``phase_cur`` = 0 with ``phase_valid`` at w+1, by the same rule as a skipped
pulse, so the rail sum no longer counts a current that has stopped. The phase
is then parked from w+1, and a result of a parked phase, including one that
was matched before the drop and is still in the trim pipeline, is discarded
without being counted. The phase leaves the parked state when a table apply
brings it back into a mask, but a result matched while it was parked is
discarded even when it is written after that apply. Without
a table apply (a unit bench that never acknowledges one) no phase is ever
parked.

Every phase of a rail that is shut down or does not run is zeroed and parked by
the same rule until the rail runs again (Sense, reference and phase table, Stopped
rails).

Late current results
--------------------

A request of phase p is late when ``trail[p]`` or ``safe.safe[p]`` comes in
the cycle in which the request is loaded, or in a cycle in which it is
presented at the port (``iadc_req_valid`` high) and not accepted. A request
accepted in the cycle of the trailing edge or the safe request is not late,
because the stage turns off no earlier than the edge that accepts it. Its tag
carries a late bit. A matched result with the late bit set does not change
``phase_cur``, raises no ``phase_valid`` and therefore reaches neither
balance, averaged OCP nor the load line. It increments the 16-bit
``late_count`` in the front-end status. A request that has met the stage flag
of its phase is never late (Sense, reference and phase table, Current-ADC
sequencing).

Current balance
---------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``cfg`` (vgv_cfg_if.unit)
     - in
     - ``bal``, ``phase``
   * - ``meas`` (vgv_meas_if.sink)
     - in
     - ``phase_cur``, ``temp``
   * - ``tbl`` (vgv_table_if.mon)
     - in
     - applied mask per rail, taken at each ack
   * - ``atr`` (vgv_atr_if.sink)
     - in
     - ``active`` per rail
   * - ``rail`` (vgv_rail_if.sink)
     - in
     - ``ss_done`` per rail
   * - ``trim`` (vgv_trim_if.bal)
     - in/out
     - ``pulse`` per phase in, signed trim per phase out, both in fine steps

Rounds
~~~~~~

The balance works in rounds, one every 256 cycles for both rails, counted from
the end of reset. In the first cycle of a round (the snapshot cycle) it takes
``phase_cur``, ``temp``, ``trim_if.pulse``, the applied masks,
``atr_if.active``, ``rail_if.ss_done`` and the configuration. Phase k takes
part when
``bal.enable`` is 1, the phase is enabled (``phase[k].enable``), k is in
the applied mask of its rail and the rail is in regulate (``ss_done``). A
disabled phase that is still in the mask carries no current and takes no
trim. A rail is held in a round when ``active`` of the rail
is high at the snapshot.

The new trims of a round show at the trim outputs together, from the cycle
72 cycles after the snapshot cycle, and hold until the next round's write. Trims reach the edges with the next on-time strobe of the rail,
as stated in the modulator note.

Weights
~~~~~~~

With the temperature t (signed) and the knee k_t (``temp_knee``, unsigned):

- derate d = min(255, ((t - k_t) * ``derate_slope``) >> 4) when t > k_t,
  else 0,
- weight w_k = max(``bal_weight``\ :sub:`k` - d, 0), in 2^-7.

The derate is the same for every phase, so on its own it changes no error.

Errors
~~~~~~

Per rail, over the phases that take part:

- gain-corrected current G_k = sat12((I_k * ``bal_gain``\ :sub:`k`) >>> 9),
- S = sum of G_k (16 bits signed), W = sum of w_k (13 bits),
- error e_k = G_k * W - w_k * S (25 bits signed, since abs(G_k W) and abs(w_k S) are
  each below 2^23).

The errors of the active phases of a rail sum to exactly zero in every round,
whatever the weights, and the bound checker of vgv_bal asserts this. A phase
above its share has a positive error. For the gains that follow, the error is
normalized by the weight sum, so the loop gain depends neither on the count
nor on a uniform derate:

- W_n = max(W, 64),
- R_W = floor(2^26 / W_n) (21 bits), formed by a restoring division of 21
  steps per rail in every round, without a divide operator,
- ``u_k = (e_k * R_W) >>> 19``.

u_k is 128 times the deviation of G_k from its weighted share, in 0.125 A
(1024 per ampere).

Integrators and trims
~~~~~~~~~~~~~~~~~~~~~

Each phase has an integrator a_k, 36 bits signed, reset 0. With
g = ``gain_shift``, L = ``trim_limit``, N_a the number of phases of the rail
that take part, R[N_a] = ceil(2^19 / N_a) from the table of the phase table
and A the sum of a_k over those phases, a round computes for every phase that
takes part in a rail that is not held:

- mean m = (A * R[N_a]) >>> 19,
- a_k = clamp(a_k - m + u_k, -B, B), with B = (L << (g + 8)) + (2^(g+8) - 1),
- the offset state f_k as given under "On-time offset filter",
- trim_k = clamp(-((a_k >>> (g + 8)) + (u_k >>> g) + (f_k >>> 4)), -L, L).

The trim is a proportional term plus the integral, so the loop stays damped
against the inductor, whose current responds to a trim with a time constant of
L/DCR. Subtracting the mean of the integrators every round keeps them
zero-sum, so the trims carry no common part that the voltage loop would have
to cancel. The offset states are kept zero-sum in the same way. The rounding
leaves the trims of an unclamped rail summing to at most 3 N_a + 4 fine steps
in magnitude.

A phase that does not take part has a_k = 0, f_k = 0 and trim 0 after the
round, so a dropped phase loses its state and a phase that is added later
starts from a zero trim. A rail that stops or restarts has no current samples,
and its trims would otherwise wind up on the last ones, so it leaves soft start
with every trim at 0. The phases of a held rail keep their integrators, offset
states and trims. With ``bal.enable`` 0 every integrator, offset state and trim
is 0 after the next round.

On-time offset filter
~~~~~~~~~~~~~~~~~~~~~

The third term of the trim cancels the part of a phase's on-time that the
voltage loop gives it and not the other phases, which is described under
"On-time offsets from the voltage loop". It acts on the on-times themselves,
so it does not wait for the current to move.

The modulator shows in ``trim_if.pulse[k]`` the deviation d_k of the last
pulse of phase k, as it ran and less its trim, from the running mean of the
rail's on-times (modulator note, "Pulse deviations"). The mean lags a
steady ramp by the same amount for every phase, so such a ramp adds nothing
that differs between phases. Each phase has an offset state f_k, 22 bits
signed, reset 0. With d_k of the snapshot cycle, and N_a and R[N_a] as above,
a round computes for every phase that takes part in a rail that is not held:

- Z = sum of f_k + d_k over the phases of the rail that take part,
- m_z = (Z * R[N_a]) >>> 19,
- c_k = f_k + d_k - m_z,
- f_k = c_k - (c_k >>> 4).

Subtracting m_z removes the common part of the deviations and the mean of the
states, so the states stay zero-sum. A deviation that lasts settles f_k >>> 4
at 15/16 of its own value against the other phases, with a time constant of
16 rounds (13 us).

After a load step the voltage loop changes the on-time within a period, and
the phases whose pulses end in the next few hundred cycles see a part of the
step that the others do not. The filter passes 1/16 of such a deviation in
one round, so a load step moves the trims by little. The offset pattern
lasts about 170 us, which a time constant of 13 us follows. A trailing edge
that the modulator ends early for another reason (min on, max on, a cut
pulse) shows the on-time that it was set from, so such an edge adds no
deviation of its own. A pulse that runs past its edge register, a forced
pulse included, adds its overrun (modulator note, "Pulse deviations"). A
phase keeps the value of a forced pulse until it fires again, and the filter
passes 1/16 of it in the round that takes it.

On-time offsets from the voltage loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each phase ends its pulse with the on-time that is present at its own
trailing edge, because the modulator moves every edge that has not yet passed.
On a regulated rail the error samples toggle between two adjacent codes, and a
sample one LSB lower shortens the on-time at once by

``q_v = P kf / 2^19``

fine steps, with P in cycles and kf = ki + b0 of the active bank (compensator
note, "Design" and "Number formats"). A phase whose trailing edges fall on such
samples runs q_v shorter than the others for as long as the pattern lasts. The
pattern follows the output ripple, which the phase currents shape, so it moves
from phase to phase over tens of microseconds. The offset filter answers with
a trim of about q_v on the phase that is hit, built over about 16 rounds, and
the trims of the rail swing with the pattern.

While the filter builds its term, the current loop holds the offset. Its
proportional term gives 2^(10 - g) fine steps of trim per ampere of deviation,
and the integrator needs about 2^8 rounds (200 us) to build a trim. A pattern
much shorter than the filter's 13 us is therefore held by the proportional
term alone, and a phase runs up to q_v / 2^(10 - g) amperes from its share.
For such patterns the user picks g so that

``2^(10 - g) dI >= q_v``

where dI is the largest deviation from the share that the application allows,
and programs ``trim_limit`` above q_v. This rule bounds g from above, and the
rule under "Gains for automatic mode" bounds it from below. The pattern on the
bench plant lasts about 170 us, which the filter follows, so there the bench
holds 4% two steps above the rule. A set that places its second pole below the
error pattern has a smaller kf and q_v, as described under "Error pattern and
the second pole".

.. list-table::
   :header-rows: 1

   * - Bench plant at P = 640, default coefficient set
     - Value
   * - kf
     - 32020
   * - q_v
     - 39 fine steps
   * - dI, 4% of the 50 A share at 12 phases and 600 A
     - 2 A
   * - Largest ``gain_shift`` by the rule
     - 5 (32 fine steps per ampere, at most 1.2 A)
   * - Worst period from 400 us to 1 ms at ``gain_shift`` 7, offset filter on
     - 2.34% (both builds)

At ``gain_shift`` 7 the proportional term gives 8 fine steps per ampere, and
a whole q_v would hold a phase up to 4.9 A from its share.
``top_phm_balance_gain7`` runs the ``top_phm_balance`` setup there and also
takes the spread of every period from 400 us to 1 ms. The trims of the phases
that the pattern hits swing with it, so the spread at 400 us depends on where
the swing stands, and the worst period is the figure to compare with the 4%
bound.

Gains for automatic mode
~~~~~~~~~~~~~~~~~~~~~~~~

A trim of T fine steps held for one period moves the current of its phase
against the others by T Vin t_f / L, where t_f is the fine step (97.66 ps) and
L the phase inductance. The voltage loop cancels the common part. In one
period the proportional term therefore removes the fraction

``K = 2^(10 - g) Vin t_f / L``

of the deviation of a phase. The integral term adds 2^-8 of the proportional
trim per round. It removes the DCR spread and the part of the on-time offsets
that lasts longer than a few hundred microseconds.

A phase current is sampled once per period, and the trim it causes reaches
the edge one to two periods later. Below P = 256 one round also spans several
pulses. The user picks the smallest g for which

``K max(1, 256 / P) <= 0.5``

holds at the shortest period of the rail. Above 0.5 a deviation overshoots,
and near 1 the trims swing between their limits. When no g meets both this
rule and the offset rule above, the rail cannot hold dI at that period with
that coefficient set.

The limit caps how fast the balance moves a surplus, at ``trim_limit``
Vin t_f / L per period and phase. At an add the new phase is about one
``add_level`` below its share, so the user programs ``trim_limit`` to at least
2^(10 - g) times ``add_level`` in amperes, which keeps the proportional term
unclamped at an add.

.. list-table::
   :header-rows: 1

   * - Bench plant at P = 640, ``add_level`` 30 A
     - Value
   * - Current per fine step and period (12 V, 100 nH)
     - 11.7 mA
   * - ``gain_shift``
     - 5 (K = 0.375)
   * - ``trim_limit``
     - 960, which moves up to 11.2 A per period and phase

The reset values (4 and 64) suit a fixed count, where the deviations stay
small enough for K = 0.75, and they meet the offset rule on the bench plant.
Note that a trim cannot take an edge below the minimum pulse, so at low duty
the negative half of a large trim is clamped by the modulator.

Integrator rate
~~~~~~~~~~~~~~~

The integral builds one proportional trim in T_i = 2^8 * 256 = 65536 cycles
(205 us). Taken as continuous in time, a deviation x of one phase follows

``dx/dt = -(K / P) (x + (1 / T_i) * integral of x dt)``

with t in cycles. This is a second-order loop with the damping ratio

``zeta = 0.5 sqrt(K T_i / P)``

so a faster integral lowers zeta by the square root of its speed-up. At the
rate 2^-8 zeta stays at 1.1 or more up to ``gain_shift`` 8 at P = 640 on the
bench plant.

.. list-table::
   :header-rows: 1

   * - ``gain_shift`` at P = 640, bench plant
     - K
     - zeta at 2^-8 (as built)
     - zeta at 2^-6
   * - 4
     - 0.75
     - 4.38
     - 2.19
   * - 5
     - 0.375
     - 3.10
     - 1.55
   * - 6
     - 0.19
     - 2.19
     - 1.10
   * - 7
     - 0.094
     - 1.55
     - 0.77
   * - 8
     - 0.047
     - 1.10
     - 0.55

A faster integral does not lift the offset rule. We ran ``top_phm_balance_gain7``
with the rate raised to 2^-6 (both builds, same figures) and to 2^-5 (reduced
build only), and the worst period stayed at about 4.5%, because an offset
pattern moves on before even the faster integral has built its trim. At
``gain_shift`` 5 the rate 2^-6 also raised the spread of ``top_phm_balance``
at 400 us from 0.62% to 1.13%. The rate therefore stays at 2^-8.

.. list-table::
   :header-rows: 1

   * - Integral rate, ``gain_shift`` 7
     - Worst phase at 400 us
     - Worst period, 400 us to 1 ms
   * - 2^-8 (as built)
     - 1.35%
     - 4.53%, at 674 us
   * - 2^-6
     - 2.38%
     - 4.55%, at 924 us
   * - 2^-5
     - 2.64%
     - 4.51%, at 568 us

An on-time carry in the modulator does not lift it either. We tried one that
fed each phase's offset from the rail mean in one period back into its next
pulse with the opposite sign, clamped to ``trim_limit`` and cleared during
transient events. It took the worst period of ``top_phm_balance_gain7`` to
2.32% (0.81% at 400 us) in both builds. The carry also answers the loop's own
on-time changes within a period, though, and then acts as a delayed and
inverted copy of them:

- ``top_phm_range16`` left the 8 mV regulation band at 16 phases (0.7913 to
  0.8125 V) in both builds,
- the reduced build of ``top_phm_fast_ramp`` raised ``alert_oe`` in its
  3 us ramps with ``trim_limit`` 960, although the test injects no fault,
- ``top_bal_hold_drop`` saw the edges move across a transient event, because
  the event cleared the carries.

The modulator therefore has no carry. The offset filter (under "On-time
offset filter") takes the same deviations but averages them over 16 rounds, so
the loop's own on-time changes within a period hardly reach it, and it keeps
its state through a transient event as the integrators do. Our first version
of it compared each phase's last pulse with the rail's on-time at the
snapshot and showed a phase that had not yet fired after an add with that
on-time. During a ramp the other phases' last pulses are older than the
snapshot by up to a period, so we read the failure below as the phases that
ran before an add being seen as short and lengthened while they carried the
ramp. We did not record the trims to confirm it. The modulator now measures
every pulse against a running mean of the rail's on-times and shows 0 for a
phase that has not fired. It also adds the overrun of a pulse whose edge
register moved below the local count, because such a pulse runs longer than
its register says. Without the overrun ``top_phm_balance_weight`` gave 2.85%
at 400 us, and with it 0.50%.

.. list-table::
   :header-rows: 1

   * - Correction at ``gain_shift`` 7
     - ``top_phm_balance_gain7``, at 400 us and worst period
     - Other runs
   * - Carry in the modulator, one period
     - 0.81% and 2.32%, both builds
     - ``top_phm_range16`` (both builds), ``top_phm_fast_ramp`` (reduced) and
       ``top_bal_hold_drop`` failed
   * - Offset filter, deviation from the rail's on-time at the snapshot
     - 1.35% and 2.44%, both builds
     - ``top_phm_two_rails`` failed in the default build, with ``alert_oe``
       raised and rail 1 shut down during its ramp from one phase
   * - Offset filter, edge register against the running mean
     - 1.04% and 2.36%, both builds
     - every run under "Verification status" passed
   * - Offset filter, pulse as it ran against the running mean (as built)
     - 2.06% and 2.34%, both builds
     - every run under "Verification status" passed

Error pattern and the second pole
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a third look we recorded, on the ``top_phm_balance_gain7`` bench, every
trailing edge of the rail with its edge register, its trim and the error
sample that last moved it, in windows of 10 us from 200 us to 1 ms. The
records confirm the cause given above, with one correction:

- The error samples read 0 or -1 (0 in 90 to 97% of a window). The -1
  samples fall near the ripple peaks just before trailing edges.
- At P = 640 the offsets of 12 phases fall at 0, 5 and 3 modulo the
  eight-cycle sample grid, and the grid repeats every period, so the sample
  that sets a trailing edge is 7, 4 or 10 cycles old for phase k modulo 3.
- A phase whose setting sample reads -1 ends its pulse q_v early. The
  voltage-loop part of its edge (edge less trim) was 1384 fine steps against
  1423 for the other phases.
- The hits do not follow the three groups of the sample grid. They fall on
  the phases with the largest positive trims: phases 3 to 6 at 340 us and
  680 us with trims of 9 to 25, phase 4 alone at 440 us and 600 us with a
  trim of about 22. We read this as the trim lengthening the pulse and
  raising the ripple at that phase's own edge, which keeps the hit there, but
  we did not record the ripple itself. The pattern returned about every
  170 us.
- The figure depends on the initial state. With three random initial states
  the worst period was 4.2 to 5.0% and the spread at 400 us 1.0 to 3.5%.

The compensator's extra poles do not attenuate the pattern. The default set
(ki, b0, b1, a1, a2) = (20, 32000, -31899, 63992, 0) has its first pole at
152 kHz and leaves the second at zero (a2 = 0). The first pole only ends the
rise of the PD gain, and above it the PD section is flat at b0, so the
compensator gain is 1.01 kf at 2 MHz and above. The pattern lies there,
because the sample grid and the offsets repeat every 160 cycles (2 MHz) and
the ripple runs at 6 MHz. The step that one sample causes at once is kf e whatever the
poles, because D[n] = kf e[n] + S[n], and this is the q_v of the offset rule.

The fix therefore lies in the coefficient set, which can already place the
second pole. A pole at z = p, with b0 and b1 scaled by 1 - p, keeps the loop
gain below the pole and scales kf, and with it q_v, by 1 - p. With p at
1 MHz (p = 0.8546) the default set becomes (20, 4652, -4637, 120001, -54690),
with kf = 4672 and q_v = 5.7 fine steps at P = 640. By loop_margin the margin
at P = 640 falls from 70.6 to 65.2 degrees at 12 phases and from 64.1 to
60.2 degrees at eight. The offset rule then allows ``gain_shift`` up to 8 on
the bench plant. A toggle still reaches the edges, but it moves a hit phase
by about 11 fine steps, which a trim of about 5 holds.

.. list-table::
   :header-rows: 1

   * - Set at ``gain_shift`` 7
     - Worst phase at 400 us
     - Worst period, 400 us to 1 ms
   * - default set, three initial states (default build)
     - 1.0 to 3.5%
     - 4.2 to 5.0%
   * - second pole at 1.4 MHz, q_v 7.8 (default build)
     - 0.49%
     - 1.08%
   * - second pole at 1 MHz, q_v 5.7, two initial states (default build)
     - 0.64 to 0.84%
     - 0.84 to 0.86%
   * - second pole at 1 MHz, ``top_phm_balance_gain7_filtered`` (both builds)
     - 0.47%
     - 0.80%, at 592 us
   * - second pole at 0.67 MHz, q_v 3.9 (default build)
     - 0.41%
     - 0.66%

The rows marked default build were run outside the suite, on a bench with
the records added, which changes the random initial state. There the 1 MHz
set also took ``top_phm_balance`` (``gain_shift`` 5) to 0.23% at 400 us.
``top_phm_balance_gain7`` keeps the default set and fails as before, because
every other top-level test runs that set and we did not change it. In a trial
outside the suite with the 1 MHz set as the bench default, twelve top-level
tests of the loop, the transient engine, the balance and the phase manager
passed in the default build, and the load-step peak of rail 0 grew by 0.6 mV
to 72.6 mV.

A full ``make test`` was then run with a set that uses both poles as the bench
default: (20, 7253, -7235, 120229, -54884), with its zero pair at 18 kHz,
poles at 129 kHz and 1 MHz and a closed-loop peak of 1.14 at eight phases.
``top_phm_balance_gain7`` passed in both builds (0.72% at 400 us, worst period
1.04%), but eight runs that pass with the one-pole set failed: averaged OCP
shut the rail down in ``top_atr_steps`` (default) and ``top_atr_both_rails``
(reduced), ``top_swap_wrap`` (reduced) left its 5 mV band after a swap,
``top_pgood_step`` no longer drove the error out of the power-good band,
pre-bias tracking did not resume in ``top_lost_sample`` (both builds),
``top_restart_charged`` saw a phase current of -8.25 A, and
``top_prot_short`` (reduced) moved the reference by two steps.

We then looked for a two-pole set with the integral gain of the one-pole set
(ki = 20) that keeps these runs. Besides the margin and the closed-loop peak,
the runs depend on three gains of a set, which loop_margin prints in duty per
volt:

- The highest gain from 50 kHz up sets the duty that the loop adds in the
  first microseconds of a load step. The set above has 2.66, and a set with
  its poles at 320 kHz and 600 kHz has 3.47. With both, the reduced build shut the rail
  down on the 240 A step of ``top_atr_both_rails``, which the linear loop
  carries alone there. The one-pole set has 1.93.
- The gain of the PD section at DC carries the recovery after a transient
  event, while ``settle`` holds the integrator. At 0.16 the output stayed up to
  12 mV above the DAC code 50 us after the 250 A and 320 A releases of
  ``top_atr_steps``. At 0.22 and 0.25 the rail shut down on the 320 A
  insertion of the same test. The one-pole set has 0.26.
- kf sets q_v. It is 1.91 for the one-pole set and 0.29 to 0.47 for the
  two-pole sets we ran.

A set with a lower integral gain (ki = 13) peaks at only 1.08, but the
output then stayed up to 8 mV above the DAC code 50 us after the releases of
``top_atr_both_rails`` in the reduced build.

The best set we found is (20, 4880, -4871, 121107, -55746). Its zero pair
lies at 21 kHz and its poles at 130 kHz and 900 kHz. It has kf = 4900 (q_v of
6.0 fine steps at P = 640) and gains of 0.29, 0.20 and 1.95 duty per volt. By
loop_margin at P = 640 and 1067 its margin is at least 63.5 degrees at eight
phases and 61.1 degrees at 12, and it peaks at 1.20 near 31 kHz in closed loop
at eight phases, against 1.40 near 34 kHz for the one-pole set. We ran it as
the bench default, and as the first of the random sets, with the spare and
other random sets unchanged:

.. list-table::
   :header-rows: 1

   * - Test
     - Default build
     - Reduced build
   * - ``top_phm_balance_gain7``
     - pass, worst period 0.95% (0.78% at 400 us)
     - pass, same figures
   * - ``top_phm_balance``, ``top_bal_target``
     - pass, 0.41% and 0.87%
     - pass, 0.41% and 0.87%
   * - ``top_atr_steps``, ``top_swap_wrap``, ``top_lost_sample``,
       ``top_prot_short``, ``top_atr_bank_swap``, ``top_dead_commit``,
       ``top_bank_swap``, ``top_random_1``
     - pass
     - pass
   * - ``top_pgood_step``
     - pass, rail 1 peaks at 32 mV against its 30 mV band
     - pass
   * - ``top_atr_both_rails``
     - fail, rail 1 at 0.8005 to 0.8081 V in the last 10 us of the first
       release (band 8 mV)
     - pass
   * - ``top_restart_charged``
     - fail, lowest phase current -5.72 A (bound -5 A)
     - pass, -0.32 A
   * - ``top_move_settle``
     - fail, moves settle after 4.7 to 30 us (bound 10 us)
     - fail, 26.9 to 28.9 us

The release of ``top_atr_both_rails`` asks for a higher PD gain at DC than
the 320 A insertion of ``top_atr_steps`` allows, and we found no set between
the two. In ``top_restart_charged`` the other two-pole sets gave -5.4 to
-9.0 A. With this set and with the one-pole set alike, the lowest current is
reached by phase 1, and the output falls by about 5 mV and 4 mV in the first
2 us of the stop. A trace of that phase shows the diode-emulation limit
holding. Phase 1 is the last phase to fire in the first period of the stop,
so the forced-CCM low interval that it began in regulate runs on for 1.8 us
into the stop, which the limit does not cover (Modulator and output stage, Off
states). Its first pulse of the stop then starts at the forced-CCM trough and
is too short to bring the current back above zero, and the DE low interval
after it ends close to where the pulse began.

.. list-table::
   :header-rows: 1

   * - Phase 1 at the entry into stop
     - One-pole set
     - This set
   * - Average current before the stop
     - -3.1 A
     - -4.5 A
   * - Current at the first leading edge in stop
     - -10.2 A
     - -11.6 A
   * - Edge register of that pulse
     - 613
     - 584
   * - Current at its trailing edge
     - -4.3 A
     - -6.0 A
   * - Lowest current, at the end of the DE low interval
     - -4.0 A (17 cycles)
     - -5.7 A (16 cycles)

The set moves the average current of the phase at no load, which is not
balanced in this test, and with it the trough by 1.4 A. It also moves the
on-time that the loop leaves for the first pulse under the stop ramp, which
accounts for another 0.3 A. The -5 A of the test is therefore a margin on the
forced-CCM trough of the phase that fires last, not a bound that the limit
gives.
The moves of ``top_move_settle``, including the load-line step after
the hold, settle no faster with this set, so the ring of the one-pole set is
not their only cause. The bench default therefore stays the one-pole set.

The loop and the modulator's edges are unchanged, and the balance's offset
filter corrects the pattern after the fact. A trailing edge that took its duty
from a sample in a consistent position would need samples that follow each
phase, which the error port at one eighth of the clock does not give, or an
edge that ignores later samples, which the in-cycle update forbids. A filter
ahead of the fast path would repeat the second pole in fixed form and change
the modelled compensator. A set whose second pole sits well below the pattern
frequency of the application also lowers q_v for patterns that are too short
for the filter, and the q_v of the offset rule is that of the set in use.

Checks and figures
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Checked by
   * - Sum of e_k over the active phases of a rail is 0
     - assertion in the bound checker of vgv_bal, every round
   * - Every trim within plus or minus ``trim_limit``
     - assertion in the bound checker of vgv_bal
   * - Trim 0 for a phase that does not take part, after a round
     - assertion in the bound checker of vgv_bal
   * - Every phase current within 4% of the mean 400 us after start, 12 phases
       at 600 A with plus and minus 10% DCR
     - top-level balance target test, printed as a MEASURE line

Verification status
-------------------

We ran the tests below on the RTL described here. The balance unit bench
compares every trim of every round with an integer model written from this
note. The top-level tests run against the plant, with the bound checkers of
vgv_phm, vgv_bal and vgv_afe on. The ramp tests program the balance by the
rule under "Gains for automatic mode" (``gain_shift`` 5, ``trim_limit`` 960).
The ``top_bal_*`` runs use the reset gains (4 and 64), and the
``top_phm_balance`` runs ``gain_shift`` 5 and ``trim_limit`` 64. Both sets
meet the offset rule on the bench plant.

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - Result
   * - ``bal_unit``
     - default, min
     - pass, 463 rounds without a trim mismatch, including the widest limit
       and shift, ten rounds with rail 0 out of regulation and pulse deviations
       near the ends of their range
   * - ``dpwm_unit``
     - default, min
     - pass, with trims over the whole 12-bit range
   * - ``top_bal_target``, ``top_bal_derate``
     - default, min
     - pass, worst phase 1.00% from its share at 400 us (bound 4%)
   * - ``top_bal_weight``
     - default, min
     - pass, 0.91%
   * - ``top_phm_balance``
     - default, min
     - pass, 0.98%
   * - ``top_phm_balance_derate``
     - default
     - pass, 0.98%
   * - ``top_phm_balance_weight``
     - default
     - pass, 0.50%
   * - ``top_phm_balance_gain7``
     - default, min
     - pass, 2.06% at 400 us and 2.34% in the worst period, at 744 us
   * - ``top_phm_balance_gain7_filtered``
     - default, min
     - pass, 0.61% at 400 us and 0.70% in the worst period, at 988 us, with
       the second pole of the default set at 1 MHz
   * - ``top_bal_hold_drop``
     - default, min
     - pass
   * - ``top_phm_range16``
     - default, min
     - pass, N_MIN 3 to 16 phases at 520 A and back
   * - ``top_phm_range8x2``
     - default, min
     - pass, N_MIN 3 and 2 to eight phases on each rail
   * - ``top_phm_two_rails``
     - default
     - pass, from one phase at 3.8 A/us, with phase 0 within a few amperes of
       the OCP level for one period after the add. The reduced build has no
       rail 1.
   * - ``top_phm_slow_ramp``, ``top_phm_fast_ramp``,
       ``top_phm_slow_ramp_balanced``, ``top_phm_add_drop``,
       ``top_phm_add_jump``
     - default, min
     - pass, every add checked against the model where the test does so
   * - ``top_phm_add_period``, ``top_phm_freq_add``, ``top_phm_light``,
       ``top_phm_light_load``
     - default, min
     - pass
   * - ``top_phm_drop_unload``
     - default, min
     - pass. The reduced build runs all eight phases by the step rule under
       "Add and drop", so it takes no drop there.
   * - ``top_phm_step_share``
     - min
     - pass, with the figures under "Add and drop". A round may start above
       the lowest phase here, because the on-time before the trim falls below
       the minimum after the 220 A step on four phases and a pulse is skipped.

The runs also cover ``top_phm_add_jump``, ``top_cover_drop_in_unload``,
``top_prot_during`` and the top-level tests of the transient engine, which
pass in both builds with the offset filter. Not run here: synthesis of the
wider trim path and integrators, and of the offset filter and the modulator's
pulse deviations.
