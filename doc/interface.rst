=========
Interface
=========

The controller has one clock, one synchronous reset and flat ports. Every output
comes straight from a register, so an output changes only at a rising edge of
``clk``. A synchronous input is sampled at the rising edge that ends the cycle in
which it is present. Five inputs are asynchronous (``stage_fault``, ``scl``,
``sda_in``, ``fvid_clk`` and ``fvid_data_in``) and enter through a two-flop
synchronizer. The open-drain outputs are enables, where 1 pulls the wire low.

We count cycles from the event. Cycle n is the cycle in which an input is present
at its port, and a result "at n+k" is visible at the output of a register during
cycle n+k. For an asynchronous pin, cycle n is the cycle that ends at the first
rising edge that samples the new level.

Ports
=====

The reset value of an output is driven from the first rising edge of ``clk`` at
which ``rst_n`` is low, for as long as ``rst_n`` stays low, and during the first
cycle after it, because every output is a register output. Before that first edge
the outputs are undefined, since the reset is synchronous. Inputs are ignored while
``rst_n`` is low and are sampled normally from the first cycle after it.

.. list-table::
   :header-rows: 1
   :widths: 18 6 10 10 56

   * - Port
     - Dir
     - Width
     - Reset
     - Function
   * - ``clk``
     - in
     - 1
     -
     - The only clock, 320 MHz.
   * - ``rst_n``
     - in
     - 1
     -
     - Synchronous active-low reset of the whole block. Its release must be
       synchronous to ``clk``, and the synchronizer is placed outside the block.
   * - ``dac_code``
     - out
     - 2 x 12
     - 0
     - Reference-DAC code per rail, unsigned, 0.5 mV per LSB.
   * - ``err_valid``
     - in
     - 2
     -
     - Error-sample strobe per rail, high for one cycle.
   * - ``err_data``
     - in
     - 2 x 9
     -
     - Error sample per rail, signed, 1 mV per LSB, e = Vdac - Vout. Valid only with
       ``err_valid``.
   * - ``iadc_req_valid``
     - out
     - 1
     - 0
     - Current-ADC request.
   * - ``iadc_req_ready``
     - in
     - 1
     -
     - The current ADC accepts the request.
   * - ``iadc_req_chan``
     - out
     - 4
     - 0
     - Phase to be sampled.
   * - ``iadc_rsp_valid``
     - in
     - 1
     -
     - Current result strobe, high for one cycle.
   * - ``iadc_rsp_chan``
     - in
     - 4
     -
     - Phase of the result.
   * - ``iadc_rsp_data``
     - in
     - 10
     -
     - Raw current code, unsigned.
   * - ``vt_req_valid``
     - out
     - 1
     - 0
     - Vin and temperature ADC request.
   * - ``vt_req_ready``
     - in
     - 1
     -
     - The ADC accepts the request.
   * - ``vt_req_chan``
     - out
     - 1
     - 0
     - Channel, 0 for Vin and 1 for temperature.
   * - ``vt_rsp_valid``
     - in
     - 1
     -
     - Result strobe, high for one cycle.
   * - ``vt_rsp_chan``
     - in
     - 1
     -
     - Channel of the result.
   * - ``vt_rsp_data``
     - in
     - 12
     -
     - Raw code. Vin is unsigned at 10 mV per LSB, temperature is signed at
       0.125 degC per LSB, both before trim.
   * - ``pwm_cmd``
     - out
     - 16 x 2
     - TRI
     - Power-stage command per phase (``pwm_cmd_e``).
   * - ``pwm_fine``
     - out
     - 16 x 5
     - 0
     - Fine delay per phase of the command change in the same cycle, in 1/32 cycle.
   * - ``stage_fault``
     - in
     - 16
     -
     - Power-stage fault flag per phase, asynchronous, 1 is a fault.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     -
     - APB4 control.
   * - ``paddr``
     - in
     - 12
     -
     - APB byte address.
   * - ``pwdata``
     - in
     - 32
     -
     - APB write data.
   * - ``pstrb``
     - in
     - 4
     -
     - APB byte strobes.
   * - ``pprot``
     - in
     - 3
     -
     - Ignored. Every access is treated alike.
   * - ``pready``
     - out
     - 1
     - 0
     - APB transfer complete.
   * - ``prdata``
     - out
     - 32
     - 0
     - APB read data, valid in the cycle ``pready`` is high.
   * - ``pslverr``
     - out
     - 1
     - 0
     - APB error response, valid in the cycle ``pready`` is high.
   * - ``scl``
     - in
     - 1
     -
     - I2C clock, asynchronous.
   * - ``sda_in``
     - in
     - 1
     -
     - I2C data wire, asynchronous.
   * - ``sda_oe``
     - out
     - 1
     - 0
     - I2C data pull-down enable.
   * - ``fvid_clk``
     - in
     - 1
     -
     - Fast-VID clock from the accelerator, asynchronous.
   * - ``fvid_data_in``
     - in
     - 1
     -
     - Fast-VID data wire, asynchronous.
   * - ``fvid_data_oe``
     - out
     - 1
     - 0
     - Fast-VID data pull-down enable.
   * - ``fvid_alert_oe``
     - out
     - 1
     - 0
     - Fast-VID alert pull-down enable.
   * - ``pgood``
     - out
     - 2
     - 0
     - Power good per rail.
   * - ``alert_oe``
     - out
     - 1
     - 0
     - Host alert pull-down enable.

