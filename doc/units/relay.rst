Relay and integrity checker
===========================

The relay checker (``eu_relay``) places the preamble and STS first paths of
a frame on the reference path's time scale and looks at both CIRs at the
same instant. A genuine path shows in both CIRs at that instant, with the
power ratio that the pulse counts predict. An attacker can predict and
advance the preamble but not the STS polarities, so an advanced preamble
copy shows in the preamble CIR with nothing coherent at that instant in the
STS CIR. No check compares the power at one CIR's first path with the power
at the other's when the two lie at different instants.

We run four checks, each with its own thresholds and its own evaluated and
failed bit: the first-path difference, the STS gain, the early energy and
the power ratio at the preamble first path. A depth rule decides whether the
STS can vouch for the preamble first path at all, an aliasing rule judges
whether the preamble CIR can be trusted, and SFD_LATE compares the path that
carried the SFD with the preamble first path when the frame timer found the
SFD by its search per chip offset. Every frame that acquired a preamble ends
with a verdict word, also when no SFD came or no STS was received.

The unit is built from three modules:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``eu_relay``
     - registers, frame facts, code weight, sequence, verdict and results
   * - ``eu_relay_calc``
     - one shared 16×16 multiplier that forms every product in scaled form
   * - ``eu_relay_scan``
     - reads of the STS taps at the preamble instant, then a streaming pass
       for the early energy and the aliasing

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - use
   * - ``fp`` (``eu_fp_res_if.snk``)
     - preamble result (``src`` = ``CIR_PRE``) and STS result (``CIR_STS``)
   * - ``rx_time`` (``eu_rx_time_if.snk``)
     - ``boundary`` and ``boundary_time`` give T(B)
   * - ``facts`` (``eu_relay_if.relay``)
     - ``sts_done``, lead ``w``, ``pulses`` and ``acc_syms``, and from the
       frame timer ``detect``, ``frame_end``, ``frame_sfd``,
       ``sfd_offset_hit`` and ``sfd_offset``
   * - ``rd`` (``eu_sts_rd_if.user``)
     - reads of the STS taps
   * - ``bus`` (``eu_reg_bus_if.unit``)
     - the range 0x0380 to 0x03FF
   * - ``csr`` (``eu_csr_if.relay``)
     - ``frame_cfg``, ``sts_cfg.spacing8``, ``ts_cfg.rx_ant_dly``, ``code``,
       ``relay_busy``, ``relay_done`` and ``relay_verdict``

The frame timer drives the three frame signals:

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``detect``
     - one-cycle pulse with the DETECT event of a new frame
   * - ``frame_end``
     - one-cycle pulse when a detected frame ends without an STS job: the
       SFD timeout, a drop of the frame in the preamble, SFD or STS state
       (abort command, PLL loss, sample gap), or the end of a frame whose
       layout has no STS. It comes in the cycle of the matching RX event
       (SFD_TIMEOUT, the error event or RX_DONE).
   * - ``frame_sfd``
     - valid with ``frame_end``, high when that frame's SFD had been found

Operation
---------

Frames with an STS
~~~~~~~~~~~~~~~~~~

The unit keeps the last preamble result and the T(B) of the last boundary
at all times. A preamble result counts for a frame when it arrived after
the previous verdict and after the frame's ``detect``, so it may come
before ``sts_done`` or between ``sts_done`` and the STS result. Precisely,
a flag is set by every preamble result and cleared by ``detect`` and in the
cycle before every ``relay_done``, and a result in the same cycle as a
clear sets it.

``sts_done`` in a cycle where the unit is idle, holds no frame end and
sees no ``frame_end`` starts a job. The unit samples ``lead``, ``pulses``,
``acc_syms``, ``sfd_offset_hit``, ``sfd_offset``, N (``frame_cfg.sym_samples``) and the
window size W (256 taps with ``sts_cfg.spacing8``, else 128), raises
``relay_busy`` and counts the code weight, which is the number of elements
among the first L (``frame_cfg.code_len``) that are ``01`` or ``11``, four
elements a cycle. When the STS result arrives the unit forms the
reference-scale times, runs the first group of products and, beside it,
reads the STS taps at the preamble instant and makes the tap pass. It then
runs the second group of products, compares the aliasing taps and writes the
verdict and every result register in one cycle.
``relay_done`` pulses in that cycle and ``relay_busy`` falls with it.
An ``sts_done`` while a job runs and an STS result that arrives while no
job waits are ignored.

Frames without an STS job
~~~~~~~~~~~~~~~~~~~~~~~~~

A frame that ends with ``frame_end`` gets its verdict from that event alone:

.. list-table::
   :header-rows: 1

   * - ``frame_sfd``
     - verdict word
   * - 0
     - SFD_MISSING, every other bit clear
   * - 1
     - NO_STS_FP, every other bit clear

