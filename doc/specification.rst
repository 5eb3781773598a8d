Eucryptite-UWB specification
============================

Eucryptite-UWB is the ranging baseband of a car keyless-entry anchor. It takes
four complex 6-bit ADC samples per cycle, finds a frame, builds a 1,024-tap
preamble CIR, timestamps the first path in units of 15.65 ps and sends frames
as two ternary chips per cycle. One clock of 249.6 MHz runs everything, half
the chip rate of 499.2 Mchip/s.

The unit sections in ``doc/units/`` give the arithmetic of each unit exactly
enough to build a bit-true model. What is seen at the ports and registers is
in the interface document.

Clock and time
--------------

A sample is 64 time units, a chip 128 and a cycle 256. The timestamp counter
is 40 bits wide, advances by 256 every cycle and wraps modulo 2^40. Every
difference of two times is taken modulo 2^40, and a signed difference is the
40-bit result read as two's complement.

At the ports, the ADC sample in lane ``k`` of the cycle in which the counter
reads ``T`` is taken at time ``T + 64k``. The transmit chip in lane ``j`` of
the cycle in which the counter reads ``T`` leaves at ``T + 128j``.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - job
   * - receive front
     - ``eu_rx_front``
     - DC removal, AGC loop, fractional timing interpolator, derotator
   * - acquisition
     - ``eu_acq_corr``, ``eu_acq``
     - chip sums and sliding correlation (``eu_acq_corr``), preamble search,
       detection, coarse carrier offset, rake soft values, early first-path
       estimate
   * - carrier and timing loop
     - ``eu_loop``
     - second-order loop, clock offset, drift phase
   * - preamble CIR
     - ``eu_pcir``
     - decision-directed accumulation, 32-lane cyclic correlation, tap RAM
   * - SFD detector and frame timer
     - ``eu_sfd``
     - frame timebase, SFD detection, frame boundary, timeouts, receive
       state
   * - STS generator and correlator
     - ``eu_sts_gen``, ``eu_sts_corr``, ``eu_sts_corr_acc``
     - AES-128 counter mode, STS timing and readout, reference tap, the
       256-tap rings with their 64 lanes (``eu_sts_corr_acc``)
   * - first-path engine
     - ``eu_fp_stream``, ``eu_fp``
     - tap power, noise floor, peak and crossing map as the taps stream
       (``eu_fp_stream``), threshold, peak-relative floor, back-search,
       interpolation
   * - timestamp and ranging
     - ``eu_tsr``
     - counter, delayed TX, timestamps, ranging arithmetic
   * - relay and integrity checker
     - ``eu_relay``
     - four checks, aliasing, verdict word
   * - transmit sequencer
     - ``eu_tx_seq``
     - preamble, SFD and STS chips
   * - round controller and registers
     - ``eu_round``, ``eu_regs``
     - round schedule, remote values, result FIFO, APB4 registers,
       interrupt

Units are joined by SystemVerilog interfaces declared next to ``eu_pkg``.
Acquisition, the STS correlator and the first-path engine are each two units
of ``eu_top``, so that every unit stays under the budget of 60,000 cells
after mapping.
The receive datapath is a fixed-rate stream with no backpressure. Work after
the frame (correlation, first path, ranging) runs as jobs with valid/ready
handshakes.

Encodings
---------

The ternary, ADC sample and transmit chip encodings are given in the interface
document, section Encodings.

Frame format
------------

A frame is a preamble of P symbols (16 to 4,096), an SFD of S symbols (4 to
64) and an STS of zero to four segments. A preamble symbol is the loaded
code of L elements (15 to 128), each followed by δ−1 zero chips, with δ a
power of two from 2 to 32 and Lδ at most 512 chips. An SFD symbol is the
preamble symbol times its pattern value. RMARKER is the first chip after the
last SFD symbol. A symbol holds N = 2Lδ samples, from 60 to 1,024, always a
multiple of 4.

