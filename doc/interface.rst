Eucryptite-UWB interface
========================

The baseband is one synchronous block on ``clk`` (249.6 MHz) with a
synchronous, active-low ``rst_n``. Samples come in on the ADC port, chips
leave on the transmit port, and software sees the block through an APB4
target with a 16-bit address and an interrupt line. The register block
(``eu_regs``) decodes every APB transfer. It holds the configuration that the
units read, turns CTRL writes into one-cycle command pulses, latches events
and results, and forwards reads of the preamble tap window to the preamble
CIR unit. The C header ``sw/eu_regs.h`` carries the addresses, field
positions and reset values given here.

Ports
-----

Every input is sampled at the rising edge of ``clk`` except ``pll_lock``. The
counter below is the 40-bit timestamp counter described in the section Clock
and time of the Eucryptite-UWB specification.

.. list-table::
   :header-rows: 1
   :widths: 14 8 8 70

   * - port
     - dir
     - width
     - timing
   * - ``clk``
     - in
     - 1
     - 249.6 MHz, the only clock
   * - ``rst_n``
     - in
     - 1
     - synchronous, active low, see Reset
   * - ``adc_valid``
     - in
     - 1
     - high when the four samples of the cycle are valid. Low after a
       detection aborts the frame with a sample-gap error.
   * - ``adc_i``, ``adc_q``
     - in
     - 24 each
     - four 6-bit samples, lane ``k`` taken at ``T + 64k`` when the counter
       reads ``T``
   * - ``agc_code``
     - out
     - 6
     - steps at the end of every AGC window while AGC_ENABLE is set, with
       or without an RX armed, holds from detection to the end of the frame
       and restarts from AGC_INIT when an RX is armed
   * - ``rx_en``
     - out
     - 1
     - front-end receiver enable, high while an RX is armed
   * - ``pll_lock``
     - in
     - 1
     - asynchronous level, passed through a two-flop synchronizer
   * - ``tx_en``
     - out
     - 1
     - high in every cycle that carries transmit chips
   * - ``tx_chip``
     - out
     - 4
     - two ternary chips, lane ``j`` leaves at ``T + 128j`` when the counter
       reads ``T``
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - byte address, must be word aligned
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - write byte strobes, zero on reads
   * - ``pprot``
     - in
     - 3
     - accepted and ignored by every register present now
   * - ``prdata``
     - out
     - 32
     - read data, valid in the cycle that ``pready`` is high, zero otherwise
   * - ``pready``
     - out
     - 1
     - from a flop and ``rst_n``. High in the second access cycle at the
       earliest (see APB transfers) and low in reset.
   * - ``pslverr``
     - out
     - 1
     - only with ``pready``
   * - ``irq``
     - out
     - 1
     - level, high while any enabled IRQ_STATUS bit is set. It is formed
       from flops only.

Encodings
---------

A ternary element (code element, SFD pattern value, transmit chip) is two
bits holding its own value in two's complement: ``00`` is 0, ``01`` is +1
and ``11`` is -1. The pattern ``10`` is never produced and reads as 0
wherever it is loaded.

ADC samples are 6-bit two's complement. Lane 0 holds the earliest sample in
``adc_i[5:0]`` and ``adc_q[5:0]``, lane 3 the latest in bits 23:18. Transmit
chips use ``tx_chip[1:0]`` for the earlier chip and ``tx_chip[3:2]`` for the
later one.

Times and delays in registers are in units of 15.65 ps (1/64 sample) unless
a field gives cycles or symbols. A 40-bit time is split into a LO word (bits 31:0) and a HI word (bits 39:32 in bits 7:0).
Signed fields are two's complement.

APB transfers
-------------

The register block samples the setup phase of every transfer into flops and
answers from flops, so every register takes one wait state. ``pready``,
``pslverr`` and ``prdata`` leave flops and are held low while ``rst_n`` is
low. The access that the block passes on to a unit range leaves flops too.
A transfer runs as follows, where the setup cycle is the cycle in which
``psel`` is high and ``penable`` low.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - cycle
     - what happens
   * - setup
     - The block samples ``paddr``, ``pwrite``, ``pwdata``, ``pstrb`` and
       ``pprot``, decodes the address and samples the lock and busy state.
   * - first access
     - ``pready`` is low. The register or unit range is read, a unit range
       sees its access and answers, and a write takes effect at the rising
       edge at the end of this cycle.
   * - second access
     - ``pready`` is high with ``pslverr`` and ``prdata`` for every register
       and unit range. A written register holds its new value from this
       cycle on, and a CTRL command pulses in this cycle.

A read returns the state of the first access cycle. The lock and the busy
state are those of the setup cycle, and they decide every check of the
transfer: the PSLVERR of a locked write, the lock that a unit range applies,
the checks of RX_START, TX_START and TIMER_LOAD (see Commands) and the
check of a round START. A unit sees its access from the first access cycle
until the cycle in which it answers, and every unit present now answers at
once. An access therefore reaches its unit exactly once, and a read of
FIFO_DATA pops one word.

A read of a tap window raises its tap request in the second access cycle.
``pready`` rises in the cycle after the tap answer (ack or error), so such a
read takes at least two wait states.

The master must hold ``psel``, ``penable`` and the transfer fields until
``pready``, as APB4 requires. The block does not look at ``penable``. It
takes the first cycle with ``psel`` high after reset or after a completing
cycle as the setup cycle. A transfer whose setup phase fell in the last
reset cycle is therefore taken in the first cycle after reset, every step
of the table above comes one cycle later, and its ``pready`` rises in its
third access cycle. We drive ``pslverr`` only in the
completing cycle, and an errored transfer has no effect and returns
``prdata`` of zero.

A transfer gets PSLVERR when:

- its address is unmapped or lies in a reserved range,
- ``paddr[1:0]`` is not zero,
- it writes a read-only register or the tap window,
- it writes a locked register (see Lock).

