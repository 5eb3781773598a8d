Timestamp and ranging unit
==========================

The unit owns the 40-bit timestamp counter, schedules delayed transmissions
and composes the TX and RX timestamps. The ranging arithmetic (DS-TWR and
compensated single-sided ranging) belongs to this unit as well. It is built
as ``eu_tsr_range`` and waits for the round controller, which will drive it
and place its results in the result record.

Counter
-------

The counter advances by 256 every cycle, so bits 7:0 are always zero and
only bits 39:8 count. ``TIMER_LOAD`` loads bits 39:8 from the staged value
in the cycle after the command, and counting goes on from there. The counter
is reset to zero.

Delayed TX
----------

A TX start takes the programmed RMARKER time with bits 6:0 cleared. The unit
then forms, over three cycles:

- the span of preamble and SFD, ``(P + S)·L·δ`` chips
- the first chip's time, ``RMARKER − 128·(P + S)·L·δ``
- the start time, the first chip's time less ``256·TX_PORT_LATENCY`` (three
  cycles from the start pulse to the first chip at the port)

In the third cycle after the command pulse the late rule is applied, with
the counter of that cycle. The start is
late when ``start − counter − 256·TX_LEAD``, read as a 40-bit signed value,
is negative. A late TX sets ``TX_LATE`` and ``TX_DONE``, and nothing leaves.

Otherwise the unit waits until bits 39:8 of the counter equal bits 39:8 of
the start time and pulses the sequencer's start. Bit 7 of the start time,
which is bit 7 of the first chip's time, puts the first chip into the second
chip lane. Because the counter steps by one in bits 39:8, the match happens
exactly once. The match is taken in the cycle of the late check as well,
which can happen only with ``TX_LEAD`` at 0, so a TX that passes the late
rule always leaves at its start time.

If a frame is being received when the match comes, the TX is refused:
``TX_LATE`` and ``TX_DONE`` are set and nothing leaves. When the last chip
has left, ``TX_DONE`` is set and the TX timestamp is latched:

``TX_TS = RMARKER + TX_ANT_DLY  (mod 2^40)``

``ABORT`` ends a scheduled or running TX at once with no event. A loss of PLL
lock ends it in the same way but sets ``PLL_LOSS`` and ``TX_DONE`` with no
timestamp, because software did not ask for the end and may be waiting for
``TX_DONE``. A TX start while the synchronized lock is low ends the same way.
The sequencer drops ``tx_en`` in the cycle after the abort reaches it, so
after a lock loss ``tx_en`` is low within the two synchronizer cycles plus
one.

RX timestamp
------------

The frame timer delivers T(B) with the boundary pulse. The next preamble
first-path result then gives

``RX_TS = T(B) + f − 64·N − RX_ANT_DLY  (mod 2^40)``

two cycles after the result, with ``f`` the 10.6 first-path index taken as a
count of time units. A first path after the peak (``f > 64·p + 32`` with
``p`` the peak index) comes from a wrapped back-search, so ``f − 64·N`` takes
the place of ``f``. A frame dropped before its boundary gives no
timestamp. Once the boundary has passed the frame has ended, so ABORT no
longer affects it: the CIR work completes and the timestamp is written.

Ranging
-------

The ranging engine takes one request at a time on ``eu_range_if`` and
answers with the DS-TWR ToF, the offset-compensated single-sided ToF, or
both. One 40x40 multiplier, one wide adder and one divider serve both
results, and a small sequencer steps them through the arithmetic below.
Every result is exact, so a model written from this section matches the
engine bit for bit for any 40-bit inputs.

Request and response
~~~~~~~~~~~~~~~~~~~~

Every time input is an interval, that is the later timestamp minus the
earlier one modulo 2^40, read as an unsigned 40-bit count of time units.
A round or reply interval is a positive duration, so a value with bit 39 set
is a long interval and never a negative one. The round controller forms the
local intervals from the round's own timestamps and takes the remote ones
from the values committed by firmware.

