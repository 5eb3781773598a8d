STS correlator
==============

The STS correlator (``eu_sts_corr``) correlates every pulse of the STS with
the receive stream over a window of W taps placed ahead of the reference
path. Window positions come from the frame timer, polarities from the STS
generator. After the last window position the taps stream into the
first-path engine as the STS job, and they stay readable over APB and by the
relay checker until the next STS starts. The correlator is two units of
``eu_top``, because together they are over the cell budget of a unit. The tap
rings with their accumulate lanes (``eu_sts_corr_acc``) are a unit of their
own, joined to ``eu_sts_corr`` by ``eu_sts_ring_if``. The two units are built
from seven modules:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``eu_sts_corr``
     - unit state, generator handshake, job, status and relay facts
   * - ``eu_sts_corr_align``
     - realigner from timebase lanes to quads of consecutive positions
   * - ``eu_sts_corr_fifo``
     - sample FIFO in two register-file banks
   * - ``eu_sts_corr_seq``
     - quad sequencer, pulse slots, polarity pops and polarity window
   * - ``eu_sts_corr_acc``
     - tap rings, 64 complex accumulate lanes, ring heads of one row
   * - ``eu_sts_corr_ref``
     - reference-tap sums for the carrier loop
   * - ``eu_sts_corr_rd``
     - tap stream order, read arbitration, group register and answers

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``frame`` (``eu_frame_if.snk``)
     - in
     - ``sample``, delayed one cycle to match ``sts_time``
   * - ``sts_time`` (``eu_sts_time_if.corr``)
     - in
     - STS start and stop, layout, lead, window positions per lane, last
   * - ``sts`` (``eu_sts_if.user``)
     - start, stop and ready out
     - pulse polarities
   * - ``cir`` (``eu_cir_if.src``)
     - out, ``job_ready``, ``tap_ready``, reads and ``job_done`` in
     - STS job, tap stream and neighbourhood reads
   * - ``apb_rd``, ``relay_rd`` (``eu_sts_rd_if.corr``)
     - ``req`` and ``addr`` in
     - tap reads by index
   * - ``sts_ref`` (``eu_sts_ref_if.corr``)
     - out
     - reference-tap sums over blocks of 16 pulses
   * - ``relay`` (``eu_relay_if.corr``)
     - out
     - ``sts_done``, ``lead``, ``pulses``, ``sts_sat``
   * - ``csr`` (``eu_csr_if.sts_corr``)
     - in, status out
     - ``fp_sts_cfg``, ``abort``, ``sts_busy``, ``sts_sat``
   * - ``ring`` (``eu_sts_ring_if.corr``)
     - out, ``ring_phase``, ``sat`` and ``head_taps`` in
     - accumulate terms to the tap rings, reads of the ring heads

``eu_sts_corr_acc`` has ``clk``, ``rst_n`` and ``ring``
(``eu_sts_ring_if.ring``). Every signal that it takes from ``eu_sts_corr``
leaves a flop there, except ``clearing`` and ``head_row``, which are decoded
from one. ``ring_phase``, ``sat`` and ``head_taps`` leave flops of the rings.
``head_taps`` holds the heads of the row that ``head_row`` chose in the cycle
before, so a tap read crosses the boundary once in each direction, each time
from a flop.

Tap layout
----------

A sample at window offset ``d`` (position minus the first window position
``a``) belongs to tap ``t = d − P·j`` of pulse slot ``j``, with ``P = 2s``
samples per pulse period (8 at spacing 4, 16 at spacing 8) and
``0 ≤ t < W = 16·P``. Gaps are multiples of 8 chips, so every pulse of every
segment sits on the same grid of slots, and a gap is a run of empty slots.
Each sample therefore meets exactly 16 slots, one per row.

We store tap ``t`` in row ``k = t / P`` and residue ``r = t mod P``, and the
residue as ``r = 4·phase + lane``. Quad ``h`` holds window offsets ``4h`` to
``4h + 3`` in lanes 0 to 3, its phase is ``h mod (P/4)`` and its period is
``m = h / (P/4)``. Row ``k`` of quad ``h`` adds its lane sample to the tap of
its own phase when slot ``m − k`` holds a pulse:

``tap[k][4·phase + l] += pol(m − k) · x(4h + l)``

The taps of one row and sample lane form a ring of P/4 flops (four at
spacing 8, two at spacing 4), which turns by one position in every cycle. The
ring phase counts the turns modulo P/4, and ring position ``j`` holds the tap
of phase ``ring phase + j``. A quad is accumulated only in a cycle in which
its phase is at the ring heads. The lane adds its sample to the head and
writes the sum into the ring's last position, so each tap has exactly one
writer, no tap flop needs a hold multiplexer, and a lane without a quad adds
zero. Each part adds the sample or its complement with a carry in, and
saturates to −2^24 .. 2^24 − 1. Only the low nine bits form a ripple adder
with the sample. The upper 16 bits step up or down by one with the carry
out of bit 8, and they flip along the run of ones or zeros above bit 8,
which depends on the tap alone. We write the adders this way because the flow maps plain
additions to parallel-prefix adders with more cells. The timing of the
lanes has not been analysed.

Saturation needs no multiplexer on the upper bits. A step that would carry
past the sign bit is dropped, which leaves the upper bits equal to those of
the limit, and only the low nine bits are forced to ones (upward) or zeros
(downward). The overflow of either part sets ``sat``.

At spacing 4 the second ring position takes the lane sum and the last two
positions are unused. At spacing 8 it passes the ring on. Every tap passes
the second position once per turn, so the clear is applied there alone. For
four cycles after the start the second position writes zero, which is one
full turn of every ring and clears the taps without a clear network. The
lanes add nothing in these cycles because no quad is popped while the rings
clear.

The rings also turn while the taps are only held, so the tap flops toggle
after the STS until the next one starts. A clock gate on the tap array would
stop that, and the block has no clock-gate wrapper yet.

Taps at whole pulse spacings
----------------------------

A path at tap ``c`` also reaches the taps ``c − P·k`` and ``c + P·k``
through the STS itself. At pulse ``n``, tap ``c − P·k`` takes the sample of
the path's pulse ``n − k``, so it holds the path amplitude times ``R(k)``,
the sum of ``pol(n)·pol(n − k)`` over the pulse pairs whose slots lie ``k``
apart, and tap ``c + P·k`` holds the same sum. The first ``k`` pulses of the
STS have no partner, and their samples for tap ``c − P·k`` lie in the gap
before the STS. For random polarities ``R(k)`` has a mean of zero and a
variance close to ``pulses``, so the power of such a tap is the path power
over ``pulses`` times a chi-square value with one degree of freedom. The STS
noise and the other paths within a pulse width of ``c ± P·j`` add to it.

Nothing else enters these taps. Every tap takes every pulse slot, also near
the window start, and no tap takes a sample from outside the window span,
which keeps the SFD out.

Realigner and FIFO
------------------

The realigner appends, for each lane in order, a zero sample for ``skip``
and the lane sample for ``lane_valid``, to the up to three positions left
from the cycle before. Every full group of four leaves as a quad, at most two
a cycle. After ``last`` the remainder leaves as one zero-padded quad, which
adds nothing because its slots lie past every window.

The accumulator takes one quad a cycle. A cycle with a skip carries five
positions, so the accumulator falls behind the stream, and a cycle with an
invalid lane lets it catch up. At +40 ppm the longest STS (4 segments of
131,072 chips with 65,528-chip gaps) spans about 1.44 million window positions
and brings 58 extra positions (15 quads). The sequencer also loses up to
P/4 − 1 cycles after each pause to find its ring phase, and the generator can
hold it (see below). ``make test-sts-corr`` measured a peak of 19 quads on
that STS. The FIFO is two banks of the 128×64 register-file macro, one bank
for even and one for odd quads, so two quads can be written in one cycle. It
holds 256 quads, far more than needed, because the macro comes only in that
shape. After ``last`` the FIFO drains at one quad a cycle before the job is
offered.

Sequencer
---------

