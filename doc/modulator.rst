Modulator and output stage
==========================

The modulator (vgv_dpwm) turns the on-time of each rail into a requested state
per phase, and the output stage (vgv_gate) turns each requested state into the
three-state command and fine code at the pins. Each rail has one period
counter. Each of the 16 phases has its own scheduler, and all 16 work in
parallel every cycle. A phase is high from its leading edge, placed at the
phase's offset in the rail's period, to its trailing edge, placed at its edge
register counted from its own leading edge (trailing-edge modulation). Nothing
between an on-time and an edge waits on a handshake.

We use these conventions throughout:

- Cycle n is the cycle in which an input is present at the unit. A result "at
  n+k" is visible at the output of a register in cycle n+k.
- Times inside a period are counted in fine steps of 1/32 cycle. A time_t
  value {c, f} is c cycles plus f fine steps (c * 32 + f).
- A requested state or command that changes at the clock edge that starts
  cycle X, with fine code f, takes effect at time X * 32 + f.
- For phase k, r is the rail given by ``cfg.phase[k].rail``. A phase is
  enabled when ``cfg.phase[k].enable`` is set and active when its bit is set
  in the mask of the last table applied for rail r.
- Per-rail settings come from ``cfg.pwm[r]`` (``min_on``, ``min_off``,
  ``dead_rise``, ``dead_fall``, ``max_duty``) and ``cfg.phm[r].de_ratio``.

Ports
-----

vgv_dpwm:

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``clk``, ``rst_n``
     - in
     - clock, synchronous active-low reset
   * - ``ontime_if`` (vgv_ontime_if.dpwm)
     - in/out
     - on-time per rail in, ``wrap``, ``apply`` and ``skip`` per rail out
   * - ``table_if`` (vgv_table_if.dpwm)
     - in/out
     - phase table per rail in, ``ack`` out
   * - ``trim_if`` (vgv_trim_if.dpwm)
     - in/out
     - balance trim per phase in, pulse deviation per phase out, both signed
       fine steps
   * - ``atr_if`` (vgv_atr_if.sink)
     - in
     - ``force_on``, ``blank`` and ``blank_low`` per rail
   * - ``pwm_if`` (vgv_pwm_if.dpwm)
     - out
     - requested state, fine code, pulse strobes and mask bit (``active``) per
       phase
   * - ``cfg_if`` (vgv_cfg_if.unit)
     - in
     - ``pwm``, ``phm`` and ``phase`` records
   * - ``stat_if`` (vgv_stat_if.dpwm_out)
     - out
     - ``wrap`` per rail
   * - ``rail_if`` (vgv_rail_if.sink)
     - in
     - ``run``, ``ss_done`` and ``fall_hold`` per rail
   * - ``safe_if`` (vgv_safe_if.sink)
     - in
     - ``safe`` and ``cut`` per phase, for the mid-on trigger only

vgv_gate:

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``clk``, ``rst_n``
     - in
     - clock, synchronous active-low reset
   * - ``pwm_if`` (vgv_pwm_if.sink)
     - in
     - ``state``, ``fine``, ``lead``, ``forced``, ``skipped``, ``fall_low``
       and ``active`` per phase
   * - ``safe_if`` (vgv_safe_if.sink)
     - in
     - ``safe``, ``safe_low`` and ``cut`` per phase
   * - ``cfg_if`` (vgv_cfg_if.unit)
     - in
     - ``pwm`` and ``phase`` records
   * - ``pwm_cmd[15:0]``
     - out
     - pwm_cmd_e per phase, straight from a register
   * - ``pwm_fine[15:0]``
     - out
     - fine_t per phase, straight from a register

The observation point for the linear-loop latency is ``edge_q[k]`` in
vgv_dpwm, the edge register of phase k (time_t).

Period counter
--------------

Each rail has a counter that runs from 0 to P - 1 and then returns to 0, where
P is the period of the last applied table. It runs whenever the block is out
of reset, whether or not the rail is running. After reset the counter is 0,
P is 640 and the mask is empty, so the rail has no active phase until its
first table is applied.

``ontime_if.wrap[r]`` and ``stat_if.wrap[r]`` are high in the last cycle of
every period (count = P - 1). Configuration commits and bank swaps of the
register file therefore take effect from count 0 of the next period.

Table apply
~~~~~~~~~~~

