=========
Interface
=========

The controller has one clock, one synchronous reset and flat ports. Every output
comes straight from a register, so an output changes only at a rising edge of
``clk``. A synchronous input is sampled at the rising edge that ends the cycle in
which it is present. Five inputs are asynchronous (``stage_fault``, ``scl``,
``sda_in``, ``fvid_clk`` and ``fvid_data_in``) and enter through a two-flop
synchronizer. Each of them reaches its first synchronizer flop within a quarter
of the cycle (781 ps) at every corner, a bound that the constraints set and
synthesis and layout check. The four serial wires then pass a glitch filter. The open-drain outputs are enables, where 1 pulls the wire low.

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
off period of its rail. The exception is a rail whose falling ramp has paused in
regulate and has not yet ended and settled. There a skipped period in forced CCM
turns the low side on before the phase's first pulse (Modulator and output stage,
Off states).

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

The block samples each phase once per pulse, at the centre of its on-time.

- A request is transferred at a rising edge where ``iadc_req_valid`` and
  ``iadc_req_ready`` are both high. ``iadc_req_chan`` is the phase index.
- The ADC must take its sample at the rising edge that transfers the request.
  The block times its requests on this edge.
- The ADC returns exactly one response per accepted request, in the order of
  acceptance, after any latency of at least one cycle. The response carries the
  channel of its request in ``iadc_rsp_chan``.
- Responses have no backpressure. The block accepts a response in any cycle
  outside reset.
- A response whose channel is not that of the oldest outstanding request is counted
  as a tag mismatch and discarded.

The block raises ``iadc_req_valid`` for a phase 2 cycles after the modulator's
trigger of the pulse, so with ``iadc_req_ready`` high the sample is taken at the
rising edge that ends the third cycle, counted from the trigger cycle as the first.
The modulator fires the trigger that far ahead of the centre of the high interval
at the stage, rounded to the nearest rising edge, so the sample of a phase whose
request finds the port free is within half a cycle (16 fine steps) of the centre.
A request that waits, for ``iadc_req_ready`` or behind other requests, keeps its
place and is sampled later by the cycles it waited.

A pulse cut by the stage flag of its phase (``stage_fault``) is sampled at the
cut instead. When the pin is high in cycle n and the pulse has not yet fired its
trigger, the trigger fires at n+2, the high side is off at the pins at n+3 and,
with the port free, ``iadc_req_valid`` is high for the phase at n+4 and the
sample is taken at the rising edge that ends n+4. A pulse whose leading edge
comes while the flag is already high fires its trigger in the cycle of the
leading edge, with the same latency from there. A request that meets the flag
of its phase at any time before it is accepted is kept and its result is used,
whether the pulse has ended or not. Otherwise no request is made for a pulse
that protection holds off (a rail that is down) in or before the cycle of its
trigger, and the result of a request that is not accepted before its pulse ends
or is held off is discarded. A result of a cut pulse is trimmed and reaches protection,
telemetry, balance and the load line as any other (Protection, Cut pulses).

The order in which pending requests are issued, the number of requests that may be
outstanding, when a request is dropped, and the trim of the raw code are given in
Sense, reference and phase table, and the trigger in Modulator and output stage.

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

The I2C target shares the register map with APB. It runs at up to 1 MHz (Fast-mode
Plus timing), never stretches ``scl``, and drives ``sda_oe`` only to acknowledge and
to return read data. The 7-bit target address is ``I2C_CFG.ADDR``.

Transactions
------------

Every access moves one 32-bit register. The register address is sent as two bytes,
high byte first, and bits 15:12 of it must be 0. The data bytes are sent least
significant byte first (D0 is bits 7:0, D3 is bits 31:24), and every byte is sent
most significant bit first. In the tables, S is a start, Sr a repeated start, P a
stop, A an acknowledge (``sda`` low) and N a not-acknowledge (``sda`` high).

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Access
     - Sequence (target bytes and bits in brackets)
   * - Write
     - S, address + W, [A], address high, [A], address low, [A], D0, [A], D1, [A],
       D2, [A], D3, [A], PEC, [A or N], P
   * - Read
     - S, address + W, [A], address high, [A], address low, [A], Sr, address + R,
       [A or N], [D0], A, [D1], A, [D2], A, [D3], A, [PEC], N, P

