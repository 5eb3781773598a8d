Timestamp and ranging unit
==========================

The unit owns the 40-bit timestamp counter, schedules delayed transmissions
and composes the TX and RX timestamps. The ranging arithmetic (DS-TWR and
compensated single-sided ranging) belongs to this unit as well and is not
built yet.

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
exactly once.

If a frame is being received when the match comes, the TX is refused:
``TX_LATE`` and ``TX_DONE`` are set and nothing leaves. When the last chip
has left, ``TX_DONE`` is set and the TX timestamp is latched:

``TX_TS = RMARKER + TX_ANT_DLY  (mod 2^40)``

``ABORT`` or a loss of PLL lock ends a scheduled or running TX at once with no
event. The sequencer drops ``tx_en`` in the cycle after the abort reaches it,
so after a lock loss ``tx_en`` is low within the two synchronizer cycles plus
one.

RX timestamp
------------

The frame timer delivers T(B) with the boundary pulse. The next preamble
first-path result then gives

``RX_TS = T(B) + f − 64·N − RX_ANT_DLY  (mod 2^40)``

two cycles after the result, with ``f`` the 10.6 first-path index taken as a
count of time units. A frame dropped before its boundary gives no
timestamp. Once the boundary has passed the frame has ended, so ABORT no
longer affects it: the CIR work completes and the timestamp is written.