Only the byte lanes with ``pstrb`` set are written. This holds for CTRL
commands and W1C clears too, so a command bit in an unstrobed lane does
nothing. Reads of CTRL return zero without an error.

``pprot`` is ignored by every register except the key registers, which
require a secure access (``pprot[1]`` = 0) and answer any other access with
PSLVERR.

Register map
------------

Access types are RO (read only, a write gets PSLVERR), RW, WO (reads return
zero) and W1C (a one written to a bit clears it). Bits not listed in a field
table read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 16

   * - address
     - name
     - access
     - reset
   * - 0x0000
     - ID
     - RO
     - 0x45550100
   * - 0x0004
     - CTRL
     - WO
     - 0x00000000
   * - 0x0008
     - STATUS
     - RO
     - live
   * - 0x000C
     - IRQ_STATUS
     - W1C
     - 0x00000000
   * - 0x0010
     - IRQ_ENABLE
     - RW
     - 0x00000000
   * - 0x0014
     - STICKY
     - W1C
     - 0x00000000
   * - 0x0100
     - FRAME_CFG
     - RW
     - 0x0008021F
   * - 0x0104
     - PRE_LEN
     - RW
     - 0x00000040
   * - 0x0108
     - RX_WINDOW
     - RW
     - 0x00000000
   * - 0x010C
     - SFD_TIMEOUT
     - RW
     - 0x00000060
   * - 0x0110
     - FRONT_CFG
     - RW
     - 0x20100618
   * - 0x0114
     - DRIFT
     - RW
     - 0x00000000
   * - 0x0118
     - NCO_FREQ
     - RW
     - 0x00000000
   * - 0x0120
     - ACQ_CFG0
     - RW
     - 0x08032C03
   * - 0x0124
     - ACQ_CFG1
     - RW
     - 0x00100402
   * - 0x0128
     - PCIR_CFG
     - RW
     - 0x00000008
   * - 0x012C
     - SFD_CFG
     - RW
     - 0x00018080
   * - 0x0130
     - FP_PRE_CFG
     - RW
     - 0x002024FF
   * - 0x0134
     - FP_PRE_TAIL
     - RW
     - 0x00050040
   * - 0x0140
     - TX_TIME_LO
     - RW
     - 0x00000000
   * - 0x0144
     - TX_TIME_HI
     - RW
     - 0x00000000
   * - 0x0148
     - TX_ANT_DLY
     - RW
     - 0x00000000
   * - 0x014C
     - RX_ANT_DLY
     - RW
     - 0x00000000
   * - 0x0150
     - TX_LEAD
     - RW
     - 0x00000040
   * - 0x0154
     - TIMER_LO
     - RW
     - live on read
   * - 0x0158
     - TIMER_HI
     - RW
     - 0x00000000
   * - 0x0180
     - RX_TS_LO
     - RO
     - 0x00000000
   * - 0x0184
     - RX_TS_HI
     - RO
     - 0x00000000
   * - 0x0188
     - TX_TS_LO
     - RO
     - 0x00000000
   * - 0x018C
     - TX_TS_HI
     - RO
     - 0x00000000
   * - 0x0190
     - PRE_FP
     - RO
     - 0x00000000
   * - 0x0194
     - PRE_FP_POWER
     - RO
     - 0x00000000
   * - 0x0198
     - PRE_PEAK_POWER
     - RO
     - 0x00000000
   * - 0x019C
     - PRE_NOISE
     - RO
     - 0x00000000
   * - 0x01A0
     - ACQ_STATUS
     - RO
     - live
   * - 0x01A4
     - FRONT_STATUS
     - RO
     - live
   * - 0x01A8
     - ACQ_EARLY
     - RO
     - live
   * - 0x0200 to 0x021C
     - CODE0 to CODE7
     - RW
     - 0x00000000
   * - 0x0220 to 0x022C
     - SFD_PATTERN0 to SFD_PATTERN3
     - RW
     - 0x00000000
   * - 0x8000 to 0x9FFF
     - preamble tap window
     - RO
     - RAM contents

A live register shows its unit's signal in the cycle of the read. With every
unit idle and the PLL unlocked after reset, each of them reads zero, except
FRONT_STATUS, which reads AGC_INIT until the AGC steps the code.

Register fields
---------------

The meaning and units of the configuration fields are given in the unit
sections of the specification. The tables here fix the layout and reset
values.

Control and status
~~~~~~~~~~~~~~~~~~

ID reads the block identifier 0x45550100.

.. list-table:: CTRL
   :header-rows: 1
   :widths: 8 16 76

   * - bit
     - command
     - action of a one
   * - 0
     - RX_START
     - arm the receiver
   * - 1
     - TX_START
     - arm a delayed transmission at TX_TIME
   * - 2
     - ABORT
     - end any active frame
   * - 3
     - ZEROIZE
     - clear the key and AES state and end any active frame
   * - 4
     - TIMER_LOAD
     - load the timestamp counter from TIMER_HI and TIMER_LO

.. list-table:: STATUS
   :header-rows: 1
   :widths: 10 16 74

   * - bits
     - field
     - value
   * - 0
     - RX_BUSY
     - receive state is not idle
   * - 1
     - TX_BUSY
     - a transmission is armed or running
   * - 2
     - CIR_BUSY
     - preamble CIR work from arm until its first-path job is done
   * - 3
     - PLL_LOCKED
     - synchronized ``pll_lock``
   * - 4
     - LOCKED
     - frame configuration is locked, that is bit 0, 1 or 2 is set,
       STS or relay work of the last frame is unfinished, or a round is
       active
   * - 5
     - KEY_VALID
     - all four key words written since the last reset or ZEROIZE
   * - 10:8
     - RX_STATE
     - 0 idle, 1 search, 2 preamble, 3 SFD, 4 STS, 5 CIR
   * - 20:16
     - SFD_OFFSET
     - chip offset after the reference path at which the SFD search per chip
       offset found the SFD, held until the next detection or RX_START
   * - 21
     - SFD_BY_OFFSET
     - the SFD of the last frame was found by the search per chip offset
       rather than by the rake, which points at a preamble-only advance

