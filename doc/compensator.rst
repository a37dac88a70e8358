Compensator
===========

Design
------

vgv_comp turns each trimmed error sample of a rail into an on-time for that
rail. The control law is a PID with two extra poles, written in look-ahead
form so that the sample path holds one multiply and one add:

* w[n] = b0 e[n] + b1 e[n-1] + a1 w[n-1] + a2 w[n-2]
* I[n] = I[n-1] + ki e[n], subject to anti-windup and the integrator bounds
* D[n] = I[n] + w[n] = kf e[n] + S[n], with kf = ki + b0
* S[n] = I[n-1] + b1 e[n-1] + a1 w[n-1] + a2 w[n-2]

The state is kept in duty units and does not depend on the period. The
on-time is P D[n] = (P kf) e[n] + (P S[n]), where P kf is kept current for
both coefficient banks and P S is formed in the background after every
sample.

The unit has three parts:

* a fast path of two stages (A and B) shared by both rails, which forms the
  on-time of a sample from P kf and P S;
* one update lane per rail, which runs a fixed nine-cycle schedule after each
  sample (a frame) and commits the new state in its last cycle;
* one scale multiplier per rail, which keeps P kf current for both banks at
  the present period and at the period of a pending phase table.

Because each rail owns its lane and its frames start at the port samples,
at least 8 cycles apart, two frames of a rail share at most the commit slot
and the schedule holds for any phase relation
between the rails, including coincident samples, without arbitration.

Number formats
--------------

We write fl(x / 2^k) for the floor of x / 2^k (an arithmetic right shift) and
sat36(x) for x saturated to the signed 36-bit range [-2^35, 2^35 - 1].
Every product below is exact before its floor, and no other rounding exists.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - LSB
     - Notes
   * - e (error sample)
     - 9 signed
     - 1 mV
     -
   * - ki, b0, b1
     - 18 signed
     - 2^-24 duty per mV
     - from the bank selected for the sample
   * - a1, a2
     - 18 signed
     - 2^-16
     -
   * - kf = ki + b0
     - 19 signed
     - 2^-24 duty per mV
     - exact
   * - I (integrator)
     - 36 signed
     - 2^-32 duty
     - bounded by int_lo and int_hi
   * - w (PD term)
     - 36 signed
     - 2^-32 duty
     - sat36
   * - R (PD part of S)
     - 40 signed
     - 2^-32 duty
     - never saturates (magnitude below 2^38)
   * - Q (a2 term of the next R)
     - 38 signed
     - 2^-32 duty
     - never saturates
   * - S
     - 36 signed
     - 2^-32 duty
     - sat36
   * - P (period)
     - 11 unsigned
     - 1 cycle
     - 160 to 1067
   * - PKF = P kf
     - 30 signed
     - 2^-24 cycle per mV
     - exact
   * - PS = fl(P S / 2^8)
     - 40 signed
     - 2^-24 cycle
     -
   * - PKE = PKF e
     - 39 signed
     - 2^-24 cycle
     - exact
   * - T (on-time)
     - 16 unsigned after the clamp
     - 2^-5 cycle (one fine step)
     - time_t {coarse, fine}

The integrator bounds are int_hi and int_lo of comp_cfg_t at 2^-14 duty, so
in the integrator format they are HI = int_hi * 2^18 and LO = int_lo * 2^18.

The fraction of w is set by the worst-case gain of the two-pole section. For
a stable pole pair, 1 - a1 - a2 is at least 2^-16 when a1 and a2 have 16
fraction bits, so the section has a DC gain of at most 2^16. The on-time LSB
at the longest period is 1 / (32 * 1067) duty, about 2^-15.06, and w carries
2^-32 duty, about 17 guard bits below it. Each update floors two products, so
the bias that the section can build from truncation is below
2 * 2^16 * 2^-32 = 2^-15 duty, which is about one fine step at P = 1067 for
a double pole at 1 - 2^-8 and negligible for practical pole placements. Pole
pairs with a larger gain than this are outside the range for which the
2-LSB bound of the floating-point comparison is claimed.

