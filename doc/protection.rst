Protection
==========

vgv_prot watches the stage-fault pins, the trimmed error samples, the phase and
rail currents, Vin and temperature. It overrides the gate stage of every affected
phase, holds rails off through latch-off or hiccup, keeps a time-stamped fault log
and drives power good and the host alert. The gate stage does the override itself
(Modulator and output stage, Enables and protection), and the rail state machine
in vgv_ref does the restart (Sense, reference and phase table, Sequencing).

In this note cycle n is the cycle in which an event is present at an input of the
unit, and a result "at n+k" is visible at the output of a register in cycle n+k.
For a stage-fault pin, cycle n is the cycle that ends at the first rising edge that
samples the new level. Cycle 0 is the first cycle after reset. A rail "runs" while
``rail.run`` is high (soft start, regulate and stop).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Dir
     - Use
   * - ``clk``, ``rst_n``
     - in
     - clock and synchronous reset
   * - ``stage_fault[15:0]``
     - in
     - stage-fault pins, asynchronous, 1 is a fault
   * - ``sample`` (vgv_sample_if.sink)
     - in
     - ``valid``, ``err``, ``stale`` and ``sense_fault`` per rail
   * - ``meas`` (vgv_meas_if.sink)
     - in
     - phase currents, rail sums, Vin and temperature with their strobes
   * - ``rail`` (vgv_rail_if.sink)
     - in
     - ``run``, ``ss_done`` and ``dac`` per rail
   * - ``pwm`` (vgv_pwm_if.sink)
     - in
     - ``lead`` strobe per phase
   * - ``cfg`` (vgv_cfg_if.unit)
     - in
     - ``prot``, ``prot_glb``, ``phase`` and ``fault_clear``
   * - ``safe`` (vgv_safe_if.prot)
     - out
     - ``safe``, ``safe_low`` and ``cut`` per phase, ``shutdown`` and ``pgood``
       per rail
   * - ``stat`` (vgv_stat_if.prot_out)
     - out, in
     - rail status, synchronized pins, fault-log head, count and write strobe out,
       ``log_pop`` in
   * - ``alert_oe``
     - out
     - host alert pull-down enable, a register output

The stage-fault synchronizer (``vgv_sync``) sits inside vgv_prot. Its second flop
is the only copy of the pins, and it feeds the gate, the cycle-by-cycle counters
and the STAGE_FAULT register.

Fault decisions
---------------

Every decision is registered. The decision cycle d is the cycle in which the
register shows the fault, and the safe request reaches the gate command register
at d+1. A phase is "on rail r" when ``cfg.phase[p].enable`` is 1 and
``cfg.phase[p].rail`` is r.

.. list-table::
   :header-rows: 1
   :widths: 10 26 40 12 12

   * - Fault
     - Input (cycle v)
     - Comparison
     - Decision
     - Affects
   * - CBC
     - ``pwm.lead[p]`` of a phase on a running rail
     - the period that ends has seen the synchronized flag, and the count of such
       consecutive periods reaches ``cbc_count``
     - v+1
     - rail
   * - OCP
     - ``meas.phase_valid[p]`` of a phase on a running rail
     - ``phase_cur[p]`` > ``ocp_level``, signed 13-bit compare
     - v+1
     - rail
   * - TOCP
     - ``meas.rail_valid[r]`` of a running rail
     - ``rail_cur[r]`` > ``tocp_level``, signed 17-bit compare
     - v+1
     - rail
   * - OVP
     - ``sample.valid[r]`` of a running rail (v = n+1)
     - ``err`` = -256 outside stop, or ``dac`` - 2 ``err`` > ``ovp_level``
     - v+1 = n+2
     - rail
   * - UVP
     - ``sample.valid[r]`` with ``rail.ss_done[r]`` high (v = n+1)
     - ``dac`` - 2 ``err`` < ``uvp_level``
     - v+1 = n+2
     - rail
   * - SENSE
     - ``sample.sense_fault[r]`` high while the rail runs
     - level
     - v+1
     - rail
   * - OTP
     - ``meas.temp_valid``
     - set at ``temp`` >= ``otp_level``, cleared at ``temp`` <= ``otp_clear``,
       both signed 12-bit
     - v+1
     - both rails
   * - UVLO
     - ``meas.vin_valid``
     - set from reset and at ``vin`` < ``uvlo_off``, cleared at ``vin`` >=
       ``uvlo_on``, both unsigned 12-bit
     - v+1
     - both rails

