Register map
============

The register file in vgv_host holds every setting of the controller as 32-bit
registers on a 12-bit byte address. Software reaches it over APB4 and over the
I2C target, with the same access rules and refusals on both. We keep one global block, one block per rail at
a fixed stride and one small block per phase:

======================  ================  ==============================
Block                   Byte address      Contents
======================  ================  ==============================
Global                  0x000 to 0x0FC    identification, events, global settings
Rail r (r = 0, 1)       0x400 + 0x100 r   rail commands, shadowed settings, banks, status
Phase p (p = 0 to 15)   0x800 + 0x10 p    assignment and current trims
======================  ================  ==============================

Every other address is unmapped. Address bits 1:0 are ignored. Reserved bits of
a mapped register read as 0 and writes to them are ignored.

Access types
------------

======  ===========================================================
Type    Behaviour
======  ===========================================================
RW      read and write, acts at once
SH      read and write of the shadow copy, reaches the units at a commit
BK      coefficient bank word, see the bank rules below
RO      read only, a write is refused
W1C     sticky flag, writing 1 clears it, writing 0 has no effect
W1      command, writing 1 starts it, reads as 0
======  ===========================================================

A write updates only the bytes whose PSTRB bit is set. Every check is made on
the merged value (the old register contents with the strobed bytes replaced),
so a partial write that leaves a field out of range is refused as a whole. The
checks apply to every write, including one with no strobe bit set.

APB timing
----------

The address is decoded in the setup phase and registered. The register is read,
checked and written in the first access cycle, and PRDATA and PSLVERR are
registered there. PREADY is therefore high in the second access cycle, so every
transfer takes exactly one wait state. A write takes effect at the end of the
first access cycle, and a read returns the state sampled in that cycle. PREADY
is low while rst_n is low, because the registered PREADY is gated by rst_n. A
transfer that is in flight when reset is asserted is abandoned. A write whose
first access cycle ended before reset is undone by the reset itself. A setup
phase may start in the first cycle after reset ends. PPROT is ignored.

Below, the completion cycle of a transfer is the cycle in which PREADY is high.

Commit and bank swap
--------------------

Registers of type SH hold a shadow copy per rail. The active copy drives the
units. Writing COMMIT in the rail's CMD register copies every shadow of that
rail to the active copy at the rail's first wrap strobe (vgv_stat_if.wrap) in a
cycle w with w >= c + COMMIT_SETUP, where c is the completion cycle of the
commit write and COMMIT_SETUP is 8. The active copy changes at the end of cycle
w and the units see it from cycle w + 1. A wrap strobe earlier than c + 8 is
ignored for that commit.

Each rail has two coefficient banks. STATUS.BANK_SEL names the active bank.
Writing SWAP in CMD flips BANK_SEL at a wrap chosen by the same rule as a
commit. A commit and a swap that fall on the same wrap both take effect.

The rules while a commit or swap is pending:

- From the completion cycle of the commit write until the end of cycle w,
  STATUS.COMMIT_PENDING reads 1, and every write to an SH register of that rail
  is refused.
- From the completion cycle of the swap write until the end of cycle w,
  STATUS.SWAP_PENDING reads 1, and every write to the inactive bank (the one
  about to become active) is refused.
- A write to the active bank is always refused.
- A CMD write with COMMIT set while a commit is pending, or with SWAP set while
  a swap is pending, is refused.

We rely on the rail period counter running while the rail is off, so a commit
or swap always completes within one period plus 8 cycles.

Error responses
---------------

A refused access ends with PSLVERR high and changes nothing, including the
other fields and the other strobed bytes of the same register and any command
bit of the same write. A refused read returns 0. Every refused access sets
EVENT.ACCESS_ERR and is recorded in ERR_INFO. When one write breaks several
rules, ERR_INFO shows the first cause in this table:

=====  =============  =========================================================
Cause  Name           Refused access
=====  =============  =========================================================
1      UNMAPPED       read or write of an unmapped address
2      READ_ONLY      write to an RO register
3      PENDING        write to a shadow or bank while its commit or swap is
                      pending, or a repeated COMMIT or SWAP