A table is applied in a wrap cycle of rail r in which ``table_if.req[r]`` and
``table_if.ready[r]`` are both high. In that cycle ``table_if.ack[r]`` and
``ontime_if.apply[r]`` are high (they are formed from the registered wrap and
the two inputs of the same cycle). From the next cycle, which is count 0 of
the new period:

- P is ``table_if.period[r]``,
- the mask of rail r is ``table_if.mask[r]``,
- every phase in the new mask has the offset ``table_if.offset[k]`` (offsets
  of other phases are kept, because the other rail may own them),
- the light-load flag of rail r is ``table_if.light[r]``,
- every edge register of rail r holds its reload value (see below).

.. list-table:: Table apply at the end of a period of 640 cycles
   :header-rows: 1

   * - cycle
     - count
     - req, ready
     - wrap, ack, apply
     - edge_q of the rail
   * - W - 1
     - 638
     - 1, 1
     - 0, 0, 0
     - old
   * - W
     - 639
     - 1, 1
     - 1, 1, 1
     - old
   * - W + 1
     - 0 (new P)
     - 0 (dropped by the phase manager)
     - 0, 0, 0
     - reloaded for the new P

Without ``req`` and ``ready`` both high the wrap passes and nothing changes.
The modulator never acknowledges in another cycle.

Edge registers
--------------

Each rail has two derived limits, in fine steps:

- min_edge = ``min_on`` * 32 + ``dead_rise``,
- max_on = (P * ``max_duty``) >> 3, which is P * 32 * ``max_duty`` / 256
  truncated.

Both are registered, so they follow a change of configuration one cycle late.
max_on takes the new period's value in the cycle after an apply.

An on-time strobe ``ontime_if.valid[r]`` with ``ontime[r]`` = T at n+3 writes,
at n+4, the edge register of every phase k assigned to rail r (active or not):

``edge_q[k] = max(min(T + trim[k], max_on), min_edge)``

where ``trim[k]`` is the signed 12-bit trim of cycle n+3 and the sum is formed
without overflow. If the limits cross (min_edge above max_on), min_edge wins.
Trims therefore reach the edges only with an on-time. In the same cycle the
rail's skip flag is written as T < min_edge (the on-time before the trim), and
``ontime_if.skip[r]`` shows the flag.