The sequencer pops one quad a cycle while the FIFO is not empty and the
quad's phase will be at the ring heads when it reaches the lanes. After a
pause the next quad can wait up to P/4 − 1 cycles for its phase. The first
quad of each period enters the slot of that period into a 16-entry polarity
window (row ``k`` holds slot ``m − k``). A pulse slot takes the oldest
polarity from a four-entry buffer and waits while the buffer is empty. The
buffer takes a polarity from the generator (``sts.ready``) whenever
``sts.valid`` is high, it has room and fewer than ``M = SEGS·K·1024/s``
polarities have been taken in the frame, so the generator is popped exactly
once per pulse. The slots follow the layout, with ``SEGS`` runs of
``K·1024/s`` pulse slots separated by ``GAP/s`` empty slots and empty slots
after the last segment.

A quad reaches the lanes two cycles after its pop (RAM read and a register).
The polarity window shifts in the cycle between, so the lanes always see the
window of their own period.

The generator is started one cycle after ``sts_time.start``. The first window
position comes at least 178 positions after the timer is live (see the frame
timer section), so the generator has about 44 cycles before the sequencer
waits for its first polarity. A slower first block only delays the
sequencer, and the FIFO absorbs up to 256 quads of delay. After its first
block the generator must deliver at least one polarity per pulse period
(P/4 cycles) on average.

Reference-tap sums
------------------

The loop takes its STS phase samples from one tap, which must hold the
reference path that the preamble tracks. The lead ``w`` puts the reference
RMARKER at tap ``w``, but acquisition places the reference path only to a
chip, and the rake follows the path a chip either side of it, so the peak of
the path can lie up to two samples from ``w``. The unit therefore sums five
candidate taps, ``w − 2`` to ``w + 2``, and chooses the strongest of them
before it offers any block to the loop. Candidates outside the window (below
0 or above W − 1) are not used.

Candidate tap ``t`` sits in row ``t / P``, phase ``(t mod P) / 4`` and lane
``t mod 4``. Each update of that tap with a pulse (``pol_n · x(p_n)``) is
also added to the candidate's block sum, and after 16 pulses the block ends
and the sum starts again. The first two blocks of every candidate (32
pulses) are also added into a choice sum. Once every valid candidate has its
choice sum, the candidates are scanned in increasing tap order, one a cycle,
and the one with the largest magnitude ``max(|re|, |im|) + floor(min(|re|,
|im|) / 2)`` becomes the reference tap, a tie going to the earlier tap. From
then on, at the end of each block of the chosen tap, ``sts_ref.valid``
pulses with the block sum in ``re`` (I) and ``im`` (Q). The two choice blocks
are never offered, so the first block offered is the chosen tap's third. A
block sum is at most 16·128 in magnitude and a choice sum 32·128, so they are
held in 13 and 14 bits and the block sum is sign-extended to ``soft_t`` at the
output.

The choice blocks and the later blocks are disjoint, so the choice does not
bias the coherence that the loop measures on the first eight blocks it
receives. The chosen tap keeps its place through the STS, because the window
positions follow every slip of the timebase.

``sts_ref.active`` is taken at every quad of the reference phase from the
pulse flag of the reference row, those of tap ``w`` until the choice and of
the chosen tap after it. It rises with the first pulse of a segment at the
reference tap, 15 periods before the segment's first block sum, and falls
one period after the segment's last block sum, or when accumulation ends if
that comes first. Between segments with GAP = 0 it stays high. A period is
P/4 cycles while the sequencer does not wait.

In a round of ``make sweep-twr`` (case latency_128_4_draws, seed 2), before
the choice existed, the sums of tap ``w`` had median magnitudes of 120 to 217
in three of fifteen frames where the other frames gave 337 to 517. Summed at
``w − 8`` to ``w + 7``, those frames had their peak one or two samples after
``w``, with 426 to 485 there, so the tap had missed the path and not lost its
energy. A frame's lead was 64 or 66 in that run.

End, job and tap stream
-----------------------

Accumulation ends when the realigner has flushed, the FIFO is empty and the
last quad has left the lanes. In the next cycle ``sts.stop`` pulses, the job
is offered with ``src = CIR_STS``, ``size = W`` and ``cfg = fp_sts_cfg``, and
``relay.sts_done`` pulses together with ``lead = w``, ``pulses`` (the pulses
accumulated) and ``sts_sat``. These hold until the next STS ends.