Voltages are compared in DAC units (0.5 mV), so the output is rebuilt as
Vout = ``dac`` - 2 ``err``. The ``dac`` is the DAC code of the rail in cycle n, the
cycle in which the sample is at the error port, and ``ovp_level`` and
``uvp_level`` are the active values of that cycle. We precompute the two margins
(``ovp_level`` - ``dac`` and ``uvp_level`` - ``dac``) into registers every
cycle, so the sample path holds a single compare. A sample at -256 mV counts as an
over-voltage whatever the DAC code, because the output is then at least 256 mV
above the DAC voltage and the true error is unknown. The one exception is stop,
where the DAC ramps down faster than an unloaded output can follow and the error
saturates in normal operation. In stop a sample at -256 counts only through the
level compare, which then uses a lower bound of the output.

Between the two UVLO levels and the two OTP levels the state holds. OTP is clear
after reset. UVLO is set after reset, because Vin is unknown until its first
result, and no rail may start on an unknown Vin. From reset until the first result
at or above ``uvlo_on`` we call this the Vin wait:

- a rail whose ``CTRL.ENABLE`` is set is down, as for a set UVLO state, so a
  rail enabled before the first result stays in fault and its phases in TRI. A
  rail that is not enabled stays off, which keeps the phase assignment writable
  (it is refused while a rail is on);
- no fault has been measured, so the Vin wait sets no flag, writes no log entry,
  leaves the cause at 0 and does not hold the release of a rail (Responses);
- the first result at or above ``uvlo_on`` ends it. The decision is shown at v+1,
  ``shutdown`` falls in that cycle, and an enabled rail then starts through soft
  start;
- a result below ``uvlo_off`` during the wait also sets UVLO as a measured fault,
  which sets the flag and writes a log entry for each built rail. A result
  between the levels changes nothing.

The first Vin request is presented ``vt_interval`` cycles after reset, so with the
reset value the rails start about 10 us after reset at the earliest. With
``vt_interval`` at 0 no Vin result arrives and an enabled rail stays down until
polling is enabled and a result at or above ``uvlo_on`` arrives. A later write of
0 leaves the UVLO state as the last result set it.

Cycle-by-cycle limit
~~~~~~~~~~~~~~~~~~~~

The synchronized flag of phase p requests the safe state of that phase in the same
cycle, so a pin that is high in cycle n puts the command in its safe state at n+3.
This happens in every rail state and whether or not the phase is enabled. The same
flag reaches the gate as ``safe.cut[p]``, and the gate then keeps the phase off
until its schedule moves on. A pulse cut by the flag is therefore not restarted in
its period, and the next pulse passes through TRI for the dead time.

The cut ends at the phase's next scheduled leading edge, which is a leading edge
that the modulator makes at the phase's own offset. A skipped period at that
offset ends it too, although no pulse follows. After a table apply the next
scheduled edge is at the phase's new offset in the new period, which can come less
than one old period after the cut pulse began. A forced turn-on of the transient
engine is not a scheduled edge and does not end the cut, so a stage that has just
reported over-current is not turned on again by an insertion event in the same
period.

Only the phase whose own flag was seen is held this way. A phase that is off after
reset, a disable or a rail shutdown waits for its next leading edge of either kind,
or for a skip that rests it LOW under a paused falling ramp (Modulator and output
stage, Enables and protection), and an insertion event forces it with the 4-cycle
latency of the specification. These cases follow from the rule:

- A cut phase that an insertion event finds off stays off for the whole event,
  because its crossings are dropped while force is high. It turns on again at its
  first scheduled leading edge after the event.
- A phase outside the applied mask (a shed phase) has no scheduled edge. Its cut
  ends in the first cycle without the flag in which the modulator does not request
  HIGH. For a shed phase flagged during its forced pulse this is the end of that
  pulse, after the event. The phase then stays TRI like any shed phase, and the
  next event forces it with the others.
- A phase dropped from the mask while it is cut is treated as shed from the cycle
  of the apply.
- A rail that goes down makes no leading edges. The cut of its phases ends at the
  first offset reached after the restart, fired or skipped, which comes before the
  transient engine is armed at the end of soft start.

For the count each phase keeps a seen bit, set in every cycle in which the
synchronized flag is high. In a cycle with ``pwm.lead[p]`` high the period ends:
if the seen bit or the flag of that cycle is set, the count goes up by one
(saturating at 255), otherwise it returns to 0, and the seen bit is cleared. When
the count after the increment is at least ``cbc_count`` the CBC decision is taken
for the rail of the phase. ``cbc_count`` 0 disables the rail shutdown but not the
per-pulse limit. The seen bits and counts of the phases of a rail are cleared while
it does not run and by its ``fault_clear``. A ``fault_clear`` in a cycle with a
leading edge clears the count, but the decision from that leading edge is still
taken.

Cut pulses
~~~~~~~~~~

A pulse cut by its stage flag gives a current sample of its own, taken 2 cycles
after the turn-off (Interface, Current-ADC port). Averaged and total OCP therefore
see a phase whose every pulse is cut, whatever ``cbc_count`` is. Without that
sample a rail with ``cbc_count`` 0 kept its last reading for as long as the flags
came, and a soft start into a short ran with both limits blind.