The code and SFD pattern come from the register tables. Element 0 of the
code is sent first, and SFD pattern value 0 multiplies the first SFD symbol.
A frame with an STS continues after RMARKER as given in Scrambled timestamp
sequence, and a frame with none ends at RMARKER. For a frame with an STS,
the code's periodic autocorrelation sidelobes must stay under a quarter of
its peak magnitude (``|R(k)| < R(0)/4`` for k = 1 to L − 1, with R as in
the first-path engine section), or the early first-path estimate can fall
on a sidelobe and misplace the STS window.

Receive stream
--------------

The front delivers four samples a cycle on the transmitter's sample grid.
Each output lane ``l`` of the cycle ``t`` stands for raw ADC time
``4(t − FRONT_LATENCY) + l + φ_l/64`` samples, where ``φ_l`` (0 to 63) is the
interpolator phase of that lane and raw sample ``4c + k`` is ADC lane ``k`` of
cycle ``c``. The grid spacing differs from one raw sample by the drift, so a
raw slot holds zero, one or, rarely, two grid points. A slot with none gives
an invalid lane. A slot with two gives its earlier point, and the lane
carrying the next valid sample has its ``skip`` flag set, so one frame
address is passed over. FRONT_LATENCY is fixed in the package.

Frame timebase
--------------

The frame timer owns the one timebase that the receive units share. For every
cycle it gives each lane's frame address (0 to N−1), the lane valid flags,
the lanes that hold address 0 and the frame count. A valid lane takes the
next address, and a skip passes over one more. The timebase output lags the
receive stream by TIMEBASE_LATENCY cycles exactly.

Acquisition sets the timebase at detection. The reference path is the
tracked strongest path of the preamble. The frame origin, address 0, sits
D0 = 48 samples after the code start of the reference path. Frame ``k`` holds
addresses 0 to N−1 from its origin, and frame 0 is the frame in progress at
detection.

Code symbol ``k`` of the reference path starts at address N−D0 of frame
``k−1`` and ends at address N−D0−1 of frame ``k``. Its soft value and its
decision must be available when frame ``k+1`` starts, D0 samples after the
code symbol's last sample. D0 is therefore the decision latency budget.

Preamble accumulation and the CIR index
---------------------------------------

The preamble CIR delays every sample by D0 samples before it accumulates it,
so each commit covers exactly one code symbol of the reference path and is
weighted by that symbol's own decision. A sample keeps the frame address it
had on arrival. Accumulator word ``a`` therefore holds the sum over
committed code symbols of ``w_k · x_k(a)``, where ``x_k(a)`` is the sample of
code symbol ``k`` at frame address ``a`` and ``w_k`` is its decision. The last
SFD symbol is committed with its known pattern value.

Correlation gives tap ``i`` (0 to N−1) as the sum over code elements ``m`` of
``c_m · acc[(i + 2δm) mod N]``. A path whose code starts ``o`` samples after
the reference path's code start lands at index ``(N − D0 + o) mod N``. The
reference path is at N−D0, and earlier paths are at lower indices. A path
more than N−D0 samples ahead of it wraps to the top of the index range, which
only matters when the back-search bound reaches past index 0. The first-path
search then wraps with it, and a first path that lies after the peak index
stands for the index ``f − 64N``, one symbol earlier.

Each new detection starts the accumulator empty, even within one RX window,
so no part of a dropped frame's CIR remains.

Timestamps
----------

Let B be the frame boundary after the last SFD symbol, that is, address 0 of
the frame that follows it, and let T(B) be the raw ADC time of the sample at
B in time units:

``T(B) = C_B − 256·RX_PORT_LATENCY + 64·lane_B + φ_B``

where ``C_B`` is the counter in the cycle that the boundary leaves the
timebase, ``lane_B`` its lane and ``φ_B`` that lane's interpolator phase.
The phase is the one latched with the boundary sample itself, so a phase
wrap between RMARKER and B costs nothing.

The RMARKER of a path at CIR index ``f`` (10 integer and 6 fraction bits,
so ``f`` is also a count of time units) is ``T(B) + f − 64N``. The reference
path's RMARKER is ``T(B) − 64·D0``. The RX timestamp is the RMARKER of the
preamble first path minus the RX antenna delay:

``RX_TS = T(B) + f − 64N − RX_ANT_DLY  (mod 2^40)``

