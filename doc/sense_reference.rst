Sense, reference and phase table
================================

Three units sit between the analog front end and the control loop. vgv_afe
captures the error samples, sequences the current ADC and polls Vin and
temperature. vgv_ref owns the reference of each rail, its ramps, the load
line and the power-up order of the rails. vgv_phm builds the phase table that
the modulator and the compensator switch to at a wrap.

In this note cycle n is the cycle in which an event is present at an input of
the unit, and a result "at n+k" is visible at the output of a register in
cycle n+k. Cycle 0 is the first cycle after reset. Counters saturate at their
maximum and are cleared only by reset.

Sense front end (vgv_afe)
-------------------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``err_valid[1:0]``, ``err_data[1:0]``
     - in
     - error sample strobe and 9-bit signed value per rail (1 mV)
   * - ``iadc_req_valid``, ``iadc_req_ready``, ``iadc_req_chan``
     - out, in, out
     - current-ADC request, channel = phase index
   * - ``iadc_rsp_valid``, ``iadc_rsp_chan``, ``iadc_rsp_data``
     - in
     - current-ADC result, tagged with its channel, 10-bit code
   * - ``vt_req_valid``, ``vt_req_ready``, ``vt_req_chan``
     - out, in, out
     - Vin and temperature request (channel 0 Vin, 1 temperature)
   * - ``vt_rsp_valid``, ``vt_rsp_chan``, ``vt_rsp_data``
     - in
     - Vin and temperature result, 12-bit code
   * - ``pwm`` (vgv_pwm_if.sink)
     - in
     - ``mid_on`` and ``trail`` strobes per phase
   * - ``rail`` (vgv_rail_if.sink)
     - in
     - ``run`` per rail
   * - ``safe`` (vgv_safe_if.sink)
     - in
     - ``shutdown`` per rail
   * - ``sample`` (vgv_sample_if.afe)
     - out
     - trimmed sample, ``stale`` and ``sense_fault`` per rail
   * - ``meas`` (vgv_meas_if.afe)
     - out
     - phase currents, rail sums, Vin, temperature
   * - ``cfg`` (vgv_cfg_if.unit)
     - in
     - ``afe_rail``, ``afe``, ``phase``, ``fault_clear``
   * - ``stat`` (vgv_stat_if.afe_out)
     - out
     - ``afe_rail`` and ``afe`` counters

Error samples
~~~~~~~~~~~~~

A sample of rail r at the port in cycle n is accepted when no sample of the
same rail was accepted in cycles n-7 to n-1. The first sample after reset is
always accepted. An accepted sample is written at n+1 as

``err = sat9(err_data + err_offset)``

where ``err_offset`` is the rail's signed offset in mV and sat9 clamps to -256
to 255. ``sample.valid[r]`` is high for exactly that one cycle. The register
holds its value until the next accepted sample and is the only copy of the
sample in the design. A sample that is not accepted is dropped, leaves the
register unchanged and increments ``drop_count`` of the rail.

Stale detection and sense fault
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each rail has a window of W cycles, where W is ``stale_window`` (values below 8
are used as 8). If the last accepted sample was at the port in cycle t and
none is accepted in cycles t+1 to t+W, a stale window ends and the following
happens at t+W+1:

- ``sample.stale[r]`` is asserted,
- ``stale_count`` of the rail is incremented,
- the rail's count of consecutive stale windows is incremented.

The next window then starts, so a further window ends at t+2W+1, and so on. A
sample accepted in the last cycle of a window prevents that window from
ending. After reset the windows run as if a sample had been accepted in the
last cycle of reset, so the first one ends W cycles later. ``stale`` stays
high until the next accepted sample and falls at n+1 together with its
``valid`` strobe. That sample also clears the consecutive count.

``sample.sense_fault[r]`` is asserted in the cycle in which a window end
brings the consecutive count to ``sense_count`` or above (``sense_count`` 0
disables the fault). It is held until ``cfg.fault_clear[r]``, which also
clears the consecutive count. A restart of the rail does not clear it. A
window that ends in the same cycle as ``fault_clear`` is counted after the
clear. Detection runs whatever the state of the rail, because protection and
pre-bias tracking use the samples of a rail that is off.

Current-ADC sequencing
~~~~~~~~~~~~~~~~~~~~~~

Each phase has one pending-request bit. A ``mid_on[p]`` strobe in cycle n sets
it at n+1. The request is then issued from the pending set, or dropped, as
follows:

- A pending request is issued when it is loaded into the request register.
  From the next cycle ``iadc_req_valid`` is high with ``iadc_req_chan`` = p,
  and both hold until ``iadc_req_ready``. An issued request is never
  withdrawn.
- The request register is loaded in any cycle in which it is empty or is
  being accepted (valid and ready), a pending request exists and fewer than 16
  requests are issued and not yet retired. A request is retired in the cycle
  after its result arrives. The port can therefore accept one request per
  cycle.
- When several requests are pending, the first pending phase at or above the
  phase after the last issued one is taken, wrapping from 15 to 0 (round
  robin, the pointer starts at phase 0 after reset).
- ``trail[p]`` or ``safe.safe[p]`` in cycle n drops a request of phase p that
  is pending and not loaded in cycle n, unless the request is kept (below).
- A ``mid_on[p]`` strobe in the same cycle as ``safe.safe[p]`` without
  ``safe.cut[p]`` is refused. The modulator leaves safe out of its trigger to
  keep protection off the trigger path, so this refusal stands in for the
  modulator's own. A refused trigger sets no pending bit, is not counted as a
  drop and does not change the light-load scale of the phase.
- A ``mid_on[p]`` strobe in the same cycle as ``trail[p]`` is dropped at once,
  because the pulse has ended, unless ``safe.cut[p]`` is high in that cycle.
- A ``mid_on[p]`` strobe that finds a request of phase p still pending (and
  not loaded in that cycle) is dropped, and the older request keeps its place.