4      ACTIVE_BANK    write to the active coefficient bank
5      RAIL_ON        write to PHASE_CTRL while either rail is on
6      RANGE          a field outside its legal range after the merge
=====  =============  =========================================================

A rail counts as on unless its CTRL.ENABLE is 0 and its state
(vgv_rail_if.state) is RAIL_OFF.

Build options
-------------

With RAIL1_EN at 0 the whole rail 1 block, with ATR_EN at 0 the ATR registers,
with LIGHT_LOAD_EN at 0 the PHM_LIGHT and PHM_LIGHT_LEVEL registers, and with
I2C_EN at 0 the I2C registers read as 0 and ignore writes without an error.
Their outputs to the units are 0. With RAIL1_EN at 0 a PHASE_CTRL write with
RAIL set is refused (RANGE). The addresses stay mapped in every build.

Where requests meet
-------------------

- Register target and fast-VID target for one rail: the last request wins. In
  the same cycle the fast-VID request wins. TARGET reads the last target
  accepted from either source, a SET_TARGET from the cycle after it reaches
  the reference and a register write from the second cycle after its
  first access cycle (Interface, Fast-VID port).
- APB and I2C in the same cycle: the register file has one access port. The
  APB access goes first and the I2C access one cycle later, so the I2C value
  remains.
- A fast-VID SET_POWER and a CTRL write for one rail in the same cycle: the
  fast-VID value remains. For a SET_POWER whose edge 23 is at the pin in cycle
  n, that is a CTRL write whose first access cycle is n+6 (Interface, Fast-VID
  port, Targets from two sources). CTRL.ENABLE reads the last value from either
  source.
- A W1C flag that is set by its event in the cycle in which it is cleared
  stays set.
- Commit or swap against a wrap, and writes while pending, are given above.

Global block
------------

=======  ============  ====  ==========================================
Offset   Register      Type  Purpose
=======  ============  ====  ==========================================
0x000    ID            RO    block identification
0x004    BUILD         RO    build options
0x008    CMD           W1    global commands
0x00C    EVENT         W1C   sticky events
0x010    STAGE_SEEN    W1C   sticky stage-fault flags
0x014    STAGE_FAULT   RO    synchronized stage-fault pins
0x018    ERR_INFO      RO    last refused access
0x020    LOG_COUNT     RO    fault-log entries held and dropped
0x024    LOG_LO        RO    oldest fault-log entry, bits 31:0
0x028    LOG_HI        RO    oldest fault-log entry, bits 63:32
0x02C    AFE_STAT      RO    current-ADC health counters
0x034    AFE_LATE      RO    late current results
0x040    AFE_VT        RW    Vin and temperature polling
0x044    AFE_VIN       RW    Vin trim
0x048    AFE_TEMP      RW    temperature trim
0x04C    BAL_CTRL      RW    current balance
0x050    BAL_TEMP      RW    thermal weighting
0x054    PROT_OTP      RW    over-temperature
0x058    PROT_UVLO     RW    input under-voltage
0x05C    TLM_CFG       RW    telemetry windows
0x060    I2C_CFG       RW    I2C target (I2C_EN)
0x064    I2C_STAT      RO    I2C status (I2C_EN)
0x068    FVID_CFG      RW    fast-VID port
0x06C    FVID_STAT     RO    fast-VID status
=======  ============  ====  ==========================================

Fields of the global block (reset values in decimal unless marked 0x):