Power-stage command
===================

``pwm_cmd`` of each phase uses the encoding of ``pwm_cmd_e``. The code 11 is never
driven, and a bound checker asserts this.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Code
     - Name
     - Stage
   * - 00
     - TRI
     - Both switches off.
   * - 01
     - LOW
     - Low-side switch on.
   * - 10
     - HIGH
     - High-side switch on.

A fine delay line sits between each command pin and its power stage. When the
command of a phase takes a new value at a rising edge, the change reaches the stage
``pwm_fine``/32 of a cycle after that edge, where ``pwm_fine`` is the value of the
same phase registered at the same edge. In a cycle without a change of the command,
``pwm_fine`` has no effect. A command changes at most once per cycle, and every
turn-on follows the preceding turn-off through TRI, so the stage sees the changes in
order. Dead time, min on and min off hold at the stage, after the fine delay. The
rules for these intervals, the skip of short pulses and the off states are given in
Modulator and output stage.

Every phase shows TRI from reset until its first real pulse, and again after any
off period of its rail.

Error-sample port
=================

Each rail has its own strobe and sample. A sample is presented for one cycle with
``err_valid`` high, nominally every 8 cycles per rail. The two rails are not
aligned, and their samples can arrive in the same cycle. A sample is registered
with its offset trim at n+1, and that register is the only copy that the compensator,
the transient engine, protection and telemetry read. Samples that arrive closer
together than the nominal spacing, and missing samples, are handled as Sense,
reference and phase table describes (error samples, stale detection).

The sample range is -256 to 255 mV. Protection treats a sample at -256 as an
over-voltage, because the output is then at least 256 mV above the DAC voltage.

Current-ADC port
================

The block samples each phase once per pulse, near the middle of its on-time.

- A request is transferred at a rising edge where ``iadc_req_valid`` and
  ``iadc_req_ready`` are both high. ``iadc_req_chan`` is the phase index.
- The ADC returns exactly one response per accepted request, in the order of
  acceptance, after any latency of at least one cycle. The response carries the
  channel of its request in ``iadc_rsp_chan``.
- Responses have no backpressure. The block accepts a response in any cycle
  outside reset.
- A response whose channel is not that of the oldest outstanding request is counted
  as a tag mismatch and discarded.

The order in which pending requests are issued, the number of requests that may be
outstanding, when a request is dropped, and the trim of the raw code are given in
Sense, reference and phase table.

The Vin and temperature port has the same request and response rules on its own
signals. Channel 0 is Vin and channel 1 is temperature, and the block polls them in
turn.

APB target
==========

The APB port is an APB4 target with a 12-bit byte address and 32-bit data, and a
write updates only the bytes whose strobe is set. A transfer ends with ``pready``
high, and ``prdata`` and ``pslverr`` are valid in that cycle. The wait state, the
byte strobes and the error responses are specified with the register map below
(APB timing and Error responses).

I2C target
==========

The I2C target shares the register map with APB. It runs at up to 1 MHz, and a
glitch filter removes pulses shorter than 50 ns on ``scl`` and ``sda_in``. The target
drives ``sda_oe`` only to acknowledge and to return read data.

- A write carries two register-address bytes, four data bytes and a PEC byte.
- A read carries the two register-address bytes, a repeated start, and returns four
  data bytes followed by the target's PEC byte.