The SFD-missing verdict is issued at the SFD timeout of the detection, or
at the drop of the frame before its SFD, whichever ends it. When the RX
window is still open the search resumes, and a later detection in the same
window is a new frame that gets its own verdict when it ends. A relay whose
preamble the loop locked on its own oscillator, or whose advance lies past
the SFD search span, therefore ends with a verdict that does not pass.

If ``frame_end`` comes in cycle c while the unit is idle, ``relay_busy`` is
high in cycles c and c+1, and ``relay_done`` pulses in cycle c+2 with the
verdict and the result words. The end counts as busy in its own cycle
because the round controller stops collecting a slot in that cycle, and the
round record then keeps the slot open for the verdict. If a job is running,
the end is held. When that job's ``relay_done`` pulses in cycle d,
``relay_busy`` is low in cycle d and high in cycle d+1, and the second
``relay_done`` pulses in cycle d+2. The unit holds one end at a time. The
frame timer can't end a second frame while a job runs, because an RX is
refused while the relay checker is busy.
Result words other than the verdict are written as zero by these verdicts.

Times
~~~~~

All times are counts of time units. With ``f`` the preamble first path
(10.6), ``g`` the STS first path (8.6) and D0 = 48:

.. code-block:: text

   PRE  = f − 64·N + 64·D0         (0 when no preamble result came)
   STS  = g − 64·w
   gap  = STS − PRE
   SFD  = 128·j
   late = SFD − (PRE when pre_ok, else 0)
   TS   = T(B) − 64·D0 + STS − RX_ANT_DLY   (mod 2^40)

PRE and STS are the RMARKERs of the two first paths relative to the
reference RMARKER ``T(B) − 64·D0``. ``j`` is ``sfd_offset``, the chip
offset after the reference path at which the frame timer's search found the
SFD, so SFD places that path on the same scale to one chip. A preamble first
path after its peak (``f > 64·p + 32`` with ``p`` the peak index) comes from
a wrapped back-search, so PRE takes ``f − 128·N + 64·D0``.

Preamble instant in the STS CIR
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The STS window starts ``w`` samples ahead of the reference path, so the
preamble first path lies at ``x = PRE + 64·w`` time units from the first
STS tap. The first-path engine reports a path as its top tap ``m`` plus a
vertex offset of at most half a sample, and its first-path power is that of
the top tap. We invert that placement and take the STS tap nearest the
instant, which is the tap the engine would have reported for a path there:

.. code-block:: text

   c      = floor((x + 32) / 64)          (x may be negative)
   P      = W / 16                        (samples per pulse period, 8 or 16)
   in(t)  = 0 ≤ t ≤ W − 1
   P_at   = power of tap c when in(c), else 0

At whole pulse spacings from ``c`` the taps hold the polarity sidelobes of
a genuine path, about ``1/pulses`` of its power, but an incoherent pulse
train at the instant fills them as much as ``c`` itself. The unit reads up
to SPACE_COUNT taps on each enabled side:

.. code-block:: text

   early side (SPACE_EARLY = 1):  c − k·P for k = 1 .. SPACE_COUNT
   late side  (SPACE_LATE = 1, or SPACE_EARLY = 1 and no tap of the
               early side is inside the window):
                                  c + k·P for k = 1 .. SPACE_COUNT
   P_nb   = the largest power among the taps t of those sets with in(t),
            0 when there is none

An instant less than one pulse period after the window start has no early
neighbour, and it is then judged on the late side. A benign first path
lies near the lead ``w``, several periods into the window, so only an
instant far ahead of the reference path takes the late side at reset.

Every power is exact, ``I² + Q²`` of the 25-bit parts in 51 bits.

Scaled products
~~~~~~~~~~~~~~~

The power comparisons span up to 100 bits, so we compare them in a scaled
form instead of exactly. A value ``x`` is held as ``m·2^e`` with a 16-bit
mantissa:

.. code-block:: text

   S(x)     = (0, 0) for x = 0, else
              n = bit length of x, e = n − 16,
              m = floor(x / 2^e) for e ≥ 0, x·2^−e for e < 0
   a ⊗ b    = zero if either is zero, else p = a.m·b.m and
              (p >> 16, a.e + b.e + 16) if p ≥ 2^31,
              (p >> 15, a.e + b.e + 15) otherwise
   a ⊕ b    = b if a is zero, a if b is zero, else with g the operand of
              the larger exponent (a on equal exponents), l the other,
              d = g.e − l.e and s = g.m + floor(l.m / 2^d) (0 for d ≥ 16):
              (s >> 1, g.e + 1) if s ≥ 2^16, (s, g.e) otherwise
   a·2^k    = (a.m, a.e + k), zero stays zero
   a < b    = b not zero and (a zero, or a.e < b.e,
              or a.e = b.e and a.m < b.m)

Each ⊗ and ⊕ truncates, so a scaled product lies at most about 2^−14 below
the exact one per factor. Because of the truncation the grouping matters, and
the values are formed exactly as follows, in this order:

.. code-block:: text

   first group, beside the reads
    0  Q      = S(acc_syms) ⊗ S(weight)
    1  M2     = S(pulses) ⊗ S(pulses)
    2  Q2     = Q ⊗ Q
    3  A_pk   = S(P_pre_peak) ⊗ M2
    4  B_pk   = S(P_sts_peak) ⊗ Q2
    5  A_fp   = S(P_pre_fp) ⊗ M2
    6  R_pk   = S(PEAK_FRAC) ⊗ A_pk
    7  PK     = S(P_sts_peak) ⊗ S(1)
    8  T_gain = S(MIN_PNR) ⊗ S(noise)
    9  T_alias = S(ALIAS_MULT) ⊗ S(noise)
   10  E_mult = S(EARLY_MULT) ⊗ S(noise)
   11  E_lim  = E_mult ⊗ S(n)
   12  F_n    = S(noise) ⊗ Q
   13  N_pre  = S(N_pre_noise) ⊗ S(pulses)
   14  R_fn   = S(FLOOR_NOISE) ⊗ N_pre
   15  F_s    = S(noise) ⊗ Q2
   16  K_pre  = S(P_pre_peak) ⊗ S(pulses)
   17  R_fs   = S(FLOOR_SIDE) ⊗ K_pre
   18  D_l    = S(P_pre_fp) ⊗ S(P_sts_peak)
   19  D_n    = S(noise) ⊗ S(P_pre_peak)
   20  D_r    = S(DEPTH) ⊗ D_n
   21  D_m    = S(P_pre_fp) ⊗ S(pulses)
   22  D_p    = S(DEPTH) ⊗ S(P_pre_peak)
   23  G_sp   = S(SPACE_MULT) ⊗ N_pre
   24  V_fp   = S(P_sts_fp) ⊗ S(1)
   25  V_n    = S(DEPTH) ⊗ S(noise)
   26  MQ     = S(pulses) ⊗ Q
   27  G_m    = G_sp ⊗ S(pulses)

   second group, after the reads, the pass and the first group
   28  B_at   = S(P_at) ⊗ Q2
   29  R_lo   = S(POWER_LO) ⊗ B_at
   30  R_hi   = S(POWER_HI) ⊗ B_at
   31  AT_q   = S(P_at) ⊗ Q
   32  NB_mq  = S(P_nb) ⊗ MQ
   33  NB_bar = AT_q·2^SPACE_MARGIN ⊕ G_m·2^−4
   34  EN     = S(E) ⊗ S(1)

   from the reads
       AT     = S(P_at)

``S(1)`` is (32768, −15), so ``S(x) ⊗ S(1)`` equals ``S(x)``, and AT is
formed by the tap pass without the multiplier. Step 33 is the one sum.
``noise`` is the STS result's noise floor, ``N_pre_noise`` the preamble result's
noise floor, ``P`` are the peak and first-path powers of the two results
(``P_sts_fp`` is the STS first-path power, and every preamble value is taken
as 0 without a preamble result), ``n`` is the
number of taps in the early region and ``E`` the energy of the pass. A
product whose operands are unused still runs, so the sequence never
changes length.

Per-pulse normalisation
~~~~~~~~~~~~~~~~~~~~~~~

A path of amplitude ``a`` per pulse and sample gives an STS tap of
``a·pulses``, because every pulse adds one sample with its polarity removed.
The preamble accumulator holds ``a·acc_syms`` per code element, and the
cyclic correlation sums L elements weighted by ±1 or 0 with no shift, so
the preamble tap is ``a·acc_syms·weight`` (a correlation gain of 1). With
``Q = acc_syms·weight`` and ``M = pulses``:

- the STS power that a preamble power ``P_pre`` predicts is
  ``P_pre·M²/Q²``, and ``A/B`` is the preamble-to-STS power ratio per pulse
- the noise of one preamble tap is ``σ²·Q`` and that of one STS tap
  ``σ²·M``, so the preamble predicts an STS noise of ``N_pre_noise·M/Q``
- the polarity sidelobes of a path of per-pulse power ``P_pre_peak/Q²``
  hold about ``P_pre_peak·M/Q²`` per tap

This holds only while the front gain is the same for the preamble and the
STS.

Depth
~~~~~

The STS noise floor (``noise``) holds the mean tail power and the
polarity sidelobe level of every path in the window, and the STS
first-path job keeps only taps well above it, so a path whose STS power
falls near it can't be confirmed, and no path below ``1/pulses`` of the
peak can be told from the sidelobes' mean. The preamble gives the level of its first path relative to its peak,
and the STS gives its floor relative to its peak, so the comparison needs
no gain of either front:

.. code-block:: text

   STS_SHORT = GAIN_SHORT or
               (sts_ok and pre_ok and ahead and
                (D_l·2^4 < D_r  or  D_m·2^4 < D_p))