============  =====  ==============  ======  ==========  =========================
Register      Bits   Field           Access  Reset       Legal range, notes
============  =====  ==============  ======  ==========  =========================
ID            31:0   ID              RO      0x56470001
BUILD         0      RAIL1_EN        RO      build
BUILD         1      ATR_EN          RO      build
BUILD         2      LIGHT_LOAD_EN   RO      build
BUILD         3      I2C_EN          RO      build
BUILD         12:8   PHASES          RO      16
CMD           0      TLM_CLEAR       W1      0           one-cycle tlm_clear
CMD           1      LOG_POP         W1      0           remove the oldest log entry
EVENT         1:0    COMMIT_DONE     W1C     0           per rail, commit applied
EVENT         3:2    SWAP_DONE       W1C     0           per rail, swap applied
EVENT         5:4    SETTLED         W1C     0           per rail, ramp reached target
EVENT         7:6    PGOOD_LOST      W1C     0           per rail, power-good fell
EVENT         8      LOG             W1C     0           fault-log entry written
EVENT         9      ACCESS_ERR      W1C     0           an access was refused
EVENT         10     PEC_ERR         W1C     0           I2C packet check failed (I2C_EN)
EVENT         11     I2C_TIMEOUT     W1C     0           I2C bus timeout taken (I2C_EN)
STAGE_SEEN    15:0   SEEN            W1C     0           per phase, pin seen high
STAGE_FAULT   15:0   PINS            RO      0
ERR_INFO      11:0   ADDR            RO      0           byte address of the access
ERR_INFO      18:16  CAUSE           RO      0           cause code
ERR_INFO      31:24  COUNT           RO      0           refused accesses, saturating
LOG_COUNT     4:0    COUNT           RO      0           entries held, 0 to 16
LOG_COUNT     31:16  DROPPED         RO      0           entries lost to a full log, saturating
LOG_LO        31:0   ENTRY           RO      0           reading it captures LOG_HI
LOG_HI        31:0   ENTRY           RO      0           value captured by LOG_LO
AFE_STAT      15:0   TAG_MISMATCH    RO      0
AFE_STAT      31:16  REQ_DROP        RO      0
AFE_LATE      15:0   LATE_COUNT      RO      0           saturating
AFE_VT        15:0   VT_INTERVAL     RW      3200        cycles
AFE_VIN       11:0   VIN_GAIN        RW      1024        2^-10
AFE_VIN       25:16  VIN_OFFSET      RW      0           signed
AFE_TEMP      9:0    TEMP_OFFSET     RW      0           signed
BAL_CTRL      0      ENABLE          RW      0
BAL_CTRL      7:4    GAIN_SHIFT      RW      4
BAL_CTRL      27:16  TRIM_LIMIT      RW      64          0 to 2047
BAL_TEMP      11:0   TEMP_KNEE       RW      800         temperature code
BAL_TEMP      23:16  DERATE_SLOPE    RW      0
PROT_OTP      11:0   OTP_LEVEL       RW      1000
PROT_OTP      27:16  OTP_CLEAR       RW      840         below OTP_LEVEL, signed
PROT_UVLO     11:0   UVLO_ON         RW      1000
PROT_UVLO     27:16  UVLO_OFF        RW      900         below UVLO_ON
TLM_CFG       3:0    VOUT_SHIFT      RW      6
TLM_CFG       7:4    IOUT_SHIFT      RW      6
TLM_CFG       11:8   POUT_SHIFT      RW      6
I2C_CFG       6:0    ADDR            RW      0x60        7-bit target address
I2C_CFG       31:16  TIMEOUT         RW      31250       256 cycles, 0 is off
I2C_STAT      15:0   PEC_ERRORS      RO      0           saturating
I2C_STAT      31:16  TIMEOUTS        RO      0           bus timeouts, saturating
FVID_CFG      15:0   TIMEOUT         RW      320         16 to 65535 cycles
FVID_STAT     15:0   FRAMES          RO      0           answered frames, saturating
FVID_STAT     31:16  ERRORS          RO      0           NACK, REJECT, timeout, saturating
============  =====  ==============  ======  ==========  =========================

The ID register holds 0x5647 ("VG") in its upper half and the map revision in
its lower half.

The fault log is read one entry at a time. LOG_LO shows the oldest entry and
LOG_POP removes it. The entry format, the depth and the overflow rule are
given in Protection (Fault log).

Rail block
----------

Offsets are from 0x400 + 0x100 r.