The flag rises when the stage current passes the stage's limit. The current keeps
rising for the 3 cycles to the turn-off and falls slowly after it, so the reading
is close to the peak of the period and above its mean. It falls below the limit
only by the fall over the cycles that the request waits for the port.
``ocp_level`` must be set below the reading of the stage's limit for averaged OCP
to act on the first cut pulse of a phase.

For the flag of phase p high at the pin in cycle n, in a pulse whose trigger has
not fired yet, with the port free and the ADC result at the port in cycle m
(m >= n+5):

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Event
     - Cycle
     - Pins safe
   * - cut trigger and ``safe.cut[p]``
     - n+2
     - n+3 (phase p)
   * - request accepted, sample taken
     - end of n+4
     -
   * - ``phase_cur[p]`` written
     - m+4
     -
   * - OCP decision, ``phase_cur[p]`` > ``ocp_level``
     - m+5
     - m+6 (rail)
   * - total OCP decision, ``rail_cur`` > ``tocp_level``
     - m+7
     - m+8 (rail)

Telemetry, balance, the load line and the phase manager read the same
``phase_cur`` and ``rail_cur``. A cut reading is a true sample of the phase
current, taken after the turn-off instead of at mid on-time, so in a period in
which the flag rose it reads the phase high by at most half its ripple. Balance
then sees the flagged phase above its share and trims it down, which is the
direction it needs, and telemetry sees the same small excess in its average. We
accept both, because a phase is cut only while its stage is at its limit.

UVP masking
~~~~~~~~~~~

UVP is decided only while ``rail.ss_done`` is high, which is regulate. It is
masked in soft start, because the output starts below any useful level, and in
stop, because the output is ramped down on purpose. It is not masked during a VID
ramp in regulate, because the levels are absolute. OVP, OCP, TOCP and SENSE are
decided in soft start, regulate and stop. None of the rail faults is decided
while the rail does not run, so an output that is charged before the rail starts,
or a rail that is not in use, raises no fault.

Safe state
----------

A rail is down in a cycle in which its shutdown is held, the Vin wait holds it,
or a new rail or global decision for it is shown. Then:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Value
   * - ``safe.safe[p]``
     - 1 for every phase on a rail that is down, and for every phase whose
       synchronized flag is high
   * - ``safe.safe_low[p]``
     - 1 when p is on a rail that is down with cause OVP, its ``ovp_low`` is set,
       and the flag of p is low. The low side of the phase then turns on after
       ``dead_fall``
   * - ``safe.cut[p]``
     - 1 while the synchronized flag of p is high, always together with
       ``safe[p]``
   * - ``safe.shutdown[r]``
     - 1 while the rail is down

``safe`` and ``safe_low`` are formed from registers by one level of logic, and the
gate takes them combinationally, so the safe state is at the pins in the cycle
after the decision. The bound of the specification for every fault input and
over-voltage sample is 3 cycles from cycle n, and the design reaches it at n+3 for
a stage flag and an over-voltage sample. For the other faults the pins are safe at
d+1.

Counted from the ports, the safe state is at the pins at these cycles:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Event at the port in cycle n
     - Decision d
     - Pins safe
   * - ``stage_fault`` pin (cycle-by-cycle limit)
     - n+2
     - n+3
   * - ``err_valid`` with an over-voltage sample
     - n+2
     - n+3
   * - ``err_valid`` with an under-voltage sample
     - n+2
     - n+3
   * - ``iadc_rsp_valid`` over ``ocp_level``
     - n+5
     - n+6
   * - ``iadc_rsp_valid`` taking the rail sum over ``tocp_level``
     - n+7
     - n+8
   * - ``vt_rsp_valid`` past an OTP or UVLO level
     - n+5
     - n+6
   * - ``pwm.lead`` that completes the CBC count
     - n+1
     - n+2

The current, Vin and temperature results pass the trim and the rail sum of the
sense front end first (4 and 6 cycles), and only then reach a decision, so their
bound of 3 cycles is counted from the decision. A sense fault is decided in the
cycle after the stale window that completes the count has ended.

The affected gates are all phases on the rail for a rail fault and all phases of
both rails for OTP and UVLO. With ``RAIL1_EN`` at 0 every phase is on rail 0.

Responses
---------

A rail is released in a cycle in which neither its latch nor its hiccup timer
holds it and no global state was set in the previous cycle, and in every cycle
with its ``fault_clear``. A rail decision, or a global state that is set, shown in
a cycle in which the rail is released starts a shutdown of that rail. Decisions
shown while the rail is not released set flags only.