The PEC is CRC-8 with polynomial x^8+x^2+x+1, initial value 0 and no reflection, as
in SMBus. It covers every byte of the transaction in the order sent, from the first
address byte to the last data byte, including the address + R byte of a read. Every
start restarts the PEC except a repeated start right after the two register-address
bytes, which keeps it, so the PEC of a read covers its address + W byte and register
address. For a write, the CRC over the whole write including the PEC byte is 0.

- The target acknowledges its own address, the two register-address bytes and the
  four data bytes of a write.
- The write is made when the PEC byte has been received. The PEC byte is
  acknowledged only if the PEC is correct and the register file accepts the write.
- With a wrong PEC, nothing is written, the PEC byte gets N, ``EVENT.PEC_ERR`` is
  set and ``I2C_STAT.PEC_ERRORS`` counts up. The register file does not see the
  access, so ``ERR_INFO`` does not change.
- A write that the register file refuses (the causes of Error responses) gets N on
  its PEC byte. It changes nothing and is recorded as an APB refusal is, in
  ``EVENT.ACCESS_ERR`` and ``ERR_INFO``. A register address with any of bits 15:12
  set is refused as unmapped, and ``ERR_INFO.ADDR`` shows its bits 11:0.
- A read is made when the address + R byte has been received. That byte is
  acknowledged only if the address matches, the repeated start came after exactly
  the two register-address bytes, and the register file accepts the read. A refused
  read gets N on the address + R byte, returns no data and is recorded in
  ``EVENT.ACCESS_ERR`` and ``ERR_INFO``.
- The target sends D0 to D3 and its PEC while the master acknowledges. After an N
  from the master, or after the PEC byte, it releases ``sda`` and waits for a stop
  or start.
- A byte after the PEC byte of a write gets N and is ignored.
- A stop or a start before the PEC byte of a write drops the write without any
  status. A start followed by address + R with no register address gets N.
- Any other target address is not acknowledged, and the target ignores the bus
  until the next start or stop.

Read side effects (the capture of ``LOG_HI`` by ``LOG_LO`` and of
``TLM_ENERGY_HI`` by ``TLM_ENERGY_LO``) happen once per read, when the address + R
byte is accepted. An I2C write uses all four byte strobes.

Sampling and timing
-------------------

``scl`` and ``sda_in`` each pass a two-flop synchronizer and a glitch filter. The
filter takes a new level only after the synchronizer output has held it for 16
consecutive cycles, so a pulse of up to 15 cycles (46.9 ns) is removed and one of
16 cycles (50 ns) or more passes. The filtered ``sda`` is delayed by 4 more cycles
than the filtered ``scl``, which gives the target its own hold time, so a data
change right after the falling edge of ``scl`` is never seen as a start or stop.

Let n be the cycle in which an edge of ``scl`` is at the pin (cycle convention
above). The target sees that edge in cycle n+18.

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - Event or requirement
     - Cycles
   * - ``sda`` setup before a rising edge of ``scl``, at the pins
     - at least 8 (25 ns)
   * - ``sda`` hold after a falling edge of ``scl``, at the pins
     - 0
   * - ``scl`` high time, ``sda`` high time for start and stop
     - at least 16 (50 ns)
   * - ``scl`` low time
     - at least 108 (337.5 ns)
   * - A data bit is sampled
     - n+18, n the cycle of the rising edge of ``scl``
   * - A start or stop is recognized
     - n+22, n the cycle of the ``sda`` edge
   * - ``sda_oe`` takes the next bit, an A, or is released
     - n+100, n the cycle of the falling edge of ``scl``
   * - ``sda_oe`` is released by the bus timeout
     - n+19+L, as given under Bus timeout
   * - ``sda_oe`` is released by reset
     - from the first rising edge of ``clk`` with ``rst_n`` low
   * - Register access for the PEC byte of a write, or the address + R byte
     - n+19, n the cycle of the rising edge of ``scl`` for the last bit of the
       byte, or n+20 if the APB access takes the port in n+19