=======  ===============  ====  =======================================
Offset   Register         Type  Purpose
=======  ===============  ====  =======================================
0x00     CTRL             RW    rail enable
0x04     CMD              W1    commit, swap, fault clear
0x08     TARGET           RW    voltage target
0x0C     STATUS           RO    sequence state, bank, pending bits
0x10     DAC              RO    DAC code and reference
0x20     PWM_PERIOD       SH    period and maximum duty
0x24     PWM_MIN          SH    minimum on and off times
0x28     PWM_DEAD         SH    dead times
0x2C     REF_TARGET       SH    boot target and slew rates
0x30     REF_LL           SH    load line
0x34     REF_SEQ          SH    power-up ordering and ramp shaping
0x38     AFE              SH    error trim and stale detection
0x3C     COMP_INT         SH    integrator bounds
0x40     PHM_CTRL         SH    phase count
0x44     PHM_LEVEL        SH    add and drop levels
0x48     PHM_LIGHT        SH    light load (LIGHT_LOAD_EN)
0x4C     PHM_LIGHT_LEVEL  SH    light-load levels (LIGHT_LOAD_EN)
0x50     ATR_CTRL         SH    transient engine (ATR_EN)
0x54     ATR_LEVEL        SH    transient thresholds (ATR_EN)
0x58     ATR_TIME         SH    transient timing (ATR_EN)
0x5C     PROT_VOLT        SH    over- and under-voltage
0x60     PROT_OCP         SH    phase over-current
0x64     PROT_TOCP        SH    rail over-current, power-good band
0x68     PROT_RESP        SH    fault response
0x6C     PROT_PGOOD       SH    power-good delay and filter
0x80     BANK0_KI         BK    bank 0 coefficients
0x84     BANK0_B0         BK
0x88     BANK0_B1         BK
0x8C     BANK0_A1         BK
0x90     BANK0_A2         BK
0xA0     BANK1_KI         BK    bank 1 coefficients
0xA4     BANK1_B0         BK
0xA8     BANK1_B1         BK
0xAC     BANK1_A1         BK
0xB0     BANK1_A2         BK
0xC0     COMP_STAT        RO    compensator
0xC4     PHM_STAT         RO    phase manager
0xC8     ATR_STAT         RO    transient events (ATR_EN)
0xCC     PROT_STAT        RO    protection
0xD0     AFE_STAT         RO    sense health counters
0xD4     TLM_VI           RO    averaged Vout and Iout
0xD8     TLM_POUT         RO    averaged Pout
0xDC     TLM_VPEAK        RO    Vout peak and valley
0xE0     TLM_IPEAK        RO    Iout peak
0xE4     TLM_ENERGY_LO    RO    energy, bits 31:0
0xE8     TLM_ENERGY_HI    RO    energy, bits 47:32
0xEC     TLM_PPEAK        RO    Pout peak
0xF0     TLM_PVALLEY      RO    Pout valley
=======  ===============  ====  =======================================

Fields of the rail block. Both rails have the same reset values.