The cause of the shutdown is the fault with the lowest ``fault_e`` code among
those shown in that cycle, global states included, and the phase is the lowest
phase index among the tripping phases for CBC and OCP, and 0 for the others. A
rail decision in the shutdown cycle starts the rail's own response (hiccup timer or
latch), also when a global state is shown with it. A shutdown started by a global
state alone has no response of its own.

The response follows the settings of the rail:

- Latch-off (``latch_off`` 1). The rail stays down until ``fault_clear`` of the
  rail.
- Hiccup (``latch_off`` 0). The rail stays down for an off time of T =
  ``hiccup_time`` x 256 cycles (``hiccup_time`` 0 is taken as 1). With the decision
  in cycle d, ``shutdown`` is high in cycles d to d+T and low at d+T+1. In that
  cycle the retry count of the rail goes up by one.
- Retry limit. A shutdown that starts while ``retries`` is not 0 and the retry
  count is at or above ``retries`` latches instead, so ``retries`` restarts are
  made and the next fault latches the rail. The count and the active
  ``retries`` of the cycle in which the shutdown starts decide. ``retries`` 0 means endless
  retries, and the count then stops at 15. The retry count is cleared when
  ``pgood`` of the rail rises, after its assertion delay (Power good and
  alert), and by ``fault_clear``. A ``retries`` committed below the count of a
  rail that hiccups therefore latches the rail at its next shutdown.

When ``shutdown`` falls, vgv_ref takes the rail from fault to off, and if it is
still enabled from off through the normal start, so a restart always passes
through soft start from the measured output and, for rail 1 with ``seq_after``,
through the wait for rail 0. While the rail is in fault, its ``run`` and
``ss_done`` are low, so the compensator and transient state stay cleared, the
restart is preloaded with the duty of the output it finds (Sense, reference and
phase table, Start preload) and the transient engine is armed only once soft start
has completed. The gate keeps every phase off until its next leading edge after
release, and the first turn-on passes through TRI for ``dead_rise``.

``fault_clear`` of a rail clears its latch, its hiccup timer, its retry count, its
cause, its flags and its cycle-by-cycle counts. ``shutdown`` of a latched or
hiccuping rail is low from the cycle after ``fault_clear``, unless a global fault
holds it. A decision or a set global state shown in the cycle of ``fault_clear``
starts a new shutdown, and its flag stays set. The clear acts first, so the
response of that shutdown sees a retry count of 0.

OTP and UVLO hold both rails down for as long as either state is set. They take
no part in the retry count and need no ``fault_clear``. When both states have
cleared, each rail is released unless its own latch or hiccup timer holds it, and
the rails start again in their normal order. A global fault that starts while a
rail is held by its latch or hiccup timer sets its flag and leaves the cause of the
rail alone. The Vin wait after reset holds every enabled rail in the same way but
starts no shutdown, so the first measured UVLO or OTP starts one, with its log
entries.

Retry into a fault
~~~~~~~~~~~~~~~~~~

A restart is an ordinary start. Protection has no blanking time after it, and
averaged OCP has no window to fill, because every current result is compared on
its own. A fault that is still present, or a current that is still above its
level, therefore trips the restart as it would trip a rail in regulate. This is a
new shutdown with its own decision, cause, flag and log entry, and its own
response. For a hiccup shutdown decided in cycle d, with R the first cycle of
``run`` after the off time:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - ``shutdown`` falls, RETRY_COUNT goes up by one
     - d+T+1
   * - rail from fault to off
     - d+T+2
   * - rail in soft start and ``run`` high, cycle R
     - d+T+3
   * - earliest rail decision of the restart
     - R+1
   * - averaged OCP, a result above ``ocp_level`` at the port in cycle m
     - m+5, pins safe at m+6
   * - total OCP, rail sum above ``tocp_level`` formed from that result
     - m+7, pins safe at m+8

Rail 1 with ``seq_after`` passes through wait first, so its R is later
(Sense, reference and phase table, Sequencing). From d+1 to R-1 ``run`` is low,
so no rail decision is taken in cycles d+2 to R. A decision shown in d+1, from an
input of cycle d, sets its flag only, because the timer already holds the rail.

Each fault meets the restart as follows:

- Averaged OCP. Every phase of the rail reads 0 from d+1 (Sense, reference and
  phase table, Stopped rails) until the first result of a pulse after R. That
  first result reads the current left at the end of the off time plus its rise
  to mid on-time, and if it is above ``ocp_level`` it trips at m+5.
- Total OCP. The rail sum holds only the phases measured since R, and the others
  count as 0. It trips at the first sum above ``tocp_level``.