The target counts 82 cycles from the falling edge it sees in n+18 before it changes
``sda_oe``. The 100 cycles (312.5 ns) from the pin meet the 300 ns data hold of I2C
and SMBus also with the one cycle of uncertainty of an asynchronous edge, and stay
below the 0.45 us data-valid time of Fast-mode Plus (144 cycles). The low time of
``scl`` must cover the 18 cycles of synchronizer and filter, the 82 cycles of hold
and the 8 cycles of setup, so that the master reads the new level and the target
never sees its own change while ``scl`` is high. These 108 cycles are below the 0.5
us low time of Fast-mode Plus. A write made in cycle m takes effect at the end of m,
as an APB write in its first access cycle does.

``sda_oe`` never changes while the filtered ``scl`` is high. A start or stop leaves
it as it is, because the target has released the wire before any legal start or
stop. With a low time below the minimum:

- If the target sees ``scl`` rise before the change is due (a low time under 82
  cycles), the change is dropped. ``sda_oe`` keeps its value through the high
  phase, so an A can be lost or a bit held low, and the next falling edge sets
  it again. The target carries on as if the change had been made.
- From 82 to 107 cycles the change is made with less setup than the table
  gives, and the target can take its own change for a start or stop.

The register file has one access port. An APB transfer owns it in its first access
cycle. An I2C access that is ready in that cycle waits for the next one, so when an
APB write and an I2C write to one register are both ready in the same cycle, the
I2C value remains.

Bus timeout
-----------

A master that stops with ``scl`` low in the middle of a transaction would leave
the target waiting for the next bit, and still pulling ``sda`` low if it was
sending a 0 or an acknowledge. We therefore use the SMBus clock-low timeout. The
target counts the consecutive cycles in which its filtered ``scl`` is low, and
the count restarts whenever the filtered ``scl`` is high. A high pulse that the
filter removes does not end a low period.

Let L = 256 ``I2C_CFG.TIMEOUT`` cycles, and let n be the cycle in which the
falling edge of ``scl`` that starts the low period is at the pin.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - The target sees ``scl`` low
     - n+18
   * - The timeout is taken and the target returns to idle
     - n+18+L
   * - ``sda_oe`` is 0
     - from n+19+L
   * - ``EVENT.I2C_TIMEOUT`` reads 1 and ``I2C_STAT.TIMEOUTS`` has counted it
     - from n+20+L

The rules around it:

- The reset value of ``TIMEOUT`` is 31250, which gives 25 ms, the SMBus minimum
  of the timeout. ``TIMEOUT`` at 0 turns the timeout off. Every value is legal.
- Idle is the state after a stop. The target is not addressed, holds no register
  address for a read, and drives ``sda_oe`` to 0. A write whose PEC byte had not
  been received is dropped without any status, as at a stop.
- A write whose PEC byte had been received stays made when the timeout falls in
  the acknowledge of that byte, although the master sees no acknowledge. A
  master that then repeats the write repeats its effect, so one-shot fields
  (``LOG_POP``, ``FAULT_CLEAR`` and the write-1-to-clear bits) act twice. Software
  should read the register back before it repeats such a write.
- After a timeout the target ignores the bus until the next start, so a master
  that carries on with the cut transfer gets no acknowledge. It must begin again
  with a start.
- A timeout is taken once per low period, whether or not the target was
  addressed, because a held ``scl`` stops every device on the bus. Each one sets
  ``EVENT.I2C_TIMEOUT`` and counts up ``I2C_STAT.TIMEOUTS``, which saturates at
  65535.
- ``EVENT.I2C_TIMEOUT`` is cleared by writing 1 to it. It does not pull
  ``alert_oe`` or ``fvid_alert_oe``.
- A ``TIMEOUT`` value written in cycle w is compared with the present low period
  from cycle w+1. If ``scl`` has then been seen low for L cycles or more and no
  timeout was taken in this low period, the timeout is taken in cycle w+1.