===============  =====  ==============  ======  =====  ===============================
Register         Bits   Field           Access  Reset  Legal range, notes
===============  =====  ==============  ======  =====  ===============================
CTRL             0      ENABLE          RW      0      rail_enable level
CMD              0      COMMIT          W1      0
CMD              1      SWAP            W1      0
CMD              2      FAULT_CLEAR     W1      0      one-cycle fault_clear
TARGET           11:0   TARGET          RW      0      0.5 mV, one-cycle target_valid
STATUS           2:0    STATE           RO      0      rail_state_e
STATUS           3      RUN             RO      0
STATUS           4      SS_DONE         RO      0
STATUS           5      RAMP_BUSY       RO      0
STATUS           6      PGOOD           RO      0
STATUS           8      BANK_SEL        RO      0      active bank
STATUS           9      COMMIT_PENDING  RO      0
STATUS           10     SWAP_PENDING    RO      0
DAC              11:0   DAC             RO      0      code at the DAC port
DAC              27:16  VREF            RO      0      reference before the load line
PWM_PERIOD       10:0   PERIOD          SH      640    160 to 1067 cycles
PWM_PERIOD       23:16  MAX_DUTY        SH      192    1/256 of the period
PWM_MIN          7:0    MIN_ON          SH      4      cycles
PWM_MIN          15:8   MIN_OFF         SH      4      cycles
PWM_DEAD         7:0    DEAD_RISE       SH      32     32 to 255 fine steps
PWM_DEAD         15:8   DEAD_FALL       SH      32     32 to 255 fine steps
REF_TARGET       11:0   BOOT_TARGET     SH      1600   0.5 mV
REF_TARGET       21:16  SLEW            SH      10     1 to 50 mV/us
REF_TARGET       29:24  SS_SLEW         SH      5      1 to 50 mV/us
REF_LL           9:0    R_LL            SH      0
REF_LL           19:16  LL_FILTER       SH      3
REF_SEQ          15:0   SEQ_DELAY       SH      0      256 cycles
REF_SEQ          16     SEQ_AFTER       SH      0
REF_SEQ          23:20  SS_TAPER        SH      8      soft-start taper shift, 0 plain, above 8 acts as 8
REF_SEQ          27:24  VID_TAPER       SH      0      regulate taper shift, 0 plain, above 8 acts as 8
AFE              7:0    ERR_OFFSET      SH      0      signed mV
AFE              15:8   STALE_WINDOW    SH      12     8 to 255 cycles
AFE              23:16  SENSE_COUNT     SH      8
COMP_INT         15:0   INT_LO          SH      0      signed, 2^-14, at most INT_HI
COMP_INT         31:16  INT_HI          SH      12288  signed, 2^-14 (0x3000)
PHM_CTRL         0      AUTO_EN         SH      0
PHM_CTRL         12:8   N_MAX           SH      8      1 to 16
PHM_CTRL         20:16  N_MIN           SH      1      1 to N_MAX
PHM_CTRL         31:24  DWELL           SH      16     periods
PHM_LEVEL        11:0   ADD_LEVEL       SH      240    0.125 A
PHM_LEVEL        27:16  DROP_LEVEL      SH      160    0.125 A, below ADD_LEVEL
PHM_LIGHT        0      LIGHT_EN        SH      0
PHM_LIGHT        15:8   DE_RATIO        SH      8      2^-3, 8 (Vin - Vout) / Vout
PHM_LIGHT_LEVEL  11:0   LIGHT_ENTRY     SH      80     0.125 A
PHM_LIGHT_LEVEL  27:16  LIGHT_EXIT      SH      160    0.125 A, above LIGHT_ENTRY
ATR_CTRL         0      ENABLE          SH      0
ATR_CTRL         1      BLANK_LOW       SH      0
ATR_CTRL         15:8   EXIT_BAND       SH      10     mV
ATR_LEVEL        7:0    INS_LEVEL       SH      40     mV
ATR_LEVEL        15:8   INS_SLOPE       SH      20     mV per sample
ATR_LEVEL        23:16  UNL_LEVEL       SH      40     mV
ATR_LEVEL        31:24  UNL_SLOPE       SH      20     mV per sample
ATR_TIME         11:0   MAX_TIME        SH      640    cycles
ATR_TIME         27:16  LOCKOUT         SH      320    cycles
PROT_VOLT        11:0   OVP_LEVEL       SH      2000   0.5 mV
PROT_VOLT        27:16  UVP_LEVEL       SH      1200   0.5 mV, below OVP_LEVEL
PROT_OCP         11:0   OCP_LEVEL       SH      480    0.125 A
PROT_OCP         23:16  CBC_COUNT       SH      4      periods
PROT_TOCP        15:0   TOCP_LEVEL      SH      6400   0.125 A
PROT_TOCP        23:16  PGOOD_BAND      SH      50     mV
PROT_RESP        0      LATCH_OFF       SH      0
PROT_RESP        1      OVP_LOW         SH      0
PROT_RESP        7:4    RETRIES         SH      3      0 is endless
PROT_RESP        31:16  HICCUP_TIME     SH      1250   256 cycles
PROT_PGOOD       11:0   DELAY           SH      4      assertion delay, 256 cycles
PROT_PGOOD       27:16  FILTER          SH      400    consecutive out-of-band samples
BANKn_KI         17:0   KI              BK      0      signed, duty 2^-24 per mV
BANKn_B0         17:0   B0              BK      0      signed, duty 2^-24 per mV
BANKn_B1         17:0   B1              BK      0      signed, duty 2^-24 per mV
BANKn_A1         17:0   A1              BK      0      signed, 2^-16
BANKn_A2         17:0   A2              BK      0      signed, 2^-16
COMP_STAT        15:0   DUTY            RO      0
COMP_STAT        16     CLAMP_HI        RO      0
COMP_STAT        17     CLAMP_LO        RO      0
COMP_STAT        18     INT_BOUND       RO      0
PHM_STAT         4:0    COUNT           RO      0
PHM_STAT         8      LIGHT           RO      0
PHM_STAT         23:16  ADD_EVENTS      RO      0
PHM_STAT         31:24  DROP_EVENTS     RO      0
ATR_STAT         7:0    INS_EVENTS      RO      0
ATR_STAT         15:8   UNL_EVENTS      RO      0
PROT_STAT        3:0    CAUSE           RO      0      fault code (Protection, Registers)
PROT_STAT        4      LATCHED         RO      0
PROT_STAT        11:8   RETRY_COUNT     RO      0
PROT_STAT        24:16  FLAGS           RO      0      cleared by FAULT_CLEAR
AFE_STAT         15:0   STALE_COUNT     RO      0
AFE_STAT         31:16  DROP_COUNT      RO      0
TLM_VI           15:0   VOUT            RO      0      0.5 mV
TLM_VI           31:16  IOUT            RO      0      0.125 A, signed
TLM_POUT         23:0   POUT            RO      0      1 mW, signed
TLM_VPEAK        15:0   VOUT_PEAK       RO      0
TLM_VPEAK        31:16  VOUT_VALLEY     RO      0
TLM_IPEAK        15:0   IOUT_PEAK       RO      0
TLM_IPEAK        31:16  IOUT_VALLEY     RO      0
TLM_ENERGY_LO    31:0   ENERGY          RO      0      102.4 nJ, reading it captures ENERGY_HI
TLM_ENERGY_HI    15:0   ENERGY          RO      0      value captured by ENERGY_LO
TLM_PPEAK        23:0   POUT_PEAK       RO      0      1 mW, signed
TLM_PVALLEY      23:0   POUT_VALLEY     RO      0      1 mW, signed
===============  =====  ==============  ======  =====  ===============================