- Stage flag. A phase whose synchronized flag is high is safe whatever the rail
  does, so it stays TRI through the restart. Its cycle-by-cycle count starts from
  0 at R, and the time from R to its first leading edge counts as one period, so
  a flag held through the restart decides CBC in the cycle after the
  ``cbc_count``-th leading edge after R. Its first leading edge also gives a
  sample of the cut pulse (Cut pulses), so averaged OCP can decide first.
- OVP and SENSE are decided from R as in regulate, and UVP only once soft start
  has ended.

The shutdown of the restart, in cycle d2, is counted like any other. The retry
count does not change at d2. If the count is at or above a ``retries`` that is not 0, the
shutdown latches and LATCHED is 1 from d2+1. Otherwise a new off time runs and the
count goes up again at d2+T+1. From a count of 0, a fault that stays therefore
gives ``retries`` + 1 shutdowns and ``retries`` off times, and the rail is latched
from the last shutdown on. It then shows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Value
   * - ``shutdown``, ``safe``
     - high in d to d+T of every off time and from the last shutdown until
       ``fault_clear``, so low only in d+T+1 to d2-1 of each restart
   * - pins
     - every phase of the rail TRI in each off time and while latched, or low side
       on while the cause of the present shutdown is OVP with ``ovp_low`` set
   * - PROT_STAT
     - LATCHED 1, RETRY_COUNT equal to ``retries``, CAUSE of the last shutdown,
       FLAGS the OR of every decision since the last clear, including those shown
       while the rail was held
   * - fault log
     - one entry per shutdown, ``retries`` + 1 in all, each with its own cause,
       phase and time stamp. Entries that find the log full are dropped and
       counted in DROPPED
   * - ``pgood``
     - low from d+1 of the first shutdown. A restart that trips before power good
       keeps the count
   * - ``alert_oe``
     - high from d+1 of the first shutdown until the ``fault_clear`` that clears
       the flags

A restart that reaches power good clears the count, so a fault that returns only
after power good starts a new sequence from a count of 0.

Choosing the off time
~~~~~~~~~~~~~~~~~~~~~

Through the off time every phase of the rail is TRI, so a positive phase current
freewheels through the low-side diode of its stage and decays as
L di/dt = -(V_D + V_out + DCR i), with L and DCR of the phase and V_D the diode
drop. Into a short the output is near 0 (about N R_short i for N phases into a
short of R_short), so the current decays with the time constant
L / (DCR + N R_short), and a diode drop only speeds its fall to 0. The slowest
case is a dead short with a small diode drop, where the time constant is
L / DCR, and we choose the off time for that case.

The first result of each phase after a restart reads the current left from the
short plus the rise V_in t_on / (2 L) to mid on-time of its first pulse. A restart
after a short that has cleared can therefore trip averaged OCP again on the
current the short left, unless the user picks ``hiccup_time`` so that

``hiccup_time x 256 x 3.125 ns >= (L / DCR) ln(I_0 / (I_OCP - V_in t_on / (2 L)))``

with I_0 the highest phase current at the shutdown and I_OCP the current of
``ocp_level``. Total OCP needs the same margin with the sum of the currents
against ``tocp_level``. With a shorter off time a restart can trip on that
current, and the shutdown is logged and counted like any other, so the rail can
latch after ``retries`` restarts when the short has gone. On the testbench plant,
whose stages freewheel with no drop, L / DCR is 100 nH / 0.2 mOhm = 500 us. A
phase at 90 A then needs 203 us to fall to 60 A (``ocp_level`` 480), which is
``hiccup_time`` 254 before the rise of the first pulse, and the reset value of
1250 (1 ms) leaves 12 A.

Power good and alert
--------------------

Power good of a rail is qualified in two steps. The samples first pass a
deassertion filter, which keeps a qualified state through short excursions, and
``pgood`` then follows the qualified state after an assertion delay. Both steps
use the active values of PGOOD_BAND (PROT_TOCP), DELAY and FILTER (PROT_PGOOD).

A sample is in the band when -``pgood_band`` <= ``err`` <= ``pgood_band`` (mV).
The rail is eligible in a cycle in which ``rail.ss_done`` is high, the rail is not
down and ``sample.stale`` is low. Each rail keeps four registers, all cleared by
reset:

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - State
     - Width
     - Content
   * - qualified
     - 1
     - the filtered in-band state
   * - out count
     - 12
     - consecutive out-of-band samples since the last in-band sample
   * - delay timer
     - 20
     - cycles left of the assertion delay
   * - ``pgood``
     - 1
     - the output, also STATUS.PGOOD

Normal operation
~~~~~~~~~~~~~~~~

In an eligible cycle v with ``sample.valid`` (v = n+1 for a sample at the error
port in cycle n), the sample acts as follows, and the result shows at v+1 = n+2:

- An in-band sample clears the out count. If the rail is not qualified it becomes
  qualified and the delay timer is loaded with DELAY x 256.
