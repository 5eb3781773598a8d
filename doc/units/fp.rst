First-path engine
=================

One engine serves the preamble CIR and the STS CIR. It works on the tap
stream that a CIR source sends, so it never searches a RAM. While the taps
pass it forms the noise floor from a tail region, compares every tap of the
back-search window with the threshold and keeps the peak. For the preamble
of an m-sequence the engine takes the tail mean of every residue modulo the
code element spacing off every tap, which cancels the code copies that the
code leaves in every tap, and the tail is differenced at that spacing for the
noise. For the STS the engine
adds the level of the polarity sidelobes, taken from the peak and the pulse
count, to the noise after the stream. A crossing that
sits just ahead of a much stronger tap is taken as a precursor sidelobe of the
chip pulse and dropped, and every other crossing sets one bit in a map. The
engine also keeps the octave of every window tap. When the stream has ended
and the peak is known, a peak-relative floor clears the crossings whose octave
lies too far below the peak (preamble) or too close to the noise and
sidelobe floor (STS), which removes code copies in the preamble CIR and
polarity sidelobes in the STS CIR. A pipelined priority encoder then picks the
first path from the map, the engine reads a few neighbouring taps back by
address and interpolates the path to 1/64 sample, which is one time unit.

The engine is placed as two units of the block, joined by ``eu_fp_scan_if``.
``eu_fp_stream`` holds the stream scan (power, tail noise and threshold,
peak, sidelobe guard and crossing map) and squares the neighbourhood taps.
``eu_fp`` holds the job control, the code sidelobe, the floor, the priority
encoder, the neighbourhood reads and the fit. The split changes no result
and no cycle.

All comparisons use exact squared magnitudes. The only divide is done by an
iterative divider (``eu_div_iter``), which the ranging engine can reuse.

Jobs
----

Each source (``pre`` and ``sts``) offers a job of type ``fp_job_t``. The
engine holds one job at a time. A job is accepted when ``job_valid`` and
``job_ready`` are both high, and ``job_ready`` is only raised while the
engine is idle. Jobs are taken in arrival order, meaning the job whose
``job_valid`` rose first. A preamble job is not accepted while the code
sidelobe unit runs (see Peak-relative floor) and counts as offered from the
cycle it finishes. If both rise in the same cycle, the preamble job is
taken first. A source must hold ``job_valid`` and ``job`` steady until its
job is accepted.

The result leaves as a one-cycle pulse on ``res.valid`` with ``res.result``.
In the same cycle ``job_done`` pulses on the interface of the source that
sent the job. For a preamble job ``csr.pre_fp_valid`` and ``csr.pre_fp``
carry the same pulse and result. The engine becomes idle in the cycle after
the result, so the next job can be accepted then.

Tap stream
----------

If the job is accepted in cycle c, ``tap_ready`` is high from cycle c + 2
until the tap that carries ``tap_last`` has been accepted, and low otherwise.
It is low in cycle c + 1. The engine never holds it low inside that span, so
the source may send one tap a cycle.
The source may also leave gaps. A tap is accepted when ``tap_valid`` and
``tap_ready`` are both high.

We need the following of the stream:

- every index from 0 to size−1 is sent exactly once, and ``tap_last`` marks
  the final tap
- every tap of the tail region is sent before any tap outside it
- the preamble source sends its tail taps in increasing index, modulo N
- while the sidelobe guard is on (``sidelobe_shift`` not 0), the stream
  falls into at most three runs, where a run is a sequence of taps whose
  indices step up by one, modulo N for both sources

The result does not depend on the order within these rules, so a model can
take the CIR as an array. With the guard off, taps outside the tail may come
in any order.

The preamble source streams its 32-tap blocks in three runs (the tail blocks,
the blocks from the one holding the window start to the last, then the
blocks between), each in increasing position, so it meets both rules. Note
that the window is not always sent in increasing index order. When the tail
starts inside the window (for example with a bound of N − D0 or more), one
run can end in the middle of the window and another pick it up later. The STS source must send the tail first
and then the other taps in increasing index order, which gives at most three
runs.

