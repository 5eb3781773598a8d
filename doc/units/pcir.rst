Preamble CIR
============

The preamble CIR (``eu_pcir``) accumulates the received preamble coherently
modulo the symbol, weighted by the per-symbol decisions of the frame timer.
After the SFD it correlates the accumulator cyclically with the code on 32
add lanes, writes the 1,024-tap CIR into its tap RAM and streams every tap to
the first-path engine. It is built from four modules:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``eu_pcir``
     - unit state, accumulator and tap RAM instances, job handshake and status
   * - ``eu_pcir_acc``
     - D0 delay line and its register files, decisions, bank pipeline,
       reached range, final commit
   * - ``eu_pcir_corr``
     - block order, chunk loader, sliding register, 32 lanes
   * - ``eu_pcir_taps``
     - shadow register, tap stream, tap RAM, neighbourhood and APB reads

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``frame`` (``eu_frame_if.snk``)
     - in
     - timebase, ``state``, ``detect`` and decisions
   * - ``csr`` (``eu_csr_if.pcir``)
     - in, status out
     - ``frame_cfg``, ``code``, ``pcir_cfg``, ``fp_pre_cfg``, ``cir_busy``,
       ``cir_done``, ``acc_sat``, ``tap_sat``
   * - ``cir`` (``eu_cir_if.src``)
     - out, ready and reads in
     - first-path job, tap stream, neighbourhood reads, ``job_done``
   * - ``tap_rd`` (``eu_tap_rd_if.pcir``)
     - in, ack out
     - APB reads of the tap RAM

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - field
     - sampled
     - use
   * - ``frame_cfg.code_len`` (L), ``frame_cfg.delta_log2`` (δ),
       ``frame_cfg.sym_samples`` (N)
     - at every ``frame.detect``
     - symbol length, element spacing 2δ samples
   * - ``code``
     - at every ``frame.detect``
     - code elements c_0 to c_{L−1}, ``10`` reads as 0
   * - ``pcir_cfg.settle_syms`` (S)
     - at every ``frame.detect``
     - code symbols 1 to S are not accumulated
   * - ``fp_pre_cfg``
     - with ``dec_last``
     - passed in the job, sets the block order

N must be 2Lδ with a legal pair. The register block checks this at arm.

Accumulation
------------

Samples and symbols
~~~~~~~~~~~~~~~~~~~

We take every valid lane of the timebase from the ``frame.detect`` cycle on.
A lane carries its sample ``x``, its frame address ``a`` and its frame ``f``,
which is ``sym_count`` plus one from the first lane of a new frame onward, as
the frame timer section defines. In lanes 1 to 3 we find that lane as the
first valid lane whose address is below that of the valid lane before it,
which may sit in the previous cycle. A wrap at lane 0 is already counted in
``sym_count``. The unit never uses ``sym_start``, so a frame whose address 0
was passed over by a skip (it starts at address 1 and no lane has
``sym_start``) is handled like any other. The lane belongs to code symbol

``k = f + 1`` when ``a ≥ N − D0``, and ``k = f`` otherwise,

with D0 = 48. Code symbol 0 is cut by the detection and is never committed.

Every lane passes a delay line of 12 cycles (D0 samples), which keeps its
sample, address, valid flag, symbol number and skip mark (below). The sample,
address and symbol number of each lane sit in a 32 × 40-bit register file that
is written and read in every cycle. Only the valid flags and marks are kept in
flops. They are cleared at ``frame.detect`` and by reset, so lanes from before
a detection never reach the accumulator.

Each accumulator word (address a) holds a 2×20-bit accumulator, the last
delayed sample written to it (2×8 bits), the low two bits of that
sample's code symbol and a stale bit. When a lane of code symbol ``k`` reaches the
accumulator at address ``a``, the word is read back. The stored sample is
committed with the weight of code symbol ``k − 1`` if it belongs to that
symbol, and the lane's own sample then replaces it. So while code symbol
``k`` is written, code symbol ``k − 1`` is committed, and each commit covers
exactly one code symbol of the reference path.

Weights
~~~~~~~

Every decision (``dec_valid`` with ``dec_sym`` = k) gives the weight of code
symbol k. The weight is the decision (+1, −1 or 0, ``10`` as 0), or 0 when
any of these hold:

- k ≤ S, so the first symbol accumulated is S + 1
- 4,128 earlier decisions of this detection have already had a nonzero weight
- ``dec_last`` has already been seen for this detection