- The PEC is CRC-8 with polynomial x^8+x^2+x+1 (initial value 0, no reflection,
  as in SMBus) over the whole transaction, including every address byte.
- A write takes effect only after a correct PEC. With a wrong PEC, the write is
  dropped, the PEC byte is not acknowledged and an I2C status bit is set.
- The 7-bit target address is programmable (``I2C_CFG``).
- The byte order of the data and the reporting of a write that the register file
  refuses are fixed when the target is built.

Fast-VID port
=============

The accelerator drives ``fvid_clk`` at up to 25 MHz and sends frames on the data
wire. The controller answers on the same wire and raises the alert wire. The block
oversamples both wires with ``clk``.

- A frame carries a rail address, a command, a payload and a parity bit.
- The controller answers ACK for an accepted frame, NACK for a parity error, and
  REJECT for an unknown command, a disabled rail or a rail that the build does not
  have.
- The commands set a target with fast or slow slew, set a power state, read status
  and telemetry, and clear the alert. A fast target uses the maximum slew rate.
- The alert is asserted when a ramp settles or a fault is logged, and is released by
  a status read.
- A frame with no clock edge for a programmable time is discarded, and the port
  waits for the next frame.

The bit layout of the frame is fixed when the port is built.

Power good and alert
====================

``pgood`` of a rail is high while its output is regulated within the programmed band
after soft start. ``alert_oe`` pulls the host alert wire low from the cycle in which
protection logs a fault until the fault flags are cleared. Both are driven by
protection.

Reset
=====

The block has one clock domain and one reset, so a reset of that domain is a reset
of the whole block. The reset acts at the rising edges of ``clk``, so ``rst_n`` must
be held low for at least one rising edge. From that edge on, while ``rst_n`` is low:

- every control register takes its reset value, including the shadow and active
  copies of the register file and both coefficient banks;
- every rail is off, and its compensator and transient state are cleared;
- every phase is TRI with fine code 0, the DAC codes are 0, ``pgood`` is low and
  every open-drain enable is released;
- no port accepts a transfer. ``pready`` is low, both ADC request valids are low,
  error samples and ADC responses are ignored, and no I2C byte or fast-VID frame is
  acknowledged.

The fault-log storage is not reset, but its pointers are, so the log reads as empty.

A transfer cut by reset is lost:

- an APB transfer in flight is abandoned, and because the register file is reset
  nothing of it remains;
- an ADC response that arrives after reset for a request accepted before it has no
  outstanding request, and it is counted as a tag mismatch and discarded;
- an I2C transfer in progress is abandoned, and the target waits for the next start
  condition;
- a fast-VID frame in progress is discarded.

From the first cycle after reset every port works normally. An APB setup phase in
that cycle starts a transfer that completes as any other, and an error sample in
that cycle is captured. After reset both rails are off, and the DAC code of each
rail follows the measured output until the rail is enabled (pre-bias tracking, in
Sense, reference and phase table).

Where requests meet
===================

The table gives the outcome wherever two requests can meet on one register or
resource. The register-level rules are given in full with the register map (Commit
and bank swap, Error responses).

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Requests
     - Outcome
   * - APB write and I2C write in the same cycle
     - The register file has one write port. The APB write is done in that cycle and
       the I2C write one cycle later, so the I2C value remains.
   * - Target from a register and from fast-VID for one rail
     - The last write wins. In the same cycle the fast-VID target wins. Either one
       redirects the ramp from its present value.
   * - Commit write and the rail's wrap
     - The shadows of the rail are copied to the active copies at the first wrap of
       the rail that is at least ``COMMIT_SETUP`` cycles after the commit write. An
       earlier wrap is ignored for that commit.
   * - Swap request and the rail's wrap
     - ``bank_sel`` of the rail flips at a wrap chosen by the same rule. A commit and
       a swap on the same wrap both take effect.
   * - Write to a shadow or bank while its commit or swap is pending
     - Refused with ``pslverr``. The pending bit of the rail reads 1 until the commit
       or swap takes effect. A second commit or swap while the first is pending is
       refused as well.
   * - Write to the active coefficient bank
     - Always refused with ``pslverr``.
   * - Value outside its legal range
     - Refused with ``pslverr``, and nothing changes. For a partial write the range
       is checked on the merged value.
   * - Phase assignment while a rail is on
     - Refused with ``pslverr``. The assignment can be changed only while both rails
       are disabled and off.
   * - Bank swap in the same cycle as transient entry
     - Both happen. The swap takes effect at the wrap while the compensator is
       frozen. At the handback the integrator saved at entry is restored, the PD
       history is seeded from the present error, and the compensator continues on the
       new bank.
   * - Phase drop requested during a transient event
     - Held until the event ends, then applied at a wrap if the current still calls
       for it.
   * - Period change while a phase add is pending
     - One phase table carries both and is applied at one wrap. Every edge register
       of the rail is reloaded for the new period in that cycle.
   * - VID reversal mid-ramp with the load line active
     - The ramp reverses from its present value with at most one slew step per update.
       The load-line term is not slew limited and continues unchanged.
   * - Lost error sample
     - The rail goes stale when no sample arrives within its stale window. The
       compensator and transient engine of the rail hold, and the edges keep their
       values. A stale flag during a transient event ends the event at once. A
       programmed count of consecutive stale windows is a sense fault.
   * - Protection and transient force-on
     - Protection wins at the gate stage over every other source.