A request is kept when ``safe.cut[p]`` is high in the cycle of its trigger or
in any later cycle before the ADC accepts it. A kept request is never dropped
by ``trail[p]`` or ``safe.safe[p]``, and its result is never late, even when it
was marked late before the flag came. It waits for its turn like any other.
The stage flag holds the phase current near the stage's limit, so a sample
after the turn-off still reads it (Protection, Cut pulses).

Every dropped request increments ``req_drop``, at most one per phase per
cycle. Each trigger that is not refused therefore ends in exactly one issue or
one drop.

Sample timing
~~~~~~~~~~~~~

The ADC takes its sample at the rising edge that accepts the request
(Interface, Current-ADC port). The path from the trigger to that edge is
fixed:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - n
     - ``mid_on[p]``
   * - n+1
     - pending bit set, request register loaded
   * - n+2
     - ``iadc_req_valid`` high with ``iadc_req_chan`` = p
   * - end of n+2
     - request accepted with ``iadc_req_ready``, conversion starts

The modulator places the trigger 3 cycles ahead of the centre of the on-time
at the stage, rounded to the nearest rising edge (Modulator and output stage,
Mid-on trigger), so with the port free the conversion starts within half a
cycle of the centre.

Any cycle that a request waits moves its conversion one cycle later. A request
waits in the pending set while the request register holds another request that
is not accepted, while another pending phase comes first in round robin, or
while 16 requests are outstanding, and in the request register while
``iadc_req_ready`` is low. The order of the samples is kept and nothing is
dropped for a wait alone. A request that is not kept and is still pending at
its trailing edge or at a safe request of its phase is dropped, and one that is
loaded but not yet accepted by then gives a late result, which is discarded
(Phase manager, light load and current balance, Late current results).

The trigger of a pulse cut by its stage flag before the compare is met comes
in the cycle in which ``safe.cut[p]`` is first high (Modulator and output
stage, Cut pulses). For a stage-fault pin high in cycle n and a free port:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - n+2
     - ``safe.cut[p]`` and ``mid_on[p]``
   * - n+3
     - request register loaded, high side off at the pins
   * - n+4
     - ``iadc_req_valid`` high with ``iadc_req_chan`` = p
   * - end of n+4
     - request accepted with ``iadc_req_ready``, conversion starts

The sample is therefore taken 2 cycles after the turn-off.

Residual bias
~~~~~~~~~~~~~

We measured what remains with a probe bound into the top testbench, in one run
of ``make test-top_tlm_average`` (default build, 5,190 samples) and one of
``make test-top_closed_loop``. The probe is not part of the repository. No
request waited in either run.

- At the pins the accepting edge lies on average 1.7 fine steps
  (``top_tlm_average``) and 1.3 fine steps (``top_closed_loop``) before the
  centre of the high interval, and every checked pulse lies within the -16 to
  16 fine steps of the rule above. At the plant's on-time slope (about 0.011 A
  per fine step at 12 V to 0.8 V with 100 nH) this reads 0.02 A low per phase.
- The plant delays both edges of a phase by its stage delay, which the block
  cannot see (0 to 8 fine steps in the top testbench). The centre moves later
  by that much, so a phase reads up to 0.09 A low, 0.04 A on average.
- The current-ADC model of the testbench converts the plant current at the
  accepting edge. The plant steps its currents at that same rising edge, so the
  model forms its code at the falling edge that follows, after the step.

The two runs above used a model that converted the current before that step,
one cycle ahead of the sample point. Its results read 0.35 A below the plant
current at the accepting edge, and 0.07 A (``top_tlm_average``) and 0.16 A
(``top_closed_loop``) below the average current of each switching period. These
figures include diode-emulation periods, whose mid-on sample lies above the
period average before the front end scales it. We have not repeated the
comparison with the present model, which reads about 0.35 A higher.

Accepted requests enter a 16-entry tag queue. A result at the port in cycle n
is compared at n+1 with the oldest outstanding request. On a match the result
is trimmed. On a mismatch the result is discarded, ``tag_mismatch`` is
incremented and the oldest request is retired all the same, because the ADC
returns exactly one result per request. A result with no request outstanding
is discarded and counted the same way.

Current trim and rail sums
~~~~~~~~~~~~~~~~~~~~~~~~~~

A matched result of phase p with code c (10 bits) becomes

``phase_cur[p] = sat12(((c - iadc_offset) * iadc_gain) >>> 10)``

with ``iadc_offset`` signed, ``iadc_gain`` unsigned at 2^-10, an arithmetic
shift that rounds toward minus infinity, and sat12 clamping to -2048 to 2047
(0.125 A per LSB). For a result at the port in cycle n, ``phase_cur[p]`` is
written at n+4 with a one-cycle ``phase_valid[p]``. The value holds until the
next result of the phase.

A phase belongs to rail r when its ``phase`` record has ``enable`` set and
``rail`` = r. At n+6 ``rail_cur[r]`` holds the sum of ``phase_cur`` over the
phases that belong to rail r, with the values of n+4, and ``rail_valid[r]``
pulses when phase p belongs to rail r. Phases that belong to no rail still get
``phase_cur`` but enter no sum. The sum cannot overflow its 16 bits.

Stopped rails
~~~~~~~~~~~~~

A phase of a rail that does not switch carries no current, so its last reading
must not stay in the rail sum. A rail is stopped in a cycle in which its
``shutdown`` is high or its ``run`` is low, and the rail of phase p is the
``rail`` field of its ``phase`` record. When the rail of phase p becomes stopped
in cycle s, ``phase_cur[p]`` is written 0 with ``phase_valid[p]`` at s+1, and
``rail_cur`` follows at s+3. While the rail stays stopped, every result of the
phase is discarded without being counted, including one that is already in the
trim pipeline. This is the rule of a dropped phase (Phase manager, light load and
current balance, Dropped phases), and the two zeros can meet in one cycle.