A symbol without a decision has weight 0. The decision that carries
``dec_last`` is weighted like any other, and the frame timer puts the last
SFD pattern value into its ``dec``. It ends accumulation, and we call its
symbol K.

Commit rule
~~~~~~~~~~~

Write ``x_k(a)`` for the sample of code symbol ``k`` at address ``a``, if a
lane with that address and symbol was taken. A skip in the timebase leaves
one address without a sample in that symbol. The sample ``x_k(a)``, for
S + 1 ≤ k ≤ K, is committed if and only if

- k = K, or
- ``x_{k+1}(a)`` exists.

A stored sample whose next symbol skipped its address is never committed,
however many symbols skip that address in a row. The two-bit tag alone can't
ensure this, because a sample of symbol k would match again when the address
is passed over in four or more successive symbols. We therefore mark the
skipped address itself:

- The frame interface carries no skip flag, so a skip is seen as an address
  gap. A valid lane whose address is not the one after the previous valid
  lane (modulo N) carries a mark for the address it passed over. The first
  valid lane after ``frame.detect`` has no previous lane and carries no mark.
- The mark travels with the lane through the delay line. When it leaves, it
  becomes a request of its own for the passed address, which reads the word
  and writes it back with the stale bit set. Whether it writes is decided three
  cycles after it leaves, together with the weights of the lanes beside it.
- A lane write clears the stale bit of its word. A stored sample is
  committed only when the word has been reached since the detection, is not
  stale and is tagged with the previous symbol.
- Marks of slots in a symbol above K are dropped, so the final pass still
  commits a sample of K whose address symbol K + 1 passed over. Marks still
  in flight when ``dec_last`` is taken belong to symbols K − 1 to K + 1, so
  the slot's two-bit symbol is enough to tell K + 1 apart.

After accumulation, for I and Q separately,

``acc(a) = Σ_k w_k · x_k(a)``

over the committed samples, where each addition in increasing k is clamped
to ±(2^19 − 1). A clamp pulses ``acc_sat``. With the samples clamped to ±127
by the front and at most 4,128 nonzero weights, the sum can't reach the
clamp. A word that was never written reads as 0.

Start and end
~~~~~~~~~~~~~

Accumulation starts at every ``frame.detect``. The reached range (below), the
decision buffer, the flags of the delay line, the bank pipeline and pending
slots and the nonzero-weight count are cleared in that cycle, so a second
detection in one RX window starts from an empty accumulator.

Before ``dec_last``, accumulation is dropped in any cycle in which
``frame.state`` is ``RX_IDLE`` or ``RX_SEARCH`` (SFD timeout, abort, sample
gap, PLL loss). The unit then returns to idle, ``cir_busy`` falls and the tap
RAM keeps the previous CIR.

After ``dec_last``, lanes of symbols above K are not written. A drain of 20
cycles then makes sure that the delay line, the mark stages and the bank
pipeline hold nothing of symbol K or earlier. The drain starts when
``dec_last`` is taken and starts again whenever a lane or mark of symbol K or
earlier enters the delay line after that. A final pass then reads every word,
8 addresses a cycle, and commits the samples still tagged K with ``w_K``.
Once ``dec_last`` has been taken the CIR is always finished, whatever happens
to the frame later.

Decision timing
~~~~~~~~~~~~~~~

The weight is applied three cycles after the lane leaves the delay line.
The first lane of code symbol k + 1 (address N − D0 of frame k) is on the
timebase in cycle ``t``, and frame k + 1 starts there 48 samples later, in
cycle ``t + 12`` or, after one invalid lane, ``t + 13``. The frame timer
delivers the decision of symbol k no later than that frame start, so it is
registered by ``t + 14``. The lane leaves the delay line in cycle ``t + 12``
and its weight is read in ``t + 15``, one cycle to spare. A bank conflict
(below) delays a lane by one more cycle, which only adds margin. A mark
decides on its write in the same stage as a lane reads its weight, so a mark
from the slots of symbol K + 1 is always seen after ``dec_last`` and dropped. Decisions
are kept in a four-entry buffer indexed by the low bits of the symbol, so
the weight of symbol k − 1 is still held when the decision of k + 1 arrives.

Memory
~~~~~~