The last term reads ``P_pre_fp/P_pre_peak < (DEPTH/16)·max(noise/P_sts_peak,
1/pulses)``: the preamble first path lies deeper than the STS can vouch
for. The rule applies only when the preamble first path lies ahead
(``ahead``, see Checks). A path that the STS found itself, or vouches for at
the preamble instant, needs no depth, whatever its level.

Layouts that can't be judged
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first-path engine adds ``P(p)/2^(lev(M) − 1)`` to the STS noise, so
the STS peak never stands more than ``2^(lev(M) − 1)`` over it, with ``M``
the pulse count (``pulses``) and ``lev(M) = floor(log2 M)``. Where that is
under MIN_PNR, every frame of the layout would end with LOW_GAIN, whatever
the channel. The unit ends the jobs of such a layout with STS_SHORT
instead, from the pulse count and MIN_PNR as programmed:

.. code-block:: text

   GAIN_SHORT = sts.found and pulses ≠ 0 and 2^lev(pulses) < 2·MIN_PNR

GAIN_SHORT sets STS_SHORT, clears LOW_GAIN and leaves every check
unevaluated, so the verdict does not pass and names no gain or relay
reason. ALIASED and SFD_LATE are judged as at low gain. The reads run as
in any job with an STS path.

A legal layout has ``M = SEGS·SEG_KCHIPS·1024/spacing`` pulses, 128 at the
least (one 1,024-chip segment at spacing 8), so its peak can stand up to
``2^(lev(M) − 1)`` over the STS noise:

.. list-table::
   :header-rows: 1

   * - pulses M
     - layouts
     - peak over the STS noise at most
     - GAIN_SHORT for MIN_PNR
   * - 128 to 255
     - one 1,024-chip segment at spacing 8
     - 64
     - 65 and up
   * - 256 to 511
     - one 1,024-chip segment at spacing 4, 2 or 3 kchips in all at
       spacing 8
     - 128
     - 129 and up
   * - 2^k to 2^(k+1) − 1
     - every longer layout
     - 2^(k − 1)
     - 2^(k − 1) + 1 and up

At the reset MIN_PNR of 16 no legal layout is GAIN_SHORT. The 128-pulse
layout is judged, and a clean single path at (63, 2) passes there (make
sweep-sts-top, case ``layout_1x1_s8_g256_8_m64``). Its STS confirms a path
only about 3 to 9 dB under the STS peak (first-path engine, STS sidelobe
floor), so the depth rule gives STS_SHORT on most multipath channels.

At the reset settings the checker can never pass on these legal settings:

- an STS margin (``sts_cfg``) of EARLY_GUARD samples or less. The window
  then places the STS first path at most EARLY_GUARD taps after its start
  when the early estimate is exact, the early region is empty and check 2
  is not evaluated. make sweep-sts-top expects this of its layout cases
  with ``_m0``, which have not been run on the present design.

No pulse count is on that list at reset.

Tap reads and pass
~~~~~~~~~~~~~~~~~~

With ``t_fp = floor(g / 64)`` the STS first-path tap:

.. code-block:: text

   region_hi   = max(0, t_fp − EARLY_GUARD)           (exclusive)
   region_lo   = max(0, region_hi − EARLY_LEN)
   alias_limit = t_fp + max(0, N − ALIAS_GUARD)

When the STS job found a path, the unit reads, one read at a time and in
this order:

1. when a preamble result with ``found`` came, the instant taps: ``c`` if
   ``in(c)``, then the early side for k = 1 up to SPACE_COUNT, then the
   late side for k = 1 up to SPACE_COUNT, each tap only when its side is
   read and ``in(t)``
2. the taps from ``region_lo`` to ``region_hi − 1``
3. the taps from ``alias_limit + 1`` to ``W − 1``

No other tap is read, and with N of 512 or more the third part is always
empty. The energy ``E`` is the exact sum of the tap powers over the region.
A tap after ``alias_limit`` crosses when ``not (S(P)·2^4 < T_alias)``,
which the unit judges once on the largest such power. A
read answered with ``err`` ends every read of the job, and ``read_ok`` is
then clear. Nothing is read when the STS job found no path.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - bit
     - check
     - fails when
   * - 0
     - first-path difference
     - ``ahead``, the preamble first path lies more than FP_DIFF ahead of
       the STS first path and the STS does not vouch for it at the preamble
       instant
   * - 1
     - STS gain
     - ``peak_low or floor_high``
   * - 2
     - early energy
     - ``E_lim < EN·2^4``, the region holds more than EARLY_MULT/16 times
       the STS floor per tap
   * - 3
     - power ratio at the preamble instant
     - ``band_out or spacing_low``

with