.. list-table:: Request
   :header-rows: 1
   :widths: 18 12 70

   * - signal
     - width
     - meaning
   * - ``req_valid``, ``req_ready``
     - 1 each
     - request handshake
   * - ``req_ds``
     - 1
     - compute the DS-TWR ToF
   * - ``req_ss``
     - 1
     - compute the single-sided ToF
   * - ``ra``, ``da``
     - 40 each
     - initiator round (poll sent to response received) and reply (response
       received to final sent), initiator clock
   * - ``rb``, ``db``
     - 40 each
     - responder round (response sent to final received) and reply (poll
       received to response sent), responder clock
   * - ``r``
     - 40
     - our round, our clock
   * - ``d``
     - 40
     - the remote reply, remote clock
   * - ``clock_offset``
     - 32
     - ``clock_offset_t``, 2^-16 ppm, positive when the remote oscillator
       runs fast against ours

.. list-table:: Response
   :header-rows: 1
   :widths: 18 12 70

   * - signal
     - width
     - meaning
   * - ``resp_valid``, ``resp_ready``
     - 1 each
     - response handshake
   * - ``ds_valid``
     - 1
     - ``ds_tof`` holds a ToF
   * - ``ds_zero``
     - 1
     - the DS-TWR denominator is zero
   * - ``ds_overflow``
     - 1
     - the DS-TWR ToF did not fit its word
   * - ``ds_tof``
     - 32
     - signed, 2^-6 time unit
   * - ``ss_valid``
     - 1
     - ``ss_tof`` holds a ToF
   * - ``ss_overflow``
     - 1
     - the single-sided ToF did not fit its word
   * - ``ss_tof``
     - 32
     - signed, 2^-6 time unit

``req_ready`` is high only while the engine is idle, and the engine copies
the request when it is accepted. The response stays on the port with
``resp_valid`` until ``resp_ready`` takes it, and ``req_ready`` rises in the
following cycle. A result that was not requested has its word at zero and
its flags clear. In the result record, ``ds_valid`` gives DS_VALID,
``ss_valid`` gives SS_VALID, and TOF_OVERFLOW is the OR of the two overflow
flags.

Arithmetic
~~~~~~~~~~

DS-TWR uses the asymmetric formula

``ToF = (Ra·Rb − Da·Db) / (Ra + Rb + Da + Db)``

with an 81-bit signed numerator and a 42-bit unsigned denominator.

The single-sided ToF is ``(R − D·(1 + ε)) / 2``. D is counted on the remote
clock, and when that clock runs fast by ``o`` ppm it counts too many units,
so ``ε = −o·10^-6``. With ``clock_offset`` as the integer ``c`` in
2^-16 ppm we scale by ``K = 2^16·10^6`` to stay in integers:

``ToF = ((R − D)·K + D·c) / (2K)``,  ``2K = 131,072,000,000``

The correction is first order in the offset. The neglected term is about
``D·ε²/2``, which is 0.2 time units for D = 2^28 units at 40 ppm.

Each result is a numerator ``n`` and a positive denominator ``d`` in time
units. The word is ``n·64/d`` rounded half away from zero:

``word = sign(n)·floor((128·|n| + d) / (2d))``

A word outside −2^31 to 2^31−1 saturates to the bound of its sign, and its
overflow flag is set. When all four DS-TWR intervals are zero, ``ds_zero``
is set, ``ds_valid`` and ``ds_overflow`` stay clear and ``ds_tof`` is zero.
The single-sided denominator is a constant and never zero.

Datapath
~~~~~~~~

Signs are kept apart from the magnitudes. The multiplier takes two unsigned
40-bit operands and forms nine 16x16 partial products, which it sums in
columns, rows and two carry steps over five pipeline stages. The wide adder
gives either ``a + b`` or ``|a − b|`` with the sign of ``a − b`` for 80-bit
operands, one 32-bit slice per cycle, so the carry of a wide sum never
crosses more than one slice in a cycle.