The accumulator is eight 1R1W banks of 128 × 64 bits. Address ``a`` is in
bank ``a mod 8`` at row ``a div 8``. A word is laid out as:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 19:0
     - accumulator I
   * - 39:20
     - accumulator Q
   * - 47:40
     - delayed sample I
   * - 55:48
     - delayed sample Q
   * - 57:56
     - code symbol of the delayed sample, low two bits
   * - 58
     - stale bit
   * - 63:59
     - zero

A word is read in the cycle after its lane or mark leaves the delay line, and
written three cycles later. The same word is read again N addresses later, at
least ten cycles even with a skip in every cycle, so a read never meets a write
of the same word.

The unit keeps no flag per word. A skip passes over exactly one address, so
lanes and marks together reach every address in order from the first one after
the detection, and the words reached so far form a range that starts there. We
keep its first and last address and a flag that is set when the run comes back
to the first address. A request whose word has not been reached before writes
an accumulator of zero, because nothing was stored to commit, and a mark there
also sets the stale bit. A dropped mark still makes this write. The final pass
writes every word below N and gives a word outside the range an accumulator of
zero, so the correlator reads the banks as they are. The range is cleared by
reset and at every ``frame.detect``.

The lanes of one cycle and the addresses they pass over are at most six
consecutive addresses modulo N, so they fall in distinct banks except across
the frame wrap when N mod 8 = 4 (δ = 2 and odd L). There, addresses ``a`` and
``a + 4 − N`` meet in one bank, and with two skips in the cycle a second pair
can meet too. The later request of a pair is held one cycle in one of two
pending slots. The next cycle's requests can't use those banks, because they
follow on from the last address of the run, so the hold stays inside the
ten-cycle margin.

Correlation
-----------

Correlation starts when the final pass has written its last word. Tap ``i``
(0 to N−1) is, for I and Q separately,

``tap(i) = Σ_{m=0}^{L−1} c_m · acc((i + 2δm) mod N)``

With at most 128 accumulator words below 2^19 in magnitude, a tap stays below
2^26 in magnitude, inside the 28-bit tap. The lanes therefore carry no clamp,
and ``tap_sat`` is held low.

A lane keeps each of its two taps as a 28-bit sum and the six carries out of
its 4-bit groups. A step adds the word, its complement with a carry in, or
zero into every group at once, with the stored carry of the group below, so no
carry runs further than four bits. The value of a tap is the sum plus the
carries at bits 4, 8, and so on up to 24, taken modulo 2^28. It is resolved
only when the tap leaves the shadow register.

Lanes and sliding register
~~~~~~~~~~~~~~~~~~~~~~~~~~

A block is 32 consecutive taps ``i0`` to ``i0 + 31`` (modulo N). Lane ``j``
holds tap ``i0 + j``. For code element m the lanes add or subtract the
window of accumulator words ``i0 + 2δm`` to ``i0 + 2δm + 31``. A loader reads
chunks of G consecutive words a cycle (G = 4 at δ = 2 and 8 otherwise), which
always fall in distinct banks, and shifts them into a 32-word sliding
register. Overlapping words of successive windows are reused, so each
element after the first costs E chunks:

.. list-table::
   :header-rows: 1

   * - δ
     - G
     - first element (F chunks)
     - further elements (E chunks)
   * - 2
     - 4
     - 8
     - 1
   * - 4
     - 8
     - 4
     - 1
   * - 8
     - 8
     - 4
     - 2
   * - 16
     - 8
     - 4
     - 4
   * - 32
     - 8
     - 4
     - 4, skipping the 32 words between windows

A block takes ``C = F + (L − 1)·E`` loader cycles. When a block is done the
lanes move their 32 taps into a 32-tap shadow register, from which the taps
are streamed and written to the tap RAM while the next block computes. The
shadow register holds the taps with their group carries, and a one-hot pointer
selects the tap that is resolved and offered.

The last chunk of a block is issued at once, and the lanes keep the finished
taps until the shadow register is empty. The taps are then handed over, and
the next block issues its first chunk in the cycle after the handover. A block
waits only at its first chunk, where the sliding register holds nothing that
is needed, because the first element refills all 32 words. The sliding
register therefore shifts by G in every cycle.

Block order
~~~~~~~~~~~