When the preamble first path lies after the peak (``f > 64·p + 32``, which
only a wrapped search gives), ``f − 64N`` takes the place of ``f``.

The preamble first path is held to a floor below the CIR peak that the
engine derives from the worst periodic-autocorrelation sidelobe of the loaded
code, so a copy of a path that the code leaves ahead of it is never reported.
A genuine early path under that floor is lost too, which is the limit of the
code. At the reset margin the floor lies 21 to 24 dB below the peak for the
m-sequence of 31 elements, 27 to 30 dB for 63 and 33 to 36 dB for 127, and
12 to 18 dB for most codes of the code table. The noise floor is taken from
tail differences 2δ taps apart, so the copies of an m-sequence do not raise
the crossing threshold. The first-path engine section gives the rule and
every value.

A delayed TX is programmed with its RMARKER chip time. Bits 6:0 of the
programmed time are ignored, so the time is chip-exact. The TX timestamp is
that time plus the TX antenna delay. The first preamble chip leaves
``128·(P + S)·Lδ`` units before RMARKER.

Scrambled timestamp sequence
----------------------------

A frame may carry an STS after RMARKER. STS_CFG.SEGS gives the number of
segments, 0 for a frame with no STS and 1 to 4 otherwise. The layout, in
chips counted from RMARKER, is:

- a gap of GAP0 chips (at least 256)
- segment 0 of ``K·1024`` chips, K = STS_CFG.SEG_KCHIPS from 1 to 128
- a gap of GAP chips, then segment 1, and so on up to the last segment

GAP0 and GAP are multiples of 8 chips, because their bits 2:0 are ignored.
The frame ends with the last chip of the last segment. In a segment, chip
``j·s`` is a pulse for every ``j`` from 0 to ``K·1024/s − 1``, with the pulse
spacing ``s`` of 4 chips, or 8 when STS_CFG.SPACING8 is set. All other
chips of the segment and of the gaps are zero. A frame therefore holds
``M = SEGS·K·1024/s`` pulses, numbered from 0 in the order they are sent,
and ``M/128`` keystream blocks.

Pulse polarity
~~~~~~~~~~~~~~

The polarities come from AES-128 in counter mode. Let ``C`` be the 128-bit
counter block of the frame (STS_CTR3 holds bits 127:96 and STS_CTR0 bits
31:0) and ``K`` the 128-bit key (KEY3 bits 127:96, KEY0 bits 31:0). Both
enter AES as 16 bytes with byte 0 taken from bits 127:120, as in FIPS-197.
Block ``b`` of the keystream is ``AES_K((C + b) mod 2^128)``, read as 16
bytes in the same order. Pulse ``n`` takes bit ``7 − (n mod 8)`` of byte
``(n mod 128)/8`` of block ``n/128``. A one sends a positive pulse (ternary
+1) and a zero a negative pulse (−1).

Outside a round, firmware writes the counter block for each frame, and the
block is not advanced by the hardware. Transmitter and receiver of one frame
must hold the same key and counter block.

Key
~~~

The key registers are write only and are never readable. A read with a
secure access returns zero, and any access that is not secure
(``pprot[1]`` set) gets PSLVERR. The key is valid once each of the four
words has been written since the last reset or ZEROIZE. ZEROIZE and reset
clear the key, the AES state and every buffered keystream bit, and ZEROIZE
also ends the active frame as ABORT does. RX_START and TX_START with SEGS
not zero are refused with ARM_ERROR while the key is not valid, and STATUS
bit KEY_VALID shows the key state.

With SEGS above 0, a layout with SEGS above 4, SEG_KCHIPS of 0 or above 128,
or GAP0 below 256 is illegal, and a start with it is refused with ARM_ERROR.
With SEGS = 0 the other fields are not checked.

STS window and first path
~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver counts STS time in the frame timebase from the reference
path's RMARKER, D0 samples before the boundary B, so it follows every slip.
Pulse ``n`` of the reference path arrives at sample ``p_n = 2·c_n`` from
there, with ``c_n`` the pulse's chip offset from RMARKER in the layout
above.