Averaged OCP, total OCP, balance, the load line, the phase manager and telemetry
see the zero as they see any result. After a hiccup restart the rail sum therefore
holds only currents measured since the restart, and a load that fell during the
off time cannot trip total OCP again on a reading from before the fault. Every rail
is stopped in reset, so no zero is written when reset ends.

Vin and temperature
~~~~~~~~~~~~~~~~~~~

A poll is due every ``vt_interval`` cycles (0 disables polling), and the
request of the first poll is presented in cycle ``vt_interval``. A due poll
loads the request register with the next channel, Vin and temperature
alternately starting with Vin, if no Vin or temperature request is presented
or outstanding. Otherwise the poll is skipped and the channel order is kept.
The request holds until ``vt_req_ready`` like the current request.

The result is checked against the outstanding channel in the same way as a
current result, and a mismatch or an unexpected result increments
``tag_mismatch``. A matched result with code c (12 bits) at the port in cycle n
gives at n+4 one of:

- ``vin = usat12(((c - vin_offset) * vin_gain) >>> 10)``, clamped to 0 to
  4095 (10 mV), with ``vin_valid``,
- ``temp = sat12(c - temp_offset)``, c read as a signed code, clamped to -2048
  to 2047 (0.125 degC), with ``temp_valid``.

Both hold 0 from reset until their first result.

Status counters
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Counter
     - Scope
     - Incremented by
   * - ``drop_count``
     - rail
     - an error sample closer than 8 cycles to the last accepted one
   * - ``stale_count``
     - rail
     - every stale window that ends
   * - ``req_drop``
     - global
     - every current request dropped
   * - ``tag_mismatch``
     - global
     - every current, Vin or temperature result discarded

A counter shows an event at most 3 cycles after the event.

Diode emulation and late results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In light load a result is scaled by the conduction time over the period, a
skipped pulse counts as a result of zero, and a result whose request was
accepted after its pulse ended is discarded and counted in ``late_count``.
The phase manager note gives the rules ("Diode-emulation current scaling" and
"Late current results").

Reference (vgv_ref)
-------------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``sample`` (vgv_sample_if.sink)
     - in
     - trimmed error and ``stale`` per rail
   * - ``meas`` (vgv_meas_if.sink)
     - in
     - ``rail_cur`` and ``rail_valid``
   * - ``vid`` (vgv_vid_if.ref_in)
     - in
     - fast-VID targets
   * - ``safe`` (vgv_safe_if.sink)
     - in
     - ``shutdown`` and ``pgood`` per rail
   * - ``cfg`` (vgv_cfg_if.unit)
     - in
     - ``refc``, ``rail_enable``, ``target_valid``, ``target``
   * - ``tbl`` (vgv_table_if.mon)
     - in
     - ``ack`` and ``light``, for the light flag of the applied table
   * - ``atr`` (vgv_atr_if.sink)
     - in
     - ``active`` per rail, for the event flag of the exit preload
   * - ``rail`` (vgv_rail_if.ref_out)
     - out
     - state, ``run``, ``ss_done``, ``ramp_busy``, ``settled``, ``dac``,
       ``vref``, ``start``, ``start_duty``, ``hold``, ``event_preload`` and
       ``fall_hold``

With ``RAIL1_EN`` = 0 rail 1 has no logic and shows state off, ``run``,
``ss_done``, ``ramp_busy``, ``settled``, ``start``, ``hold``,
``event_preload`` and ``fall_hold`` low, and ``dac``, ``vref`` and
``start_duty`` 0.

Reference and updates
~~~~~~~~~~~~~~~~~~~~~

The reference of rail r is ``vref_q[r]``, 28 bits unsigned with 16 fraction
bits below the DAC LSB. A divider counts from 0 after reset, and the reference
of both rails is updated in every cycle in which it reads 7, so a new value is
visible in cycles 8, 16 and so on. Each update moves the reference toward a
ramp target T by at most a step s. If ``|T - vref_q| <= s`` the reference
becomes T, otherwise it moves by exactly s. The step is ``slew * 3277`` in
units of 2^-16 LSB, with the slew code clamped to 1 to 50 and taken from the
configuration of the previous cycle.

.. list-table::
   :header-rows: 1

   * - State
     - Ramp target T
     - Slew code
   * - off, wait, fault
     - measured output (pre-bias tracking)
     - 50
   * - soft start
     - ``target``
     - ``ss_slew``
   * - regulate
     - ``target``
     - ``slew``, or 50 after a fast-VID write with ``fast`` set
   * - stop
     - 0
     - ``ss_slew``

In soft start the step is shaped so that the reference approaches the
target along an exponential, and the charge current of the output capacitor
dies away over several loop time constants instead of stopping in one update.
Regulate ramps are shaped by the same rule with a shift of their own. With s
the step of the table above, k = ``ss_taper`` in soft start and ``vid_taper``
in regulate, T = {``target``, 16 zero bits} and V = ``vref_q``, an update in
soft start or regulate computes

- the taper t = (T >> k) - (V >> k), a signed difference of the two shifted
  values (not the shifted difference),
- the floor f = s >> 4,
- the step m = s when abs(t) >= s, f when abs(t) <= f, and abs(t) otherwise,

and then moves as any update does, with m in place of s. If ``|T - V| <= m``
the reference becomes T, otherwise it moves by exactly m toward T. Since m
is never above s, the reference still moves by at most one slew step per
update. With k = 0 the taper equals the distance, so the ramp is the plain
ramp of the table. k is taken from the configuration of the previous cycle,
as the slew code is, and the state of the update cycle selects the shift.
Both fields take 0 to 15, and a value above 8 acts as 8. A larger shift
would only stretch the end of the ramp, to 16 times the plain ramp time at
15, and ``ramp_busy``, ``settled`` and the fast-VID alert would wait for it. At
the reset value ``ss_taper`` = 8 the taper takes over 256 steps (128 mV at
20 mV/us) before the target, with a time constant of 256 updates (6.4 us),
and the last 16 s of the distance (8 mV at 20 mV/us) are covered at s / 16.
A start that finds the output at the target still ends soft start at the
first update. ``vid_taper`` resets to 0, so regulate ramps are plain until
it is written. Stop always ramps at the plain step.

