Architecture
============

Vigevano-VRC regulates two rails with up to 16 phases between them from one 320 MHz
clock. Each rail closes a voltage-mode loop. The error sample of the rail passes
through a compensator datapath that both rails share, becomes an on-time, and moves
the trailing edge of every phase of the rail. A transient engine bypasses the
compensator on large load steps, a phase manager sheds and adds phases, a balance
loop trims each phase toward its share of the current, and protection can override
every gate output. Telemetry and three host ports sit on one register map.

The design is bound by latency, not by throughput. Every path from a port to a gate
output takes a fixed number of cycles whatever else the controller is doing. No
path to the gates waits on a handshake, a queue or an arbiter, apart from the one
compensator slot that two coincident samples share.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 60 28

   * - Unit
     - Function
     - This landing
   * - ``vgv_afe``
     - Error-sample capture with offset trim and stale detection, current-ADC
       sequencing at mid on-time, per-phase current trim and rail sums, Vin and
       temperature polling.
     - Built.
   * - ``vgv_ref``
     - Target selection, slew-limited ramps, soft start, pre-bias tracking, load line,
       rail sequencing.
     - Built.
   * - ``vgv_comp``
     - PID with two extra poles, one datapath for both rails, two coefficient banks,
       anti-windup, preload and handback.
     - Built.
   * - ``vgv_dpwm``
     - Rail period counters, 16 phase schedulers, trailing-edge modulation with
       in-cycle update, min on, min off, max duty, skip, diode-emulation timing.
     - Built.
   * - ``vgv_gate``
     - Dead time, three-state commands, fine codes, per-phase enables, protection
       override.
     - Built.
   * - ``vgv_phm``
     - Phase table (active set, offsets, period). Phase add and drop against the load
       current, light-load mode.
     - Phase table built. Add, drop and light load not yet.
   * - ``vgv_host``
     - APB4 register file with shadow and commit. I2C target with CRC-8 PEC.
       Fast-VID port.
     - Built.
   * - ``vgv_bal``
     - Per-phase current-error integrators with gain correction and thermal
       weighting.
     - Not yet.
   * - ``vgv_atr``
     - Threshold and slope detection, all-phase turn-on and blanking, bumpless exit.
     - Built.
   * - ``vgv_prot``
     - Cycle-by-cycle and averaged OCP, total OCP, OVP, UVP, OTP, UVLO, latch-off and
       hiccup, fault log, power good, alert.
     - Not yet.
   * - ``vgv_tlm``
     - Averaged Vout, Iout and Pout, peak and valley, energy.
     - Built.

The top level, ``vgv_top``, has flat ports and one instance of each unit (``u_host``,
``u_afe``, ``u_ref``, ``u_comp``, ``u_phm``, ``u_dpwm``, ``u_gate``, ``u_prot``,
``u_tlm``, ``u_bal``, ``u_atr``). Until a unit is built, the signals that it drives
are tied at the top to the values that the build without it uses.

Each unit that is built has its own specification: Compensator (``vgv_comp``),
Modulator and output stage (``vgv_dpwm`` and ``vgv_gate``), Sense, reference and
phase table (``vgv_afe``, ``vgv_ref`` and the phase table of ``vgv_phm``), Transient
engine (``vgv_atr``), Telemetry (``vgv_tlm``) and Register map (``vgv_host``). The
ports, the reset and the outcome of colliding requests are given in Interface.

Connections
-----------

Units talk through SystemVerilog interfaces with modports. Configuration reaches
each unit as packed records from the shared package, driven by the active copies in
the register file.

.. list-table::
   :header-rows: 1
   :widths: 18 18 24 40

   * - Interface
     - Driven by
     - Read by
     - Content
   * - ``vgv_cfg_if``
     - host
     - every unit
     - Active configuration records, coefficient banks and ``bank_sel``, rail
       enables, targets, fault and telemetry clears.
   * - ``vgv_stat_if``
     - every unit
     - host
     - Status records, the wrap strobe per rail, synchronized stage flags, fault-log
       entries.
   * - ``vgv_sample_if``
     - afe
     - comp, atr, prot, tlm, ref
     - Trimmed error sample at n+1, stale and sense-fault flags per rail.
   * - ``vgv_meas_if``
     - afe
     - ref, phm, bal, prot, tlm
     - Trimmed phase currents, rail sums, Vin and temperature.
   * - ``vgv_rail_if``
     - ref
     - comp, dpwm, phm, atr, prot, host
     - Rail state, ``run``, ``ss_done``, ramp status, DAC code and reference.
   * - ``vgv_vid_if``
     - host
     - ref
     - Fast-VID targets.
   * - ``vgv_ontime_if``
     - comp, dpwm
     - dpwm, comp
     - On-time per rail at n+3. Wrap, apply and skip strobes back to the
       compensator.
   * - ``vgv_table_if``
     - phm, comp, dpwm
     - dpwm, comp, phm, ref
     - Phase table request, compensator ready, modulator acknowledge.
   * - ``vgv_trim_if``
     - bal, dpwm
     - dpwm, bal
     - On-time trim per phase, and back to the balance the on-time deviation
       of each phase's last pulse.
   * - ``vgv_atr_if``
     - atr
     - dpwm, comp, phm
     - Force-on, blank, event active, return to full phase count.
   * - ``vgv_preload_if``
     - phm
     - comp
     - Preload on a phase-count or mode change.
   * - ``vgv_pwm_if``
     - dpwm
     - gate, afe
     - Requested state and fine code per phase, leading, trailing, mid-on, skip and
       fall-low strobes.
   * - ``vgv_safe_if``
     - prot
     - gate, ref, host
     - Safe request per phase, rail shutdown, power good.