- An out-of-band sample of a qualified rail with ``pgood`` at 0 in cycle v (the
  delay is still running) ends the qualification at once. The qualified state,
  the count and the timer are 0 at n+2, and ``pgood`` stays 0.
- An out-of-band sample of a rail with ``pgood`` at 1 in cycle v whose out count
  is below FILTER adds one to the count. ``pgood`` carries on.
- An out-of-band sample of a rail with ``pgood`` at 1 in cycle v whose out count
  is at or above FILTER ends the qualification. The qualified state, the count,
  the timer and ``pgood`` are 0 at n+2.
- An out-of-band sample of a rail that is not qualified changes nothing.

The delay timer counts down by one in every cycle in which the rail is qualified
and the timer is not 0. ``pgood`` is registered from the two: it is 1 in the cycle
after one in which the rail stays qualified and the timer reaches 0 or is loaded
with 0. For the sample at cycle n that
qualifies the rail, ``pgood`` therefore rises at n + 2 + 256 x DELAY, provided the
rail stays qualified and eligible up to that cycle. With DELAY at 0 it rises at
n+2, with the qualified state.

An excursion of FILTER consecutive out-of-band samples leaves ``pgood`` high, and
one of FILTER + 1 samples takes it low at n+2 of the last of them. Any in-band
sample in between starts the count again. Note that an out-of-band sample in the
cycle in which the timer reaches 0 still finds ``pgood`` at 0, so it ends the
qualification and ``pgood`` does not rise. A rail that has lost its
qualification needs a new in-band sample and the whole delay again.

With DELAY and FILTER at 0 ``pgood`` follows every sample, rising and falling at
n+2.

Immediate drops
~~~~~~~~~~~~~~~

In a cycle in which the rail is not eligible, the qualified state, the out count,
the timer and ``pgood`` are cleared, so ``pgood`` is low in the next cycle. This
takes no account of the filter:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Event
     - Cycle
     - ``pgood`` low
   * - rail down (any decision, a global state, the Vin wait)
     - d
     - d+1
   * - over-voltage sample at the error port
     - n (d = n+2)
     - n+3
   * - ``sample.stale`` rises (lost samples)
     - s
     - s+1
   * - ``rail.ss_done`` falls (stop, disable, fault)
     - x
     - x+1

So a shutdown drops ``pgood`` within the protection bound of the specification,
3 cycles from the over-voltage sample, and a sense fault, being a shutdown, at
d+1. After any of these the rail starts again from an unqualified state.

Settings and consumers
~~~~~~~~~~~~~~~~~~~~~~

A commit takes effect at the next sample for FILTER and PGOOD_BAND. A running
delay keeps the value it was loaded with, and a new DELAY applies from the next
qualification. Lowering FILTER below a running out count makes the next
out-of-band sample end the qualification.

Everything outside the filter sees the filtered ``pgood`` only:

- the ``pgood`` pin and STATUS.PGOOD,
- EVENT.PGOOD_LOST, which is set when ``pgood`` falls,
- the retry count of the hiccup response, which is 0 from the first cycle with
  ``pgood`` high. A restart that trips again during the delay keeps its count,
- rail ordering, where rail 1 with ``seq_after`` counts its ``seq_delay`` from
  the first cycle of ``pgood[0]`` high (Sense, reference and phase table,
  Sequencing).

The reset values are DELAY = 4 (1024 cycles, 3.2 us) and FILTER = 400 samples
(10 us at one sample every 8 cycles), with PGOOD_BAND at 50 mV. We keep the band
at 50 mV, because a wider band would also hide a slow drift of the output, and let
the filter carry the load steps instead. The rated load steps of the testbench
(150 A and 200 A on rail 0, 100 A on rail 1) peak at about 72 mV. Their longest
run outside 50 mV is about 220 samples (5.5 us), on rail 0 in both builds
(``top_pgood_step``), so a filter of 400 holds ``pgood`` through them with a
margin of more than 1.8. A real loss of regulation is still caught by UVP and OVP,
which are not filtered, so the filter only delays the report of a slow one. The
delay covers the settling at the end of soft start, when the load-line term steps
in at once (Sense, reference and phase table, Sequencing).

``alert_oe`` is 1 while any flag of either rail is set. It rises at d+1 together
with the flag, and falls in the cycle after ``fault_clear`` has cleared the last
flag. A flag is set for every decision, including those made while the rail is
down and those whose log entry is dropped. The OTP and UVLO flags of every built
rail are set in every cycle in which the state is set, so they cannot be cleared,
and the alert cannot be released, while the global fault lasts.

Fault log
---------