A fast ramp carries the charge current of the output capacitor, which only
the output voltage across the inductors can remove once the ramp stops. On
the testbench plant a ramp at 50 mV/us charges 5 mF with 250 A, and at 1.0 V
across 100 nH / 8 that current falls by 80 A/us, so a plain ramp that stops in
one update leaves the output about 80 mV past its target, twice the unload
level of the transient engine in the testbench. With ``vid_taper`` = 6 the
reference leaves the plain step 64 steps before the target, slows with a time
constant of 64 updates (1.6 us), and covers the last 4 steps at s / 16. A
shaped regulate ramp of more than 64 steps therefore ends about 4.4 us later
than a plain one at any slew rate, and ``ramp_busy`` and ``settled`` follow
the shaped ramp.

Pre-bias tracking keeps the reference at the measured output while the rail
is off, so that the error stays in range and soft start begins from the
measured output. The measured output is registered every cycle as
``sat(dac - 2 * err)``, clamped to 0 to 4095, from the DAC port and the sample
register of the rail (the DAC LSB is 0.5 mV and the error LSB 1 mV). An update
uses the value registered in the cycle before it, with 16 zero fraction bits.
While ``stale`` is high the tracking reference holds. Tracking moves at
most 50 mV/us, so a rail that is enabled shortly after reset or after a
pre-bias appears starts from the reference reached by then.

In regulate, an update that would move the reference down is skipped while
the sample register of the rail holds an error below -128 mV
(``err`` <= -129). The ramp resumes at the first update after the error rises
to -128 or above. In soft start and in stop the same update ends the state
instead, with the reference where it is:

- A stop goes to off, and tracking continues from there. An unloaded output
  cannot follow the stop ramp, and a reference taken on to 0 under a charged
  output would need tens of microseconds of tracking to return, during which
  a restart would see full-scale samples.
- A soft start goes to regulate. Its phases run in diode emulation, which
  cannot sink current, so an unloaded output above the boot target would
  never fall and soft start would never end. In regulate the phases leave
  diode emulation and forced CCM takes the output down. The reference goes
  on to the target at ``slew``, paused as above while the error is -129 or
  below. The first update in regulate therefore pauses as well and raises
  ``fall_hold`` (below), unless a load has pulled the output down in the
  meantime. ``ramp_busy`` stays set until the reference reaches the target,
  and ``settled`` pulses there. The rest of the end of soft start is unchanged:
  ``ss_done``, the regulate preload, the integrator hold (in its longer form
  for a paused end), arming of the transient engine, power good and the start
  of rail 1.

A rising update is never paused, so a start below its boot target is not
affected. A start that finds its output above the boot target ends soft start
at the target or at the first update at which the sample register holds -129
or below. Soft start begins from the tracked output, so by then the reference
has fallen about 128 mV, and the sample delay adds one or two updates. The
slowest 128 mV of a falling soft start are the last 128 mV before the target,
where the taper acts, so such a start takes at most that long plus two
updates:

- 128 mV / ``ss_slew`` with ``ss_taper`` = 0, which is 25.6 us at the reset
  ``ss_slew`` of 5 mV/us,
- 43.3 us at the reset ``ss_slew`` and the reset ``ss_taper`` of 8.

For example, an unloaded output at 0.95 V and the reset boot target of 0.8 V
end soft start near code 1643 (0.8215 V), about 26 us after the enable at the
reset settings.

A ramp in soft start, regulate or stop goes on while the rail is stale,
because it does not depend on the samples. The pause above then acts on the
last sample that was accepted.

A paused update in regulate also raises ``rail.fall_hold[r]``. While it is
high the phase manager requests no light load (Phase manager, light load and
current balance, Entry and exit), and in forced CCM every phase of the rail
rests LOW at a skipped leading edge, including a phase that has not fired
since ``run`` rose (Modulator and output stage, Off states). In light load
the phases run in diode emulation, which cannot sink current, and light load
otherwise ends only on current, at a transient event or when the host clears
``light_en``. A phase that has not fired would otherwise keep the TRI rest of
soft start, and where the PD term at -129 mV outweighs the regulate preload
no on-time reaches the minimum pulse. On an unloaded output the ramp would
then stay paused for good, with ``ramp_busy`` set and no ``settled``. The
flag is a register, 0 after reset. It is high in cycle c + 1 when the rail
is in regulate in cycle c + 1 and either

- cycle c is an update cycle, the rail is in regulate in cycle c, and its
  update would move the reference down and is paused as above, or
- the flag is high in cycle c, and cycle c does not have ``ramp_busy`` low
  together with a settled error, which is the last of 64 valid samples in a
  row with -4 <= ``err`` <= 4 (mV), counted as for the integrator hold
  (Integrator hold).

The flag therefore stays through a resume, the rest of the ramp and the
undershoot after it, and falls only once the error has settled in the band of
the integrator hold with the ramp ended. The output passes through that band
on its way down. A flag that fell at the first sample inside it let light
load return while the phases still sank 300 A, and the rail then sat 8 to
15 mV above its target in diode emulation. A target write while it is high sets
``ramp_busy`` again and so keeps it. A stop, a fault or any other exit from
regulate clears it. A falling ramp whose error never reaches -129 mV raises
no flag and leaves light load as it is.

The exit from light load under the flag asks for the duty of the DAC code
(Start preload), the phases then rest LOW at their skips as above, the output
comes down and the ramp resumes. With ``vid_taper`` at 0 and no load on the
testbench plant, a falling ramp written in light load must pulse ``settled``
within (start - target) / ``slew`` + 20 us of the target write, which is
250 mV / 20 mV/us + 20 us = 32.5 us from 0.8 V to 0.55 V. The margin covers
the pause, the wait for the next wrap and the fall of the output in forced
CCM.