.. code-block:: text

   vouched      = read_ok and P_at ≠ 0 and not (AT·2^VOUCH < V_fp)
                  and not (AT·2^6 < V_n)
   ahead        = gap > FP_DIFF and not vouched
   peak_low     = B_pk·2^8 < R_pk
   floor_high   = R_fn < F_n·2^4  and  R_fs < F_s·2^4
   band_out     = A_fp·2^4 < R_lo  or  R_hi < A_fp·2^4
   spacing_low  = NB_bar < NB_mq

Two paths 1 to 1.4 chips apart are not resolved alike by the first-path
rules of the two CIRs, so a benign preamble first path on the direct path
can lie 2 to 3 samples ahead of an STS first path that took the reflection,
while the direct path stands plainly in the STS CIR at the preamble
instant. The STS then vouches for the preamble first path: the STS tap at
the instant stands no more than 2^VOUCH below the STS first-path power and
at least DEPTH/64 times (8 at reset) above the STS floor. VOUCH is fixed at
3 octaves.

An advance of the preamble of two samples or more puts the instant at least
two samples ahead of the genuine paths, but the instant is rounded to the
nearest tap, so the tap read can lie only 1.5 samples ahead of a genuine
path. There the raised-cosine chip pulse (roll-off 0.5) is on its rising
edge at about −11.6 dB, and the top tap of the STS first path can lie up to
1 dB under the path, which leaves about 1.6 dB to the vouching level of
2^−3 (−9 dB). From 2 to 3 samples ahead the pulse stays under −18 dB. A
level of 2^−5 was tried first and vouched for a benign preamble first path
2.1 samples ahead of the direct path on that rising edge, which then passed
with RX_TS 135 units early. A benign direct path more than 9 dB under the
reflection that the STS took is therefore not vouched for.

Vouching by the same-instant comparison was tried on the relay model and
not built. It vouched when the STS tap at the instant matched the
preamble first-path power, scaled by the pulse counts, inside the power band
and passed the spacing rule. We ran 20,000 synthetic overlay copies 1 to 6
samples ahead of a single genuine path, from 20 dB under it to 10 dB over
it, at an STS peak-to-noise of 28 to 38 dB (8,192 pulses, raised-cosine
pulse, polarity sidelobes at whole spacings). That rule let 364 copies 3 ns
or more early pass, up to 3.9 samples early, because the rounded instant
lands on the rising edge of the genuine path and the band accepts a copy at
about the level of that edge. The present rule let none of them pass, and
the largest advance it passed was 2.0 samples, which the first-path
difference leaves to the power ratio.

The floor of a long STS follows the polarity sidelobes of its strongest
path, 2 to 4 times its power over the pulse count. At 8,192 pulses a direct
path 19 dB under the strongest path therefore stands only 14 to 17 dB over
the floor, and the DEPTH/16 that the depth rule asks would often refuse it.
A polarity sidelobe passes 8 times the floor, at least 16 times its mean,
with a probability of about 6·10^−5.

The STS gain check holds the STS peak per pulse to at least PEAK_FRAC/256 of
the preamble's, and fails the STS floor when it exceeds both FLOOR_NOISE/16
times the noise that the preamble predicts and FLOOR_SIDE/16 times the
sidelobes that the preamble's peak predicts. Incoherent pulses injected
into the STS fill its floor without adding correlation gain, which the
second part catches.

The power-ratio check compares the preamble first-path power with the STS
power at the same instant, against the band POWER_LO/16 to POWER_HI/16 per
pulse. It also fails when the strongest tap at whole pulse spacings from
the instant stands above the sum of two bars:

.. code-block:: text

   P_nb > P_at·2^SPACE_MARGIN/pulses + (SPACE_MULT/16)·N_pre_noise·pulses/Q

The first bar is the polarity sidelobe of a genuine path at the instant,
``2^SPACE_MARGIN`` times its mean. The second is SPACE_MULT/16 times the STS
noise that the preamble predicts. A genuine neighbour holds both at once, a
sidelobe of the instant's path on top of the noise, so it is held to their
sum. At a low signal-to-noise ratio per pulse a genuine path stands far
less than ``pulses`` above the noise, and the second bar then sets the
limit. NB_mq and NB_bar are both scaled by ``pulses·Q``, so the rule needs
no divide. An incoherent pulse train at the instant fills each neighbour
about as much as the instant itself, far above both bars. An instant
outside the window has ``P_at = 0`` and fails the band.

The bars were first compared one at a time: a neighbour failed the instant
when it stood over the sidelobe bar and over the noise bar. A neighbour
that holds noise and a sidelobe of comparable size then passes the larger
bar much more often than either source alone would. In make sweep-target3
(target3_benign_sts64k, seed 1, trial 425, (127, 4)) the preamble first
path lies on a reflection 19.5 dB over the direct path, 12.2 samples after
it, and the STS first path on the direct path (PRE_LATE). The early
neighbour one period ahead of the instant held 1.67·10^8, about 9 times the
STS noise of the frame (1.8·10^7 per tap, read from the STS taps) plus a
polarity sidelobe of the reflection near its mean. That stood over the
sidelobe bar (6.2·10^7) and at the noise bar (10 times the predicted noise
of 1.67·10^7), so the benign frame failed the check. A run of the same
channel at 5% of the noise put that tap at 5.7·10^6. Against the sum of
the bars (2.3·10^8) the frame passes with PRE_LATE.