The log is a FIFO of 16 entries of 64 bits in ``vgv_mem_1r1w``. One entry is
written for every start of a rail shutdown, so a global fault writes one entry for
each built rail that was not already down, rail 0 first.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Bits
     - Field
     - Content
   * - 3:0
     - CAUSE
     - ``fault_e`` of the shutdown
   * - 7:4
     - PHASE
     - phase index for CBC and OCP, 0 otherwise
   * - 8
     - RAIL
     - rail index
   * - 15:9
     -
     - 0
   * - 63:16
     - TIME
     - time stamp, the value of the time counter in cycle d

The time counter is 48 bits wide, is 0 in cycle 0 and counts up by one every
cycle, wrapping after 2^48 cycles.

A shutdown that starts in cycle d waits in a slot of its rail, and each rail has
one slot. The storage takes one entry per cycle, the waiting entry of rail 0 first.
An entry of rail 0 is therefore written at the end of cycle d+1, and from cycle
d+3 it counts in ``LOG_COUNT`` and can be read, when ``stat.log_valid`` pulses for
one cycle. An entry of rail 1 is written at the end of the first cycle after d in
which no entry of rail 0 waits, so when both rails start a shutdown in the same
cycle the entry of rail 1 follows one cycle later. A start of a rail in the cycle
in which its slot is written takes the slot again. A ``fault_clear`` can start a
new shutdown of rail 1 while its previous entry still waits behind one of rail 0,
and the new entry is then dropped. When the log already holds 16 entries,
including one written but not yet counted, the entry to be written is dropped.
A dropped entry raises the dropped count by one from the next cycle (saturating
at 65535). The log keeps the oldest entries, because the first fault is the one
that explains a shutdown.

Software reads the head entry through LOG_LO, which also captures bits 63:32 into
LOG_HI, and removes it by writing 1 to CMD.LOG_POP. The pop reaches vgv_prot in the
cycle after the write completes, and the next entry is at the head from the cycle
after that, which is before any following APB access can read it. A pop of an empty
log does nothing. LOG_LO and LOG_HI read 0 while the log is empty. The storage is
not reset, but the pointers are, so the log is empty after reset.

Registers
---------

The settings are in PROT_VOLT, PROT_OCP, PROT_TOCP, PROT_RESP and PROT_PGOOD of
each rail (shadowed) and PROT_OTP and PROT_UVLO of the global block. The log registers are
in the global block:

============  =====  ==========  ======  =====================================
Register      Bits   Field       Access  Content
============  =====  ==========  ======  =====================================
CMD           1      LOG_POP     W1      remove the head entry
LOG_COUNT     4:0    COUNT       RO      entries held, 0 to 16
LOG_COUNT     31:16  DROPPED     RO      entries dropped on a full log
LOG_LO        31:0   ENTRY       RO      head entry bits 31:0, captures LOG_HI
LOG_HI        31:0   ENTRY       RO      head entry bits 63:32, as captured
============  =====  ==========  ======  =====================================

PROT_STAT of each rail shows the status record. CAUSE, FLAGS and the cause
field of a log entry use the fault codes 1 CBC, 2 OCP, 3 TOCP, 4 OVP, 5 UVP,
6 OTP, 7 UVLO and 8 SENSE, and 0 for none.

========  ===========  =========================================================
Bits      Field        Content
========  ===========  =========================================================
3:0       CAUSE        cause of the last shutdown, 0 after ``fault_clear``
4         LATCHED      the rail is latched off
11:8      RETRY_COUNT  hiccup restarts since the count was last cleared
24:16     FLAGS        bit k-1 set by a decision of fault code k, bit 8 is 0
========  ===========  =========================================================

Reset and build options
-----------------------

While ``rst_n`` is low every state above is cleared and the Vin wait is set. No
rail is enabled, so no rail is down, ``safe``, ``safe_low``, ``shutdown``,
``pgood`` and ``alert_oe`` are 0, the counts and flags are 0, the time counter is
0 and the log is empty. The synchronizer flops are reset to 0, so a pin that is
high during reset requests the safe state from cycle 2.

With ``RAIL1_EN`` at 0 no logic is built for rail 1. Its ``shutdown``, ``pgood``
and status read 0, and a global fault writes one log entry.

Assertions
----------

The bound checkers (vgv_prot_checker, vgv_prot_log_checker and
vgv_prot_pgood_checker) assert that:

- a synchronized stage flag or a rail that is down requests ``safe`` for the
  affected phases in the same cycle, and ``safe`` is never requested otherwise,
- ``safe_low`` is requested only with ``safe`` and never for a flagged phase,
- a full-scale sample of a running rail outside stop takes the rail down in the
  next cycle,
- every enabled rail is down until a Vin result at or above ``uvlo_on`` has
  arrived since reset,
- ``pgood`` is low in the cycle after the rail is down and is high only after a
  cycle with ``ss_done``, and a latched rail is down,