- The timeout must be longer than any ``scl`` low time of a working master,
  including clock stretching by other targets on the bus.

A register access is made while ``scl`` is high, so a timeout never meets one.

Reset and build
---------------

While ``rst_n`` is low the target is idle and ``sda_oe`` is 0. The synchronizers and
filters reset to the idle bus level (both wires high), so a start whose ``sda``
edge is at the pin in the first cycle after reset is recognized. The count of the
bus timeout resets to 0. A transaction cut
by reset is lost. If the bus is not idle when reset ends, the target may take a
later falling edge of ``sda`` while ``scl`` is high as a start, but it only
acknowledges a full address match, and it returns to idle at the next stop.

With ``I2C_EN`` at 0 the target is not built, ``sda_oe`` stays 0 and nothing on
the bus is acknowledged.

Fast-VID port
=============

The accelerator drives ``fvid_clk`` at up to 25 MHz and sends frames on the data
wire. The controller answers on the same wire after a turnaround and pulls the
alert wire low when it wants attention. Both wires are open drain with a pull-up,
and ``fvid_clk`` idles low. Every bit is sampled by the receiver at a rising edge
of ``fvid_clk``, and every bit is sent most significant bit first.

Frame
-----

A frame is 44 rising edges of ``fvid_clk``, numbered from the start bit.

.. list-table::
   :header-rows: 1
   :widths: 14 14 14 58

   * - Edges
     - Driver
     - Field
     - Content
   * - 0
     - host
     - start
     - 0. While the port is idle, a rising edge with the data wire high is
       ignored, so the clock may run between frames.
   * - 1 to 2
     - host
     - RAIL
     - Rail address, 0 or 1.
   * - 3 to 6
     - host
     - CMD
     - Command (table below).
   * - 7 to 22
     - host
     - PAYLOAD
     - 16 bits.
   * - 23
     - host
     - PARITY
     - Even parity: RAIL, CMD, PAYLOAD and PARITY hold an even number of ones.
   * - 24
     - none
     - turnaround
     - Both sides release the wire.
   * - 25 to 26
     - controller
     - CODE
     - 00 ACK, 01 NACK, 10 REJECT. A wire that reads 11 had no answer.
   * - 27 to 42
     - controller
     - DATA
     - Read data for an acknowledged read, otherwise 0.
   * - 43
     - controller
     - PARITY
     - Even parity over CODE, DATA and this bit.

The host releases the data wire after edge 23 and may drive it again after edge
43, so the start bit of the next frame can be sampled at edge 44.

Commands
--------

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - CMD
     - Name
     - Action
   * - 0x1
     - SET_TARGET
     - PAYLOAD bits 11:0 are the new target of the rail (0.5 mV per LSB), ramped at
       the slew rate of ``REF_TARGET.SLEW``.
   * - 0x2
     - SET_TARGET_FAST
     - As SET_TARGET, ramped at the maximum slew rate (50 mV/us).
   * - 0x3
     - SET_POWER
     - PAYLOAD bit 0 is written to ``CTRL.ENABLE`` of the rail (1 on, 0 off).
   * - 0x4
     - READ_STATUS
     - DATA bits 10:0 are bits 10:0 of the rail's ``STATUS``, bits 14:11 its
       ``PROT_STAT.CAUSE``, bit 15 the alert as it was before this frame. An
       acknowledged READ_STATUS releases the alert.
   * - 0x5
     - READ_TELEMETRY
     - PAYLOAD bits 1:0 select DATA: 0 ``TLM_VI.VOUT``, 1 ``TLM_VI.IOUT``, 2
       ``DAC.DAC``, 3 ``DAC.VREF`` of the rail.
   * - 0x6
     - CLEAR_ALERT
     - Releases the alert. RAIL must still name a built rail.

Unused PAYLOAD bits are ignored. The controller answers each frame with one code,
checked in this order:

#. NACK when the request parity is wrong. Nothing happens.
#. REJECT when CMD is not in the table, when RAIL is 2 or 3 or names a rail that
   the build does not have (rail 1 with ``RAIL1_EN`` at 0), or for SET_TARGET and
   SET_TARGET_FAST when ``CTRL.ENABLE`` of the rail is 0. Nothing happens.
#. ACK otherwise, and the command takes effect.

``FVID_STAT.FRAMES`` counts every answered frame. ``FVID_STAT.ERRORS`` counts every
NACK, REJECT and timeout.

Sampling and timing
-------------------

Both wires pass a two-flop synchronizer and a glitch filter. The filter takes a
new level only after the synchronizer output has held it for 3 consecutive
cycles, so it delays every edge of either wire by 3 cycles. At the pin, a pulse
of up to 6.25 ns (2 cycles) is always removed and a pulse of 9.4 ns (3 cycles) or
more always passes. A pulse between the two may pass or not, depending on where
its edges fall against ``clk``. Both wires are delayed alike by the filter, and
inside the block they reach their synchronizer flops with a skew below 781 ps
(a quarter of the cycle, the bound on each asynchronous input above). The setup
and hold times of 2 cycles at the pins cover that skew and the synchronizer.

The filter removes a pulse but does not join the levels on either side of it. A
new level of ``fvid_clk`` is therefore taken only where the pin holds it for
9.4 ns without a break, and a glitch inside a half period must leave at least
that much of the level on one side of it. A glitch of 6.25 ns in the middle of a
20 ns half period leaves 6.9 ns on each side, so that edge can be lost.

The host must keep ``fvid_clk`` at 25 MHz or below with a high time and a low
time of at least 16 ns each. A 25 MHz clock may therefore run at any duty from
40 to 60%, and its shorter half is 6.6 ns (2.1 cycles) longer than the narrowest
pulse that always passes the filter.

Let n be the cycle in which a rising edge of ``fvid_clk`` is at the pin.

.. list-table::
   :header-rows: 1
   :widths: 56 44

   * - Event or requirement
     - Cycles
   * - ``fvid_clk`` period
     - at least 40 ns
   * - ``fvid_clk`` high time and low time
     - at least 16 ns (5.1 cycles) each
   * - Data setup before and hold after a rising edge of ``fvid_clk``
     - at least 2 (6.25 ns) each
   * - The bit of edge n is taken
     - n+5
   * - ``fvid_data_oe`` changes to the bit of the next edge, or is released
     - n+6
   * - Target of an acknowledged SET_TARGET reaches the reference (edge 23 in n)
     - n+6
   * - ``TARGET`` reads the target of that SET_TARGET
     - from n+7
   * - Alert released by READ_STATUS or CLEAR_ALERT (edge 23 in n)
     - end of n+5, seen from n+6
   * - ``CTRL.ENABLE`` written by SET_POWER (edge 23 in n)
     - end of n+6, seen from n+7

The controller drives a response bit from 5 to 6 cycles after the edge before it
until 5 to 6 cycles after its own edge, which is the hold time the host gets.
The read data and the alert bit of READ_STATUS are taken in the cycle in which
edge 23 is taken (n+5).

A frame in progress is discarded when ``FVID_CFG.TIMEOUT`` cycles pass with no
edge of ``fvid_clk`` at the filter output. The controller releases the data
wire, counts an error and waits for a start bit. With k the cycle of the last
edge of ``fvid_clk`` at the filter output, the release and the count are at
k + TIMEOUT + 2. A timeout during the response
leaves any command of the frame in effect, because the command acted at edge 23.

Alert
-----

``fvid_alert_oe`` pulls the alert wire low from the cycle after a rail's ramp
reaches its target (``vgv_rail_if.settled``) or after ``stat.log_valid`` announces
a fault-log entry. For an entry of rail 0 whose shutdown starts in cycle d, that
is from d+4, and ``EVENT.LOG`` reads 1 from the same cycle (Protection, Fault log).
It is released by an acknowledged READ_STATUS or CLEAR_ALERT, at the end of the
cycle in which edge 23 of that frame is taken. A set in the same cycle as the
release wins.