The divider is ``eu_div_iter`` of the first-path engine with an 87-bit
numerator ``|n|·2^7``, the 42-bit denominator and a 33-bit quotient ``t``,
at two cycles per quotient bit. The word magnitude is ``(t + 1) >> 1``. The
divider needs ``|n| >> 26`` below ``d``, and the engine compares the two
before the division. When the check fails the quotient cannot fit, so the
word saturates and the division result is ignored.

The steps of one result are:

#. DS-TWR only: ``Ra + Rb``, ``Da + Db`` and their sum on the adder
#. single-sided only: ``|R − D|`` and its sign on the adder
#. two products, ``Ra·Rb`` and ``Da·Db``, or ``|R − D|·10^6`` and
   ``D·|c|``
#. the numerator magnitude and sign on the adder. The single-sided
   numerator takes the first product shifted left by 16 bits, and the
   adder adds or subtracts according to the two signs.
#. the range check on the adder
#. the division and the rounding

Latency
~~~~~~~

The latency runs from the cycle in which the request is accepted to the
first cycle of ``resp_valid``. It is fixed, because the division always
runs.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - request
     - cycles
   * - both results
     - 193
   * - DS-TWR only
     - 102
   * - single-sided only
     - 92
   * - neither
     - 1

The 1,500-cycle budget after the frame covers both first paths, the relay
checker and ranging, so ranging takes 193 cycles of it. Each figure is
measured by ``make test-range`` on every request.

Verification
~~~~~~~~~~~~

``make test-range`` compares every response with the model of
``dv/model/eu_model_range.cpp`` and checks the latency on every request,
with random request gaps and random ``resp_ready``. It runs the directed
groups below and 100,000 random requests, and ``make sweep-range`` runs
1,000,000 random requests with another seed. The random requests mix
physical rounds at up to ±60 ppm, uniform 40-bit values, values of random
width and edge values, with random clock offsets and modes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - case
     - content
   * - ``range.wrap``
     - rounds whose timestamps straddle 2^40, and intervals with bit 39 set
   * - ``range.zero_ones``
     - zero and all-ones intervals and offsets
   * - ``range.numerator``
     - the largest and the most negative numerator, overflowing results
   * - ``range.denominator``
     - a zero and small DS-TWR denominator, and the divider range check
       near its limit
   * - ``range.negative``
     - negative ToF from both formulas
   * - ``range.offset``
     - ±40 ppm and the ends of ``clock_offset_t``
   * - ``range.rounding``
     - exact halves at 0, −1 and at both ends of the word
   * - ``range.modes``
     - each request mode
   * - ``range.latency``, ``range.handshake``
     - the table above and one response per request

A physical round is built from the timestamps of an initiator on our clock
and a responder whose clock runs fast by the stated offset. The model must
come within two time units of the true ToF on such rounds, which checks the
sign of the offset correction.

``make formal-range`` proves ``eu_div_iter`` against long division that
settles one bit every slice period beside it. After every bit the quotient
and remainder must equal the reference, and ``busy`` and ``done`` must
follow it cycle for cycle. The only assumption is the divider's own
precondition at a start (``num >> QUO_W`` below ``den``). Every proof is
complete (k-induction with SymbiYosys and bitwuzla) for every input and
start time:

- the engine's own widths, an 87-bit numerator, 42-bit denominator, 33-bit
  quotient and 32-bit slices, at depth 72
- 16/8/8 with 4-bit slices, at depth 60
- 8/4/4 with 2-bit slices, at depth 40, adding the product identity
  ``q·d + r = n`` with ``r < d``, which checks the reference itself

The proof does not cover the sequencer, the multiplier or the rounding,
which rest on the bench. It takes about three and a half minutes, so it runs
with ``make sweep`` and not in ``make test``.