Clock, reset and storage
------------------------

- There is one clock, ``clk``, at 320 MHz. The period counters, the ADC ports, APB
  and the oversampling of I2C and fast-VID all run on it.
- There is one synchronous active-low reset, ``rst_n``, for the whole block.
  Control state is reset, and nothing relies on initial values.
- The asynchronous pins enter through ``vgv_sync``, a two-flop synchronizer.
- There are no RAM macros and no clock gates. The register file is built of flops.
  The fault log is a small flop array behind ``vgv_mem_1r1w``. No array in the
  design exceeds 4,096 bits.

Number formats
--------------

The formats at the ports are given in Interface. Inside the block we use the
following formats. The rounding and saturation points are given in the unit
documents.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Quantity
     - Format
     - Scale
   * - Time (on-time, edge, offset)
     - 16 bits unsigned
     - 11-bit coarse count of cycles above a 5-bit fine code of 1/32 cycle.
   * - Period
     - 11 bits unsigned
     - Cycles, 160 (2 MHz) to 1067 (300 kHz).
   * - Phase current
     - 12 bits signed
     - 0.125 A, after offset and gain trim.
   * - Rail current sum
     - 16 bits signed
     - 0.125 A.
   * - Vin
     - 12 bits unsigned
     - 10 mV.
   * - Temperature
     - 12 bits signed
     - 0.125 degC.
   * - Duty
     - 16 bits unsigned
     - 2^-16 of the period.
   * - Coefficients ki, b0, b1
     - 18 bits signed
     - Duty 2^-24 per mV.
   * - Coefficients a1, a2
     - 18 bits signed
     - 2^-16.
   * - Reference
     - 28 bits unsigned
     - DAC code with 16 fraction bits.
   * - Balance trim
     - 12 bits signed
     - Fine steps.

Linear loop
-----------

The compensator uses a look-ahead form. With integrator I, filtered PD term w and
sample e:

- w[n] = b0 e[n] + b1 e[n-1] + a1 w[n-1] + a2 w[n-2]
- I[n] = I[n-1] + ki e[n], subject to anti-windup
- D[n] = I[n] + w[n] = kf e[n] + S[n], with kf = ki + b0 and
  S[n] = I[n-1] + b1 e[n-1] + a1 w[n-1] + a2 w[n-2]

The state is kept in duty units, independent of the period. The on-time is
P D[n] = (P kf) e[n] + (P S[n]). The product P kf is formed whenever a bank or a
period is loaded, and P S is formed in the background after every update, so the
sample path holds one multiply and one add. Each rail has its own update lane with a
fixed schedule, so the background update of a rail finishes before its next sample.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Cycle
     - Unit
     - Work
   * - n
     - port
     - ``err_valid`` and ``err_data``.
   * - n+1
     - ``vgv_afe``
     - Sample plus offset trim, saturated and registered.
   * - n+2
     - ``vgv_comp``
     - Rail select and the product of the sample with P kf.
   * - n+3
     - ``vgv_comp``
     - Add P S, clamp and skip compare in parallel, anti-windup decision, on-time
       registered.
   * - n+4
     - ``vgv_dpwm``
     - On-time plus balance trim, clamped, written to ``edge_q`` of every phase of
       the rail.

When both rails present a sample at n+1 in the same cycle, rail 0 enters the
compensator first and rail 1 one cycle later. The worst case is therefore 5 cycles
against a target of 6, and no other arbitration exists on the path.

While a rail is not running, its compensator and transient state are held cleared
and its samples drive neither. Protection still watches them. A start is preloaded
with the duty Vout / Vin of the output it finds, which is 0 from 0 V.

Transient path
--------------

The transient engine watches every trimmed sample and acts on the phases without
the compensator.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Cycle
     - Unit
     - Work
   * - n+1
     - ``vgv_afe``
     - Trimmed sample.
   * - n+2
     - ``vgv_atr``
     - Level and slope (e[n] - e[n-1]) compares, force-on or blank registered per
       rail.
   * - n+3
     - ``vgv_dpwm``
     - Requested state of every enabled phase of the rail set high, or blanked.
   * - n+4
     - ``vgv_gate``
     - Command register shows HIGH for a phase that was TRI, or leaves HIGH on
       blanking.