The tail rule is needed because the threshold must be known when the first
window tap reaches the comparator, and the class means when it reaches the
subtraction. The tail difference also relies on the tail arriving in index
order, so that the tap ``g`` handshakes back is tap ``i − g``. The preamble
source gives this, and the STS source does not difference its tail. The
engine delays every tap by two cycles, so that the class sums of the last
tail tap have settled when the first window tap loses its class mean, and
delays window taps by enough cycles more for the noise sum of the last tail
tap to reach the threshold. The
preamble correlator starts its grid of 32-tap blocks at the tail start and
streams each block in increasing position, so the other taps of its last tail
block follow the tail, as they must.

The run rule serves the sidelobe guard, which judges each crossing against
the four taps after it without a RAM. We keep every crossing pending in a
short buffer until four more taps have passed and then write its map bit.
When a tap does not follow the previous one by index, the pending taps are
parked until the end of the stream, because the taps after them arrive later.
The first four taps of every run are kept as well, because they guard taps
that arrive later but lie before them by index. Two parked sets and three
head sets cover three runs. At the end of the stream the pending taps drain
into the map, one a cycle through a single write port: the five recent slots
first and then each parked set, 13 cycles in all.

Neighbourhood reads
-------------------

After the stream, the engine issues exactly seven reads on ``rd_valid`` and
``rd_addr``, one per accepted read (``rd_valid`` and ``rd_ready`` high). The
read taps lose their class mean like the window taps and are squared by the
same power unit as the stream, which is idle by then. The
source answers each accepted read with one ``rd_data_valid`` pulse carrying
``rd_data``, in order, at any latency from zero cycles up. The engine
accepts a new job only after the result, so no read of one job can meet a
tap of the next job on the same interface.

Arithmetic
----------

Below, integer division and shifts round toward minus infinity
(``floor``). Every value is an exact integer unless stated.

Job values
~~~~~~~~~~

From the job (size ``N``, ``bound``, ``tail_start``, ``tail_log2``,
``thresh_mult``, ``floor_margin``) the engine forms:

.. list-table::
   :header-rows: 1

   * - value
     - definition
   * - ``k`` (tail length exponent)
     - ``min(tail_log2, floor(log2 N))``
   * - ``b`` (bound)
     - ``min(bound, N − 1)``, and for the preamble with ``N > 256`` at most
       207
   * - ``ws`` (window start)
     - preamble: ``max(0, N − D0 − b)`` with D0 = 48, STS: 0
   * - ``s`` (sidelobe shift)
     - ``sidelobe_shift``, 0 to 15, where 0 turns the guard off
   * - ``wrap`` (cyclic search)
     - preamble with ``N − D0 − b ≤ 0``
   * - ``g`` (tail difference lag)
     - preamble: ``2δ`` when ``2δ ≤ 8`` and ``2δ ≤ 2^(k−1)``, otherwise none
   * - ``cancel`` (class means taken off)
     - ``g`` in use, and every sidelobe ``R(k)`` of the loaded code (see
       Peak-relative floor) has the same value, which is not 0
   * - tail membership of tap ``i``
     - ``d = i − tail_start``, plus ``N`` if negative, and the tap is in
       the tail when ``0 ≤ d < 2^k``
   * - window membership of tap ``i``
     - ``ws ≤ i ≤ N − 1`` and ``i`` not in the tail

A ``tail_start`` of ``N`` or more is taken as 0, the same rule by which the
preamble correlator orders its blocks. The preamble reference path sits at index
N−D0, so the window gives it the whole bound, and earlier paths lie at lower
indices. For the STS CIR, which is not cyclic, the window is the whole CIR
less the tail. The tail must then be placed in a part of the STS window that
holds no signal.

A tail tap is only noise. It is never the peak and never sets a bit in the
map, even where the tail overlaps the window.

Power
~~~~~