Evaluation
~~~~~~~~~~

.. code-block:: text

   NO_STS_FP = not sts.found
   LOW_GAIN  = sts.found and not GAIN_SHORT and PK < T_gain
   sts_ok    = sts.found and not LOW_GAIN and not GAIN_SHORT
   pre_ok    = a preamble result counts for the frame and pre.found
   scale_ok  = acc_syms ≠ 0 and weight ≠ 0 and pulses ≠ 0

   evaluated[0] = sts_ok and pre_ok and not STS_SHORT
   evaluated[1] = sts_ok and pre_ok and scale_ok
   evaluated[2] = sts_ok and region_hi > region_lo and read_ok
   evaluated[3] = sts_ok and pre_ok and scale_ok and not STS_SHORT
                  and read_ok
   failed       = evaluated and the rule of each check
   PRE_LATE     = evaluated[0] and −gap > FP_DIFF
   ALIASED      = sts.found and read_ok and a tap after alias_limit crosses
   SFD_LATE     = sfd_offset_hit and late > FP_DIFF
   PASS         = evaluated = 1111 and failed = 0000 and not ALIASED
                  and not SFD_LATE

``P_at`` is that of the tap reads, so without a preamble result or with the
instant outside the window it is 0, and nothing is vouched then or after a
read answered with ``err``. PRE_LATE keeps the plain ``gap``.

SFD_MISSING is clear in the verdict of a job. STS_SHORT leaves checks 0 and
3 unevaluated, so the verdict does not pass, and it sets no failed bit for
them: the STS was too short for the channel, and no relay is named. PRE_LATE
is a quality bit. The STS resolved a path ahead of the preamble first path,
typically a direct path far below a reflection that the preamble threshold
missed, and the verdict passes when everything else does. The power ratio
is then judged at the preamble first path, where both CIRs hold the same
later path.

SFD_LATE needs no STS result, so it is judged with NO_STS_FP and LOW_GAIN
as well. It covers a relay that sends only the preamble, advanced, and
leaves no genuine preamble on the air (review case C2). Acquisition then
tracks the attacker's copy, the rake's channel estimate holds no genuine
path, and the SFD is found only by the search per chip offset, on the
genuine path. When the rake finds the SFD, ``sfd_offset_hit`` is low and
SFD_LATE stays clear. The search covers offsets up to 31 chips, and a
genuine path further behind leaves the SFD unfound, which ends the frame
with SFD_MISSING.

ALIASED is judged at low gain as well, and it never clears a failed bit. A
verdict with ALIASED never passes, because a delayed copy of the genuine
signal is enough to make the STS channel look long (review case C5). With
ALIASED set the RX timestamp of the frame is unreliable.

Registers
---------

The thresholds are RW and reset as below. A write while ``bus.locked`` is
high gets err and has no effect, and reads are always allowed. Writes honour
the byte strobes, and bits outside the fields read as zero. The results at
0x03C0 to 0x03E0 are read only, and a write gets err. Every other address
of the range, and any address that is not a multiple of four, gets err.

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
     - time units by which one first path may lie ahead of the other, and
       the SFD path after the preamble first path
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
     - limit of the mean region power over the STS floor, 1/16 steps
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
     - lowest STS peak-to-floor power ratio for the checks. A pulse count
       that can't reach it ends with STS_SHORT
   * - RELAY_ALIAS
     - 7:0
     - ALIAS_MULT
     - aliasing crossing over the STS floor, 1/16 steps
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
     - pulse spacings read on each enabled side, 0 to 15
   * -
     - 8
     - SPACE_EARLY
     - read the taps ahead of the instant
   * -
     - 9
     - SPACE_LATE
     - read the taps after the instant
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

Results
~~~~~~~

RELAY_PRE_FP and RELAY_STS_FP hold PRE and STS as 32-bit two's complement.
STS_FP has the PRE_FP layout with ``g``, the STS peak index and the found
bit, the three powers are the STS result's powers shifted right by 25, and
STS_TS_LO and STS_TS_HI hold TS. A verdict issued by ``frame_end`` writes
every result word but the verdict as zero.

Suggested settings
------------------

The reset values are the settings we suggest for the benign-versus-relay
separation:

- FP_DIFF of 128 (two samples, about 60 cm). A relay advance of 3 ns
  (192 units) puts the preamble first path at least that far ahead of the
  STS first path when both CIRs hold the same genuine path. A benign gap
  does not stay under it, because a direct path 1 to 1.4 chips ahead of a
  stronger reflection is taken by one CIR's first-path rule and not by the
  other's (make sweep-target3 measured a spread of STS_TS against RX_TS of
  1,720 units at the 99th percentile of benign frames at one 65,536-chip
  segment, at the target setting on seed 1). Such a gap passes
  only when the STS vouches for the preamble first path at its instant, and
  an advance of 3 ns or more leaves at the instant only precursors, which
  stay under the vouching level. An advance smaller than two samples is not
  flagged by this check and is left to the power ratio at the preamble
  instant. The same limit applies to SFD_LATE, where the SFD path is known
  to one chip, and to PRE_LATE.
- PEAK_FRAC of 64 (−6 dB) and a power band of 0.25 to 4 (±6 dB). The
  per-pulse ratio of a benign frame is 1 up to noise and wrong preamble
  decisions, while an attacker who can't predict the STS polarities leaves
  the STS taps far below the preamble's prediction.
- EARLY_LEN of 16, EARLY_GUARD of 8 and EARLY_MULT of 4.0. The guard keeps
  the chip pulse's own precursors (1.5 and 2.5 chips ahead) out of the
  region. Sixteen noise taps sum to a chi-square value with 32 degrees of
  freedom, which exceeds four times its mean with a probability far below
  10^−9.
- MIN_PNR of 16 (12 dB). The STS floor holds a sidelobe level of 2 to 4
  times the STS peak over the pulse count (first-path engine, STS sidelobe
  floor), so the STS peak stands at most ``pulses/2`` over it, 64 at the
  shortest layout of 128 pulses. A limit over 64 leaves that layout
  unjudged (GAIN_SHORT). The STS first-path job itself keeps paths only
  from 2^FLOOR_MARGIN times the floor up.
- ALIAS_MULT of 255 (15.9, 12 dB) and ALIAS_GUARD of 16. A noise tap
  crosses with a probability of about e^−16 (10^−7), so the at most 211
  taps that a pass reads past the limit at N = 60 give a false ALIASED in
  about 2·10^−5 of the frames. A 110 ns reflection at (15, 2) (review case
  R9) lies 110 samples after the first path, beyond the limit of 44, and is
  flagged when it stands 12 dB above the floor and falls inside the STS
  window.
- SPACE_MARGIN of 4 octaves, SPACE_COUNT of 8, the early side only and
  SPACE_MULT of 10.0. The sidelobe of a genuine path at one spacing has a
  power of ``P_at/pulses`` times a chi-square value with one degree of
  freedom, which exceeds 16 with a probability of 6·10^−5, so eight taps
  give about 5·10^−4. A noise tap passes 10 times the predicted noise
  with a probability of about 5·10^−5. A tap that holds both passes the
  sum of the bars with a probability of at most 6.3·10^−5 per tap, for any
  ratio of mean sidelobe to noise (computed for a complex Gaussian noise
  and a real Gaussian sidelobe). The larger of the two bars alone is passed
  with up to 2.3·10^−3 per tap, where the mean sidelobe is half the noise. An incoherent pulse train that matches
  the preamble's prediction at the instant fills each neighbour as much as
  the instant itself, and the ratio of two such taps exceeds
  ``pulses/16`` only rarely, so with eight neighbours the train fails the
  check in nearly every frame. The late side is off because the taps after
  a genuine first path hold the channel's later paths, and a reflection
  at a whole spacing stronger than ``16/pulses`` of the first path would
  fail a benign frame.
- FLOOR_NOISE of 8.0 and FLOOR_SIDE of 32.0. The STS floor is the mean
  tail power plus a sidelobe level of 2 to 4 times the STS peak over the
  pulse count. A benign STS peak lies within the power band of the
  preamble's prediction, up to 4 times above it at reset, so the sidelobe
  level stays under 16 times the sidelobes that the preamble's peak
  predicts, and the tail mean stays near the noise that the preamble
  predicts. The check fails only when both limits are passed, so neither
  source alone fails a benign frame, and an incoherent pulse train must
  raise the tail mean by more than 32 times the predicted sidelobes to be
  caught here. Weaker trains are left to the spacing rule.
- DEPTH of 32.0 (15 dB). The STS first-path job keeps a path only from
  ``2^(lev(noise) + FLOOR_MARGIN)`` up, between 8 and 16 times the floor at
  the reset margin of 4 octaves, so the preamble first path must stand at
  least 16 times above the floor, and another factor of 2 covers the
  fading of a weak path between the two CIRs. A path closer to the floor
  would fail the first-path check whenever the STS floor hides it.

Timing
------