Blocks sit on a grid of 32 taps that starts at the tail. With ``t0`` the
tail start (``fp_cfg.tail_start``, taken as 0 when it is N or more), the
position of tap ``i`` is ``(i − t0) mod N``, and position block ``p`` holds
positions ``32p`` to ``32p + 31``. There are ``B = ceil(N/32)`` blocks, and
the last one is short when N is not a multiple of 32. Let

- ``T = 2^min(tail_log2, floor(log2 N))`` and ``KT = ceil(T/32)``, the
  tail blocks
- ``w0 = N − 48 − bound`` when that is positive and 0 otherwise, the first
  tap of the back-search window
- ``kw = max(KT, floor(((w0 − t0) mod N)/32))``, the block holding ``w0``

The blocks are computed and streamed in the order

``0, 1, ..., KT − 1, kw, kw + 1, ..., B − 1, KT, KT + 1, ..., kw − 1``

and within a block in increasing position. So every tail tap comes before
any other tap, and the back-search window follows from its grid block on.
A block may carry up to 31 taps around a region edge (taps after the tail in
the last tail block, taps before ``w0`` in block ``kw``). Every tap ``i`` in
0 to N−1 is streamed exactly once.

Cycle count
~~~~~~~~~~~

The counts below are differences of cycle numbers, where an input is seen in
cycle x and a registered output changes in cycle x + 1. They hold with the job
taken at once and ``tap_ready`` high.

The loader starts in the cycle in which ``job_valid`` rises. That cycle comes

- ``ceil(N/8) + 29`` cycles after the cycle in which the ``dec_last``
  decision is seen, or
- ``ceil(N/8) + 28`` cycles after the cycle in which the last lane (or mark)
  of symbol K is seen, if that is later than the ``dec_last`` cycle.

This covers the drain of 20 cycles, the final pass of ``ceil(N/8)`` cycles
and its last writes. The frame timer issues the decision of K after the last
lane of K, so the first form is the one seen in use.

When ``C ≥ 36``, the ``tap_last`` handshake comes

``B·C + 2 + n`` cycles

after the rise of ``job_valid``, where ``n`` is the number of taps in the last
block of the order. A block with ``C < 36`` waits for the shadow register
instead. Its handover comes ``max(C, n_p + 4)`` cycles after the handover of
the block before it, where ``n_p`` is the number of taps of that block. In
general the ``tap_last`` handshake therefore comes
``C + 2 + n + Σ max(C, n_b + 4)`` cycles after the rise of ``job_valid``,
where the sum runs over every block b of the order but the last.

The worst legal pairs have N = 1,024, so every block holds 32 taps:

.. list-table::
   :header-rows: 1

   * - (L, δ)
     - C
     - B
     - ``job_valid`` to ``tap_last``
     - ``dec_last`` to ``tap_last``
   * - (128, 4)
     - 131
     - 32
     - 4,226
     - 4,383
   * - (64, 8)
     - 130
     - 32
     - 4,194
     - 4,351
   * - (32, 16)
     - 128
     - 32
     - 4,130
     - 4,287

Job and tap stream
------------------

When correlation starts, the unit offers the job on ``job_valid`` with
``src`` = ``CIR_PRE``, ``size`` = N and ``cfg`` = the ``fp_pre_cfg`` sampled
with ``dec_last``, and holds it until ``job_ready``. No tap is offered before
the job has been taken.

Taps leave one per handshake on ``tap_valid``/``tap_ready`` with
``tap_idx`` and ``tap``. ``tap_valid`` is held and the tap does not change
until it is taken. ``tap_last`` marks the final tap of the order. Every tap
is written to the tap RAM in the cycle it is taken. Backpressure only stalls
the loader through the shadow register.

Neighbourhood reads
-------------------

From the cycle after the ``tap_last`` handshake until ``job_done``,
``rd_ready`` is high and one read is taken a cycle. ``rd_data_valid`` and
``rd_data`` (the tap at ``rd_addr``) follow in the next cycle, in order.
``rd_ready`` is low at every other time.

The job ends with ``job_done``, taken in any cycle after the ``tap_last``
handshake. ``cir_done`` pulses in the cycle after ``job_done`` and the unit
returns to idle, releasing the tap RAM.

APB reads
---------

A request on ``tap_rd`` is answered with ``ack`` in the cycle after ``req``
is first seen high, so each read has one wait state at this interface. While
the unit is busy (``cir_busy`` high) the answer has ``err`` = 1 and data 0,
and the RAM is not touched. Otherwise ``data`` is the tap at ``addr`` and
``err`` = 0. A request seen in the ``ack`` cycle is not taken again, so the
register block must drop ``req`` after ``ack``. Taps read before the first
CIR after power-up are undefined.