Targets
~~~~~~~

The rail's ``target`` register takes ``cfg.target`` on ``cfg.target_valid[r]``
and ``vid.target`` on ``vid.valid[r]``. The last write wins, and in the same
cycle the fast-VID write wins. A fast-VID write also records its ``fast`` flag,
and a register write clears it. A new target redirects a ramp in progress from
where it is. Entering soft start loads ``target`` with ``boot_target`` and
clears the flag, overriding a write in the same cycle. Writes are accepted in
every state, but only soft start and regulate follow ``target``, so a write
made while the rail is off or stopping is replaced at the next soft start.

``ramp_busy`` is set by a write in soft start or regulate, by entry into soft
start and by entry into stop. It falls at the update at which the reference
reaches the target in soft start or regulate, and ``settled`` pulses for one
cycle with the new value. A write in the same cycle keeps ``ramp_busy`` set,
and the strobe still fires. ``ramp_busy`` also falls when the rail reaches
off, wait or fault.

Sequencing
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - ``run``
     - Leaves when
   * - off
     - 0
     - enabled, to soft start (rail 1 with ``seq_after`` to wait)
   * - wait
     - 0
     - delay after rail 0 power-good has passed, to soft start; disabled, to
       off
   * - soft start
     - 1
     - reference reaches ``target`` or a falling update is paused, to
       regulate; stop condition, to stop
   * - regulate
     - 1
     - stop condition, to stop
   * - stop
     - 1
     - reference reaches 0, or a falling update is paused, to off
   * - fault
     - 0
     - ``shutdown`` released, to off

``safe.shutdown[r]`` takes the rail to fault from any state in the next cycle.
A rail leaves fault for off when ``shutdown`` falls, and from off starts again
through the normal path if it is still enabled. Soft start and stop end at the
update at which the reference reaches its target or a falling update is paused
(Reference and updates), and the new state is visible with the new reference.
``ss_done`` is high in regulate only.

Rail 1 with ``seq_after`` set waits for ``safe.pgood[0]``. If the first cycle
of ``pgood[0]`` high in wait is c, the rail enters soft start at
c + ``seq_delay`` * 256 + 1. If ``pgood[0]`` falls before that, the count
starts again.

The stop condition of rail 1 is its enable low, or ``seq_after`` set and the
enable of rail 0 low. The stop condition of rail 0 is its enable low while rail
1 (with ``seq_after`` set) is not in soft start, regulate or stop. Rail 0
therefore stays in its state until rail 1 has stopped. A stop ramps the
reference to 0 at ``ss_slew``, and ``run`` falls in the cycle in which the
state becomes off. A rail in stop finishes the stop even if it is enabled
again.

Start preload
~~~~~~~~~~~~~

A rail that starts on a charged output needs the duty that holds that output
at once. From duty 0 the phases would pull the output down while the
integrator winds up, and under load it sagged by more than 100 mV. vgv_ref
therefore forms the duty Vout / Vin by a divider and the compensator takes it
as a DUTY preload (Compensator, Preload). There are six occasions:

- entry into soft start (first enable, restart after a hiccup, start after a
  fault clear, start after rail 1 waited for rail 0), with Vout the measured
  output, when that output is more than 16 codes (8 mV) below the boot target;
- a sag in soft start, with Vout the measured output, for a soft start whose
  entry made no request;
- entry into regulate from soft start, with Vout the DAC code that regulate
  will hold, which is the target less the load-line droop. The phases leave
  diode emulation for forced CCM there, and the duty that the loop found in
  diode emulation is too low for forced CCM at light load. Without this preload
  the output fell by about 20 mV when soft start ended at 30 A. While the
  applied phase table still has light load set, this request waits for the
  exit from light load (see below). A soft start that ends at a paused
  falling update asks for the same duty, that of the target and not that of
  the reference above it, because the integrator is held while the output
  comes down to the target;
- the start of a transient event of a rail in regulate while the applied
  table has light load set, with Vout the DAC code. The integrator that the
  event holds is the duty of diode emulation, which is far below the duty of
  forced CCM. The frozen frames of the event take this preload into the
  integrator, so the handback resumes from the duty of forced CCM;
- an exit from light load of a rail in regulate after a transient event in
  light load that made no request at its start, with Vout the DAC code.
  Without a forced-CCM preload the handback after a load step resumed from
  the duty of diode emulation, the output sagged back after every exit and
  the engine fired until averaged OCP shut the rail down;
- an exit from light load of a rail in regulate while ``fall_hold`` is high
  (Reference and updates), with Vout the DAC code. With the KEEP of diode
  emulation the phases rested LOW from an integrator far below forced CCM.
  On eight phases at 2 A a ramp from 1.0 V to 0.5 V at 50 mV/us then sank
  325 A, and the output undershot to 0.398 V and tripped UVP.

Every other exit from light load (on current, by the host or by a count
change) gets only the KEEP of the phase manager. The exit on current comes on
a slow load ramp while one phase in diode emulation holds the output 29 to
38 mV low. A DUTY frame there clears the PD history, and its on-time of
duty + b0 e overshot the output by 10 to 15 mV and tripped averaged OCP on
that phase.

In diode emulation a light load holds the output with far less than
Vout / Vin, so a start that finds the output at its boot target and took the
full duty at once would pump an unloaded output up by about 20 mV. Such a start
therefore waits, and it asks for the duty only once the measured output has
fallen more than 16 codes below the boot target. An unloaded output never
falls that far and gets its duty at the entry into regulate. A loaded one
gets it after a sag of about 8 mV instead of running from duty 0 until
regulate, which comes 6.4 us later at 20 mV/us and 25.7 us later at 1 mV/us
with the taper at its reset shift. A 20 A load alone takes 2 us to discharge
the 5 mF of the testbench plant by 8 mV. A start that finds the output more
than 16 codes above the boot target is handled the same way.