The stream sends the tail first and then every other tap in increasing
index. With ``ts`` the tail start (0 when it is W or more) and
``L = 2^min(tail_log2, log2 W)``, the tail is ``ts`` to ``ts + L − 1``
modulo W. A tail that wraps leaves one run after it, and one that does not
leaves ``0`` to ``ts − 1`` and ``ts + L`` to ``W − 1``, so the stream never has
more than three runs. Taps are sign-extended from 25 to 28 bits.

Reads
-----

One read engine serves the stream, the engine's neighbourhood reads, the
relay and APB, one request at a time. Tap ``t`` sits in row ``t / P``, phase
``(t mod P) / 4`` and sample lane ``t mod 4``. The engine keeps the four taps
of one row and phase in a group register. A request that hits the group is
served at once. Otherwise it waits until its phase is at the ring heads.
The rings register the four heads of its row in that cycle, and the engine
loads them into the group register in the next one, so a group load takes
one to P/4 cycles. The answer leaves one cycle after the request is served. An index of W or more is answered with zero. The group register is
emptied while the correlator owns the taps.

.. list-table::
   :header-rows: 1

   * - priority
     - reader
     - answer
   * - 1
     - tap stream, a request while ``tap_ready`` is high
     - ``tap_valid``
   * - 2
     - neighbourhood read (``rd_ready`` high while the engine is free and the
       stream does not ask)
     - ``rd_data_valid``, in order
   * - 3
     - relay (``relay_rd``)
     - ``ack`` with ``data``
   * - 4
     - APB (``apb_rd``)
     - ``ack`` with ``data``

A stream in increasing index loads a new group every four taps and waits
one cycle for it, so W taps take about 5W/4 cycles (320 at spacing 8, 160 at
spacing 4). The engine keeps ``tap_ready`` high from two cycles after the
job is accepted until the last tap, and the stream leaves a gap where it
waits.

While the correlator owns the taps, from the cycle after ``sts_time.start``
to the end of accumulation, a relay or APB read is answered with ``err``
and zero data one cycle later. A request is answered once, and a new one is
taken only after the answer.

Status
------

``csr.sts_busy`` is high from the cycle after ``sts_time.start`` until the
cycle after the STS job's ``job_done``. ``csr.sts_sat`` pulses at the first
saturation of a frame, and ``relay.sts_sat`` reports it for the frame.

Abort
-----

``sts_time.stop`` (abort, ZEROIZE, PLL loss or sample gap in ``RX_STS``) or
``csr.abort`` during accumulation drops the STS at once. ``sts.stop`` pulses,
``sts_busy`` falls and no job is offered. The taps are partly cleared and
are readable until the next STS starts. Once accumulation has ended, an abort
no longer affects the job, which runs to ``job_done``.

Area
----

``make synth-sts-corr`` maps both units with the STS timing of the frame
timer on ASAP7, keeping the hierarchy the way ``make synth`` maps the top,
and counts each unit against the budget of 60,000 cells:

.. list-table::
   :header-rows: 1

   * - unit and module
     - cells
     - flops
   * - ``eu_sts_corr_acc``
     - 52,838
     - 12,803
   * - ``eu_sts_corr``, all modules
     - 11,666
     - 1,166
   * - of which ``eu_sts_corr_ref``
     - 5,566
     -
   * - of which ``eu_sts_corr_rd``
     - 2,251
     -
   * - of which ``eu_sts_corr_align``
     - 1,739
     -
   * - of which ``eu_sts_corr_seq``
     - 1,180
     -
   * - of which ``eu_sts_corr`` itself and the FIFO macros
     - 930
     -

As one unit the correlator mapped to 68,109 cells in the same flow, of which
the tap rings took 52,838 and the reference-tap sums 8,998. The rings are
almost all of it and are already written for area, so we made them a unit
of their own. The count of a module moves by up to about 200 cells between
runs with no change to its source (``eu_sts_corr_rd`` gave 2,424, 2,311 and
2,251).