IRQ_STATUS and IRQ_ENABLE share one layout, and both reset to zero. A status
bit is set by its event and cleared only by writing a one to it. An enable
bit lets its status bit drive ``irq``.

.. list-table:: IRQ_STATUS and IRQ_ENABLE
   :header-rows: 1
   :widths: 8 18 74

   * - bit
     - field
     - set by
   * - 0
     - RX_DONE
     - frame received
   * - 1
     - RX_TIMEOUT
     - no preamble within the RX window
   * - 2
     - SFD_TIMEOUT
     - SFD missed after detection, or a detection that acquisition has lost
   * - 3
     - SAMPLE_GAP
     - ``adc_valid`` low after detection
   * - 4
     - PLL_LOSS
     - PLL lock lost during an RX or a TX, or low at its start
   * - 5
     - TX_DONE
     - transmission finished, refused or ended by a lock loss
   * - 6
     - TX_LATE
     - delayed TX refused as late
   * - 7
     - ARM_ERROR
     - a command refused by the register block, see Commands
   * - 8
     - CIR_DONE
     - preamble CIR and first path finished
   * - 9
     - SATURATION
     - accumulator, STS tap or loop saturation
   * - 10
     - DETECT
     - preamble detected
   * - 11
     - SFD_DETECT
     - SFD detected
   * - 12
     - RELAY_DONE
     - relay verdict of an acquired frame written
   * - 13
     - ROUND_DONE
     - a round ended or was aborted
   * - 14
     - RECORD
     - a record was pushed into the result FIFO

.. list-table:: STICKY (W1C)
   :header-rows: 1
   :widths: 8 18 74

   * - bit
     - field
     - set by
   * - 0
     - ACC_SAT
     - preamble accumulator saturated
   * - 1
     - TAP_SAT
     - never set. A preamble tap sums at most 128 accumulator words of
       2^19 − 1, so it can't leave its 28 bits, and the bit is kept only
       for its place in the layout.
   * - 2
     - STS_SAT
     - STS tap saturated
   * - 3
     - FIFO_OVF
     - a result record found no room in the FIFO and was dropped
   * - 4
     - LOOP_SAT
     - carrier loop integrator or phase accumulator saturated

Frame configuration
~~~~~~~~~~~~~~~~~~~

Every register in this section, together with the code table and the SFD
pattern, is locked while a frame is active.

.. list-table::
   :header-rows: 1
   :widths: 16 10 20 12 42

   * - register
     - bits
     - field
     - reset
     - note
   * - FRAME_CFG
     - 7:0
     - CODE_LEN
     - 31
     - L
   * -
     - 10:8
     - DELTA_LOG2
     - 2
     - log2 of the spreading δ
   * -
     - 22:16
     - SFD_LEN
     - 8
     - SFD symbols
   * - PRE_LEN
     - 12:0
     - PRE_SYMS
     - 64
     - preamble symbols
   * - RX_WINDOW
     - 31:0
     - RX_WINDOW
     - 0
     - cycles, zero keeps the window open
   * - SFD_TIMEOUT
     - 12:0
     - SFD_TIMEOUT
     - 96
     - symbols after detection
   * - FRONT_CFG
     - 3:0
     - DC_SHIFT
     - 8
     -
   * -
     - 4
     - AGC_ENABLE
     - 1
     -
   * -
     - 11:8
     - AGC_WINDOW_LOG2
     - 6
     -
   * -
     - 23:16
     - AGC_TARGET
     - 16
     -
   * -
     - 29:24
     - AGC_INIT
     - 32
     -
   * - DRIFT
     - 23:0
     - DRIFT
     - 0
     - signed, 2^-24 sample per sample
   * - NCO_FREQ
     - 23:0
     - NCO_FREQ
     - 0
     - signed
   * - ACQ_CFG0
     - 2:0
     - CHIP_SHIFT
     - 3
     - base requantization shift, raised by up to 3 per window for a strong
       frame in the search and in tracking. Below 3 a frame at the top of
       the stream's range still clamps
   * -
     - 15:8
     - THRESH_MULT
     - 0x2C
     - u4.4, 2.75
   * -
     - 19:16
     - CONFIRM_SYMS
     - 3
     -
   * -
     - 27:24
     - CFO_PAIRS
     - 8
     - at most PRE_SYMS − 14 are used
   * - ACQ_CFG1
     - 4:0
     - RAKE_BEFORE
     - 2
     - chips
   * -
     - 12:8
     - RAKE_AFTER
     - 4
     - chips
   * -
     - 21:16
     - FP_GUARD
     - 16
     - chips
   * - PCIR_CFG
     - 7:0
     - SETTLE_SYMS
     - 8
     - symbols before the preamble CIR accumulates. With the loop enabled the
       rake channel estimate takes no update after them once it has four
   * - SFD_CFG
     - 7:0
     - DETECT_FRAC
     - 0x80
     - u0.8, 0.5
   * -
     - 15:8
     - OFFSET_FRAC
     - 0x80
     - u0.8 of the differential pattern positions, for the search per chip
       offset
   * -
     - 16
     - OFFSET_EN
     - 1
     - SFD search per chip offset on
   * - FP_PRE_CFG
     - 7:0
     - THRESH_MULT
     - 0xFF
     - u4.4, 15.9375
   * -
     - 11:8
     - SIDELOBE_SHIFT
     - 4
     - power ratio 2^n, 0 disables
   * -
     - 15:12
     - FLOOR_MARGIN
     - 2
     - octaves, 0 disables the peak-relative floor
   * -
     - 25:16
     - BOUND
     - 32
     - taps, at most 207 taps are used above 256-sample symbols
   * - FP_PRE_TAIL
     - 9:0
     - TAIL_START
     - 64
     - tap index
   * -
     - 19:16
     - TAIL_LOG2
     - 5
     - 32 taps
   * - TX_TIME_LO
     - 31:0
     - TX_TIME[31:0]
     - 0
     - RMARKER chip time, bits 6:0 ignored
   * - TX_TIME_HI
     - 7:0
     - TX_TIME[39:32]
     - 0
     -
   * - TX_ANT_DLY
     - 15:0
     - TX_ANT_DLY
     - 0
     - time units
   * - RX_ANT_DLY
     - 15:0
     - RX_ANT_DLY
     - 0
     - time units
   * - TX_LEAD
     - 15:0
     - TX_LEAD
     - 64
     - cycles