The phases stay in diode emulation in regulate for as long as the applied
phase table has its light flag set. A restart within about one period of
leaving light load can end soft start before the phase manager has replaced
that table, and the forced-CCM duty then pumps the output up while the
integrator is held. A regulate entry with light load applied therefore makes
no request, and the exit request that follows takes its place.

The applied light flag L of a rail is a register, 0 after reset, that takes
``tbl.light[r]`` in every cycle with ``tbl.ack[r]`` high. It is the same flag
that puts the modulator in diode emulation.

The event flag E of a rail is a register, 0 after reset, that takes
``L and (E or active[r])`` of every cycle, with ``active[r]`` of vgv_atr_if.
It is cleared while L is clear, and in a cycle with L clear it is set exactly
when ``active[r]`` was high in at least one cycle with L set since L last rose.
With ``ATR_EN`` = 0, ``active`` is 0 and E stays clear.

The event-request flag A of a rail is a register, 0 after reset, that takes
``L and (A or R)`` of every cycle, where R is 1 in a cycle in which an event
request is decided (below). Like E it is cleared while L is clear, and in the
first cycle with L clear it shows whether an event request was decided since
L last rose. The reference unit drives ``rail.event_preload[r]`` with A.

Let c be the cycle in which the request is decided. The entries are decided in
the last cycle in another state before the state becomes soft start or
regulate, and the sag in a cycle in which the rail is in soft start and stays
there. An exit is a cycle c in which the rail is in regulate and stays there
in cycle c + 1, with L clear in cycle c and set in cycle c - 1. An exit
request is decided in an exit c when either

- c is the first exit after a regulate entry with L set, or
- E is set and A is clear in cycle c.

Other exits decide nothing. An event request is decided in a cycle c in
which the rail is in regulate and stays there in cycle c + 1, L is set, E is
clear and ``active[r]`` is high. This is the cycle before E rises, so a rail
makes at most one event request each time L rises. The operands are taken in
cycle c:

- M, the measured output register of the rail (``sat(dac - 2 * err)``, 12
  bits at 0.5 mV, the value that pre-bias tracking uses) for a soft-start
  entry or a sag, ``sat(target - droop)`` for a regulate entry, with the
  ``target`` register and the droop code of the load line (Load line and DAC),
  clamped to 0 to 4095, or the DAC code ``rail.dac[r]`` for an exit request
  or an event request,
- U, ``meas.vin`` (12 bits at 10 mV),
- the low flag ``M + 16 < boot_target`` with ``boot_target`` of cycle c,
  compared without wrap.

A target can be written while a regulate entry waits for the exit, and the
reference then ramps towards it at the slew rate. A 1.0 V target written after
a soft start to 0.8 V is still about 180 mV above the reference when the
request comes, and its duty would drive the output above the reference while
the integrator is held. The exit request therefore takes the DAC code, which is
the reference less the droop, and the loop follows the ramp from there.

A soft-start entry requests a preload when its low flag is set. A sag is a
cycle c in soft start, with the state in cycle c + 1 still soft start, in
which the low flag is set and no request has yet been decided since the
soft-start entry. It is decided at most once per soft start. A regulate entry
requests a preload when L is clear in cycle c. With L set it requests none,
and the exit request follows. An exit request and an event request always
request a preload, and an exit that decides nothing leaves a request still in
division as it is. A rail that is not in regulate in both cycle c and cycle
c + 1 makes no exit or event request, so a stop or a fault that begins in
cycle c + 1 gives none.

The duty, 16 bits at 2^-16 of the period, is

- 0 when U = 0, because Vin is not known,
- 65535 when M >= 20 U,
- floor(2^16 M / (20 U)) otherwise, the exact quotient.

The quotient is formed by a restoring divider of 16 steps, one quotient bit
per cycle, with no divide operator and no rounding. With s = c + 1,
``rail.start[r]`` is high for the one cycle s + 18 when the decision requests
a preload, and ``rail.start_duty[r]`` shows the duty in that cycle and holds it
until the next request. When another entry, a sag, an exit request or an
event request follows in a cycle s' <= s + 18, the request of s is not made
and the division starts over for s'. A regulate entry with L set counts as
such a decision, so it cancels a request still in division. A request in a
cycle in which ``run`` is low has no effect in the compensator.

An event whose ``active[r]`` rises in cycle e while L is set has c = e, and
its request comes in cycle e + 19. The compensator takes it in the first
frame that starts in or after that cycle, which is a frozen frame when the
event lasts that long, and the PD filter then keeps running (Compensator,
Preload). The full-count table follows at a later wrap, because the phase
manager leaves light load when the event starts. That exit makes no request
unless it is the first after a regulate entry with L set, and the compensator
ignores the KEEP that the phase manager requests for it while
``event_preload`` is high, so the loop runs through the exit on the
integrator and the PD history of the handback.

We measured the rule with ``top_light_step_after`` on the suite's plant draw
and seven other draws. A 250 A step 5 cycles after the light table applies
starts an event that ends about 0.3 us later, and the full-count table
follows about 2 us after the step. The integrator held through the event was
about 520, against 4,369 for forced CCM at no load and about 4,600 at
250 A. With the exit request alone, four draws gave a second insertion, an
overshoot of up to 39 mV and up to 7.5 mV from the DAC code 30 to 50 us after
the step. With the event request every draw gives one insertion, at most
4 mV of overshoot and at most 2.3 mV in that window. Both preloads at the
exit did harm once the integrator was right:

- a DUTY 19 cycles after the exit cleared the PD history while a 60 A step
  still overshot by 12 mV. The peak rose to 23 to 30 mV, and the window reached
  6.1 to 6.8 mV on three of four draws, the suite's draw among them;
- the KEEP moved a PD part of about -2,300 (3.5% of the period) into the
  integrator, and the same step then fired the engine five to seven times.

Without either, the 60 A step peaks at 25 to 26 mV and stays within 5.9 mV
in the window, against 11 to 21 mV and 4.5 mV before. The low integrator of
diode emulation had offset part of the PD history of the event.

