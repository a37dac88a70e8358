Telemetry
=========

Design
------

vgv_tlm measures each rail from the same data the loop uses. Every trimmed
error sample gives an output-voltage reading, every update of the rail current
sum gives a current reading, and a power reading is formed every eight cycles
from the latest of both. The unit averages each reading over a window of 2^n
readings, keeps the peak and valley of each, and integrates the output power
into an energy count. The registers show the results as they are updated.

Telemetry reads only the sample, measurement and rail interfaces, so it adds no
load and no latency to the control loop.

Readings
--------

We form the readings of rail r as follows:

* Vout = DAC - 2 e, limited to 0 to 4095, in 0.5 mV. DAC is the code at the
  DAC port (``rail.dac[r]``) and e the trimmed error sample
  (``sample.err[r]``), both in the cycle t in which ``sample.valid[r]`` is
  high.
* Iout = ``meas.rail_cur[r]`` in each cycle in which ``meas.rail_valid[r]`` is
  high, signed, in 0.125 A.
* Pout = V I, where V and I are the latest Vout and Iout of the rail. The
  product is signed, 28 bits wide, in 62.5 uW (0.5 mV times 0.125 A). One
  pipelined multiplier serves both rails. It takes rail 0 in the cycles where a
  free-running count of eight is 0 and rail 1 where it is 4, so each rail gets
  one product every 8 cycles (25 ns).

Until the first Vout or Iout reading after reset the missing value counts as 0.
Note that the error sample saturates at -256 mV, so Vout reads at most 512 LSB
(256 mV) above the DAC code. While a rail is off its DAC code follows pre-bias
tracking, so Vout reads the tracked output.

Averages
--------

Each average is a block average over a window of 2^n readings, with n from
TLM_CFG (VOUT_SHIFT, IOUT_SHIFT and POUT_SHIFT, 0 to 15). The unit adds the
readings of a window and, after the last one, shows the sum shifted right by
n, rounded toward minus infinity. The next window starts with the following
reading, so no reading is skipped or counted twice.

The sums are wide enough for 2^15 readings at full scale, so no window wraps
and every n from 0 to 15 gives the exact result. POUT is the sum of the 28-bit
products shifted right by n + 4.

A change of a shift field takes effect when the running window ends. The
window that follows a window ending with a reading in cycle t has the shift in
force in cycle t + 1 (for Pout, in the second cycle after the slot of the last
product), so a TLM_CFG write whose first access cycle is t sets the length of
the next window. The first window after reset holds one reading, and the
configured window applies from the second.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Unit
     - Visible
   * - VOUT
     - 16 unsigned
     - 0.5 mV
     - 3 cycles after the cycle t of the last sample of the window
   * - IOUT
     - 16 signed
     - 0.125 A
     - 3 cycles after the last ``rail_valid`` of the window
   * - POUT
     - 24 signed
     - 1 mW (the 28-bit product shifted right by 4)
     - 4 cycles after the multiplier slot of the last product of the window

The Pout window counts products, so its length is 2^n times 25 ns. The Vout
window is 2^n samples (nominally 2^n times 25 ns), and the Iout window is 2^n
current updates, whose rate depends on the number of active phases.

Peak and valley
---------------

The unit keeps the largest and the smallest reading of Vout, Iout and Pout
since reset or the last clear. After reset or a clear both registers of a
quantity read 0 until the next reading, which loads both. Peaks and valleys
are signed like their readings. Pout peak and valley keep the product shifted
right by 4, the same as POUT.

A write of 1 to TLM_CLEAR in the global CMD register clears the peaks, valleys
and energy counts of both rails. A reading in the first access cycle of that
write, or later, counts after the clear, and an earlier one is cleared. The
averages are not affected.

Energy
------

Each product P of a rail adds max(P, 0) to a 64-bit count, so one count is
62.5 uW for 25 ns, or 1.5625 pJ. ENERGY shows bits 63:16 of the count, so its
LSB is 102.4 nJ and no fraction is lost between updates.