The status registers show the unit outputs of the same cycle and reset to 0
because the units reset their outputs. PGOOD comes from vgv_safe_if, the other
STATUS fields from vgv_rail_if. The status of rail 1 reads 0 with RAIL1_EN at 0.
STATUS.STATE of a rail that is enabled before the first Vin result at or above
UVLO_ON reads 5 (fault) until that result, because protection holds an enabled
rail down while Vin is unknown (Protection, Fault decisions). PROT_STAT shows no
cause or flag for this wait.

The reset values of the coefficient banks are 0, so an enabled rail produces no
duty until a bank is written and swapped in. The usual start-up is to write
bank 1, swap, and write bank 0 as the spare.

Phase block
-----------

Offsets are from 0x800 + 0x10 p. Phase settings act at once.

======  ==========  ====  ==========================================
Offset  Register    Type  Purpose
======  ==========  ====  ==========================================
0x0     PHASE_CTRL  RW    enable and rail assignment
0x4     PHASE_IADC  RW    current-ADC trim
0x8     PHASE_BAL   RW    balance weight and gain
======  ==========  ====  ==========================================

==========  =====  ===========  ======  =====  ==================================
Register    Bits   Field        Access  Reset  Legal range, notes
==========  =====  ===========  ======  =====  ==================================
PHASE_CTRL  0      ENABLE       RW      0      writable only while both rails are off
PHASE_CTRL  1      RAIL         RW      0      1 refused with RAIL1_EN at 0
PHASE_IADC  9:0    IADC_OFFSET  RW      128    signed ADC codes
PHASE_IADC  27:16  IADC_GAIN    RW      2048   2^-10
PHASE_BAL   7:0    BAL_WEIGHT   RW      128    2^-7
PHASE_BAL   25:16  BAL_GAIN     RW      512    2^-9
==========  =====  ===========  ======  =====  ==================================

Software header
---------------

The C header vgv_regs.h is generated from the register package by
gen_regs_header.py and committed. It gives every register offset, the block
bases and strides, and a shift and mask per field.