An exit acked at a wrap in cycle a has c = a + 1. L is still set in cycle a,
so ``active[r]`` in that cycle counts for E, and an event that starts in
cycle a makes its own request there, with A set in the exit. An exit request
comes in cycle a + 20, 19 cycles after the KEEP request of the phase manager
for the same table (Phase manager, Compensator preload). The DUTY replaces
that KEEP if it is still pending. The compensator takes it in the first frame
after the request, frozen or not.

At 0.8 V and 12 V (M = 1600, U = 1200) the duty is
floor(2^16 * 1600 / 24000) = 4369. A start from 0 V gives a duty of 0 or near
it. The integrator bounds of the compensator apply to the preload. The
regulate preload clears the PD history as every DUTY preload does, unless a
transient event takes it (Compensator, Preload).

Integrator hold after soft start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At light load the phases enter forced CCM at the end of soft start with no
inductor current, so each carries about half a ripple of extra current
through its first periods, and at no load the output rises by about 20 mV.
The PD terms ride this out. An integrator free to wind down on the overshoot
left the output 14 mV low and still 12 mV off 20 us later. vgv_ref therefore
raises ``rail.hold[r]`` after the regulate entry, and the compensator holds the
integrator in every NORMAL frame whose cycle t has ``hold`` high.

The PD path alone has a loop gain of about 3 on the eight-phase set, so a
hold of fixed length left large errors. A 60 mV load-line step in the hold
left about 15 mV, a +200 mV fast-VID step at power good left 49 mV, and the
missing share of a 120 A load (about 9 mV) stayed until after the hold. The
hold therefore ends as soon as the target moves or the error has settled.

Let c be the cycle in which the regulate preload is decided, which is the
last cycle in soft start, or the cycle of the first exit request after a
regulate entry with L set (Start preload). ``hold`` is high from cycle c + 1
for 4,096 cycles (12.8 us, to c + 4096), unless it ends earlier. After a soft
start that ended at a paused falling update (Reference and updates) the hold
lasts 8,192 cycles (25.6 us, to c + 8192) instead. Between a
regulate entry with L set and that exit request ``hold`` is low. An event
request, and an exit request after an event, leave ``hold`` as it is, because
the load step behind the event leaves an error that the PD terms alone do not
remove.
It is low from cycle k + 1 on after the first cycle k >= c + 1 with one of

- a target write, ``cfg.target_valid[r]`` or ``vid.valid[r]`` (register or
  fast-VID, whatever the value),
- a droop code more than 8 codes (4 mV) above or below the droop code of
  cycle c, which is the one the regulate preload used,
- the 64th sample in a row, counted from cycle c + 1, with ``sample.valid[r]``
  high and -4 <= ``err`` <= 4 (mV). An out-of-band sample starts the count
  again,
- for a hold after a paused end, a sample with ``sample.valid[r]`` high and
  ``err`` >= 0,
- the state in cycle k + 1 not regulate (stop or fault).

A target write in cycle c itself gives no hold. After a regulate entry with L
set, neither does a write in any cycle from the entry to cycle c, because the
hold counts only writes after c and would keep the integrator through the whole
ramp.

A soft start that ends at a paused falling update leaves the output about
129 mV above the reference. The integrator keeps the duty of the target
while the PD terms and the LOW rests under ``fall_hold`` take the output
down, and it is released once the output reaches the DAC code. The regulate
ramp to the target is no target write and does not end the hold. On the
testbench plant with the eight-phase set an unloaded output at 0.95 V gets
no pulse for about the first 2 us of regulate, but it falls from about
0.4 us, as the phases rest LOW at their skips, and reaches the DAC code
about 10.4 us into regulate. An integrator released on the way down winds
below the duty of the target and the output undershoots, while one released
at the DAC code holds the output within about 5 mV of the code. The length of
8,192 cycles bounds a hold whose output stays above, for example when the
preload exceeds the duty that the load needs. A soft start that lands on its
target keeps the ordinary hold, even with the output above the band. The
start from 0 V of the top testbench ends 20 to 34 mV above the DAC code, and
the longer hold would keep it 10 to 25 mV above whenever the held duty is
above what the load needs.

64 samples is 1.6 us at the usual sample rate. On the testbench plant the
unloaded output leaves the band about 0.4 us into regulate and comes back only
after 11 us, so the hold of that case is unchanged, while at 120 A the error
passes through the band for about 3 us and the hold ends about 3 us into
regulate.

A load whose missing share drives the error through the band in less than
1.6 us keeps the full hold. We keep the rule because the obvious shorter ones
end the unloaded hold as well. Its error starts at zero and leaves the band
after about 16 samples, so an end at the first zero crossing comes at once,
and a run of 16 samples or fewer ends the hold before the overshoot. A run
between 17 and 63 samples only narrows the case to a faster pass.

Restart under load
~~~~~~~~~~~~~~~~~~

The start preload and the shaped soft start together bound the sag of a rail
that restarts into its own charged and loaded output. We state the bound for
the testbench plant of one rail: eight phases of 100 nH and 0.2 mOhm,
5 mF with 0.2 mOhm ESR, Vin = 12 V, the eight-phase coefficient set of the
compensator note, P = 640, ``boot_target`` 1600 (0.8 V), ``ss_slew`` 20,
``ss_taper`` 8, light load off and the transient engine not armed until soft
start ends. The rated load of this plant is 120 A per rail, and half load is
60 A. The restart follows a hiccup with ``ovp_low`` clear, so every phase is
TRI in the off time, and with ``hiccup_time`` 4 (1,024 cycles, 3.2 us), so the
output keeps most of its charge. At the reset off time of 1 ms a 60 A load
drains the output to 0 V, and the bound then says nothing.

Let V0 be the lower of the boot target and the output voltage of the plant in
the first cycle of ``run`` after the off time. From that cycle until 40 us after
the rail enters regulate, the output must stay above V0 - S, with