The count does not wrap. When an addition would carry out of bit 63 the count
is set to all ones and holds there until a clear. At the largest power that the
readings can express (4095 times 32767 LSB, about 8.4 kW) this takes 57
minutes. At 1 kW it takes 8 hours.

The count is added in two 32-bit halves on consecutive cycles, so ENERGY is
visible 4 cycles after the multiplier slot. A read of TLM_ENERGY_LO captures
bits 47:32 of ENERGY for the following read of TLM_ENERGY_HI.

Registers
---------

The rail block holds these read-only words. All reset to 0.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - TLM_VI
     - 15:0, 31:16
     - VOUT, IOUT
   * - TLM_POUT
     - 23:0
     - POUT
   * - TLM_VPEAK
     - 15:0, 31:16
     - VOUT_PEAK, VOUT_VALLEY
   * - TLM_IPEAK
     - 15:0, 31:16
     - IOUT_PEAK, IOUT_VALLEY
   * - TLM_PPEAK
     - 23:0
     - POUT_PEAK
   * - TLM_PVALLEY
     - 23:0
     - POUT_VALLEY
   * - TLM_ENERGY_LO
     - 31:0
     - ENERGY bits 31:0
   * - TLM_ENERGY_HI
     - 15:0
     - ENERGY bits 47:32, as captured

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
   * - meas
     - vgv_meas_if.sink
     - rail_valid and rail_cur per rail
   * - rail
     - vgv_rail_if.sink
     - dac per rail
   * - cfg
     - vgv_cfg_if.unit
     - tlm (window shifts) and tlm_clear
   * - stat
     - vgv_stat_if.tlm_out
     - telemetry record per rail

With RAIL1_EN at 0 no logic is built for rail 1 and its record reads 0.

Verification
------------

The bound checker asserts that every peak is at least its valley, that an
average lies between the valley and the peak whenever no clear fell inside its
window, that the average shown is the window sum shifted right by n (n + 4 for
POUT), and that the energy count never decreases except at a clear.

The unit bench ``tlm_avg_unit`` runs the three averagers with the parameters of
vgv_tlm against a reference model that keeps 64-bit sums. It covers windows at
every shift from 0 to 11 with shift changes in mid-window and clears, then
windows at 12 to 15 with the largest and smallest input codes of each reading,
back to back and with gaps of up to 7 cycles. ``top_host_tlm_cfg`` changes
TLM_CFG at 40 A on both rails and polls the averages at shifts 2, 10 and 15.

The top-level tests compare the registers with the plant model, which is
independent of the design:

* averages of Vout, Iout and Pout against the plant's output voltage and
  summed inductor current, averaged over the 20 us before the read, for two
  window settings and three load levels;
* the Vout valley and the Iout peak after a load step against the output at
  the error samples and the phase currents since the clear;
* ENERGY over 400 us at 100 A against the integral of the plant's output
  voltage times its summed inductor current.

The bounds follow from the sampling and trim rules and from the plant. The test
plan derives them (Telemetry tolerances), with no allowance for a sense bias.

Results
-------

All three tests pass in the default build and in the build without rail 1,
the transient engine, light load and I2C. The largest errors seen, with the
bounds of the same reading, were:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Largest error
     - Bound
   * - Vout average
     - 0.47 mV low
     - 1.30 mV
   * - Iout average
     - 3.32 A low at 56 A on eight phases (rail 1)
     - 3.82 A low
   * - Energy over 400 us at 100 A
     - 2.99% low (reduced build)
     - 8.3%

The Iout readings sit below the plant in almost every case, by 0.5 to 3.3 A on
eight phases. The bench trims the current results at the port itself and finds
each phase from 0.55 A low to 0.29 A high against its plant average, with the
same phases low at every load, so most of the bias is the offset residue of the
trim and the floor of the trim and of the average. The saturation of the energy
count is asserted by the checker but never reached in simulation, since it
needs 57 minutes at full scale.