The power of a tap with parts ``I`` and ``Q`` (28-bit two's complement) is
``I² + Q²``, exact in 57 bits (``power_t``). The hardware splits each
magnitude into two 14-bit halves and forms the square from 14×14 products,
which gives the same integer.

A code whose periodic autocorrelation has one sidelobe value ``R(k) = ρ`` at
every shift (an m-sequence, ``ρ = −1``) adds to tap ``i`` the copy term
``(ρ/R(0)) · Σ_p a_p Σ_k h(i − τ_p − 2δk)``, summed over all paths and all
``L`` shifts. The inner sum is periodic in ``i`` with period ``2δ`` whatever
the pulse shape ``h`` and the path delays ``τ_p``, because ``N = 2δL``, so
the term is the same for every tap of one residue modulo ``2δ``. The tail
holds no path, so the mean of its taps of one residue is that copy term plus
the mean of their noise. With ``cancel`` the engine takes it off every tap:

.. code-block:: text

   r(i)  = i mod g                                         (class)
   S(r)  = sum of tap(t) over the tail taps t with r(t) = r  (I and Q, 38 bits)
   m(r)  = sat(floor(S(r) / 2^(k − L2)))                    (I and Q)
   c(i)  = sat(tap(i) − m(r(i)))                           (I and Q)
   P(i)  = |c(i)|²

Here ``L2 = log2 g`` and ``sat`` clamps each part to the 28-bit tap range.
The tail is ``2^k`` consecutive indices modulo N, so in a CIR whose size is
a multiple of ``g``, as every preamble CIR is, each class holds exactly
``2^(k−L2)`` tail taps and ``m(r)`` is their mean. In a CIR of another size
a tail that wraps can leave a class one tap more or less, which the clamp
covers. Without ``cancel``, ``c(i) = tap(i)``. ``P(i)`` is the power of
every tap below, the window taps and the neighbourhood reads alike, and the
tail noise alone is formed from the raw taps.

A code whose sidelobes differ leaves copies that change from tap to tap, and
the mean of a few tail copies would move every tap of its class by a copy of
no relation to it. For such a code the copies are left to the peak-relative
floor.

Noise floor and threshold
~~~~~~~~~~~~~~~~~~~~~~~~~

The tail of an m-sequence CIR holds the copy term of its class in every tap,
so its plain mean would lift the threshold over a weak first path. We
therefore difference the preamble tail at the lag ``g = 2δ`` (δ from
``frame_cfg.delta_log2``), where the copies cancel and the noise remains.
The lag is used when ``g ≤ 8`` and ``g ≤ 2^(k−1)``, which holds for δ of 2
and 4 with a tail of at least 16 taps. The STS, a larger δ or a shorter tail
keep the plain mean. With the lag, the taps of the upper half of the tail
(tail position ``(i − tail_start) mod N`` from ``2^(k−1)`` up) are summed
as differences, and the lower half serves as their reference:

.. code-block:: text

   d(i)   = sat(tap(i) − tap(i − g))                     (I and Q, mod N)
   sum    = sum of |d(i)|² over the upper tail half      (up to 67 bits)
   noise  = floor(sum / 2^k)                             (57 bits)
   cnoise = cancel ? noise + floor(sum / 2^(2k − L2)) : noise
   T      = min(floor(cnoise · thresh_mult / 16), 2^57)

A difference of two independent noise taps has twice the noise power, so
``noise`` estimates the noise of one tap. A tap with its class mean taken
off also carries the noise of that mean, ``g/2^k`` of the tap noise, so
``cnoise`` is exactly ``floor(noise · (2^k + g) / 2^k)``: 1.25 times
``noise`` for ``g = 4`` and 16 tail taps, 1.5 times for ``g = 8``. For a
code without ``cancel`` the differences hold the copies as well, and the
threshold is ``thresh_mult / 16`` times ``noise``.

The copy term is the same for every tap of a class only while the channel
and the clocks hold still over the accumulation. A long preamble from a
remote clock with an offset leaves copies that change slowly across the CIR.
The lag-``g`` differences of the tail do not see that change, but a window
tap far from the tail keeps the part of its copy that its class mean does
not match. With 4,096 symbols at (127, 4) and a remote clock 40 ppm fast,
the copies stand 48 dB under the path and the window taps half a symbol from
the tail keep up to 20 times ``noise``. With ``cancel`` a tap must
therefore also reach a copy residual bar ``B`` set from the raw power of the
lower tail half, which is the copy power of a tail class plus the noise:

.. code-block:: text

   copy = sum of |tap(i)|² over the lower tail half       (raw taps, up to 67 bits)
   B    = cancel ? floor(copy / 2^(k + 1)) : 0

``B`` is a quarter of the mean raw power of the lower tail half, 6 dB under
the copies. In the frame above the residual stays 4.7 dB under it. The copy
term of one path is about ``1/L`` of its amplitude, some 42 dB under the path
for an m-sequence of 127 elements and 36 dB for 63, so a direct path 20 dB
under a reflection still clears ``B`` by a wide margin. The bar replaces none of the threshold,
and with noise that exceeds the copies ``T`` is the larger of the two.

Without the lag:

.. code-block:: text

   sum   = sum of P(i) over the tail taps                (up to 67 bits)
   noise = floor(sum / 2^k)                              (57 bits)
   T     = min(floor(noise · thresh_mult / 16), 2^57)

``thresh_mult`` is unsigned with four fraction bits, so 16 stands for 1.0.
A tap crosses when ``P(i) ≥ T``. With ``thresh_mult = 0`` the threshold is 0
and every window tap crosses. The clamp at 2^57 only keeps the comparator 58
bits wide. No power reaches it, so a threshold that large means no crossing.

STS sidelobe floor
~~~~~~~~~~~~~~~~~~

The random pulse polarities leave a sidelobe of every STS path at each whole
pulse spacing from it (8 or 16 samples). Its power averages ``1/M`` of the
path's power for ``M`` pulses, and a sidelobe ahead of the first path must
neither cross nor raise the early energy that the relay checker measures.
The tail holds noise only, so once the peak is known the engine adds a
sidelobe level to the tail mean:

.. code-block:: text

   M     = SEGS · SEG_KCHIPS · 1024 / spacing        (pulses)
   side  = floor(P(p) / 2^(lev(M) − 1))              (0 for an empty window)
   noise = floor(sum / 2^k) + side                   (STS result)

``lev`` is defined under Peak-relative floor, and ``lev(M)`` is
``floor(log2 M)``, from 7 to 17. ``side`` lies between ``2·P(p)/M`` and
``4·P(p)/M``. The threshold ``T`` is formed from the tail alone, because
the peak is only known at the end of the stream.

A tap at whole pulse spacings from several paths collects the sidelobes of
all of them, and their powers add. The paths of one tap's residue modulo
the spacing rarely hold more than the peak, so twice the peak covers two
equal paths on one residue. We do not take the sum of all window taps,
because a path spread over several taps and residues would lift the floor
over a weak direct path that no sidelobe reaches. The result's ``noise`` is
the mean power of a tap that holds no path, noise and sidelobes together,
and the STS floor below is set above it.

Peak
~~~~

The peak ``p`` is the window tap with the largest power. On equal powers the
lower index wins. If the window holds no tap, the peak is reported as
``p = ws`` with a power of 0.

Sidelobe guard and crossing map
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The guard of a window tap ``i`` looks at the window taps among the next
``W = 4`` indices. The fourth tap needs a ratio 16 times larger.

.. code-block:: text

   G(i)    = { j : j = i + d, 1 ≤ d ≤ W, j a window tap }
             preamble: i + d taken modulo N
             STS:      i + d ≥ N is no tap
   e(d)    = 0 for d from 1 to 3, and 4 for d = 4
   side(i) = (s ≠ 0) and P(j) > P(i) · 2^(s + e(d)) for some j in G(i)
   cross(i) = i is a window tap and P(i) ≥ T and P(i) ≥ B and not side(i)

The compare is exact and strict, so a tap exactly ``2^(s + e(d))`` times
stronger does not drop ``i``. The precursor sidelobe of the chip pulse
always lies three taps before its path top, whatever the sampling phase, and
stands at least 17.2 dB under it. The tap four after it only has to catch the
second sidelobe, which lies 30.6 dB or more under the tap four after it. A
later path's rising edge is often at the fourth tap of a genuine early path,
which the plain ratio would drop. The map bit of ``i`` is set for every ``i`` with
``cross(i)``, and the floor below turns it into ``cand(i)``. Tail taps are
never in ``G(i)``.

At the end of the window the guard looks at fewer taps. For the STS CIR the
last taps have no taps after them. For the preamble CIR the indices after
N−1 wrap to 0, 1 and so on, which are window taps only when ``ws = 0``.
Otherwise ``G(N − 1)`` is empty.

The peak is never dropped when it crosses, because no window tap is stronger
than ``P(p)`` and ``s ≥ 1``. With ``s = 0`` the map holds every window tap
that crosses.

Peak-relative floor
~~~~~~~~~~~~~~~~~~~

The floor works on octaves of power, ``lev(x) = floor(log2 x)`` for
``x ≥ 1`` and ``lev(0) = 0``. Its distance ``D`` below the peak, in octaves,
comes from the source:

.. code-block:: text

   preamble: R(k)   = Σ_i c_i · c_((i+k) mod L)      (loaded code, L elements)
             A      = max |R(k)| over k = 1 to L − 1
             spread = largest e with A² · 2^e ≤ R(0)²
             D      = max(0, spread − floor_margin)
   STS:      no distance, the floor follows the noise (see below)

The floor is off when ``floor_margin`` is 0, and for the preamble also when
``A = 0`` (an ideal code) or before the first arm. Otherwise:

.. code-block:: text

   preamble:    F = min(lev(P(p)) − D, lev(T) + 15)
   STS:         F = min(lev(noise) + floor_margin, lev(P(p)), lev(T) + 15)
   floor_ok(i) = (floor off) or F ≤ lev(T) or lev(P(i)) ≥ F
   cand(i)     = cross(i) and floor_ok(i)

For the STS, ``noise`` is the result's value with the sidelobe term, and
an empty window gives ``P(p) = 0`` and ``lev(P(p)) = 0``.

A copy ``k`` elements ahead of a path holds ``(R(k)/R(0))²`` of its power,
which is at most ``2^−spread``, so with a margin of 1 or more it never
reaches the floor of its own path. We set the reset margin to 2 octaves,
which leaves at least 3 dB for noise on the copy. Every tap from
``P(p)·2^−D`` up is kept and every tap under ``P(p)·2^−(D+1)`` is dropped,
so the preamble floor lies 3.01·D to 3.01·(D+1) dB below the peak.

The STS floor keeps every tap from ``2^(lev(noise) + floor_margin)`` up,
which lies between ``2^(floor_margin − 1)`` and ``2^floor_margin`` times
``noise``. At the reset margin of 4 the floor therefore stands at least 16
times (12 dB) over the mean sidelobe of the peak path, and about 32 times
in the middle of its range. A sidelobe is a real Gaussian sum, so it
stands 16 times over its mean with a probability of 6·10^−5 and 32 times
with 10^−8. Two equal paths on one residue leave at least 8 times, with a
probability of 5·10^−3 per sidelobe. The floor also lies at least 8
times over the tail mean, so with a ``thresh_mult`` under 128 (8.0) the
floor, not the threshold, sets the weakest STS path. A path is confirmed by
the STS down to ``P(p) / (2^floor_margin · noise)`` below the peak, which
for a clean channel at the reset margin lies between ``M/64`` and ``M/16``:
6 to 12 dB at 256 pulses, 21 to 27 dB at 8,192 and 33 to 39 dB at
131,072. The peak stands at most ``M/2`` over ``noise``.

The peak always passes its own floor. The floor never rises more than 15
octaves above the level of the threshold, because the engine keeps each tap
level in four bits above ``lev(T)``.

The crossing map and the level store hold 256 slots, indexed by the tap index
modulo 256. A window never spans more than 256 indices, which is why the
preamble bound is limited to 207 when ``N > 256`` (207 + D0 + 1 = 256). The
priority encoder searches the slots cyclically from the slot of ``lo``.

The code sidelobe is formed by ``eu_fp_code_sidelobe`` from the code table
and CODE_LEN at every RX_START, which also reports whether every ``R(k)``
from ``k = 1`` is the same. It multiplies 32 elements a cycle, so one
shift ``k`` takes four cycles, and it is ready ``4L + 6`` cycles after the
arm (at most 518 cycles). An RX_START discards every stage of an earlier
sweep and takes CODE_LEN for the new one. The code table must not change
while the block is armed. A preamble job that is offered earlier waits until the
sidelobe is known.

We keep the sidelobe guard. The floor is relative to the peak only, while
the precursor sidelobe of the chip pulse follows every path, 18.4 dB below
it. A floor high enough to drop the peak's own precursor would also drop a
direct path 20 dB below a reflection, which the target-1 channel holds.

First-path search
~~~~~~~~~~~~~~~~~

The preamble CIR is cyclic. When ``N − D0 − b ≤ 0`` the window covers the
whole CIR, and the search wraps (``wrap = 1``), so that a path more than
``N − D0`` samples ahead of the reference path, which lands at the top of
the index range, is still reached. Otherwise the window is one run of
indices and the search ends at N−1.

.. code-block:: text

   lo     = wrap ? (p − b) mod N : max(ws, p − b)
   dist(i) = wrap ? (i − lo) mod N : i − lo
   c      = the candidate with the lowest dist(i) ≥ 0
   found  = (c exists) and dist(c) ≤ dist(p)
   f0     = found ? c : p

When the peak crosses, ``found`` is always 1. When it does not (a high
multiple), the search starts from the peak itself with ``found = 0``. With a
wrapped search every tap more than ``N − b`` after the peak is searched as
if it lay ahead of it, so the bound must leave room for the late paths of
the channel.

Walk to the path top
~~~~~~~~~~~~~~~~~~~~

The crossing is usually on the rising edge of the first path, so the engine
walks up to that path's own top before it interpolates. It reads the seven
taps at indices ``f0 − 1`` to ``f0 + 5``. The read address is the index
modulo N for both sources. For the STS source a tap whose index lies outside
0 to N−1 is taken as power 0, because that CIR is not cyclic.

.. code-block:: text

   m = f0
   while m ≠ p and (m − f0) mod N < 4 and P(m + 1) > P(m):
       m = (m + 1) mod N

So ``m`` is never beyond the peak and never more than four taps after the
crossing. ``fp_power`` is ``P(m)``.

Interpolation
~~~~~~~~~~~~~

A parabola is fitted through the powers at ``m − 1``, ``m`` and ``m + 1``.
Its vertex is biased by up to 0.08 sample for the raised-cosine chip pulse
(roll-off 0.5) sampled at two samples per chip, so the vertex offset ``x``
is passed through a fixed odd polynomial fitted to that pulse. The residual
bias of the corrected offset is below 0.25 time unit over the whole range of
offsets.

.. code-block:: text

   e1 = P(m) − P(m − 1)
   e2 = P(m) − P(m + 1)
   if e1 < 0 or e2 < 0 or e1 + e2 = 0:
       offset = 0
   else:
       D = e1 + e2                       (58 bits, D ≥ |a|)
       a = e1 − e2                       (= P(m + 1) − P(m − 1))
       X = floor(2048 · |a| / D)         (0 to 2048, |x| in 1/4096 sample)
       S = floor(X · X / 4096)
       W = 1024 − S
       V = 8996 + floor(−23675 · S / 4096)
       Q = floor(X · W / 4096)
       C = floor(Q · V / 4096)
       U = floor((X + C + 32) / 64)      (0 to 32, time units)
       offset = sign(a) · U

``X`` comes from ``eu_div_iter`` (quotient of ``|a|·2^11`` by ``D``, 12
bits). ``floor(−23675 · S / 4096)`` is an arithmetic shift of a negative
product. The corrected offset is rounded to the nearest unit with halves
away from zero. The fit is skipped when ``m`` is not a local maximum of
power, which happens when the walk stopped at its limit on a rising edge or
when the crossing tap lies below its left neighbour.

First-path value
~~~~~~~~~~~~~~~~

.. code-block:: text

   F = 64·m + offset
   preamble: first_path = F + 64·N if F < 0, else F
   STS:      first_path = max(0, F)

``first_path`` has 10 integer and 6 fraction bits and lies between 0 and
64·N − 1. ``F`` can only be negative when ``m = 0``. It stays within half a
sample of the taps ``lo`` to ``p`` in search order. A wrapped first path
lies after the peak in index, more than half a sample after ``64·p``, and
stands for a path one symbol earlier. The timestamp unit and the relay
checker must then take ``first_path − 64·N`` in place of it.

Results
-------

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``src``
     - source of the job
   * - ``found``
     - a candidate exists from ``lo`` to ``p``
   * - ``first_path``
     - 10.6 index as defined above
   * - ``peak_idx``
     - ``p``
   * - ``peak_power``
     - ``P(p)``, or 0 for an empty window
   * - ``fp_power``
     - ``P(m)``
   * - ``noise``
     - preamble: ``floor(sum / 2^k)``, STS: ``floor(sum / 2^k) + side``

Double-precision model
----------------------

The double model runs the same steps on a CIR with real (complex double)
taps:

- ``P(i) = |tap(i) − m(r(i))|²``, where with ``cancel`` ``m(r)`` is the
  exact complex mean of the tail taps of class ``r`` and otherwise 0
- ``noise`` is the mean of the tail powers, or with the lag the mean of
  ``|tap(i) − tap(i − g)|² / 2`` over the upper tail half
- the threshold is ``noise · thresh_mult / 16``, times ``1 + g/2^k`` with
  ``cancel``, and a tap crosses when ``P(i) ≥`` threshold
- with ``cancel`` the bar ``B`` is a quarter of the mean of ``|tap(i)|²``
  over the lower tail half, and a crossing also needs ``P(i) ≥ B``
- a crossing is dropped when ``s ≠ 0`` and a tap of ``G(i)`` has
  ``P(j) > 2^(s + e(d)) · P(i)``
- for the STS, ``side`` is ``P(p) / 2^(lev(M) − 1)`` (not ``2·P(p)/M``),
  and it is added to ``noise`` after the threshold is formed
- the peak-relative floor and the STS floor follow the integer rules, with
  ``lev`` taken of the double powers
- ``k``, ``g``, ``b``, ``ws``, the window, the peak, ``lo``, ``found``, the
  walk and ``m`` follow the integer rules above
- the offset is ``x = (P(m + 1) − P(m − 1)) / (2·(2·P(m) − P(m − 1) −
  P(m + 1)))`` under the same local-maximum condition, else 0
- the corrected offset in samples is ``h = |x| + |x|·(1/4 − x²)·(α + β·x²)``
  with ``α = 8996/4096`` and ``β = −23675/4096``, and the first path is
  ``m + sign(x)·h`` samples, wrapped or clamped at 0 as above

Given the same taps, the fixed-point first path differs from the double one
by at most 0.55 unit (0.5 from the final rounding, the rest from the
truncations, the floored class means included, which move a tap by less
than one LSB per part). Differences beyond that come from the taps
themselves, where a crossing, a guard decision, the peak or the walk lands
on another tap.

Timing
------

The engine accepts one tap a cycle. The result follows the accepted
``tap_last`` after a fixed latency, given in the table for a source whose
read port is always ready and answers one cycle after each read. Every extra
cycle of read latency or of ``rd_ready`` low adds to it.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - stream pipeline drain (input, class mean, tail difference and
       class mean subtraction, power, threshold delay, compare)
     - 18
   * - sidelobe guard compare and drain of pending taps
     - 13
   * - floor level
     - 1
   * - map mask and priority encoder
     - 4
   * - seven reads, their class means and powers
     - 16
   * - walk
     - 3
   * - fit differences
     - 4
   * - divider, 12 quotient bits at 2 cycles each
     - 25
   * - correction polynomial and first-path value
     - 6
   * - result register
     - 1
   * - total, from the cycle of the ``tap_last`` handshake to ``res.valid``
     - 91

The preamble job of a frame runs during correlation. The STS job, if it
arrives while the preamble job runs, follows its result. With a 256-tap STS
stream both results are out about 400 cycles after the preamble stream ends,
which leaves most of the 1,500-cycle budget to the relay checker and the
ranging engine.

Special cases
-------------

- With ``N = 60`` the reference path sits at index 12, and a reflection
  later than the symbol aliases to a low index. If it lies within the bound
  and crosses, it is the first path. The engine reports it like any other,
  and the relay checker detects the aliasing from the STS CIR. A direct path
  more than 12 samples ahead of the reference path lands at the top of the
  index range and is reached by the wrapped search.
- A first path 20 dB below a later peak is found as long as it crosses the
  threshold, lies within the bound and is not dropped by the guard. The walk
  stops at its own top, so the later path does not pull the interpolation.
- The raised-cosine pulse has a precursor sidelobe 18.4 dB below its path,
  1.5 chips (three samples) early. It crosses whenever the path stands more
  than about ``18 + 10·log10(thresh_mult/16)`` dB above the noise. The guard
  drops it through the tap three after it, which stands at least 17.2 dB
  above it at any sampling phase. The second sidelobe, 2.5 chips early and
  about 35 dB down, is dropped through the rising edge two taps after it for
  ``s`` up to 4, and through the tap four after it, 30.6 dB or more above
  it, for ``s`` up to 6.
- With ``s = 4`` (the reset value) the sidelobe must stay 12.0 dB below the
  tap three after it to be dropped, which leaves 5.2 dB for the noise on the
  sidelobe tap. With ``s = 5`` only 2.2 dB are left, and at a peak-to-noise
  of 25 to 30 dB a sidelobe lifted by noise can still pass. With ``s`` of 6
  or more the sidelobe is not dropped reliably.
- A genuine path is not found when one of the three taps after it is more
  than ``2^s`` times stronger, or the fourth more than ``2^(s+4)`` times.
  Those taps can belong to a later path, whose pulse is 4.4 dB down one
  sample from its top and 11.6 dB down 1.5 samples from it. With ``s = 4``
  and no noise, a path 20 dB below a later path is kept at every sampling
  and carrier phase when the later path lies at least 5.1 samples after it,
  and a path 14 dB below one at 4.4 samples. A closer path can be dropped,
  and the first path is then reported on the later path.
- A code whose periodic autocorrelation is not ideal leaves a copy of every
  path ``k`` code elements (2δk samples) before and after it. The floor
  drops every copy of the peak path. A genuine path under the floor is lost
  as well, and the first path is then reported on a later path. This is the
  limit of the loaded code. At the reset margin of 2 a path is always kept
  down to ``3.01·D`` dB below the peak and always lost beyond
  ``3.01·(D+1)`` dB:

  .. list-table::
     :header-rows: 1

     * - code
       - spread
       - D
       - kept down to
       - lost beyond
     * - m-sequence, L = 127
       - 13
       - 11
       - 33.1 dB
       - 36.1 dB
     * - m-sequence, L = 63
       - 11
       - 9
       - 27.1 dB
       - 30.1 dB
     * - m-sequence, L = 31, and codes with spread 9
       - 9
       - 7
       - 21.1 dB
       - 24.1 dB
     * - spread 8
       - 8
       - 6
       - 18.1 dB
       - 21.1 dB
     * - spread 7
       - 7
       - 5
       - 15.1 dB
       - 18.1 dB
     * - spread 6
       - 6
       - 4
       - 12.0 dB
       - 15.1 dB
     * - spread 5
       - 5
       - 3
       - 9.0 dB
       - 12.0 dB

  A copy of a weaker, earlier path is not dropped by the floor when it
  stands above it, and a copy that adds in phase to a weak path can lift
  that path over the floor.
- For an m-sequence the copies of all paths add into every tap, the tail
  too, and those of several paths can add in phase with the noise of a tap
  ahead of the direct path. The class means take them off every tap, so a
  genuine path is found when it stands above ``cnoise · thresh_mult / 16``.
  The tail must then hold no path, because a path in the tail moves the
  mean of its class and with it every tap of that class. Copies that change
  across the CIR by more than the copy residual bar allows, about 6 dB under
  the copies, can still cross ahead of the path. With a tail of 32
  taps ``noise`` rests on 16 differences, and with 16 taps on 8, so the
  threshold varies more from frame to frame than a plain mean of the whole
  tail would. In a frame whose differences fall to half the noise or less, a
  noise tap ahead of the direct path can cross.
- With a code of unequal sidelobes, δ of 8 or more, or a tail shorter than
  ``2g``, no class mean is taken off, and only the peak-relative floor
  stands against the copies.
- The STS floor limits how far below the peak a path is confirmed, at
  about ``10·log10(M) − 15`` dB for a clean channel at the reset margin.
  With 2,048 pulses (two segments of 4 kchips at spacing 4) that is about
  18 dB. A weaker direct path is lost, and the first path is reported on a
  later path. Three or more strong paths on one residue can still lift a
  sidelobe over the floor.
- A job with ``thresh_mult`` so high that the peak does not cross gives
  ``found = 0`` and the interpolated peak as the first path.
- A tail that covers the whole window gives an empty window and an empty
  map (see Peak).

Checker
-------

``eu_fp_checker`` is bound to ``eu_fp`` and holds these properties:

- ``job``, ``tap`` and read requests stay steady while their valid is high
  and ready is low
- a job carries its own source in ``src`` and a size from 1 to 1,024
- no tap index, read address or peak index reaches ``N``
- no tail tap follows a tap outside the tail within one stream
- every preamble tail tap but the first of the stream follows the tap before
  it by index
- copy cancellation is only on for a preamble job whose lag leaves each
  class at least two tail taps
- every neighbourhood tap passed to the stream unit carries the address of
  the read it answers, ``f0 − 1`` to ``f0 + 5`` modulo N
- with ``sidelobe_shift`` not 0, a stream holds at most three index runs
- ``rd_data_valid`` never comes without an outstanding read
- one result per accepted job, at most one job in flight, ``job_done`` only
  with ``res.valid`` and only on the source of the job
- jobs are accepted in arrival order, a preamble job counting from the end
  of the code sidelobe sweep
- no preamble job is accepted while the code sidelobe unit runs
- ``first_path`` is below ``64·N`` and lies from half a sample after the
  peak back to half a sample before ``p − b`` (modulo ``64·N`` for the
  preamble)