- a rail is down and starts no shutdown through each hiccup off time, the retry
  count goes up by one in the cycle after every off time ends and changes
  otherwise only to 0, after ``fault_clear`` or with the rise of ``pgood``, and a
  rail shutdown latches exactly when ``latch_off`` is set or the count is at or above a
  ``retries`` that is not 0 (vgv_prot_checker, which times the off time itself),
- ``pgood`` is low in the cycle after one in which the rail is not eligible,
  rises exactly 256 x DELAY cycles after the cycle that follows its qualifying
  sample and never after an out-of-band sample during the delay, stays high
  through FILTER consecutive out-of-band samples and falls after the next one
  (vgv_prot_pgood_checker, which keeps its own count of the samples),
- ``alert_oe`` equals the OR of the flags of both rails,
- the log never holds more than 16 entries, its fill level matches its pointers,
  and a pop of an empty log and a write to a full log move no pointer.

Verification
------------

The reference model of the protection decisions, the unit testbench and the
latency monitor over every top-level test are written from this chapter
separately. We brought the unit up with four directed top-level tests, which take
their expected values from this chapter. Each ran in the default build and in the
build with every option at 0.

.. list-table::
   :header-rows: 1
   :widths: 24 56 10 10

   * - Test
     - Checks
     - Default
     - Min
   * - ``top_prot_stage_cut``
     - A stage flag of three cycles in mid on-time puts the phase in TRI by n+3, the
       cut pulse is not restarted before the next leading edge, and one flagged
       period neither stops the rail nor raises the alert or a log entry.
     - pass
     - pass
   * - ``top_cbc_force_cut``
     - Phase 2 is flagged in its last scheduled pulse before an insertion and
       phase 1 in mid event. Both are safe by n+3, the engine's forced edge leaves
       phase 2 off, every other phase stays HIGH until the event ends, and each cut
       phase turns on again only at a scheduled leading edge, a whole number of
       periods after its last one. The reduced build checks the two cuts alone.
     - pass
     - pass
   * - ``top_cbc_shed_cut``
     - Phase 12 is enabled outside a fixed count of 12 and forced by an insertion.
       Flagged inside the event, it is safe by n+3 and stays off for six periods,
       and the next event forces it at n+4.
     - pass
     - not run
   * - ``top_prot_cbc_latch``
     - A flag held on phase 3 latches rail 0 off with cause CBC and phase 3, the
       rail stays off after the flag clears, the log entry reads back and pops,
       and a fault clear brings the rail back to power good.
     - pass
     - pass
   * - ``top_prot_hiccup``
     - A full-scale sample puts every phase of rail 0 out of HIGH by n+3, the rail
       restarts after the off time and clears its retry count at power good, and
       a fault that stays takes two retries and latches with three log entries.
     - pass
     - pass
   * - ``top_prot_global``
     - Rail 1 with ``seq_after`` enters soft start exactly ``seq_delay`` x 256 + 1
       cycles after power good of rail 0, OTP and UVLO take both rails down with
       one log entry each and bring them back in that order, and an ordered stop
       keeps rail 0 in regulation until rail 1 is off.
     - pass
     - pass

The sample of a cut pulse is checked at unit level. ``dpwm_unit`` checks the
trigger in the cycle of every stage flag against the rule of the modulator note,
and ``afe_smoke`` checks that a request triggered at the flag, or meeting it while
it waits, is issued after its pulse has ended and gives its trimmed reading,
while a safe request alone still drops or discards it. Both pass. The top-level
case of a soft start into a short with ``cbc_count`` 0 is left to the top-level
tests.

The separate top-level test ``top_prot_each_fault`` raises averaged OCP on every
active phase, and total OCP and UVP on each rail, one at a time on a rail in
regulation. It reads the cause, phase and rail back from PROT_STAT and the log, and
times the pins from the current-ADC response (decision at n+5 for OCP and n+7 for
total OCP) or from the error sample. It passes in both builds.

Two top-level tests cover the start. ``top_prot_start_vin`` enables the rails
before the first Vin result and checks the Vin wait, and a first result below
``uvlo_off``, against the reference model. ``top_prot_start_tocp`` checks that a
hiccup restart after total OCP, with the overload gone in the off time, does not
trip again. Both pass in both builds, and ``prot_unit_vin`` runs the unit against
the model with the rails enabled.

Measured with these tests:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Path
     - Measured
     - Bound
   * - Stage-fault pin to TRI at the pins
     - n+3 (checked every cycle)
     - n+3
   * - Over-voltage sample to no phase HIGH
     - 3 cycles
     - 3 cycles

The top-level tests that existed before the unit was built (closed loop, load
step, reset, lost sample, coincident samples, registers) pass with it in place.
The random fault set and release under traffic, faults during a transient event,
a phase add and a bank swap, and the two review cases are left to the separate
top-level tests.