Latency bounds
==============

The test monitors measure three paths. The table gives the bound of the
specification and the cycle in which the design completes each path.

.. list-table::
   :header-rows: 1
   :widths: 16 28 36 10 10

   * - Path
     - Start (cycle n)
     - End
     - Design
     - Bound
   * - Linear loop
     - ``err_valid`` of a rail at the port
     - ``edge_q`` of every phase of the rail holds the value computed from the sample
     - n+4
     - n+6
   * - Transient engine
     - ``err_valid`` with a sample past a threshold
     - ``pwm_cmd`` of every enabled phase of the rail is HIGH (or no longer HIGH on
       unload)
     - n+4
     - n+4
   * - Protection
     - ``stage_fault`` of a phase, or an over-voltage sample
     - ``pwm_cmd`` of every affected phase is in its safe state
     - n+3
     - n+3

Notes on the bounds:

- When both rails present a sample in the same cycle, rail 0 is served first and
  rail 1 one cycle later, so rail 1 completes the linear loop at n+5.
- The linear loop is measured only for a sample that updates the compensator. A
  sample of a rail that is not running, a sample during a transient event, a dropped
  sample, and a sample whose update leaves the edge unchanged cannot be timed.
- On a load insertion, a phase that is LOW at n+4 is TRI at n+4 and HIGH after the
  dead time, and a phase inside its min-off interval waits for it. These are the only
  extensions of the transient bound.
- The edge registers of a rail also change without a sample when a phase table is
  applied, because every edge register of the rail is reloaded for the new period
  in that cycle.
- The affected phases of each fault and the safe states are given in Architecture
  (Protection path).

The monitors probe two internal registers by hierarchical name. Both names are
stable.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Probe
     - Type
     - Content
   * - ``u_dpwm.edge_q[p]``
     - ``time_t``
     - Trailing edge of phase p, {coarse, fine}, counted from its leading edge.
   * - ``u_ref.vref_q[r]``
     - ``ref_t``
     - Reference of rail r before the load line, the DAC code with 16 fraction bits.

The slew invariant is checked on ``vref_q``. At ``dac_code`` a step can be larger,
by the rounding to whole LSBs and by the change of the load-line term.

Build parameters at the ports
=============================

With a build parameter at 0 its logic is not generated and its outputs hold their
reset values. Its registers read as 0 and ignore writes without an error.

- ``RAIL1_EN`` = 0: ``dac_code[1]`` and ``pgood[1]`` stay 0, rail 1 samples have no
  effect, a phase assignment to rail 1 is refused, and a fast-VID frame for rail 1
  gets REJECT.
- ``ATR_EN`` = 0: no transient event occurs, and the linear loop alone moves the
  edges.
- ``LIGHT_LOAD_EN`` = 0: the rails never enter diode emulation or pulse skipping. The
  skip of pulses below the minimum and the diode-emulation limit before soft start
  completes remain.
- ``I2C_EN`` = 0: ``sda_oe`` stays 0 and the target never acknowledges.

Ports in this landing
=====================

The clock, reset, DAC, error-sample, both ADC ports, the power-stage commands,
APB, ``stage_fault``, ``pgood`` and ``alert_oe`` work as described. The I2C target
and the fast-VID port are not built yet, and until they are the I2C and fast-VID
outputs stay released.

.. include:: registers.rst