The symbol length N = L << (DELTA_LOG2 + 1) samples is not a register. We
form it from FRAME_CFG in the cycle after every write, so it is valid before
any later CTRL write can start a frame.

Code table and SFD pattern
~~~~~~~~~~~~~~~~~~~~~~~~~~

CODE0 to CODE7 hold the 128 code elements and SFD_PATTERN0 to SFD_PATTERN3
the 64 pattern values. Element ``j`` sits in word ``j/16`` at bits
``2(j%16)+1 : 2(j%16)``, so element 0 is in bits 1:0 of the first word.
Element 0 of the code is sent first. Words are stored as written, including
the unused encoding ``10``, which every unit reads as zero. Both tables reset
to zero.

Timer
~~~~~

Writes to TIMER_LO and TIMER_HI (bits 7:0) stage a load value. TIMER_LOAD
in CTRL loads the counter with ``{TIMER_HI[7:0], TIMER_LO[31:8], 8'h00}``,
because the counter steps by 256 per cycle. The staged value cannot be read
back.

A read of TIMER_LO returns bits 31:0 of the counter and, in the same cycle,
copies bits 39:32 into a snapshot. A read of TIMER_HI returns that snapshot,
so reading LO then HI gives one consistent 40-bit time. The snapshot resets
to zero.

Results
~~~~~~~

Results hold their last value until the next one arrives, and reset to
zero.

.. list-table::
   :header-rows: 1
   :widths: 18 10 18 54

   * - register
     - bits
     - field
     - latched
   * - RX_TS_LO, RX_TS_HI
     - 31:0, 7:0
     - RX timestamp
     - when the timestamp unit reports an RX timestamp
   * - TX_TS_LO, TX_TS_HI
     - 31:0, 7:0
     - TX timestamp
     - when the timestamp unit reports a TX timestamp
   * - PRE_FP
     - 15:0
     - FIRST_PATH
     - preamble first path, CIR index with 6 fraction bits
   * -
     - 25:16
     - PEAK
     - peak tap index
   * -
     - 31
     - FOUND
     - a crossing was found within the bound
   * - PRE_FP_POWER
     - 31:0
     - power >> 25
     - first-path power
   * - PRE_PEAK_POWER
     - 31:0
     - power >> 25
     - peak power
   * - PRE_NOISE
     - 31:0
     - power >> 25
     - noise floor
   * - ACQ_STATUS
     - 31:0
     - COARSE_FREQ
     - live, the signed 24-bit coarse frequency sign-extended to 32 bits
   * - ACQ_EARLY
     - 8:0
     - EARLY_CHIPS
     - live, early first-path estimate in chips
   * - FRONT_STATUS
     - 5:0
     - AGC_CODE
     - live

PRE_FP and the three power registers are latched together when the
first-path engine reports the preamble result. A power is 57 bits wide, and
the register gives its top 32 bits (the power shifted right by 25), so small
powers read as zero.

ACQ_EARLY sits at 0x01A8 because the 24-bit coarse frequency and the 9-bit
early estimate do not fit one word.

Preamble tap window
~~~~~~~~~~~~~~~~~~~

Tap ``t`` (0 to 1,023) of the preamble CIR is read at ``0x8000 + 8t`` for I
and ``0x8004 + 8t`` for Q. Each word is the 28-bit tap sign-extended to 32
bits. Every word read is one request to the preamble CIR unit. The register
block holds the request and tap address until the unit answers, and
``pready`` stays low meanwhile, so a tap read takes at least two wait
states.

While the correlator owns the tap RAM the unit refuses the request, and the
read gets PSLVERR with ``prdata`` zero. Taps at index N and above are not
checked. They return whatever the RAM holds, which after power-up is
undefined and otherwise left from an earlier frame with a longer symbol.
Writes to the window get PSLVERR.

Commands
--------

A one written to a CTRL bit gives a one-cycle pulse to the units in the
cycle after the write. Busy below means a frame is active, that is
RX_BUSY, TX_BUSY or CIR_BUSY is set.

- RX_START pulses only if the (L, δ) pair in FRAME_CFG is legal and nothing
  is busy.
- TX_START pulses only if the pair is legal and TX_BUSY is clear. An RX may
  be running, because the timestamp unit refuses a TX whose start falls
  inside an RX frame with the late flag.
- ABORT always pulses. ZEROIZE always pulses and pulses ABORT with it.
- TIMER_LOAD pulses only if nothing is busy.
- While a round is active, RX_START, TX_START and TIMER_LOAD are refused.
  ABORT and ZEROIZE also end the round.
- A refused RX_START, TX_START or TIMER_LOAD sets ARM_ERROR and nothing
  starts.
- RX_START or TX_START in the same write as ABORT or ZEROIZE is dropped
  without an arm error.

A pair is legal when 15 ≤ L ≤ 128, 1 ≤ DELTA_LOG2 ≤ 5 and Lδ ≤ 512. We check
it at the command and not at the FRAME_CFG write, because software that
changes L and δ with separate byte writes passes through intermediate pairs.
For example, going from (64, 8) to (128, 4) by writing L first passes
through the illegal (128, 8), which is harmless as long as no start is
written in between.

Lock
----

FRAME_CFG through TX_LEAD, CODE0 to CODE7 and SFD_PATTERN0 to
SFD_PATTERN3 are locked while a frame is active. A write to any of them then
gets PSLVERR and changes nothing. Reads still work. IRQ_ENABLE, the W1C
registers, CTRL and the timer staging registers are never locked. The state
that decides the lock is the one in the setup cycle of the write.

While a round is active, every register that a frame locks stays locked,
also between the frames of the round, and so do the round registers
ROUND_CFG to RX_LEAD. ROUND_CFG is also locked while a frame is active. The
remote-value registers, REMOTE_COMMIT and ROUND_CMD are never locked.

The lock rises only through an APB write, so the lock of the setup cycle is
also the lock of the cycle in which the write takes effect. A frame starts
with an RX_START or TX_START pulse, which comes from CTRL or, while a round
is already active, from the round controller. A round starts with a
ROUND_CMD write. The busy flags that follow a frame hand over to each other
with no idle cycle between them. Every unit shows the new state in the
cycle after the pulse or the write, and that cycle is no later than the
setup cycle of the next transfer.

Interrupts
----------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. An event that
arrives in the same cycle as a W1C write clearing its bit leaves the bit
set, so no event is lost. STICKY behaves the same way and has no enable.
SATURATION is set whenever ACC_SAT, TAP_SAT, STS_SAT or LOOP_SAT is set by an
event. FIFO_OVF does not set it.

Unit ranges
-----------

The ranges below are decoded by their units. An access to an address in a
range that its unit does not define gets PSLVERR.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - range
     - holds
   * - 0x0300 to 0x033F
     - carrier and timing loop configuration and clock offset
   * - 0x0340 to 0x037F
     - STS layout, window margin, STS first-path configuration and counter
       block
   * - 0x0380 to 0x03FF
     - relay checker thresholds, verdict and STS results
   * - 0x0400 to 0x04FF
     - round controller configuration, commands, status and remote values
   * - 0x0500 to 0x05FF
     - STS key, write only, secure access only
   * - 0x0600 to 0x06FF
     - result FIFO data and level
   * - 0xA000 to 0xA7FF
     - STS tap window, same layout as the preamble tap window
   * - 0xA800 to 0xBFFF
     - reserved

STS registers
~~~~~~~~~~~~~

The meaning of the fields is given in the specification, section Scrambled
timestamp sequence. Every register here is RW and locked while a frame is
active.

.. list-table::
   :header-rows: 1
   :widths: 12 20 12 56

   * - address
     - name
     - reset
     - fields
   * - 0x0340
     - STS_CFG
     - 0x00400100
     - SEGS in 2:0, SPACING8 in 4, SEG_KCHIPS in 15:8, MARGIN in 23:16
   * - 0x0344
     - STS_GAP
     - 0x00000100
     - GAP0 in 15:3 (bits 2:0 read as zero), GAP in 31:19 (bits 18:16 read
       as zero)
   * - 0x0348
     - FP_STS_CFG
     - 0x002044FF
     - layout of FP_PRE_CFG, for the STS first-path job (FLOOR_MARGIN resets
       to 4)
   * - 0x034C
     - FP_STS_TAIL
     - 0x00050000
     - layout of FP_PRE_TAIL, for the STS first-path job
   * - 0x0350 to 0x035C
     - STS_CTR0 to STS_CTR3
     - 0x00000000
     - counter block, STS_CTR0 holds bits 31:0

Key registers
~~~~~~~~~~~~~

KEY0 to KEY3 sit at 0x0500 to 0x050C, KEY0 holding bits 31:0 of the key.
They are WO, locked while a frame is active, and need a secure access
(``pprot[1]`` = 0). A secure read returns zero without an error. Any other
address in the range gets PSLVERR.

Loop registers
~~~~~~~~~~~~~~

The configuration registers are RW and locked while a frame is active, and
the results are RO. The arithmetic behind each field is given in the
specification's carrier and timing loop section.

.. list-table::
   :header-rows: 1
   :widths: 12 20 12 56

   * - address
     - name
     - access
     - reset
   * - 0x0300
     - LOOP_CFG
     - RW
     - 0x00009A08
   * - 0x0304
     - LOOP_GAIN0
     - RW
     - 0x00000B01
   * - 0x0308
     - LOOP_GAIN1
     - RW
     - 0x00000E02
   * - 0x030C
     - LOOP_GAIN2
     - RW
     - 0x00001104
   * - 0x0310
     - LOOP_GAIN_STS
     - RW
     - 0x00002803
   * - 0x0314
     - LOOP_STEP
     - RW
     - 0x00200010
   * - 0x0318
     - LOOP_RECIP
     - RW
     - 0x3D090000
   * - 0x031C
     - LOOP_GAIN_STS1
     - RW
     - 0x00001104
   * - 0x0320
     - CLOCK_OFFSET
     - RO
     - 0x00000000
   * - 0x0324
     - LOOP_FREQ
     - RO
     - 0x00000000
   * - 0x0328
     - LOOP_STATUS
     - RO
     - live
   * - 0x0330
     - LOOP_GAIN_STS2
     - RW
     - 0x00001808
   * - 0x0334
     - LOOP_STS_STEP
     - RW
     - 0x04000040

.. list-table::
   :header-rows: 1
   :widths: 16 10 20 12 42

   * - register
     - bits
     - field
     - reset
     - meaning
   * - LOOP_CFG
     - 0
     - ENABLE
     - 0
     - phase samples update the loop, otherwise the integrator keeps the
       coarse word. The targets and error bounds assume ENABLE set.
       With the loop off the coarse word alone corrects the carrier, to the
       accuracy given in the specification's acquisition section, Coarse
       carrier offset.
   * -
     - 1
     - DRIFT_TRACK
     - 0
     - the drift word follows the clock offset after the coarse load
   * -
     - 2
     - STS_ENABLE
     - 0
     - STS blocks are phase samples
   * -
     - 3
     - GAIN_AUTO
     - 1
     - the hardware adds the offsets of the frame configuration to the KI
       of every gain set (see Loop filter), otherwise the registers alone
       set the shifts
   * -
     - 15:8
     - STS_COHERENCE
     - 154
     - least coherence of the sum of the first eight STS blocks, in 1/256
       steps, for the STS channel phase to be held and later blocks to be
       phase samples
   * - LOOP_GAIN0 to LOOP_GAIN2, LOOP_GAIN_STS, LOOP_GAIN_STS1,
       LOOP_GAIN_STS2
     - 5:0
     - KP
     - see above
     - proportional shift, 24 and above give zero
   * -
     - 13:8
     - KI
     - see above
     - integral shift, 40 and above give zero
   * - LOOP_STEP
     - 13:0
     - STEP1
     - 16
     - first symbol of gain set 1
   * -
     - 29:16
     - STEP2
     - 32
     - first symbol of gain set 2
   * - LOOP_STS_STEP
     - 13:0
     - STEP1
     - 64
     - first STS block count of gain set 4, gear 0
   * -
     - 29:16
     - STEP2
     - 1,024
     - first STS block count of gain set 5
   * - LOOP_RECIP
     - 31:0
     - RECIP
     - 488.28125
     - carrier reciprocal R, u11.21
   * - CLOCK_OFFSET
     - 31:0
     - CLOCK_OFFSET
     - 0
     - clock offset of the last frame, signed, 2^-16 ppm, positive when
       the remote oscillator runs fast against ours
   * - LOOP_FREQ
     - 31:0
     - LOOP_FREQ
     - 0
     - ``fine_freq`` of the last frame, NCO units, sign-extended
   * - LOOP_STATUS
     - 0
     - VALID
     - 0
     - CLOCK_OFFSET and LOOP_FREQ hold a frame's result
   * -
     - 1
     - TRACKING
     - 0
     - the loop is tracking
   * -
     - 2
     - STS_PHASE
     - 0
     - the STS channel phase is held, the STS reference sum was coherent
   * -
     - 3
     - SAT
     - 0
     - the integrator or the clock offset saturated since the last restart
   * -
     - 6:4
     - SET
     - 0
     - gain set of the last update
   * -
     - 7
     - STS_RESULT
     - 0
     - an STS phase sample updated the loop since the last restart or
       coarse load
   * -
     - 8
     - FIT
     - 0
     - the frame's clock offset is the slope of the frame fit, loaded since
       the last restart or coarse load
   * -
     - 9
     - SOLVING
     - 0
     - the frame fit is solving, from the cycle after the solve request to
       the cycle of its done
   * -
     - 31:16
     - UPDATES
     - 0
     - updates since the last detection or restart, saturating

Round registers
~~~~~~~~~~~~~~~

The round controller runs the schedule given in the specification, section
Rounds. Times are in time units, and a 40-bit time uses the LO/HI layout of
TX_TIME. Any other address in the range gets PSLVERR.

.. list-table::
   :header-rows: 1
   :widths: 12 20 14 12 42

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0400
     - ROUND_CFG
     - RW, locked in a round or frame
     - 0
     - SLOTS in 2:0 (M − 1), RESPONDER in 4, OWN_SLOT in 10:8
   * - 0x0404
     - ROUND_CMD
     - WO
     -
     - START in 0, ABORT in 1
   * - 0x0408
     - ROUND_STATUS
     - RO
     - 0
     - ACTIVE in 0, INDEX in 7:4, ROUND in 15:8, END in 18:16, MISSED in
       31:24
   * - 0x040C
     - ROUND_NUM
     - RW, locked in a round
     - 0
     - ROUND in 7:0, the number of the next round
   * - 0x0410, 0x0414
     - ROUND_TIME_LO, ROUND_TIME_HI
     - RW, locked in a round
     - 0
     - RMARKER time of the Poll, bits 6:0 ignored
   * - 0x0418
     - RESP_OFFSET
     - RW, locked in a round
     - 0
     - 31:0, bits 6:0 ignored where it sets a TX time
   * - 0x041C
     - SLOT_SPACING
     - RW, locked in a round
     - 0
     - 31:0
   * - 0x0420
     - FINAL_OFFSET
     - RW, locked in a round
     - 0
     - 31:0
   * - 0x0424
     - RX_LEAD
     - RW, locked in a round
     - 0
     - 31:0
   * - 0x0440, 0x0444
     - REMOTE_R_LO, REMOTE_R_HI
     - RW
     - 0
     - staged remote round interval
   * - 0x0448, 0x044C
     - REMOTE_D_LO, REMOTE_D_HI
     - RW
     - 0
     - staged remote reply interval
   * - 0x0450
     - REMOTE_COMMIT
     - WO
     -
     - SLOT in 2:0, ROUND in 15:8, R_VALID in 16, D_VALID in 17
   * - 0x0454
     - REMOTE_STATUS
     - RO
     - 0
     - slot bitmap of valid remote sets in 7:0

ROUND_CMD.START starts a round with the number in ROUND_NUM. It is refused
with ARM_ERROR, and nothing starts, when a round or frame is active, when a
ranging record is still being formed, when the (L, δ) pair is illegal, when
RX_WINDOW is zero, or when the STS layout is illegal or needs a key that is
not valid. ABORT ends the active round and wins over START in the same
write. Both bits do nothing in a byte lane whose strobe is clear.

.. list-table:: ROUND_STATUS
   :header-rows: 1
   :widths: 10 14 76

   * - bits
     - field
     - value
   * - 0
     - ACTIVE
     - a round is running, from START until its records are pushed and
       the STS counter block has moved on
   * - 7:4
     - INDEX
     - schedule index in progress, 0 for the Poll to M + 1 for the Final
   * - 15:8
     - ROUND
     - number of the active round, or of the last one
   * - 18:16
     - END
     - 0 no round yet, 1 done, 2 ROUND_CMD abort, 3 CTRL ABORT or ZEROIZE,
       4 PLL lock lost, 5 Poll TX late, 6 no Poll received
   * - 31:24
     - MISSED
     - one bit per slot whose frame was missed in the last round

A write to REMOTE_COMMIT copies REMOTE_R and REMOTE_D into the remote set of
SLOT and tags it with ROUND. R_VALID and D_VALID say which of the two values
the set holds. A commit with both clear invalidates the set and starts no
ranging record. The staged registers keep their values and read back as
written.

Relay thresholds
~~~~~~~~~~~~~~~~

The thresholds are RW and locked while a frame is active. Their use is given
in the specification's relay and integrity checker section.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 16

   * - address
     - name
     - access
     - reset
   * - 0x0380
     - RELAY_FP_DIFF
     - RW
     - 0x00000080
   * - 0x0384
     - RELAY_PEAK
     - RW
     - 0x00000040
   * - 0x0388
     - RELAY_EARLY
     - RW
     - 0x00400810
   * - 0x038C
     - RELAY_POWER
     - RW
     - 0x00004004
   * - 0x0390
     - RELAY_GAIN
     - RW
     - 0x00000010
   * - 0x0394
     - RELAY_ALIAS
     - RW
     - 0x000010FF
   * - 0x0398
     - RELAY_SPACE
     - RW
     - 0x00A00184
   * - 0x039C
     - RELAY_FLOOR
     - RW
     - 0x02000080
   * - 0x03A0
     - RELAY_DEPTH
     - RW
     - 0x00000200

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - register
     - bits
     - field
     - meaning
   * - RELAY_FP_DIFF
     - 15:0
     - FP_DIFF
     - time units by which one first path may lie ahead of the other
   * - RELAY_PEAK
     - 7:0
     - PEAK_FRAC
     - fraction of the predicted STS peak power, 1/256 steps
   * - RELAY_EARLY
     - 7:0
     - EARLY_LEN
     - taps in the early region
   * -
     - 15:8
     - EARLY_GUARD
     - taps between the region end and the STS first-path tap
   * -
     - 31:16
     - EARLY_MULT
     - limit of the mean region power over the noise floor, 1/16 steps
   * - RELAY_POWER
     - 7:0
     - POWER_LO
     - lowest preamble-to-STS power ratio per pulse, 1/16 steps
   * -
     - 15:8
     - POWER_HI
     - highest ratio, 1/16 steps
   * - RELAY_GAIN
     - 15:0
     - MIN_PNR
     - lowest STS peak-to-noise power ratio for the checks
   * - RELAY_ALIAS
     - 7:0
     - ALIAS_MULT
     - aliasing crossing over the noise floor, 1/16 steps
   * -
     - 15:8
     - ALIAS_GUARD
     - samples taken off N for the aliasing limit
   * - RELAY_SPACE
     - 3:0
     - SPACE_MARGIN
     - octaves taken off the pulse-count gain at whole pulse spacings
   * -
     - 7:4
     - SPACE_COUNT
     - pulse spacings read on each enabled side
   * -
     - 8
     - SPACE_EARLY
     - read the taps ahead of the preamble instant
   * -
     - 9
     - SPACE_LATE
     - read the taps after the preamble instant
   * -
     - 23:16
     - SPACE_MULT
     - level over the predicted STS noise from which a neighbour counts,
       1/16 steps
   * - RELAY_FLOOR
     - 15:0
     - FLOOR_NOISE
     - limit of the STS floor over the predicted STS noise, 1/16 steps
   * -
     - 31:16
     - FLOOR_SIDE
     - limit of the STS floor over the predicted sidelobes, 1/16 steps
   * - RELAY_DEPTH
     - 15:0
     - DEPTH
     - margin over the STS floor that a confirmed path needs, 1/16 steps

Relay results
~~~~~~~~~~~~~

The results of the last frame are written together when the verdict is
ready, and RELAY_DONE is set in the same cycle. Every frame that acquired a
preamble gets a verdict. A frame that ends without an STS job (SFD timeout,
a drop, or a layout without STS) gets the SFD_MISSING or NO_STS_FP verdict,
with every other result word zero. Times are
signed counts of time units from the reference path's RMARKER, as defined
in the specification, section STS window and first path.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - address
     - name
     - value
   * - 0x03C0
     - RELAY_VERDICT
     - verdict word, see below
   * - 0x03C4
     - RELAY_PRE_FP
     - preamble first path, signed time units
   * - 0x03C8
     - RELAY_STS_FP
     - STS first path, signed time units
   * - 0x03CC
     - STS_FP
     - layout of PRE_FP, for the STS CIR
   * - 0x03D0
     - STS_FP_POWER
     - power >> 25
   * - 0x03D4
     - STS_PEAK_POWER
     - power >> 25
   * - 0x03D8
     - STS_NOISE
     - power >> 25
   * - 0x03DC
     - STS_TS_LO
     - STS timestamp, bits 31:0
   * - 0x03E0
     - STS_TS_HI
     - STS timestamp, bits 39:32

.. list-table:: Verdict word
   :header-rows: 1
   :widths: 10 18 72

   * - bits
     - field
     - meaning
   * - 3:0
     - EVALUATED
     - one bit per check that was evaluated: 0 first-path difference,
       1 STS gain, 2 early energy, 3 power ratio at the preamble instant
   * - 7:4
     - FAILED
     - one bit per evaluated check that failed, same order
   * - 8
     - NO_STS_FP
     - the STS first-path job found no path, or the frame ended after its
       SFD without an STS job
   * - 9
     - LOW_GAIN
     - no check was evaluated because the STS gain was too low
   * - 10
     - ALIASED
     - the STS CIR shows a channel longer than the preamble symbol allows,
       so the RX timestamp is unreliable
   * - 11
     - PASS
     - every check evaluated, none failed, ALIASED and SFD_LATE clear
   * - 12
     - SFD_LATE
     - the search per chip offset found the SFD on a path more than
       FP_DIFF after the preamble first path, a relay reason
   * - 13
     - SFD_MISSING
     - the frame acquired a preamble and ended without an SFD, every other
       bit clear
   * - 14
     - STS_SHORT
     - the preamble first path lies deeper than the STS can confirm, so
       checks 0 and 3 were not evaluated and no relay is named by them
   * - 15
     - PRE_LATE
     - the preamble first path lies more than FP_DIFF after the STS first
       path, a quality bit that does not stop PASS

Result FIFO
-----------

The result FIFO holds 16 records of eight 32-bit words. The round
controller pushes a record only whole, and software pops it one word per
read of FIFO_DATA, header first.

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - address
     - name
     - access
     - value
   * - 0x0600
     - FIFO_DATA
     - RO
     - pops and returns the head word
   * - 0x0604
     - FIFO_LEVEL
     - RO
     - words held in 8:0

A read of FIFO_DATA while the FIFO is empty gets PSLVERR with ``prdata``
zero and pops nothing. A record that finds fewer than eight free words is
dropped and sets STICKY.FIFO_OVF. Any other address in the range gets
PSLVERR.

.. list-table:: Record words
   :header-rows: 1
   :widths: 8 22 70

   * - word
     - content
     - format
   * - 0
     - header
     - see below
   * - 1
     - DS-TWR ToF
     - signed, 2^-6 time unit
   * - 2
     - single-sided ToF
     - signed, 2^-6 time unit
   * - 3
     - clock offset
     - signed ppm, 2^-16 ppm resolution, the CLOCK_OFFSET layout
   * - 4
     - first paths
     - preamble index in bits 15:0, STS index in bits 31:16, each with 6
       fraction bits
   * - 5
     - preamble first-path power
     - power >> 25
   * - 6
     - preamble noise floor
     - power >> 25
   * - 7
     - relay verdict
     - the verdict word of the relay checker

Words 3 to 7 hold the figures of the slot's RX frame, which is Response j on
the initiator and the Final on the responder. A field without a value is
zero and its VALID bit is clear. Words 5 and 6 hold the preamble job's
powers whenever that job ran, also with PRE_FP_VALID clear.

.. list-table:: Header word
   :header-rows: 1
   :widths: 10 24 66

   * - bits
     - field
     - meaning
   * - 2:0
     - SLOT
     - responder slot
   * - 3
     - RESPONDER
     - 1 when this anchor had the responder role
   * - 4
     - RANGING
     - record from remote values written after the round record
   * - 5
     - MISSED
     - the slot's frame was not received, or its Response TX was refused
   * - 15:8
     - ROUND
     - round number, modulo 256
   * - 16
     - DS_VALID
     - word 1 holds a ToF
   * - 17
     - SS_VALID
     - word 2 holds a ToF
   * - 18
     - OFFSET_VALID
     - word 3 holds a clock offset
   * - 19
     - PRE_FP_VALID
     - preamble first path found
   * - 20
     - STS_FP_VALID
     - STS first path found
   * - 21
     - VERDICT_VALID
     - word 7 holds a verdict
   * - 22
     - TS_UNRELIABLE
     - aliased preamble CIR
   * - 23
     - TOF_OVERFLOW
     - a ToF did not fit its word
   * - 24
     - DS_ZERO
     - the DS-TWR denominator was zero, so DS_VALID is clear
   * - 31:28
     - LENGTH
     - record length in words, 8

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - requests
     - outcome
   * - APB read of the tap RAM during correlation
     - PSLVERR with ``prdata`` zero while the correlator owns the RAM
   * - configuration write during a frame
     - PSLVERR, no effect
   * - ZEROIZE during an STS
     - zeroize wins. The key and AES state are cleared in the cycle after
       the write, and the active frame is aborted as by ABORT.
   * - TX arm during RX
     - allowed. The TX is refused with the late flag at its start if an RX
       frame is in progress. An RX window that is still searching when the
       TX starts is closed with RX timeout status.
   * - FIFO pop and push in one cycle
     - both happen, and a FIFO with exactly eight free words after the pop
       accepts the push
   * - round START while a frame is active
     - refused with ARM_ERROR, nothing starts
   * - ROUND_CMD ABORT and START in one write
     - ABORT wins. An active round ends with END 2, an idle one stays idle,
       and no arm error is set
   * - REMOTE_COMMIT of a slot while its round record is formed, after the
       record copied the set, or in the cycle the round record is pushed
     - the round record takes the set that was valid before the write. The
       new set stays valid through the push and, coming after the round
       record, gives a ranging record of its own after that push when it
       matches the finished round (specification, Remote values).
   * - REMOTE_COMMIT of a slot while its ranging record is formed or in the
       cycle it is pushed
     - the new set stays valid through the push and, when it matches, gives
       a ranging record of its own after that push
   * - an event and its W1C clear in one cycle
     - the bit stays set
   * - RX_START and ABORT in one write
     - ABORT wins, nothing starts and no arm error is set
   * - TIMER_LOAD during a scheduled TX
     - refused with ARM_ERROR while anything is busy
   * - reset in the middle of a transfer
     - the transfer never completes (see Reset)
   * - two CTRL commands in one write
     - each follows its own rule, except that ABORT and ZEROIZE drop the
       starts

Reset
-----

``rst_n`` resets the whole block at a rising edge of ``clk``. Every register
takes the reset value in the tables above, every command pulse is low and a
pending tap request is dropped. RAM contents are not reset. ``tx_en`` is
low and the ADC stream is ignored.

While ``rst_n`` is low ``pready`` is low, so no transfer completes and a
transfer in progress is abandoned. A write whose first access cycle ended
before ``rst_n`` fell has taken effect, and the reset clears it with every
other register. The master must
start again with a setup phase. The first cycle after reset with ``psel``
high is taken as the setup cycle of a transfer, also when it is the access
phase of a transfer whose setup phase fell in the last reset cycle (see APB
transfers).