.. list-table::
   :header-rows: 1

   * - Load
     - S
   * - none
     - 10 mV
   * - 60 A (half load)
     - 40 mV
   * - 120 A (rated load)
     - 70 mV

From 20 us to 30 us after the rail enters regulate, the output must also be
within 6 mV of the DAC code. The load is constant through the off time and
the restart.

Load line and DAC
~~~~~~~~~~~~~~~~~

The rail current is filtered on every ``rail_valid[r]`` strobe. The filter
state f is 32 bits signed with 16 fraction bits, reset to 0, and with k =
``ll_filter`` and I = ``rail_cur[r]``

``f = f - (f >>> k) + (I << (16 - k))``

so the only rounding is the arithmetic shift of f, toward minus infinity.
With k = 0 the filter passes I through. The droop code, registered one cycle
after f, is

``droop = (r_ll * f[31:16]) >>> 10``

The DAC code is registered one cycle after the reference and the droop as

``dac = sat(vref_q[27:16] - droop)``

clamped to 0 to 4095. The droop is applied in regulate and stop only, and is 0
in off, wait, soft start and fault. It is not slew limited, so a change of the
droop term moves the DAC code at once, including the step when soft start
ends. ``rail.vref`` shows ``vref_q[27:16]``.

During reset the DAC code, the reference and the filter are 0 and every rail
is off. After reset the DAC code follows the tracked reference.

Phase table (vgv_phm)
---------------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``cfg`` (vgv_cfg_if.unit)
     - in
     - ``pwm.period``, ``phm``, ``phase``
   * - ``table`` (vgv_table_if.phm)
     - out
     - phase table and ``req`` per rail, ``ack`` in
   * - ``preload`` (vgv_preload_if.phm)
     - out
     - preload after a change of count or light flag, DUTY at a light-load
       entry whose light request still stands after the ack and KEEP
       otherwise
   * - ``meas``, ``atr``, ``rail`` (sink modports)
     - in
     - ``rail_cur``, transient state, ``run``, ``ss_done`` and ``fall_hold``
   * - ``ontime`` (vgv_ontime_if.mon)
     - in
     - ``wrap`` per rail
   * - ``stat`` (vgv_stat_if.phm_out)
     - out
     - count, light flag and add and drop events of the applied tables

Active set and offsets
~~~~~~~~~~~~~~~~~~~~~~

The table of rail r is a function of three inputs: the period P
(``pwm.period``), the requested count and light flag, and the set of phases
whose ``phase`` record has ``enable`` set and ``rail`` = r. The requested count
is ``n_max`` unless the phase manager moves it (see "Phase count" in the phase
manager note). The table has

- N = min(requested count, number of phases in the set),
- ``mask`` = the N lowest-indexed phases of the set, ``count`` = N,
- ``period`` = P, ``light`` = the requested light flag,
- ``recip`` = floor(2^20 / P),
- for the k-th phase of the mask (k from 0), ``offset`` = round(kP/N),
  with halves rounded up, which is floor((2kP + N) / 2N).

Offsets are formed without division as

``offset = (kP * R[N] + 2^18) >> 19``, with R[N] = ceil(2^19 / N)

where kP is accumulated by adding P once per active phase. This equals the
exact rounding for every P from 160 to 1067 and N from 1 to 16. An offset is
always below P. ``offset`` is shared by both rails and indexed by phase. A
table writes only the offsets of the phases in its set, and a phase of the set
outside the mask gets offset 0.

Build and handshake
~~~~~~~~~~~~~~~~~~~

The table is built in a shadow from inputs sampled at the start of the build.
A build starts in the first cycle after reset and in every cycle in which the
inputs differ from those of the last build. If they change during a build, or
while the built table waits to be offered, the build starts again with the new
inputs.

When the inputs change in cycle c, the table is complete in cycle c+21. It is
offered in that cycle if no request of the rail is open, so ``req`` and the
table outputs show it from cycle c+22. ``req`` and the offered table then hold
until ``ack``. The compensator raises ``ready``, and the modulator applies the
table and pulses ``ack`` at the rail's next wrap with ``req`` and ``ready``
both high. A table completed while a request is open is offered in the cycle
after the ``ack``, so its ``req`` rises two cycles after the ``ack``.
``stat.phm[r].count`` takes the count of a table when it is acknowledged.

With ``RAIL1_EN`` = 0 rail 1 builds no table and keeps ``req`` low. With
``LIGHT_LOAD_EN`` = 0 ``light`` is always 0.

Unit tests
----------

We check the three units with our own smoke tests. The bound checkers of
all three units run in every test. The comparison with the reference model
belongs to the verification tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - Covers
     - Result
   * - ``phm_offsets``
     - default, min
     - offsets against exact round(kP/N) for every P from 160 to 1067 and N
       from 1 to 16, 3,000 random phase assignments, rebuild while a table
       waits and during a build, build and offer timing, the light-load exit
       under ``fall_hold`` and no light request while it is high
     - pass
   * - ``afe_smoke``
     - default
     - sample trim, drops, stale windows and sense fault against a model of
       the rules above, current requests under backpressure with tag errors
       and repeated triggers, trim and rail sums, Vin and temperature, reset
       with requests outstanding, requests of cut pulses kept past the end of
       their pulse and read, a safe request alone dropping or discarding them
     - pass
   * - ``ref_smoke``
     - default, min
     - pre-bias tracking, soft start time and its shaped end, soft start
       into an output above the boot target, ramp update counts, shaped
       regulate ramps, fast-VID, a reversal with the load line, falling-ramp pause,
       shutdown, rail 1 ordering, reset in soft start, the integrator hold
       after a start above the DAC code, ``fall_hold`` through a pause, a
       resume, the end of the ramp and a stop, and in every cycle the
       reference, DAC code, hold and ``fall_hold`` against the reference model
     - pass

Light-load scaling of current samples and phase add and drop are tested at the
top level (Phase manager, light load and current balance).