At an apply the same formula is used with T = ``ontime_if.ontime_next[r]``
(the compensator's last on-time redone for the new period) and the max_on of
the new period, and the skip flag is written from that T. The reload takes
priority over an on-time strobe of the apply cycle, which belongs to the old
period.

While ``rail_if.run[r]`` is low the skip flag of rail r is held set, so a
restart fires no pulse until the compensator sends its first on-time. After
reset every edge register is 0 and every skip flag is set.

Pulse deviations
~~~~~~~~~~~~~~~~

The balance needs the part of each phase's on-time that the voltage loop gives
it and not the other phases (phase balance note, "On-time offset filter"), so
the modulator reports it per pulse. Each rail keeps T_l, the last T written to
its edge registers, and a running mean A (21 bits, reset 0) that every edge
register write updates to

``A = A - (A >> 5) + T``

so A >> 5 follows the on-time over 32 writes (256 cycles). Every cycle the
rail forms D = T_l - (A >> 5), registered, 17 bits signed, so D of cycle
X + 1 is formed from T_l and A of cycle X. ``trim_if.pulse[k]`` is a register.
After a cycle X in which phase k was HIGH it is loaded in cycle X + 1 with
D + O_k of cycle X + 1, and it shows that value from X + 2. After the trailing
edge it therefore holds the deviation of the T that set the edge, including a
T written in the last HIGH cycle. The trim and the limits are not part of it.

O_k is the overrun of the pulse. An edge register that an update moves below
the local count ends the pulse at once with fine code 0 (under "Trailing edge
and in-cycle update"), so the pulse runs longer than the register says. At
such an edge, with local count c and edge register E, the phase keeps
O_k = (c + 1) * 32 - E, and every leading edge clears it. A pulse that ends
exactly at its edge register has O_k = 0, so D + O_k is the deviation of the
pulse as it ran. A forced pulse that ends past its edge register keeps its
overrun in the same way.

A phase that leaves the applied mask of its rail in cycle X and is not HIGH
shows 0 from X + 2, and it keeps 0 until it ends a pulse inside the mask, so a
phase that has just been added reads as no deviation.

Phase scheduler
---------------

Each phase has a requested state (``pwm_if.state[k]``: HIGH, LOW or TRI), the
fine code of its change (``pwm_if.fine[k]``, 0 in a cycle without a change)
and a local count, which is 0 in the cycle of the leading edge and counts up
by one per cycle (saturating at 2047). The rules below give the state of
cycle X + 1 from the registers and inputs of cycle X, with one exception.
Whether a phase is active is taken from the mask in effect in cycle X + 1, so
a phase added with offset 0 fires in the first cycle of the new period and a
dropped phase that is not HIGH goes to TRI there. The skip flag, in contrast,
is that of cycle X, so a flag written at an apply first acts one cycle later.
Every strobe of ``pwm_if`` is high for one cycle.

Leading edge
~~~~~~~~~~~~

A crossing of phase k happens in the cycle in which the rail's count equals
the phase's offset. A crossing of an active, enabled phase, outside a transient
force or blank of its rail, sets a pending leading edge. The pending edge fires
in the first cycle, the crossing cycle or later, in which all of these hold:

- the rail runs (``run``) and is not blanked,
- the phase is not HIGH,
- min off has passed (see below).

When it fires and the rail's skip flag is clear, the state is HIGH with fine
code 0, ``lead[k]`` is high and the local count starts at 0. When it fires
and the skip flag is set, ``skipped[k]`` is high and no pulse is made, and
the phase takes the off state of a skipped period (Off states), where one
case also raises ``fall_low[k]``. Either way the pending edge is cleared, so
one crossing gives at most one pulse. A pulse that is still high at the next
crossing therefore delays that period's leading edge until the pulse has
ended and min off has passed.

Trailing edge and in-cycle update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While a phase is HIGH with local count c in cycle X and edge register
{ec, ef}, it ends as follows:

- if ec = c + 1, the state leaves HIGH in cycle X + 1 with fine code ef, so
  the pulse lasts exactly edge_q fine steps,
- if ec < c + 1 (the edge has already passed), the state leaves HIGH in cycle
  X + 1 with fine code 0,
- otherwise it stays HIGH.

The compare uses the edge register of cycle X, so a new value moves an edge
that has not passed and ends the pulse in the next cycle if it has. Because
edge_q is never below min_edge, an update never cuts a pulse short of min on.
A pulse that has ended is not restarted in its period. ``trail[k]`` is high in
the cycle in which the state leaves HIGH, whatever the cause. The state after
a trailing edge is LOW, except for a phase that is no longer active or
enabled, which goes to TRI.

max_on caps every pulse that ends by its edge register. Forced pulses are
capped only by the transient engine.

Min off
~~~~~~~

A leading edge (normal or forced) in cycle L after a trailing edge at time
T * 32 + f must satisfy

``L * 32 - (T * 32 + f) >= min_off * 32 + dead_fall``

and otherwise waits. Counted in cycles, L - T >= (min_off * 32 + dead_fall +
f + 31) >> 5. Since the stage sees the low side from T * 32 + f + dead_fall,
every low interval at the pins is at least ``min_off`` cycles, and every
not-high interval is longer.

Mid-on trigger
~~~~~~~~~~~~~~

The trigger asks the front end for the current sample of a pulse. The high
side of a pulse with leading edge in cycle L is on at the stage from
(L + 1) * 32 + R to (L + 1) * 32 + edge_q (Output stage), where R is the
turn-on delay of the pulse, so the centre of its on-time is

``M = (L + 1) * 32 + (edge_q + R) / 2``

The gate turns the high side on in the first cycle X of the pulse with local
count c >= 1 and ``dead_rise`` < 32 * (c + 1), using ``dead_rise`` of cycle X,
and then R = max(``dead_rise``, 32 * c). With a steady ``dead_rise`` this is
R = ``dead_rise``. The modulator applies the same rule to each phase and keeps R
from cycle X + 1 to the end of the pulse. A dead-time commit inside a pulse
therefore leaves the trigger of that pulse on the centre that the stage sees,
and a commit between the leading edge and the turn-on moves R as it moves the
turn-on.

The request path takes a fixed time from the trigger to the conversion
(Sense, reference and phase table, Current-ADC sequencing), and the trigger
fires that much ahead of M.

The trigger is armed at each leading edge. In cycle X of the pulse, with local
count c, ``mid_on[k]`` is high when the trigger is armed and either

- ``safe_if.cut[k]`` is high (see Cut pulses below), or
- the phase keeps no cut flag and the state is HIGH with
  c * 64 + 160 >= edge_q + R, or
- the phase keeps no cut flag and ``trail[k]`` is high, because the pulse
  ended first.

edge_q is the edge register of cycle X. R in the compare of cycle X is the kept
turn-on delay once the gate has turned the pulse on, and before that
``dead_rise`` of cycle X - 1. The trigger then disarms until the next leading
edge. It therefore fires at most once per pulse however the edge moves, and
exactly once for a pulse that is not held off.

``mid_on[k]`` does not depend on ``safe_if.safe[k]`` of its own cycle. The
safe request is formed in logic in protection and the front end uses the
trigger in logic, so a safe term here would put protection, modulator and
front end on one path. Safe only disarms the trigger (Cut pulses below).

With the request port free, a trigger in cycle X starts the conversion at the
rising edge that ends cycle X + 2, at S = (X + 3) * 32. The first count that
meets the compare gives -16 <= S - M < 16, so the sample is within half a
cycle of the centre. These cases fall outside this:

- A pulse with edge_q + R of at most 96 fine steps (``min_on`` of 0 with
  short dead times) meets the compare in the leading-edge cycle and is
  sampled up to 32 fine steps after M.
- A forced pulse (Transient inputs) turns on when the gate allows and ends
  when force falls, so the compare, which assumes the uniform turn-on and the
  edge register, does not centre its sample.
- An update that moves the edge earlier while the trigger is armed can put
  the point behind the local count. The trigger then fires in the cycle of
  the update, late by up to half the move, and an update after the trigger
  moves the centre away from a sample already requested.
- A short pulse with a long dead time can meet the compare up to 2 cycles
  before the gate turns it on. A dead-time commit in those cycles moves the
  turn-on, and with it the centre, after the sample has been requested.

Because edge_q is at least min_edge, which includes dead_rise, the compare is
met no later than the cycle in which a pulse ends by its edge register. A pulse
therefore ends before its trigger only by blank, by ``run``, by a disable, or
after a dead-time commit that has made R more than 34 fine steps longer than
the edge register allows for. The front end drops a trigger that comes with
``trail``.

Cut pulses
~~~~~~~~~~

The gate holds the high side off, or turns it off, while ``safe_if.safe[k]``
or ``safe_if.cut[k]`` is high and while the phase keeps a cut from its own
stage flag (Output stage, Enables and protection, item Cut). For the trigger
two cases are told apart:

- Cut. ``safe_if.cut[k]`` is high in a cycle from the cycle of the ``lead``
  strobe to the cycle in which the trigger would fire. The trigger fires in
  that cycle, in place of the compare, and disarms. The stage flag means the
  phase current has reached the stage's limit, so the sample reads the current
  just after the turn-off, which protection needs (Protection, Cut pulses).
- Held off. ``safe_if.safe[k]`` without ``safe_if.cut[k]`` (a rail that is
  down), or a forced leading edge while the phase keeps a stage-flag cut, comes
  first. The trigger disarms with no ``mid_on`` in any later cycle, not even at
  the trailing edge.

A trigger that is due in the first cycle of a safe request without cut still
fires in that cycle, because safe is not part of ``mid_on``. The front end
refuses it, so the pulse gets no request and no drop is counted (Sense,
reference and phase table, Current-ADC sequencing). Seen at the ports, a pulse
held off by safe is never sampled.

The modulator keeps its own copy of the gate's cut flag, formed by the gate's
rule from ``safe_if.cut[k]`` and the ``lead``, ``forced``, ``skipped``,
``active`` and ``state`` it drives itself, so the two flags always agree. A
cut after the trigger is handled by the front end, which keeps the request
(Sense, reference and phase table, Current-ADC sequencing).

Off states
~~~~~~~~~~

A phase rests in one of two off states, LOW (low side on) or TRI. The state is
TRI after reset and while the rail's ``run`` is low or the phase is disabled.
It stays TRI until the first real pulse, except that a skip in forced CCM
while the rail's ``fall_hold`` is set rests it LOW (see below). The rail is
in diode-emulation (DE) mode while ``rail_if.ss_done[r]`` is low (soft start
and stop) or the light flag of its applied table is set, and in forced CCM
otherwise.

A phase counts as fired from the cycle after a leading edge, forced or not,
until a cycle in which its rail's ``run`` is low or the phase is disabled. A
skipped leading edge in cycle X sets the state from cycle X + 1, with fine
code 0 on a change, by the mode of cycle X, whether the phase has fired in
cycle X and ``rail_if.fall_hold[r]`` of cycle X:

.. list-table::
   :header-rows: 1

   * - Mode in cycle X
     - Phase has fired
     - ``fall_hold``
     - State from cycle X + 1
     - ``fall_low[k]`` in cycle X + 1
   * - DE
     - yes or no
     - high or low
     - TRI
     - low
   * - forced CCM
     - yes
     - high or low
     - LOW
     - low
   * - forced CCM
     - no
     - high
     - LOW
     - high
   * - forced CCM
     - no
     - low
     - unchanged
     - low

``skipped[k]`` is high in cycle X + 1 in every row. ``fall_low[k]`` marks
every skip of the third row, also one that finds the phase LOW already, and
the output stage ends its hold on it (Output stage, Enables and protection).

In DE mode a skip ends a LOW rest. A phase whose last pulse ended in forced
CCM would otherwise keep its low side on through every skipped period after a
light-load entry or in a stop, and its current would reverse and discharge the
output. A TRI phase stays TRI, so soft start from 0 V does not pull the output
down.

In forced CCM a skip rests the phase LOW, because forced CCM must sink current
to take an output above its reference down. The phases leave diode emulation
resting TRI, and while the error keeps every on-time below the minimum pulse
(a falling ramp paused in regulate) they would stay TRI through every skipped
period and the output would not come down. A phase that has not fired keeps
its state, which leaves a pre-biased output alone until the loop asks for a
pulse.

The exception is a rail whose ``fall_hold`` is set. The flag rises in the
cycle after a falling update paused in regulate, with the error at -129 mV or
below, and it ends once the ramp has ended and the error has settled in
the hold band, or when the rail leaves regulate (Sense, reference and phase
table, Reference and updates). A soft start that ends at a paused falling
update can leave phases that have never fired, with the output about 129 mV
above the reference. On a coefficient set whose PD term at that error
outweighs the regulate preload, no on-time reaches the minimum pulse, so while
the flag is set a phase that has not fired also rests LOW at a skip. A phase
that has rested LOW this way stays LOW after the flag falls, at later skips
too, until its next leading edge or until one of the rules above makes it TRI.

In DE mode the low interval after a trailing edge of a pulse that ended by its
edge register at time T * 32 + ef is limited. The state returns to TRI, with
fine code 0, in cycle T + D, where

- D = max(D_ratio, D_min),
- D_ratio = ((E - dead_rise) * de_ratio) >> 8, with E the edge register of
  cycle T - 1 (``de_ratio`` is the low interval over the dead-time-corrected
  on-time in steps of 1/8),
- D_min = (ef + dead_fall + 63) >> 5, which leaves at least one cycle of low
  side at the pins after the dead time.

A leading edge before cycle T + D ends the low interval as usual, and so does
a skipped leading edge in DE mode. A skipped leading edge outside DE mode
leaves the limit in force, so the phase still goes to TRI at T + D. A skip in
cycle T + D - 1 holds the phase LOW at T + D, and it goes to TRI at T + D + 1.
The DE mode of the limit is sampled in cycle T - 1.

Only a low interval that begins in DE mode is limited in time. A phase that
is LOW from forced CCM, after a trailing edge or a skip, when the rail enters
DE mode stays LOW until its next leading edge fires or is skipped, which is
within about one period of the entry.

The limit bounds the time of a low interval, not the current. A pulse in DE
mode that starts at inductor current I0, with an on-time t of E -
``dead_rise`` fine steps, ends its low interval of D cycles at about

``I0 + (t (Vin - Vout) - D t_clk Vout) / L``

With D = D_ratio this is I0 at the matched ``de_ratio`` of 8 (Vin - Vout) /
Vout and (Vin - 2 Vout) t / L above I0 at the reset value 8. A phase that
rests TRI before its next pulse starts that pulse at zero current, once the
body diode has carried the current there. The lowest current of a rail in
stop is therefore reached at the first crossing of each phase after the
entry, near the forced-CCM trough of its phase, half the ripple below the
phase's own average current. A phase that skips there goes TRI at that
trough. A phase that fires starts its first pulse there, and a short first
pulse ends its low interval close to that trough. Where D_min sets D, the
interval ends up to Vout D_min t_clk / L lower.

Pulse example
~~~~~~~~~~~~~

P = 640, offset 160, edge_q = {40, 12}, ``dead_rise`` = ``dead_fall`` = 32,
not in DE mode. Cycle L is the cycle with count 160.

.. list-table::
   :header-rows: 1

   * - cycle
     - state, fine
     - strobe
     - pwm_cmd, pwm_fine
   * - L - 1
     - LOW, 0
     -
     - LOW, 0
   * - L
     - HIGH, 0
     - lead
     - LOW, 0
   * - L + 1
     - HIGH, 0
     -
     - TRI, 0
   * - L + 2
     - HIGH, 0
     -
     - HIGH, 0
   * - L + 19
     - HIGH, 0
     - mid_on (19 * 64 + 160 >= 1292 + 32)
     - HIGH, 0
   * - L + 40
     - LOW, 12
     - trail
     - HIGH, 0
   * - L + 41
     - LOW, 0
     -
     - TRI, 12
   * - L + 42
     - LOW, 0
     -
     - LOW, 12

The stage sees the high side for 1292 - 32 = 1260 fine steps, which is the
edge register less ``dead_rise``. Its centre is at L * 32 + 694, and the ADC
converts at the start of cycle L + 22 (L * 32 + 704), 10 fine steps later.

With ``min_on`` at 0 an edge register shorter than ``dead_rise`` + 32 can end
before the high side turns on, so that pulse never reaches the stage. A
``min_on`` of 1 or more keeps every pulse above that length.

Transient inputs
----------------

``atr_if.force_on[r]`` and ``atr_if.blank[r]`` apply to every enabled phase
assigned to rail r, active or shed. The engine that drives them is described
in Transient engine.

- Force. ``force_on[r]`` high at n+2 makes the state HIGH at n+3 for every
  such phase that is not HIGH, waiting for min off where it has not passed,
  for as long as force stays high.
  The skip flag is ignored, a pending leading edge is used up, and ``lead``
  and the mid-on trigger behave as for a normal leading edge. ``forced[k]``
  is high together with ``lead[k]`` for a leading edge taken while
  ``force_on`` is high. While force stays high the phase stays HIGH, and a
  crossing in a cycle with force high is dropped, because the forced pulse
  stands for that period's pulse. When force falls, the pulse ends by the
  trailing edge rule, counted from its own leading edge, so min on holds from
  the actual turn-on whatever caused it.
- Blank. ``blank[r]`` high at n+2 ends every pulse of such phases at n+3 with
  fine code 0, regardless of min on, and puts every such phase in LOW if
  ``blank_low[r]`` is set and in TRI otherwise, for as long as blank stays
  high. Blank wins over force. A crossing in a cycle with blank high is
  dropped, so that period has no pulse, and so is a leading edge that is
  pending (waiting for min off) when blank rises. When blank falls, a phase left LOW
  goes to TRI in the next cycle if the rail is in DE mode and stays LOW
  otherwise.

A crossing held over an event would otherwise fire in the same cycle on every
phase whose crossing fell inside it, and the resulting current surge of all
phases in step would start the next event. Dropping it makes each phase come
back at its own offset.

.. list-table:: Transient timing for a phase that is TRI, with min off and the dead time passed
   :header-rows: 1

   * - cycle
     - unit
     - event
   * - n+1
     - vgv_afe
     - trimmed sample
   * - n+2
     - vgv_atr
     - ``force_on`` registered
   * - n+3
     - vgv_dpwm
     - state HIGH, ``lead`` and ``forced``
   * - n+4
     - vgv_gate
     - ``pwm_cmd`` HIGH with fine code 0

A phase that was LOW at n+3 is TRI at n+4 and HIGH at
n+4 + ``dead_rise`` / 32, with fine code ``dead_rise`` mod 32. This is the
dead-time extension of the transient target. The output stage rule for a
forced leading edge is given under Normal operation below.

Run and enable
~~~~~~~~~~~~~~

When ``rail_if.run[r]`` is low, every phase of the rail goes to TRI in the next
cycle with fine code 0 (a HIGH phase is cut, with ``trail``), its pending
leading edge is cleared and it fires nothing. A phase that is disabled
(``cfg.phase[k].enable`` low) is treated the same way. Protection reaches the
pins through vgv_gate. The modulator reads it only for the trigger of a pulse
that protection cuts or holds off (Cut pulses).

Period change
-------------

A period change is a table apply with a new P. The counter restarts at 0 with
the new P, every edge register of the rail is reloaded for the new P, and the
phases take their new offsets. Nothing else is special:

- a pulse that is high at the apply continues against its reloaded edge
  register, counted from its own leading edge, and ends in the next cycle if
  that edge has passed,
- a pending leading edge stays pending, and min off still holds across the
  wrap,
- the next crossing of each phase is at its new offset in the new period,
- a phase added by the table starts in TRI and fires at its first crossing,
- a phase dropped by the table finishes its present pulse, then goes to TRI
  and fires no more.

Output stage
------------

vgv_gate keeps per phase a command register, a fine-code register, the time
since the last turn-off and a hold flag. The command and fine-code registers
drive ``pwm_cmd`` and ``pwm_fine`` directly and are the last flops before the
pins. A turn-off is a change of the command from HIGH or LOW to TRI, and a
turn-on a change from TRI to HIGH or LOW. The command never changes between
HIGH and LOW directly and never takes the value 11.

Normal operation
~~~~~~~~~~~~~~~~

The gate follows the requested state of the previous cycle. In a cycle X in
which ``pwm_if.lead[k]`` is high, the command of cycle X + 1 is TRI with fine
code 0, and the gate counts a turn-off at the start of cycle X + 1 even when
the phase was already TRI. The high side therefore turns on exactly
``dead_rise`` after the start of cycle X + 1 at every leading edge, whether the
phase was LOW or TRI before, so the stage sees every pulse for its edge
register less ``dead_rise`` and the phase spacing at the pins equals the
spacing of the offsets.

A forced leading edge (``forced[k]`` high with ``lead[k]``) on a phase whose
command is TRI is the exception. No turn-off is counted, and the command turns
HIGH at max((X + 1) * 32, T + ``dead_rise``) in fine steps, where T is the
time of the last turn-off. A phase that has been TRI for at least
``dead_rise`` is therefore HIGH in cycle X + 1 with fine code 0, which the
transient target needs. A forced leading edge on a LOW phase follows the
uniform rule. Such a forced pulse is seen by the stage for its full edge
register when it takes the fast path, which is longer than min on.

For any other request in cycle X with fine code rf, the command of cycle
X + 1 is:

- requested state equal to the command: no change, fine code 0,
- HIGH or LOW requested while the command is the other one of the two: TRI
  with fine code rf (the turn-off happens at its requested time),
- TRI requested: TRI with fine code rf,
- HIGH (LOW) requested while the command is TRI: HIGH (LOW) with fine code t
  = max(rf, need), if t <= 31, where need is ``dead_rise`` (``dead_fall``)
  minus the fine steps from the last turn-off to the start of cycle X + 1.
  Otherwise it stays TRI and tries again in the next cycle.

A requested high-to-low change therefore becomes HIGH, TRI, LOW, and every
turn-on follows the last turn-off by at least its dead time. Because dead
times are at least 32 fine steps, a turn-off and the following turn-on are
never in the same cycle, so at most one change per phase happens per cycle and
each change has its own fine code. A LOW request (blanking with
``blank_low``) to a phase that has been TRI for longer than ``dead_fall``
turns the low side on at the requested time.

Enables and protection
~~~~~~~~~~~~~~~~~~~~~~

The inputs are taken in this order of priority:

#. ``safe_if.safe[k]``. The command becomes TRI with fine code 0, or, when
   ``safe_if.safe_low[k]`` is set, LOW once ``dead_fall`` has passed since
   the last turn-off. The request enters the command register
   combinationally, so a safe request registered by protection at n+2 shows
   at the pins at n+3. The turn-off it makes is recorded like any other, so
   the gate's dead-time state always matches the pins.
#. ``cfg.phase[k].enable`` low. The command becomes TRI with fine code 0.
#. Hold. Both cases above set the hold flag, and so does reset. While the flag
   is set the command is TRI (fine code 0 on the change), whatever the
   request. It clears in a cycle in which ``pwm_if.lead[k]`` or
   ``pwm_if.fall_low[k]`` is high. A leading edge is then handled as above,
   so the first turn-on follows the last turn-off by at least ``dead_rise``.
   After ``fall_low`` the LOW request is followed as any LOW request to a TRI
   command (Normal operation), so the low side turns on once ``dead_fall``
   has passed since the last turn-off. Safe, a low enable and the cut flag
   keep their priority, and a ``fall_low`` in a cycle with any of them leaves
   the hold flag set.
#. Cut. ``safe_if.cut[k]`` sets the cut flag. While it is set the phase is
   held as above, and a leading edge releases it only when ``pwm_if.forced[k]``
   is low. A forced leading edge leaves the phase TRI with its hold flag set.
   The cut flag clears in a cycle without ``safe_if.cut[k]`` in which
   ``pwm_if.lead[k]`` is high and ``pwm_if.forced[k]`` low, or
   ``pwm_if.skipped[k]`` is high, or ``pwm_if.active[k]`` is low and the
   requested state is not HIGH. In the last two cases the hold flag stays set.
#. The leading edge and the requested state, as above.

After a safe request or a disable is released, the phase therefore stays off
until its next leading edge, or, if it has not fired since its rail's ``run``
rose, until a skip with ``fall_low`` (Off states). A pulse cut by a stage flag
is not restarted in its period, because the modulator's leading edge for that
period has already been used and a forced edge of the transient engine does
not release the cut.
A phase held for any other reason is forced as usual.
``pwm_if.active[k]`` is the bit of phase k in the mask in effect for its rail,
so a shed phase has no scheduled edge, and its cut ends once its forced pulse
is no longer requested (Protection, Cycle-by-cycle limit).

.. list-table:: Protection timing
   :header-rows: 1

   * - cycle
     - stage-fault pin
     - over-voltage sample
   * - n+1
     - vgv_sync first flop
     - trimmed sample registered
   * - n+2
     - vgv_sync second flop, vgv_prot registers ``safe``
     - vgv_prot compare registered
   * - n+3
     - ``pwm_cmd`` in its safe state
     - ``pwm_cmd`` in its safe state

Reset
~~~~~

While ``rst_n`` is low, and in the first cycle after it, every ``pwm_cmd`` is
TRI and every ``pwm_fine`` is 0. The hold flags are set and the time since the
last turn-off counts as longer than any dead time.

Assertions
----------

The bound checkers vgv_dpwm_checker, vgv_dpwm_phase_checker and vgv_gate_checker
assert:

- no direct change between HIGH and LOW, and no command value 11,
- every turn-on follows the last turn-off by at least ``dead_rise`` (HIGH)
  or ``dead_fall`` (LOW), timed with the fine codes,
- every turn-on of the high side follows its last turn-off by at least
  ``min_off`` cycles,
- no HIGH command in the cycle after ``safe`` or a low ``enable``,
- no HIGH command while the cut flag is set, and a HIGH command in the cycle
  after a forced leading edge on a TRI phase that is not cut, not safe and
  enabled, once ``dead_rise`` allows it,
- the safe state in the cycle after ``safe``,
- at most one ``mid_on`` per pulse, between ``lead`` and ``trail``, exactly
  one for a pulse that is not held off, none after a cycle in which the pulse
  was held off, none while the phase keeps a cut flag without ``cut``, and one
  in the cycle of the stage flag for a cut pulse,
- every edge register written lies between min_edge and max_on of the write
  cycle,
- a phase is TRI in the cycle after a skipped leading edge in DE mode,
- a phase is LOW in the cycle after a skipped leading edge in forced CCM if
  it has fired or its rail's ``fall_hold`` is high in the cycle of the skip,
- ``fall_low`` is high exactly in the cycle after a skipped leading edge in
  forced CCM of a phase that has not fired, with ``fall_hold`` high in the
  cycle of the skip,
- the hold flag of the gate clears only in a cycle with ``lead`` or
  ``fall_low``,
- ``ack`` and ``apply`` only in a wrap cycle with ``req`` and ``ready``.

Verification status
-------------------

We ran the checkers above inside a smoke test of vgv_dpwm and vgv_gate
together (``make test-dpwm_smoke``, default build). It drives one rail with
four phases and checks against values computed in the testbench from the
rules in this note:

- the edge register one cycle after each on-time strobe, with random trims,
  and the skip flag,
- the turn-on and turn-off time of every pulse at the pins and its leading
  edge at the phase offset, before and after a period change with reload,
- skipped periods (no pulse, the phase stays LOW),
- the safe state in one cycle, TRI until the next leading edge after release
  and the first turn-on one dead time after it, and the low-side safe state
  after ``dead_fall``,
- force to HIGH and blank to TRI in one cycle at the modulator,
- the DE low interval during soft start, ending exactly at T + D,
- a skip under ``fall_hold`` of a phase that has not fired, with
  ``fall_low``, and its low side at the pins after ``dead_fall``.

``make test-dpwm_unit`` (both builds) checks both units against the edge
model of the reference model, with rail 1 and light load in the default
build.

``make test-dpwm_dead`` (both builds) sweeps the dead time, min on and min off
at the pins at their extremes, with forced turn-ons placed at every fine
distance from the last turn-off.