Status
------

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``cir_busy``
     - high from the cycle after ``frame.detect`` until the cycle after
       ``job_done``, or until accumulation is dropped
   * - ``cir_done``
     - one-cycle pulse in the cycle after ``job_done``
   * - ``acc_sat``
     - one-cycle pulse when an accumulator word is clamped
   * - ``tap_sat``
     - held low, because a tap can't reach the clamp

The register block keeps the saturation pulses in its sticky bits.

A ``frame.detect`` during correlation or while the taps are held is ignored.
The register block refuses an RX start while ``cir_busy`` is high, so it
can't happen in use.

Reset
-----

Reset returns the unit to idle and clears the reached range, the delay line
and pipeline valid flags and marks, the pending slots, the decision buffer,
the shadow register count, the job and stream handshakes and every status
pulse. The RAM contents, the register files of the delay line and the datapath
registers are not reset. A reset in mid-accumulation followed by a clean frame
gives a clean CIR, because that frame's detection clears the reached range
again and no word is read as data before it has been reached.

Assertions
----------

The checker ``eu_pcir_checker`` is bound to ``eu_pcir`` in every simulation.
It checks that:

- no accumulator bank gets a read and a write of the same row in one cycle,
  no lane or mark request is lost to a collision, at most two banks see a
  collision in a cycle, and banks are written only while accumulating
- no tap RAM bank is read and written in one cycle, and the three tap RAM
  users never meet
- ``job_valid``, ``tap_valid`` and their payloads are held until taken, and
  no tap comes before the job is taken
- every tap 0 to N−1 is streamed exactly once per job, with ``tap_last`` on
  the N-th
- ``job_done`` comes only after ``tap_last``, and ``cir_done`` follows it
- every ``rd_valid`` taken while ``rd_ready`` gets one ``rd_data_valid``
- a request finds its word unreached exactly when no lane or mark has reached
  that word since ``frame.detect`` (checked against a flag per word kept in
  the checker)
- a stored sample is found eligible for commit exactly when it belongs to the
  symbol before the request and no mark of a symbol up to K has passed over
  it since (checked against full symbol numbers kept in the checker), and a
  mark is never eligible
- ``tap_rd.ack`` answers a request, with ``err`` whenever the unit is busy

Area
----

We measure the unit with ``make synth-pcir``, which maps ``eu_pcir`` with its
RAM macros to ASAP7 the way ``make synth`` maps the whole design, keeps the
module hierarchy and then checks setup at the slow corner. The budget is
60,000 cells per unit. The same run counts 51,348 cells, of which 20 are
macros (eight accumulator banks, four delay-line register files and four tap
RAM banks), and finds a setup slack of at least 1.8 ns on the 4.0 ns clock at
the slow corner, with ideal clocks and no wires.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - flops
   * - ``eu_pcir_acc``
     - 16,604
     - 2,306
   * - ``eu_pcir_corr``
     - 23,670
     - 3,644
   * - ``eu_pcir_taps``
     - 9,958
     - 2,230
   * - ``eu_pcir`` and the flat-port wrapper
     - 1,096
     - 328

The flow maps every add operator to a delay-optimized adder and every register
that may hold to a hold multiplexer, and it restructures a long ripple chain
for speed, so the area follows from the way the datapaths are written:

- every lane and commit adds or subtracts through one adder with the operand
  complemented and a carry in
- the lanes keep their taps in 4-bit groups with carries, as described under
  Correlation, and carry no clamp
- the delay line keeps its data in register files, and only the valid flags
  and marks of the delay line and the bank pipeline take the reset
- no flag is kept per accumulator word, because the stale bit sits in the
  word and the reached words form a range
- the shadow register is loaded and read through AND-OR terms of one-hot
  selects, with a one-hot pointer in place of a shift
- the loader reads a chunk through a bank rotation instead of one multiplexer
  per word, and the sliding register never holds
- the final pass writes every word, so the correlator reads the banks as they
  are

Most of the remaining cells sit in the three wide registers. The lanes hold
2,176 of the flops of ``eu_pcir_corr`` and the sliding register 1,280, and the
shadow register holds 2,176 of the flops of ``eu_pcir_taps``.