Each step takes 4 cycles, 112 for the first group and 28 for the second,
and the code weight takes up to 32 cycles from ``sts_done``, which the STS
first-path job always outlasts. With the STS result in cycle r, the first
read is presented in cycle r + 5, beside the first group. The aliasing taps keep only
their largest scaled power, which is compared with T_alias after the first
group, so no read waits for a product. A read is presented until its
answer, and the next read is presented in the cycle after the answer, so a
read whose answer comes ``a`` cycles after the request costs ``a + 1``
cycles. An instant tap outside the window costs one cycle without a read.
With ``n_o`` such taps and reads of answer times ``a_k``, ``relay_done``
pulses no later than

.. code-block:: text

   r + max(146, 43 + n_o + Σ (a_k + 1))

The first term is the two groups of products, which set the job length
when ``n_o + Σ (a_k + 1)`` is 103 cycles or less, and without an STS path,
when nothing is read. The second is the reads, the tap power pipeline and the
second group. ``eu_relay_checker`` asserts this bound on every job, counted
from the STS result and leaving out any cycle in which the code weight is
still counted, and ``make test-relay`` meets it to the cycle.

The instant costs at most 1 + 2·SPACE_COUNT reads or outside taps (17 at
reset, 31 at most). The early region and the aliasing pass never read the
STS first-path tap and never read a tap twice, so together they read at most
W − 1 taps, and the early region at most EARLY_LEN. The checker asserts both
counts on every job. With N of 512 or more the aliasing pass is empty. The
STS correlator answers a read 1 cycle after the request when the tap lies in
its group register and up to P/4 cycles after it otherwise (see the STS
correlator, Reads), provided that no APB tap read is in flight. The instant
taps lie a whole period apart and miss the group every time, and the passes
run in increasing index and miss once every four taps, so a pass of ``n``
taps misses at most ``n/4 + 1`` times. With P = 16 (W = 256) a miss costs
at most 5 cycles and a hit 2, and the job is bounded as follows:

.. list-table::
   :header-rows: 1

   * - case
     - reads
     - bound from the STS result
   * - N ≥ 512, reset settings
     - 17 instant, 16 early
     - 43 + 17·5 + (5·5 + 11·2) = 175 cycles
   * - N = 60, reset settings
     - 17 instant, 211 in the passes
     - 43 + 17·5 + (54·5 + 157·2) = 712 cycles
   * - N = 60, every register at its most
     - 31 instant, 255 in the passes
     - 43 + 31·5 + (66·5 + 189·2) = 906 cycles

An APB read of the STS taps during the job can take the correlator ahead of
the next relay read and add up to P/4 + 1 cycles to it, so firmware that
reads the tap window while ``relay_busy`` is high lengthens the job. The
bench of the unit answers 1 to 9 cycles after the request at random, and
``make sweep-relay`` measured up to 1,648 cycles with those answers.

The budget of 1,500 cycles after the frame holds both first paths (about
400 cycles after the preamble stream with a 256-tap STS, see the first-path
engine), the relay job and ranging (193 cycles). That leaves about 907
cycles to the relay job, which the worst legal settings (906 cycles) just
meet. Before the reads ran beside the first group, that case took 1,008
cycles. APB tap reads during the job are outside the budget.

Reset and abort
---------------

Reset clears the job, the held frame end, the thresholds (to their reset
values), the results and the preamble result. T(B) is held from the last
boundary and is not reset, so TS is undefined for a job before the first
boundary. A job is never dropped. The
STS result follows every ``sts_done`` (an abort after the STS accumulation
no longer affects the STS job), so ``relay_busy``, which holds the register
lock, always falls with a ``relay_done``. ``rx_abort`` is not used. A frame
dropped before its STS job reaches the unit as ``frame_end`` and gets its
verdict from it.

Checker
-------

``eu_relay_checker`` is bound to ``eu_relay`` and holds these properties:

- ALIASED never comes with PASS, PASS comes exactly when every check was
  evaluated, none failed, and ALIASED and SFD_LATE are clear, and no
  unevaluated check fails
- with NO_STS_FP or LOW_GAIN no check is evaluated, and STS_SHORT leaves
  checks 0 and 3 unevaluated
- a job with GAIN_SHORT ends with STS_SHORT, no LOW_GAIN and no evaluated
  check, and a vouched instant gives STS_SHORT only with GAIN_SHORT
- SFD_MISSING comes alone, PRE_LATE never comes with a failed first-path
  check, and SFD_LATE needs an SFD found by the search per chip offset
- a failed first-path check needs a gap over FP_DIFF that the STS did not
  vouch for
- the verdict register takes the verdict with ``relay_done``
- ``relay_busy`` rises only after ``sts_done`` or a frame end, ``relay_done``
  ends a busy period and is one cycle long, and a busy period ends only with
  ``relay_done``
- every ``frame_end`` is followed by a ``relay_done`` of its own
- a read request and its address are held until ``ack`` or ``err``, reads
  come only while busy and stay inside the window
- every job's ``relay_done`` comes within the bound of section Timing,
  counted from its STS result, with at most 1 + 2·SPACE_COUNT instant taps
  and at most W − 1 taps in the passes