Fast path
---------

A sample of rail r is taken from vgv_sample_if in the cycle t in which
valid[r] is high. Stage A works in cycle a, which is t, or t + 1 for rail 1
when both rails present a sample in cycle t (rail 0 goes first). Stage B
works in cycle a + 1, and the on-time register of the rail shows the result
in cycle a + 2 with vgv_ontime_if.valid[r] high for one cycle. Every
decision about a sample (bank, freeze, frame mode and frame start) is taken
in cycle t, also when stage A is one cycle later.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - t
     - vgv_afe
     - trimmed sample registered (sample valid)
   * - a = t, or t + 1
     - A
     - rail select, PKE = PKF[bank] e and PKE_alt = PKF_alt[bank] e registered
   * - a + 1
     - B
     - sum with PS, clamp and skip compares in parallel, anti-windup flags
   * - a + 2
     - output
     - on-time registered, valid high, flags visible to the update lane

In stage A, bank is cfg bank_sel[r] in cycle t. PKF and PKF_alt are the
scaled gains of that bank at the present period and at the pending period.

In stage B the rail computes

* Y = PKE + PS + 2^18
* T = fl(Y / 2^19)
* T_out = 0 when T < 0, MAX_ON when T > MAX_ON, T otherwise
* flag_hi = (T > MAX_ON)
* flag_lo = (T_out < MIN_PULSE)

The three compares are formed on Y in parallel with the sum, as
Y - (MAX_ON + 1) 2^19, Y - MIN_PULSE 2^19 and the sign of Y. The limits are

* MAX_ON = fl(P * max_duty / 8) fine steps (P max_duty / 256 cycles)
* MIN_PULSE = 32 * min_on + dead_rise fine steps

from pwm_cfg_t of the rail. The limit registers are loaded every cycle, so
the limits used in stage B in cycle c come from the period in effect and the
active pwm record of cycle c - 1. Note that T_out is sent even when it is
below MIN_PULSE. The modulator skips such a pulse, and the compensator treats
it as a clamp at zero (flag_lo).

vgv_ontime_if.ontime[r] holds T_out between strobes. The on-time at the
pending period, ontime_next[r], is formed in the same stage B from PKE_alt and
PS_alt with the pending limits and is registered in the same cycle. It is
the value the modulator loads into the edge registers of the rail when it
applies a new table.

An on-time is sent only when run[r] is high in every cycle from t to a + 1
and atr active[r] is low in cycle t. A sample with run[r] high in cycle t
starts a frame whether or not it sends an on-time. While run[r] is low, ontime[r] and
ontime_next[r] are held at zero.

Update frame
------------

Every sample of a rail with run[r] high in cycle t starts a frame of that
rail in cycle t, the cycle of the port sample and not of stage A. Slot k of
the frame is cycle t + k. The frame reads the committed state (I, R, Q, S)
and writes all of it, with PS and PS_alt, in one commit at the end of slot
8, so the new state is visible from t + 9. We use these rules:

* the next sample of the rail arrives no earlier than t + 8, so its frame
  overlaps at most slot 8 of this one, and its stage B (t + 9, or t + 10
  after a collision) reads the committed PS;
* the stage B of this sample (t + 1, or t + 2 after a collision) reads PS
  of the previous frame, which was committed by t + 1;
* slot 4 (cycle t + 4) reads flag_hi and flag_lo of this sample, which are
  visible from a + 2, at the latest t + 3.

We anchor the frame at t because rail 1 can sample at t, wait behind rail 0
until t + 1 in stage A, and sample again at t + 8 without a collision. A
frame started in stage A would then still be in slot 7 when the next frame
starts. The coefficients ki, b1, a1 and a2 are taken from the sample's bank
in cycle t and held for the frame.