The STS window holds W taps, 256 at spacing 8 and 128 at spacing 4. Its
lead is ``w = min(2·E + MARGIN, W − 1)`` samples, with E the early
first-path estimate of acquisition in chips and MARGIN from STS_CFG. The
limit keeps the reference path inside the window. STS tap ``t`` (0 to W−1)
is

``sts[t] = Σ_n pol_n · x(p_n − w + t)``

over every pulse of the frame, with ``x`` the derotated receive stream at
that timebase position and ``pol_n`` the pulse's polarity. The reference
path sits at tap ``w`` and earlier paths at lower taps. The taps are 2×25
bits and saturate with the STS_SAT sticky flag.

An STS first path at tap index ``g`` (8 integer and 6 fraction bits, so
also a count of time units) has its RMARKER at

``T(B) − 64·D0 + g − 64·w``

and the relay checker compares it with the preamble first path's RMARKER
``T(B) + f − 64N`` on the same scale. The STS first path is held to a floor
below the STS peak set by the pulse count, ``D = floor(log2 M) − 4`` octaves
at reset, which keeps it off the polarity sidelobes and loses a genuine path
more than about ``3·D`` dB below the peak. Both are reported relative to the
reference RMARKER ``T(B) − 64·D0``, as signed counts of time units. The STS
timestamp is the STS first path's RMARKER minus the RX antenna delay.

Errors
------

.. list-table::
   :header-rows: 1

   * - case
     - action
   * - delayed TX programmed in the past, or inside an RX frame
     - late flag, nothing leaves, TX done with error
   * - no preamble within the RX window
     - RX timeout status, window closes
   * - SFD missed after detection
     - SFD timeout status, frame dropped, search resumes if the window is
       open
   * - ``adc_valid`` low after detection
     - frame aborted with a sample-gap error
   * - PLL lock lost during TX or RX
     - frame aborted with PLL loss status, and TX done for a TX. ``tx_en``
       is low within the synchronizer latency plus one cycle.
   * - accumulator or tap saturation
     - value saturates, sticky flag, frame continues
   * - RX or TX start with an illegal (L, δ) pair, or RX while the CIR is
     busy
     - arm error status, nothing starts
   * - APB access to an unmapped, reserved or locked address
     - PSLVERR, no effect

Reset
-----

``rst_n`` is synchronous and active low, and it resets the whole block, the
only clock domain. Every control register, state machine, flag and counter
takes its reset value. RAM contents and datapath registers are not reset;
the reached range of the accumulator and the valid flags of every pipeline
make sure no stale value is ever used. The read data of a RAM wrapper
(``eu_ram_1r1w``, ``eu_ram_sp``) is valid only in the cycle after a read, as
the macros behind them give it, so every user registers it there. While
``rst_n`` is low, ``pready`` is
low, so no APB transfer completes, ``tx_en`` is low and the ADC stream is
ignored. The first cycle after reset accepts a transfer like any other.

Relay verdict
-------------

The checker reports the aliasing reason in addition to the relay reasons,
never in place of them. When the STS CIR shows a channel longer than the
preamble symbol allows, the aliasing bit is set, the timestamp is marked
unreliable, and the first-path difference, peak, early-energy and power-ratio
checks are still evaluated and reported. A verdict with the aliasing bit set
never counts as passed. An attacker who adds a late echo therefore cannot
turn a relay verdict into an aliasing verdict.

Rounds
------

A round is one DS-TWR exchange between an initiator and M responders, M
from 1 to 8. The round controller (``eu_round``) runs its frames through the
same delayed TX and windowed RX as firmware would, forms the intervals from
the round's own timestamps, asks the ranging engine for the ToF and pushes
one record per slot into the result FIFO. Every sum of times below is taken
modulo 2^40 and every comparison is a signed difference modulo 2^40.

Schedule
~~~~~~~~

The frames of a round carry a schedule index: the Poll is 0, the Response of
slot j (0 to M−1) is 1 + j and the Final is M + 1.

On the initiator:

- the Poll is sent with its RMARKER at ROUND_TIME, chip exact like TX_TIME
- for each slot j an RX window expects the Response at
  ``E_j = ROUND_TIME + RESP_OFFSET + j·SLOT_SPACING``