Targets from two sources
------------------------

A target from fast-VID and one from the ``TARGET`` register meet at the reference
unit. The later one wins, and in the same cycle the fast-VID target wins. A
``TARGET`` write whose APB first access cycle is n+5 arrives in the same cycle as a
SET_TARGET frame whose edge 23 is at the pin in n. ``TARGET`` reads the last target
accepted from either source, a SET_TARGET from n+7 and a register write from the
second cycle after its first access cycle.

A SET_POWER whose edge 23 is at the pin in n writes ``CTRL.ENABLE`` in the same
cycle as a ``CTRL`` write whose APB first access cycle is n+6, and the SET_POWER
value remains. A ``CTRL`` write in n+5 or earlier is replaced by the SET_POWER, and
one in n+7 or later replaces it.

Reset
-----

While ``rst_n`` is low, ``fvid_data_oe`` and ``fvid_alert_oe`` are 0 and the port
is idle. A frame cut by reset is discarded without an answer. The synchronizers
and filters reset to the idle levels (clock low, data high), so a frame whose edge 0 is at the
pin in the first cycle after reset, or later, is received normally. A host whose
frame was cut by reset must start a new frame instead of finishing the old one,
because any later rising edge with the data wire low is taken as a start bit.

Power good and alert
====================

``pgood`` of a rail rises a programmed delay after the first sample within the
power-good band once soft start has ended. It stays high through excursions of up
to a programmed number of consecutive samples outside the band, and falls at n+2
of the sample after them. A shutdown, a stale error sample and the end of
regulation take it low in the next cycle, whatever the filter. The exact timing is
given in Protection (Power good and alert).

``alert_oe`` pulls the host alert wire low from the cycle in which protection logs
a fault until the fault flags are cleared. Both outputs are driven by protection.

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
that cycle is captured. After reset both rails are off. A rail that is enabled
before the first Vin result at or above ``uvlo_on`` is held in fault until that
result and then starts through soft start (Protection, Fault decisions). The DAC
code of each rail follows the measured output until the rail starts (pre-bias
tracking, in Sense, reference and phase table).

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
       frozen. The integrator saved at entry is kept, the PD filter runs on the
       frozen samples with the new bank from the wrap on, and the compensator
       continues on the new bank.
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
   * - Start preload and a phase-manager preload of one rail in the same cycle
     - The start preload (the duty Vout / Vin) is taken. A phase-manager
       preload in a later cycle, before a frame has consumed the start
       preload, replaces it.
   * - Start preload pending during a transient event of the rail
     - The first frozen frame takes the duty into the integrator and the PD
       filter keeps running, so the handback resumes from that duty with the
       PD history of the event. A phase-manager KEEP preload requested in the
       event, or after it up to and including the cycle of the first frame
       after it, is dropped, so that frame is always the handback.
   * - Phase-manager DUTY preload pending, or requested, in the first cycle of
       a transient event of the rail
     - The DUTY is cleared, or the request is ignored, and a start preload
       pending or requested in that cycle stands.
   * - Transient event of a rail in regulate with the light table applied
     - The reference unit requests the start preload of the forced-CCM duty
       (the DAC code over Vin) 19 cycles after ``active`` rises, once per
       application of the light table, and the frozen frames of the event
       take it. The phase manager leaves light load, and the handback after
       the load step resumes from the forced-CCM duty whether the full-count
       table applies during the event or after it.
   * - Light-load exit of a rail in regulate
     - The phase manager requests KEEP in the cycle after the ack. After an
       event that made the request above, the compensator ignores that KEEP
       and no preload follows, so the loop continues from the handback. When
       ``active`` was high in a cycle with the light table applied without
       that request, or when this is the first exit after a soft start that
       ended in light load, the start preload of the forced-CCM duty follows
       19 cycles later and replaces the KEEP if it is still pending. Any
       other exit, on current or by the host, keeps the KEEP.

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
APB, ``stage_fault``, ``pgood``, ``alert_oe``, the I2C target and the fast-VID port
work as described.

.. include:: registers.rst