These counts and the timing below were taken before the rings registered
their heads for the tap read, which adds 200 flops to ``eu_sts_corr_acc``.
``make synth-sts-corr`` has not been run since that change.

Of the rings, 12,803 cells are flops (12,800 in the taps), about 3,300 are
buffers, and most of the rest are the 128 lane adders and the spacing choice
at the second ring position. The count moves by a few hundred cells with the
way the same logic is written. Before the reference-tap choice, a flat
mapping of the single unit with the timer gave 59,700 cells, and 59,273 with
each operand formed inside the adder function.

After the lane adders, the spacing choice at the second ring position is
the largest block of logic, with one AND-OR per tap bit and its buffer
tree. It could only be removed by splitting each spacing-4 tap into two
partial sums, which would change the saturation behaviour, so we keep it.

A version that held every tap flop with a multiplexer, read each tap
through a 4:1 choice per lane and used plain additions mapped to 90,027
cells in the same flow.

``make synth-sts-corr`` also times the netlist at the slow corner with ideal
clocks and no wires, under the constraints of the top (4,006 ps clock, 40%
of the cycle on each side of a port). Every path meets the clock. The worst
path runs from the ``tap_ready`` input to the ``rd_ready`` output through
the read arbitration, with 2,197 ps of slack, and the worst path between
flops ends at a choice sum of the reference taps, with 2,920 ps.

Checker
-------

``eu_sts_corr_checker`` is bound to ``eu_sts_corr`` and holds these
properties:

- the FIFO never drops a quad, and a quad is popped only when one is held
- a polarity is taken only while valid and while the taps are owned, and
  the pulses taken in a frame equal ``SEGS·K·1024/s`` when accumulation ends
- the generator starts only while idle and stops once per STS
- the job is held until accepted, has source ``CIR_STS`` and size W, and
  ``sts_done`` comes with it
- a tap is offered only while ``tap_ready`` is high, its index is below W,
  ``tap_last`` marks the W-th tap, no tail tap follows another tap and the
  stream has at most three runs
- neighbourhood data never comes without an outstanding read
- relay and APB answers come only with a request, once, never both, ``err``
  only while owned, a read is taken only while not owned and ``ack`` only
  follows a taken read
- ``sts_busy`` covers the owned span and falls only after ``job_done`` or an
  abort, and ``sts_sat`` pulses only while owned

Verification
------------

``make test-sts-corr`` runs the correlator with the STS timing of the frame
timer (``eu_sfd_sts``), a polarity source and an engine model in C++, and
compares every streamed tap, neighbourhood read, relay and APB read and
reference sum with the independent model in ``dv/model/eu_model_sts``. It
covers both spacings, lead 0, leads clamped at W − 1, slips both ways, gaps
of zero, four segments, abort and sample-gap ends followed by clean frames,
back-to-back frames, a full-scale pulse signal, a tap preloaded near its
limit to force saturation, a slow generator, heavy read contention and the
longest STS at spacing 4, full scale and +40 ppm without saturation (review
case R12). At both spacings it places a path at each of the five candidate
taps beside a weaker one, ties two candidates (and breaks the tie by one at
the later tap), makes a tap strongest only in the two choice blocks, and
clips the candidates at both window ends. ``make sweep-sts-corr`` adds 40 random layouts and the longest STS
at spacing 8 and full scale at +40 ppm and at −40 ppm.

Case ``sts_corr.edge_taps`` sends a single clean path with random samples
outside the window span, in three frames: 8,192 pulses at spacing 8 with the
path at tap 65 (its early neighbours on taps 1 and 17), 1,024 pulses at
spacing 4 with the path at tap 64, and three segments with gaps at spacing 8
with the path at tap 5. The stream has invalid lanes but no skips, because a
pulse on a passed-over position is lost to every tap. The case compares the
first and last 32 taps with the model tap by tap. It also compares every tap
with an independent correlation in double precision, which pairs every pulse
of the STS with every sent pulse of the path, and requires zero on every tap
off the pulse grid. ``make test-sts-corr`` prints the mean and largest
sidelobe power of each frame relative to the path power over ``pulses``.