A load insertion forces every enabled phase of the rail on, shed phases included,
and returns the phase manager to the full phase count. An unload blanks every
enabled phase, with the low side on or TRI as programmed. The event ends on an exit
band with hysteresis or a maximum duration, and a lockout time separates events.
While the event lasts the compensator of the rail is frozen. Its integrator holds
and its PD filter keeps running on the samples, so on exit the loop resumes from
the integrator of entry with the PD history of the event, and the handback causes
no bump. After an exit by time the error must return inside the levels before a
level starts another event. A stale flag during an event ends it at once and the
phases return to their held edges.

Protection path
---------------

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - Stage-fault pin
     - Over-voltage sample
   * - n+1
     - ``vgv_sync`` first flop
     - Trimmed sample registered
   * - n+2
     - ``vgv_sync`` second flop
     - ``vgv_prot`` compare registered
   * - n+3
     - Gate command register in the safe state
     - Gate command register in the safe state

The safe request enters the command register of the gate combinationally as its
highest-priority input, and it also drives the dead-time state of the gate, so the
gate always knows what the pins show. The safe state is the high side off. It is
TRI for every fault, or for an over-voltage the low side on after the dead time when
so programmed.

- A stage-fault pin ends the pulse of its phase (cycle-by-cycle limit).
- A stage fault held for a programmed number of consecutive periods, averaged
  per-phase OCP, total OCP, OVP, UVP and a sense fault shut down every phase of the
  rail.
- OTP and UVLO shut down both rails.

Faults decided from averaged ADC data reach the gates within 3 cycles of the
decision. Over-voltage is an absolute voltage, Vout = DAC - e, and a sample at
negative full scale counts as over-voltage. While a rail is off its DAC follows the
measured output (pre-bias tracking), so the error stays in range and protection is
never blind.

Phase table and period
----------------------

The period of a rail is one value for every consumer, and it reaches the compensator
and the modulator only through the phase table. The phase manager builds a table
from the active period, the phase count and the phase assignment. The compensator
prepares P kf for both banks, P S and the clamp limits for the new period and raises
ready. The modulator applies the table at the next wrap of the rail with request and
ready both high, acknowledges, pulses the apply strobe and reloads every edge
register of the rail for the new period in the same cycle. A period change and a
phase-count change that are pending together apply at one wrap through one table.

The active phases of a rail fire in ascending index order. The offset of the k-th
active phase is round(k P / N), formed by a multiply with a reciprocal table, so no
divider is needed.

Configuration and sequencing
----------------------------

The register file holds shadow and active copies of the per-rail records. A commit
copies the shadows of a rail at one of its wraps, and a coefficient-bank swap flips
``bank_sel`` at a wrap in the same way. Global records and commands act at once.

The reference unit sequences each rail through off, wait, soft start, regulate, stop
and fault. Rail 1 can wait for power good of rail 0 plus a delay, and stop before
rail 0. While a rail is off its DAC code tracks the measured output, so soft start
begins from the output as it is. After any off period each phase stays TRI until its
first real pulse, and until soft start completes each low-side interval is limited
as in diode emulation. This keeps a pre-charged output from being pulled down. A
soft start that ends with the output far above its reference, at a paused falling
update, is the exception. The phases then rest LOW at their skipped periods in
regulate, fired or not, so that the low sides take the output down.

Where requests meet
-------------------

Requests meet in few places by design:

- two samples in one cycle share the compensator fast path, and rail 1 waits one
  cycle;
- the register file has one write port, where an APB write goes before an I2C
  write of the same cycle;
- configuration, bank and period changes reach the units only at a wrap of the
  rail, through the commit, swap and phase-table handshakes;
- protection overrides every other source at the gate.

Interface gives the outcome of every case.

Build parameters
----------------

There is one default build with every parameter at 1. Lint and test cover the
default build and the build with all four at 0.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Parameter
     - At 0
   * - ``RAIL1_EN``
     - The rail 1 logic of every unit and every rail 1 register are removed. A phase
       assignment to rail 1 and a fast-VID frame for rail 1 are refused.
   * - ``ATR_EN``
     - ``vgv_atr`` is not generated. Force-on, blank and event active are 0.
   * - ``LIGHT_LOAD_EN``
     - Diode emulation and pulse skipping in light load are removed from ``vgv_phm``
       and ``vgv_dpwm``. The skip of short pulses and the diode-emulation limit before
       soft start completes remain in every build.
   * - ``I2C_EN``
     - The I2C target is not generated, and the register file has the APB requester
       only.

With a parameter at 0 the outputs of the removed logic take fixed safe values, its
registers read as 0 and ignore writes without an error, and a request that needs it
is refused.

Budgets
-------

- Timing. At the slow corner of ASAP7 a 32-bit add takes about 1.1 ns and a 16x16
  multiply about 1.5 ns, in a cycle of 3.125 ns. A stage holds one multiply or one
  carry-propagate add. Sums of more than two operands are reduced carry-save first,
  and a compare against a limit is formed in parallel with the add. Input ports feed
  at most one small adder before their first register.
- Size. We expect 50,000 to 70,000 cells, most of it in the register file, the 16
  phase schedulers and the compensator lanes.
- Verification time. Lint, test and elaboration of both builds run within 10 minutes
  on the CI machine. The current-balance run needs about 150,000 cycles of plant
  simulation and must finish within a minute.