- the Final is sent with its RMARKER at ROUND_TIME + FINAL_OFFSET.

On the responder, whose slot is OWN_SLOT:

- the Poll window opens at START
- with P the RX timestamp of the Poll, the Response is sent with its
  RMARKER at ``P + RESP_OFFSET + OWN_SLOT·SLOT_SPACING`` (bits 6:0 ignored)
- the Final window expects the Final at P + FINAL_OFFSET.

A round RX window other than the Poll window opens when the counter reaches
the expected RMARKER minus RX_LEAD. Every window stays open RX_WINDOW cycles
and takes one frame, however many detections it sees. We refuse a START
with RX_WINDOW zero.

A slot whose frame is missed is marked MISSED in its record and the round
goes on. A frame is missed on an RX timeout, an SFD timeout that closes the
window, a sample gap, a Response TX refused as late, or an RX that cannot
start because the CIR, STS or relay work of the previous frame is unfinished
or because its open time has already passed when the controller reaches it.
A Poll TX refused as late, or no Poll within the responder's window, ends the
round as failed with no records. A Final TX refused as late leaves every
slot without DS-TWR.

The round ends after the Final. On the initiator this is the TX done of the
Final. On the responder it is the end of the Final's CIR, first-path, STS
and relay work, or the Final missed. The controller then waits for the work
of the last RX frame, forms the ToF of each slot in turn and pushes the
records, the initiator M records in slot order and the responder one record
for OWN_SLOT.

The last record must be pushed no later than 6,000 cycles after the end of
the round's last frame (requirement target 4). The end of a frame is the end
of its last STS segment, or of its SFD without an STS.

Abort
~~~~~

ROUND_CMD.ABORT, CTRL ABORT or ZEROIZE and the loss of PLL lock end the round
at once with their END code. The active frame is aborted as by CTRL ABORT and
no record is pushed.

STS counter block
~~~~~~~~~~~~~~~~~

During a round the frame at schedule index i uses the counter block
``STS_CTR + B·i``, where B is the number of AES blocks per frame, the
frame's STS pulse count over 128 (``SEGS·SEG_KCHIPS·1024/s/128``, zero
without an STS). At every round end or abort the counter block moves past the
whole schedule, ``STS_CTR += B·(M + 2)`` modulo 2^128, and ROUND_NUM
increments modulo 256. Both ends of a round must start from the same counter
block and key.

Intervals
~~~~~~~~~

The local intervals of slot j are differences of the round's own TX and RX
timestamps, antenna delays included:

- initiator: ``Ra_j = RX(Response j) − TX(Poll)`` and
  ``Da_j = TX(Final) − RX(Response j)``
- responder: ``Db = TX(Response) − RX(Poll)`` and
  ``Rb = RX(Final) − TX(Response)``.

Firmware commits the remote intervals of a slot with the number of the round
they belong to. On the initiator REMOTE_R is Rb_j and REMOTE_D is Db_j of
responder j. On the responder REMOTE_R is Ra and REMOTE_D is Da of the
initiator, committed for OWN_SLOT.

The ranging engine of the timestamp and ranging section gives two ToF values:

- DS-TWR, ``(Ra·Rb − Da·Db)/(Ra + Rb + Da + Db)``, when both local and both
  remote intervals are present
- single-sided, with R the local round interval and D the remote reply
  interval (initiator ``R = Ra_j``, ``D = Db_j``, responder ``R = Rb``,
  ``D = Da``), when both are present. It is corrected with the clock offset
  of the slot's RX frame, which is Response j on the initiator and the Final
  on the responder, or with zero if that frame gave none.

Remote values
~~~~~~~~~~~~~

A committed remote set is used only for the record of its own round number
and slot, and it is invalidated when that record is pushed. A later commit
for the same slot replaces the set. A record takes its copy of the set when
it starts to be formed, and a set committed after that copy is not
invalidated by the record's push. Round numbers compare for equality only.
A responder can therefore commit values for the next round before it starts,
and values of an earlier round are never combined with a later round's own
timestamps.