The frame has one of four modes, chosen in cycle t in this order:

1. FROZEN when atr active[r] is high;
2. KEEP or DUTY when a preload is pending (use_duty 0 or 1);
3. NORMAL otherwise.

A FROZEN frame with a DUTY preload pending takes the preload (Preload). Its
integrator is then I' = bound(2^16 duty) as in a DUTY frame, and every other
result is that of the FROZEN column.

With e the error of the sample and products as integers in the units above:

.. list-table::
   :header-rows: 1

   * - Result
     - NORMAL
     - FROZEN
     - KEEP
     - DUTY
   * - w
     - sat36(2^8 b0 e + R)
     - sat36(2^8 b0 e + R)
     - 0
     - 0
   * - R'
     - 2^8 b1 e + fl(a1 w / 2^16) + Q
     - 2^8 b1 e + fl(a1 w / 2^16) + Q
     - 2^8 b1 e
     - 0
   * - Q'
     - fl(a2 w / 2^16)
     - fl(a2 w / 2^16)
     - 0
     - 0
   * - I'
     - hold, or bound(I + 2^8 ki e)
     - I
     - bound(S + 2^8 ki e - 2^8 b1 e)
     - bound(2^16 duty)
   * - S'
     - sat36(I' + R')
     - sat36(I' + R')
     - sat36(I' + R')
     - sat36(I' + R')
   * - PS'
     - fl(P S' / 2^8)
     - same
     - same
     - same
   * - PS_alt'
     - fl(P_alt S' / 2^8)
     - same
     - same
     - same

Here bound(x) is HI when x > HI, otherwise LO when x < LO, otherwise x (the
upper bound is tested first, so LO > HI gives HI). In NORMAL mode the
integrator holds (I' = I) when

* flag_hi is set and the product ki e is positive, or
* flag_lo is set and the product ki e is negative.

Both flags can be set together when MAX_ON < MIN_PULSE, and then the
integrator moves in neither direction. The integrator also holds in a NORMAL
frame whose cycle t has atr settle[r] high, which the transient engine asserts
after an event until the error is back inside its levels, and in a NORMAL frame
whose cycle t has rail hold[r] high, the hold after soft start that the
reference unit drives (Sense, reference and phase table, Integrator hold after
soft start). A held integrator is not bounded.

The lane multiplies an 18-bit signed coefficient, or the period as a 12-bit
signed value, by an operand of up to 36 bits. The operand is split at bit 17
into a signed upper part and an unsigned lower part, and the two partial
products are registered. Since every floor above shifts by at most 17 bits,
fl(x y / 2^k) equals 2^(17-k) times the upper product plus fl(lower product /
2^k) exactly, so the split does not change any result.

The sums that follow the lane are 41 bits wide. The widest exact one is w in
slot 1, which adds the b0 e term to the 40-bit R. The others fit as well or are
cut to the width of R, Q or the period product, and their kept bits do not
depend on the dropped ones.

The schedule is fixed. A product issued in slot k is visible in slot k + 1.
An add in slot k is visible in slot k + 1.

.. list-table::
   :header-rows: 1

   * - Slot
     - Lane issue
     - Add
   * - 0
     - b0 e
     -
   * - 1
     - b1 e
     - w
   * - 2
     - a1 w
     -
   * - 3
     - ki e
     - R'
   * - 4
     - a2 w
     - I' and the status duty
   * - 5
     -
     - S' and Q'
   * - 6
     - P S'
     -
   * - 7
     - P_alt S'
     - PS'
   * - 8
     -
     - PS_alt', commit

P in slot 6 and P_alt in slot 7 are read in that slot, not held from cycle t.
A lane cycle that is outside every frame of its rail (slots 0 to 8) refreshes
PS_alt from the committed S and the pending period, and the result is
written two cycles later.

Period change
-------------

The period of a rail reaches the compensator only through vgv_table_if. The
pending period P_alt is table period[r] delayed by one cycle. While req[r]
is high, the compensator prepares

* PKF_alt = P_alt (ki + b0) for both banks, in the scale multiplier;
* PS_alt = fl(P_alt S / 2^8) for the committed S, in the lane;
* MAX_ON_alt = fl(P_alt * max_duty / 8);
* ontime_next, the on-time of the latest sample at P_alt.

ready[r] is a register. We call the latest on-time good when its stage B
ran with P_alt unchanged for at least 6 cycles and with PS_alt formed at
P_alt. Only a stage B that sends an on-time makes it good, so a frozen frame
of a transient event does not, and a table waits through an event for the
first on-time sent after it. A change of table period[r] makes it not good, and while run[r] is
low it counts as good, since the state is zero. ready[r] is high in cycle
c + 1 when, in cycle c,

* req[r] is high and table period[r] equals P_alt,
* P_alt has not changed for at least 6 cycles,
* PS_alt was formed at P_alt (always true while run[r] is low),
* the latest on-time is good, counting a stage B of cycle c.

On a running rail a table therefore waits for the first sample after its
preparation, and on a stale rail it waits until samples return.

In the cycle c of the apply strobe the rail switches to the prepared values
for every consumer:

* P, PKF of both banks, PS and MAX_ON take P_alt, PKF_alt, PS_alt and
  MAX_ON_alt at the end of c;
* a sample in stage B in cycle c uses PKE_alt, PS_alt and MAX_ON_alt, so an
  on-time sent in c + 1 is already for the new period;
* a sample in stage A in cycle c registers PKE_alt as its product;
* a frame whose slot 6, 7 or 8 falls in cycle c commits PS' from its P_alt
  product.

The requester must hold req, period and the rest of the table stable from
the rise of req until ack, and the modulator must apply only with req and
ready both high.

Coefficient banks
-----------------

The scale multiplier of a rail turns through four entries, one per cycle:
PKF of bank 0 and of bank 1 at P, then at P_alt. kf is registered from the
bank fields one cycle before it is scaled. A coefficient or period change is
therefore reflected in PKF at most 5 cycles later. The register file refuses
writes to the active bank, and to the bank about to become active from the
swap request on, and it flips bank_sel at least COMMIT_SETUP cycles after
the request, so PKF of the newly active bank is current at the flip.

A sample uses the bank selected in its cycle t for the whole of its fast
path and frame. A swap therefore takes effect with the first sample that
arrives after the flip, and S was formed with the previous bank. The register
file flips bank_sel at the end of the wrap cycle w, so a sample with t = w
still uses the old bank and a sample with t = w + 1 uses the new one. This
holds for rail 1 also when it waits behind rail 0 in stage A.

Coefficients and the phase count
--------------------------------

The active phases of a rail drive one output capacitor in parallel, so the
plant sees an inductance of L/N. Above the LC resonance the gain from duty to
output is Vin N / (w^2 L C), so the loop gain is proportional to the active
count N and the resonance moves with the square root of N. The compensator
does not change bank when the phase manager changes the count or the period.
The set in the active bank must therefore keep the loop stable at every count
from N_low to N_full (see the phase manager note) and at every period the
rail uses. A set tuned for N_full alone is not enough.

The user must program one of these:

- a set whose phase lead spans the crossover from N_low to N_full, which
  moves by about N_full / N_low;
- a narrower count range (``n_min``), or a manual bank swap together with a
  fixed count.

For the testbench plant (L = 100 nH and DCR = 0.2 mOhm per phase, C = 5 mF
with 0.2 mOhm ESR, Vin = 12 V) the averaged loop gives the margins below at
P = 640. At P = 1067 the margins are up to 2 degrees lower for the
eight-phase set and up to 7 degrees lower for the range set.

.. list-table::
   :header-rows: 1

   * - Set (ki, b0, b1, a1, a2)
     - N = 1
     - N = 2
     - N = 3
     - N = 4
     - N = 6
     - N = 8
   * - eight-phase set (20, 32000, -31899, 63992, 0)
     - unstable
     - unstable
     - 12 deg at 27 kHz
     - 32 deg at 33 kHz
     - 55 deg at 48 kHz
     - 64 deg at 64 kHz
   * - range set (40, 100663, -100409, 64712, 0)
     - 49 deg at 42 kHz
     - 54 deg at 75 kHz
     - 55 deg at 102 kHz
     - 56 deg at 126 kHz
     - 57 deg at 172 kHz
     - 57 deg at 216 kHz

The range set places the PD zero at 0.8, the PD pole at 4 and the integral
corner at 0.63 times the resonance at N_full, and gives the PD a
high-frequency gain of 72 / Vin duty per volt. Its crossover at one phase
stays below one seventh of the switching frequency at P = 1067.
dv/model/loop_margin.py computes these margins from the plant figures and a
set. It also prints three gains of the set in duty per volt (kf, the PD
section at DC and the highest gain from 50 kHz up). With a two-pole set the
top-level load-step and transient-engine runs depend on all three (Phase
manager, light load and current balance, Error pattern and the second pole).

Transient engine
----------------

While atr active[r] is high the compensator of the rail is frozen. A sample
whose cycle t falls in an event sends no on-time and runs a FROZEN frame. The
integrator holds, and the PD filter runs on the sample exactly as in a NORMAL
frame. After the event the first NORMAL frame therefore sees the integrator
saved at entry and the PD history that the loop would have built from the
samples of the event. The first duty after the event is kf e + I + R, where R
is the PD part committed by the last frozen frame. When a frozen frame has
taken a start preload, I is that duty instead (Preload). An event that
contains no sample leaves the state untouched.

After the event the engine keeps atr settle[r] high until a sample of the rail
is back inside both of its levels, for at most four times the maximum event
length.
NORMAL frames whose cycle t has settle high hold the
integrator, and they send their on-times as usual.

Both rules come from the bench plant, where an event can end far from the
state it started from. After a release to 20 A with the blanked phases TRI, the
output is still about 80 mV high when the blank ends by its maximum time,
because the phase currents stop at zero and only the load discharges the
capacitors. With the PD history seeded from the last error and the integrator
free, the loop resumed at the duty of entry, and the integrator then wound down
by about a third while the error stayed large. The output undershot and
insertions followed each other for the rest of the 60 us window. The running
PD filter resumes with the response that the loop would have had, and the held
integrator keeps both the event and its aftermath out of the integral.

Preload
-------

A preload has two sources. The phase manager requests one on
vgv_preload_if (req, use_duty, duty), and the reference unit requests a DUTY
preload when the rail starts, on vgv_rail_if (start, start_duty). The start
preload is described in Sense, reference and phase table (Start preload).
When both request in the same cycle, the start preload is taken.

A request latches a preload for the rail, and a later request before a frame
has taken it replaces it. The next frame that starts in or after the cycle of
the request takes it. A FROZEN frame takes a pending DUTY preload into the
integrator and keeps the PD filter running on its sample. A KEEP preload does
not survive a transient event. In every cycle with atr active[r] high, and
after the event up to and including the cycle in which the first frame after
it starts:

* a KEEP request is ignored, and it does not replace a pending request;
* a pending KEEP preload is cleared.

The first frame after an event is therefore never a KEEP frame.

A DUTY preload of the phase manager, which is the minimum pulse of a
light-load entry, does not survive the start of an event either. In the
cycle in which atr active[r] rises (high in this cycle, low in the previous
one):

* a pending DUTY preload that came from the phase manager is cleared;
* a phase-manager DUTY request is ignored, and it does not replace a pending
  request.

A start preload of the reference unit, pending or requested in that cycle, is
not affected. A phase-manager DUTY requested in a later cycle of the event is
taken by the next frozen frame like a start preload.

A phase-manager KEEP request in a cycle with rail event_preload[r] high is
ignored, and it does not replace a pending request. A pending preload stays
pending. The reference unit holds event_preload high from the cycle after it
decides the forced-CCM preload at the start of an event in light load up to
and including the first cycle after the exit from light load, which is the
cycle of the KEEP request for that exit.

The sample of the frame that takes a preload is sent from the state before
the preload. A request in a cycle with run[r] low is ignored.

* use_duty 0 (KEEP) keeps the present output. The integrator is set so that
  a following sample with the same error gives the output of this sample
  plus its integral step, and the PD history is seeded from the error as
  for the transient engine.
* use_duty 1 (DUTY) sets the integrator to duty and clears the PD history,
  so the next output is duty plus kf e.

The integrator bounds apply to both kinds.

The rule for FROZEN frames comes from the start preload at the end of soft
start. The engine is armed from the regulate entry, 18 cycles before the start
request, so an event can begin before the first frame after the request. A
preload left pending through the event would run as a DUTY frame after it and
clear the PD history that the handback relies on. Taken by the first frozen
frame, the duty becomes the integrator that the handback resumes from
(kf e + duty + R after the event), and the PD history of the event is kept. A
request made during the event is taken by the next frozen frame in the same
way.

A KEEP is dropped instead, because the handback after the event already
continues from the present output with the PD history of the event. The phase
manager returns to the full count while an event runs, so its KEEP request
usually falls inside the event. Taken by the first frame after the event, it
would move the PD part of the event into the integrator and seed the PD
history from that one sample. The full-count table of an insertion from light
load or a shed count can be applied at a wrap in the last cycle of the event,
or after it and before its first sample (up to 7 cycles after an exit by the
band), so the KEEP request of the cycle after the ack can also come after the
event. The window therefore runs to the first frame after the event.

The minimum pulse of a light-load entry is dropped for a similar reason. A
load step between the request and its frame starts an event whose first
frozen frame would take that duty, and the handback would then resume from
the minimum pulse under full load. With the event starting 5 to 7 cycles
after the request, averaged OCP shut the rail down. The phase manager requests
DUTY only after an ack with active[r] low, so its request comes in the first
cycle of an event at the latest, and clearing it in that cycle covers every
entry.

An event in light load works the other way. The integrator that it holds
is the duty of diode emulation, far below the duty of forced CCM, and the
phase manager leaves light load when the event starts, so the full-count
table follows at a later wrap. The reference unit requests the forced-CCM
duty 19 cycles after the event starts (Sense, reference and phase table,
Start preload), and a frozen frame takes it, so the handback resumes from
that duty with the PD history of the event. The exit that follows then runs
without a preload. Its KEEP would move the PD part of the handback into the
integrator, and a DUTY would clear the PD history, while the output is still
recovering from the event. An exit after an event that made no such request
gets a start preload of the forced-CCM duty 19 cycles after the KEEP of the
exit, taken by the first frame, frozen or not. An exit on current keeps the
KEEP. The output is then well below the DAC code, and the b0 e of a DUTY
frame with a cleared PD history would overshoot it.

Rail off and stale samples
--------------------------

While run[r] is low, I, R, Q, S, PS, PS_alt and a pending preload of the
rail are held at zero, no frame starts and no on-time is sent. A frame in
progress when run falls is dropped. A start therefore runs its first frames
from duty 0 until a start preload arrives (Sense, reference and phase table,
Start preload), and the first frame after that request sets the integrator to
the duty of the output that the rail must hold.

When no samples arrive (stale[r] high), no frame runs and the state holds.
A sample that arrives later is handled normally.

Status
------

.. list-table::
   :header-rows: 1

   * - Field of comp_stat_t
     - Meaning
   * - clamp_hi
     - flag_hi of the latest sample that sent an on-time, written in the
       cycle in which the on-time is sent
   * - clamp_lo
     - flag_lo of the latest sample that sent an on-time, written in the
       cycle in which the on-time is sent
   * - int_bound
     - the latest commit left I equal to HI or LO
   * - duty
     - fl((S + 2^8 (ki + b0) e) / 2^16) of the latest sample that sent an
       on-time, limited to 0 to 65535 and written at its commit

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - clk, rst_n
     -
     - clock and synchronous active-low reset
   * - sample
     - vgv_sample_if.sink
     - valid and err per rail
   * - ontime
     - vgv_ontime_if.comp
     - valid, ontime, ontime_next out; apply in
   * - table
     - vgv_table_if.comp
     - req, period in; ready out
   * - atr
     - vgv_atr_if.sink
     - active and settle per rail
   * - preload
     - vgv_preload_if.comp
     - req, use_duty, duty
   * - cfg
     - vgv_cfg_if.unit
     - pwm, comp, bank, bank_sel
   * - stat
     - vgv_stat_if.comp_out
     - comp status per rail
   * - rail
     - vgv_rail_if.sink
     - run, start, start_duty, hold and event_preload per rail

The parameter RAIL1_EN removes the lane, scale multiplier and state of rail
1, which then sends nothing and shows ready low. After reset, P and P_alt
are 640 cycles, all state is zero and no preload is pending.

Assumptions
-----------

The unit relies on these rules of its neighbours. The checker asserts the
first two:

* two samples of one rail are at least 8 cycles apart;
* the table of a rail stays stable from req to ack, and apply comes only
  with req and ready;
* coefficients of a bank are not written within 6 cycles before the bank
  becomes active.

Verification status
-------------------

The bound checkers assert the sample-to-on-time timing (2 cycles, 3 for rail
1 on a collision), the on-time limit, the frame finishing before the next
sample, the anti-windup hold, the cleared state while a rail is off, a DUTY
or FROZEN frame setting the bounded duty, the first frame after a DUTY
request taking it, frozen or not, a KEEP frame only after a KEEP request made
outside an event and after the first frame that follows one, with no event
cycle since, the first frame after an event never being KEEP, a
phase-manager KEEP request with event_preload high never reaching the rail
state while every other request does, and the neighbour rules above. The reference
checker asserts the cycle and the value of every start preload against its own
quotient, and ``hold`` in every cycle against its own copy of the rule.
comp_unit drives ``hold`` in windows of random length, requests start
preloads and phase-manager KEEP preloads inside transient events and just
before them, and requires at least one FROZEN frame that takes a duty, one
NORMAL frame held by ``hold``, one KEEP request ignored in an event and one
pending KEEP cleared by an event. It also requests KEEP preloads at every
offset from the last cycle of an event to 20 cycles after it, and requires one
ignored after the event, one in the cycle of the first frame after it, and one
taken later. A
directed smoke test checks hand-derived on-times for the proportional and
integral paths, a collision, the clamp with anti-windup, a restart, a preload
of duty, a freeze and a period change.

The unit testbench (comp_unit) compares every on-time, pending-period on-time
and status word with the reference model bit for bit, in both builds, and
passes. At the top level the edge checker compares every edge register write
with the model. top_bank_swap and top_swap_wrap pass in both builds, and the
random seeds match the model on every sample and pass in both builds.

The random tests draw their coefficient sets from three fixed ones, and each
must be stable on the default plant with eight phases, because the final
settle check judges regulation. A third set with its pole at a1 = 62000 had
about -5 degrees of phase margin and made the rail oscillate by up to 90 mV,
so it now uses the default pole (about 66 degrees at 67 kHz). The sets are
kept in one case file that the tests load, and loop_margin requires at least
45 degrees for each of them from a floating-point loop-gain estimate of the
averaged plant.