Remote values often arrive after the round, because Rb needs the Final. We
hold the local intervals and frame figures of every slot until the next
START. A commit whose round and slot match the last round that ended with
END 1, for a slot whose local intervals are held, starts a ranging
computation when it comes after the slot's round record copied its set. It
pushes a record with RANGING set and every ToF that the values now allow,
no later than 2,000 cycles after the commit. A commit made before the round
record's push waits for that push, and one made while a ranging record of
the slot is formed, or in the cycle of its push, gives a ranging record of
its own after that push. A commit with both valid flags clear starts none.

Timing budgets
--------------

Every unit is laid out on its own, so a path between two units is timed in
two halves, one in each unit. Each half gets a share of the 4.0 ns cycle at
the unit's ports, and the two shares and an allowance for the route between
the units add up to one cycle. A path that meets the budgets of both units
then meets the clock in the assembled block.

.. list-table::
   :header-rows: 1

   * - share
     - percent of the cycle
     - spent on
   * - output
     - 30
     - the driving unit, from the clock edge to its port: a flop and a small
       multiplexer
   * - route
     - 10
     - the wire between the units and the clock skew between them
   * - input
     - 60
     - the receiving unit, from its port to its flops, setup included

A unit is timed with an input delay of 40% of the cycle on every input (the
driver's share and the route) and an output delay of 70% on every output
(the route and the receiver's share). At the block pins a fifth of the cycle
stays outside, so a block input arrives at 20% of the cycle and a block
output must be valid at 80%. The route allowance applies between a pin and
its unit too. For hold, a block input changes no earlier than the hold margin
of 20 ps after the clock edge, and a block output must hold its value that
long. Both are taken on ideal clocks, with the flops outside the pins assumed
to sit behind a tree as deep as the block's own.

A port that is combinational from the unit's inputs can't meet the output
share, because its inputs arrive at 40% of the cycle. Such a port has an
output share of its own, larger by the time that the unit may spend between
input and output. Each input that it drives has a smaller input share, so
that every connection still fits in one cycle. These ports are listed with
their shares and reasons in the budget table of the synthesis scripts. An
input with an input share of its own is listed in the same way. ``rst_n``
reaches every unit at 35% of the cycle, after the fifth at the block pin and
600 ps of reset tree, so an output that is held low during reset is
combinational from an input in this sense.

The register path starts and ends in the flops of the register block. The
block samples the APB setup phase into flops, so the access that a unit
range sees in the first access cycle leaves flops. The unit answers
combinationally from that access, which its output share of 70% covers, and
the block takes the answer into flops with an input share of 20%. ``pready``,
``pslverr`` and ``prdata`` leave those flops gated with ``rst_n``, which gives
them an output share of 45%, like every output held low during reset. The
lock and busy state that a transfer uses are sampled in its setup cycle, so
the busy flags of the units only reach flops in the register block. The
busy flag of the relay checker is still combinational from the frame end of
the frame timer, because it must rise in the cycle of that end, and it keeps
its own shares.

For the minimum delay, every flop of the assembled block is taken to sit
behind a clock tree of the same latency, the clock-tree allowance of 80 ps.
A unit output must hold its value until the allowance and a hold margin of
20 ps have passed after the clock edge, 100 ps in all, and a unit input is
timed as changing no earlier than that. From clock-tree synthesis on, the
unit's own flops are timed behind the unit's own tree, so an input that goes
straight to a flop keeps the margin while that tree is no longer than the
allowance. Without the allowance such an input would break hold by about the
delay of the receiving tree, which the driving unit's tree makes up for in
the assembled block.

The allowance is the insertion delay to the flops of eu_tx_seq after
clock-tree synthesis at the slow corner (76 to 83 ps, and 41 to 45 ps at the
fast corner), from a run of the flow up to its cts step with the unit config
of ``make pnr``. The same figure holds at both corners, because the unit SDC
takes one minimum delay per port. A unit whose tree is shorter than the
allowance, as that of eu_tx_seq at the fast corner, may need hold buffers on
outputs that leave a flop with little logic behind them, and a unit whose
tree is longer needs them on inputs that go straight to flops. The allowance
goes into the minimum input and output delays rather than into a source
latency of the unit clock, because such a latency also delays the unit's own
flops and cancels.
