Carrier and timing loop
=======================

The carrier and timing loop (``eu_loop``) is a second-order loop that tracks
the carrier phase of a received frame after acquisition. Its phase detector
measures one angle per code symbol from the rake soft value, and during the
STS one angle per block of pulses from the STS correlator's reference tap.
A proportional-integral filter turns the angle into a phase step and a
frequency word for the derotator of the receive front. The integrator is the
carrier offset in NCO units. Multiplied by the programmed carrier reciprocal
it gives the clock offset in ppm, with the sign and scale fixed by the
hardware, and the clock offset in turn gives the drift word that moves the
interpolator onto the transmitter's sample grid. The frame's clock offset
comes from a weighted least-squares fit of the carrier phase over the whole
frame, which runs beside the loop and is loaded into the integrator at the
end of the frame.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``eu_loop``
     - tracking state, phase samples, phase error, integrator
   * - ``eu_loop_gain``
     - shifts of a phase sample with the offsets of the configuration
   * - ``eu_loop_smooth``
     - smoothed preamble estimate
   * - ``eu_loop_frame``
     - frame result, solve of the frame fit, loads and copy
   * - ``eu_loop_feed``
     - fit samples, own phase and its history
   * - ``eu_loop_cordic``
     - iterative vectoring CORDIC, one step a cycle
   * - ``eu_loop_scale``
     - clock offset and drift word, in 16-bit product blocks
   * - ``eu_loop_fit``
     - frame fit, sums of the phase samples and the least-squares slope
   * - ``eu_loop_fit_solve``
     - program of the fit's solve, normalisation, division and rounding
   * - ``eu_loop_fit_acc``
     - sums in 16-bit blocks with carries deferred by a cycle, in banks that
       share the adders
   * - ``eu_loop_regs``
     - configuration and result registers

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``acq`` (``eu_acq_if.snk``)
     - ``estimate_freeze`` out, rest in
     - ``soft_re``, ``soft_im``, ``amplitude``, ``frozen``, and LOOP_CFG
       ENABLE as ``estimate_freeze``
   * - ``frame`` (``eu_frame_if.snk``)
     - in
     - ``detect``, ``state``, ``dec_valid``, ``dec_sym``, ``dec``
   * - ``sts_ref`` (``eu_sts_ref_if.loop``)
     - in
     - ``active``, ``valid``, ``re``, ``im``
   * - ``front_ctrl`` (``eu_front_ctrl_if.loop``)
     - ``restart``, ``coarse_load``, ``coarse_freq`` in, rest out
     - ``fine_freq``, ``phase_step``, ``drift``
   * - ``bus`` (``eu_reg_bus_if.unit``)
     - in, response out
     - registers 0x0300 to 0x033F
   * - ``csr`` (``eu_csr_if.loop``)
     - ``frame_cfg``, ``sts_cfg``, ``front_cfg`` in, rest out
     - N, STS spacing, DRIFT register, ``loop_sat``, ``clock_offset``,
       ``clock_offset_valid``, ``loop_busy`` (from the end of a frame
       until its result is copied, which holds the round controller's
       record)

Tracking
--------

The loop tracks from the coarse load of acquisition to the next detection or
restart. In the cycle of ``front_ctrl.coarse_load`` the integrator is loaded
with the coarse word, and tracking starts in the next cycle. A
``frame.detect`` stops tracking until the next coarse load. A restart clears
the integrator and stops tracking. Both drop every phase sample in flight,
the STS reference sum and the held STS channel phase, and clear the STS
block count. Restart has priority
over the load, and the load over an update in the same cycle, which is
dropped.

Acquisition gives no soft value before its first channel estimate, which
comes after the coarse load, so no soft value is lost by waiting for it.

Phase samples
-------------

A phase sample is taken in a cycle in which the loop is tracking, LOOP_CFG
ENABLE is set, the CORDIC is idle, and one of these holds:

- ``frame.dec_valid`` with a nonzero decision (preamble and SFD symbol).
  The angle is that of (``soft_re``, ``soft_im``), plus half a turn for a
  decision of −1.
- ``sts_ref.active`` and ``sts_ref.valid`` with LOOP_CFG STS_ENABLE set and
  the channel phase held (STS block). The angle is that of (``re``, ``im``)
  minus the held channel phase.

A decision is used for every symbol because the frame timer cannot tell a
preamble symbol from an SFD symbol until the SFD is found. A preamble symbol
then gets its known sign +1 unless its soft value is inverted or faded.
Symbols with a zero decision (SFD zeros, faded symbols) carry no phase and
are skipped. The frame timer gives the decision three cycles after the soft
value, and acquisition holds the soft value until its next window, so the
soft value is read in the decision cycle. The preamble wins if both kinds
come in one cycle.

STS blocks offered while ``sts_ref.active`` is low (the gaps) are ignored,
so the loop holds there.

A preamble or SFD sample taken with ``acq.frozen`` high and every STS phase
sample also go to the frame fit (see Fit samples). While the loop tracks,
acquisition freezes its rake channel estimate when the preamble CIR starts
to accumulate (acquisition section, Channel estimate and soft value), so
from then on the angle of every soft value is measured against one
reference that does not follow the carrier phase. LOOP_CFG ENABLE is what
lets it freeze (``acq.estimate_freeze``).

STS reference sum
-----------------

The first eight STS blocks offered after a detection (with the loop
tracking, ENABLE and STS_ENABLE set) are not phase samples. They form the
channel phase of the reference path. A block offered in cycle ``t`` is
accepted when fewer than eight blocks were accepted in the cycles before
``t``, so a block offered in the cycle after the eighth is not added. For each
accepted block, in the cycle after it is offered, the loop adds the block to a vector sum ``S`` and its magnitude
to a sum ``A``, with the magnitude of ``(x, y)`` taken as
``max(|x|, |y|) + floor(min(|x|, |y|) / 2)``. In the cycle after the eighth
addition the CORDIC takes the mean block ``(floor(S_re / 8), floor(S_im /
8))`` as soon as it is idle, and its angle is held as the channel phase when
the sum is coherent:

``256·|S| ≥ STS_COHERENCE·A``

with ``|S|`` the same magnitude of the sum. Only then do the later blocks
become phase samples, measured against the held phase. Otherwise the phase
is not held and no STS block updates the loop until the next detection, so
the integrator and the phase keep what the preamble left. LOOP_STATUS
STS_PHASE shows which case holds. A block offered while the sum waits for
the CORDIC is not a phase sample.

The rule is there for a relay that advances the preamble only. When the
attacker's copy is acquired, the reference tap holds no STS energy and its
block sums have random phase. Taking them as phase samples made the carrier
phase wander during the STS, and the STS CIR then gave no first path or too
little gain for the relay checks. We measured this on the first 60 trials
of the overlay relays and of the benign frames of ``make sweep-sts-top``
(the ``make build-sts-top`` program with ``--sweep --trials 60``, seed 1),
while the correlator still took its blocks from tap ``w`` alone:

.. list-table::
   :header-rows: 1

   * - STS phase samples
     - relays flagged
     - benign frames not passed
   * - every block, as before
     - 27 of 57
     - 6 of 60
   * - none (STS_ENABLE clear)
     - 41 of 57
     - 12 of 60
   * - coherent reference sum, STS_COHERENCE 154
     - 42 of 57
     - 6 of 60

In the first run, 15 of the relays that were not flagged ended with NO_STS_FP
or LOW_GAIN and RX_TS 3 to 41 ns early, that is with the attacker's path as
the reference. Their block sums had median magnitudes of 94 to 151 and
their first eight blocks a coherence ``|S|/A`` of 0.02 to 0.71 (0.47 or less
in all but one). The 12 relays that passed had the genuine path as the
reference, with medians of 99 to 394 and a coherence of 0.69 to 1.00. A
fixed magnitude limit can't separate the two, because the block noise grows
with the pulses that the 34 dB channel draw spreads its noise over, while
the coherence does not depend on the level. The reset value 154 (0.6) lies
between the two groups, and one of the 15 attacker frames lies above it. A
genuine block sum at the reference tap stays coherent over eight blocks
(2,048 samples at spacing 8) unless the offset left after the preamble
turns the phase by a large part of a turn in that time.

A sample offered while the CORDIC is busy is dropped. The CORDIC is free
again 13 cycles after it took a sample. Symbols are at least 14 cycles apart
and STS blocks at least 32, so this happens only when the STS and preamble
paths are both fed at once, which the frame timer never does.

Phase detector
--------------

The CORDIC works on 32-bit signed values with six guard bits and gives a
16-bit angle in 2^-16 turn. With ``X = 64·x`` and ``Y = 64·y``:

- pre-rotation: when X < 0 and Y ≥ 0, ``(x, y) = (Y, −X)`` and
  ``z = 16384``; when X < 0 and Y < 0, ``(x, y) = (−Y, X)`` and
  ``z = −16384``; otherwise ``(x, y) = (X, Y)`` and ``z = 0``
- for i = 0 to 11: when ``y ≥ 0``, ``x ← x + (y >> i)``,
  ``y ← y − (x >> i)``, ``z ← z + A_i``, otherwise ``x ← x − (y >> i)``,
  ``y ← y + (x >> i)``, ``z ← z − A_i``, all updates using the old x and y,
  ``>>`` arithmetic, z wrapping modulo 2^16
- A_i = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5

The pre-rotation happens in the cycle the sample is taken and the twelve
steps in the twelve cycles after it. Measured against atan2 with
``make test-loop`` (case detector_accuracy, 3,000 angles per seed), the
angle is within 8 LSB (0.05°) when the larger of ``|x|`` and ``|y|`` is at
least 2^10, and within 11 LSB from 2^6. The guard bits keep small soft
values from losing their angle to the shifts.

The phase error ``e`` is the angle with the decision's half turn or the
held channel phase applied, taken modulo 2^16 as a signed 16-bit value.

Fit samples
-----------

Every phase sample that measures the carrier against a fixed reference is
also a sample of the frame fit. A phase sample taken in cycle ``a`` is a fit
sample when it is

- a preamble or SFD sample (part 0) taken with ``acq.frozen`` high, that is
  a symbol measured against the frozen rake channel estimate, or
- an STS phase sample (part 1), which exists only with the channel phase
  held, so an STS whose reference sum was not coherent gives none and the
  fit rests on the preamble and SFD alone.

Samples of the STS reference sum are not fit samples. The rake estimate and
the held channel phase are two references, and the fit gives each part its
own intercept, so the phase step between them does not bias the slope.

The loop integrates the phase that it commands itself. Its own phase ``Φ``
is 40 bits signed in 2^-24 turn and wraps modulo 2^40. A restart or a
coarse load in cycle ``c`` sets ``Φ = 0`` from ``c + 1``, and in every other
cycle

``Φ ← Φ + 4·fine_freq + phase_step``

with ``fine_freq`` and ``phase_step`` as they stand on ``front_ctrl`` in
that cycle. This is the part of the derotator's phase for port cycle ``c``
that goes beyond NCO_FREQ. The loop keeps ``floor(Φ / 2^8)`` modulo 2^32 of
each of the last 256 cycles.

The count ``n`` of cycles since the last restart or coarse load is 0 in
the cycle after it and saturates at ``2^21 − 1``. Each part has a lag ``g``
from the sample to the stream it was measured on, and the sample stands
for cycle ``a − g``:

- part 0: ``g = 23 + floor(N / 8)``, the 12 cycles from the port to the
  stream, the 11 from the closing chip of the rake window to the decision,
  and half the symbol over which the correlator output of the reference
  chip is formed
- part 1: ``g = 32`` at STS pulse spacing 4 and ``g = 48`` at spacing 8,
  16 cycles from the port to the block sum and half the 16 pulses of the
  block

The lags are rounded, and because a lag is the same for every sample of a
part it moves only that part's intercept. A sample with ``n < g`` in cycle
``a`` is not a fit sample. For the others, with ``e`` the phase error of the
sample (see Phase detector):

.. list-table::
   :header-rows: 1

   * - fit input
     - value
   * - ``in_time``
     - ``t = n − g``, with ``n`` of cycle ``a``
   * - ``in_phase``
     - ``p = floor(Φ / 2^8) + e`` modulo 2^32, with ``Φ`` of cycle ``a − g``
   * - ``in_err``
     - ``e``
   * - ``in_weight``
     - ``w = min(floor(m / 2^s), 63)²``

Here ``m = max(|x|, |y|) + floor(min(|x|, |y|) / 2)`` of the values the
sample was taken from (``soft_re`` and ``soft_im`` or the STS block),
``s = max(λ(r) − 4, 0)`` and ``λ(x) = floor(log2(x))`` for x ≥ 1 and
``λ(0) = 0``. The scale ``r`` is ``amplitude`` of the soft value for part 0
(0 when negative),
which is fixed once the estimate is frozen, and ``floor(A / 8)`` for part 1,
the mean magnitude of the eight blocks of the reference sum. A sample at
full strength therefore weighs 256 to 961 in both parts, and a weak one
can weigh zero, which the fit ignores. The fit measures the noise of each
part from ``w·e²`` and scales the parts against each other from it.

The fit sample is offered in cycle ``a + 15``, two cycles after the phase
error is formed. A detection in any cycle from ``a + 1`` to ``a + 13``, a
coarse load from ``a`` to ``a + 15`` or a restart from ``a + 1`` to
``a + 15`` drops it (in ``a + 15`` through the fit's own clear). The loop
holds the context of the sample from ``a + 6``, so a sample taken in
``a + 13``, as soon as the CORDIC is free, does not disturb it. The
fit's clear is the restart or the coarse load, so the fit holds the samples
since the last of them.

Loop filter
-----------

Every phase sample belongs to a gain set g. A symbol with ``dec_sym`` below
LOOP_STEP STEP1 uses set 0, one below STEP2 set 1, and later symbols set 2.
``dec_sym`` counts code symbols from the detection. An STS block uses set 3,
4 or 5 by its count ``b``, the number of STS phase samples taken before it
since the last detection or restart (saturating at 16,383). Blocks of the
reference sum and blocks that are not taken do not count. A block with ``b``
below LOOP_STS_STEP STEP1 uses set 3, one below STEP2 set 4, and later blocks
set 5. Sets 0 to 3 and 5 use the shifts of their registers. Set 4 adds a gear
``j = λ(b) − λ(STEP1)`` to them, with ``λ(x) = floor(log2(x))`` for x ≥ 1 and
``λ(0) = 0``:

``KP = KP4 + j``, ``KI = KI4 + 2·j``

so both paths narrow by one step with every doubling of the count. The set
and the gear are those of ``b`` in the cycle in which the block is taken.
From the shifts KP and KI, with ``r(v, k) = v`` for k = 0 and
``r(v, k) = floor((v + 2^(k−1)) / 2^k)`` otherwise:

``p = r(256·e, min(KP, 24))`` (24 bits, 2^-24 turn)

``q = r(2^24·e, min(KI, 40))`` (40 bits, 2^-40 turn per sample)

``I ← clamp(I + q, −2^39, 2^39 − 1)``

The integrator ``I`` is 40 bits signed in 2^-16 NCO unit. The rounding
shift keeps a small error from being biased toward minus infinity, and a
shift at its limit gives zero for every error, so the largest shifts turn a
path off. The coarse load sets ``I = 2^16·coarse_freq``.

``front_ctrl.fine_freq`` is ``floor(I / 2^16)``. The derotator adds it to
NCO_FREQ as its frequency word. ``front_ctrl.phase_step`` is ``p`` for one
cycle with each update and zero otherwise, and the derotator adds it to its
phase once. The proportional path is a phase correction, so its gain does
not depend on the symbol length. The integral path acts once per sample
(2^-KI turn per sample per turn of error), so KI has to follow the symbol
length N.

The reset gains suit N = 508, that is (127, 2). We chose them on whole
frames through the rake (``make test-loop``, the top-level cases), where the
soft value is measured against an averaged channel estimate:

.. list-table::
   :header-rows: 1

   * - set
     - KP
     - KI
     - used
   * - 0
     - 1
     - 11
     - symbols 0 to 15
   * - 1
     - 2
     - 14
     - symbols 16 to 31
   * - 2
     - 4
     - 17
     - symbol 32 on
   * - 3
     - 3
     - 40 (off)
     - STS blocks 0 to 63
   * - 4
     - 4 + j
     - 17 + 2·j
     - STS blocks 64 to 1,023, j = 0 to 3
   * - 5
     - 8
     - 24
     - STS block 1,024 on

The registers hold the shifts of this reference setup, N = 508 with STS
pulses every 4 chips, and with LOOP_CFG GAIN_AUTO set the hardware adds the
offset of the frame configuration to KI, so every legal setup runs at the
reset values:

- sets 0 to 2: ``KI − o(N)`` with ``o(N) = round(log2(508/N))``, that is
  the number of bounds 359, 179, 89, 44 and 22 that N does not exceed,
  minus one for N ≥ 719
- sets 3 to 5: ``KI + 1`` when STS_CFG SPACING8 is set

A KI that the offset takes below zero is held at zero, and the limit of 40
applies after the offset, so set 3 keeps its integral path off at spacing 8.
KP has no offset. N is ``frame_cfg.sym_samples`` and the spacing that of
``sts_cfg``, both read through the cycle before they are used, and the
block of 16 pulses is fixed. With GAIN_AUTO clear the registers alone set
the shifts, as before the offsets existed. The STS sets were chosen with a
block-level simulation of the loop in double arithmetic, which is not part
of the repository (see the known issues).

A positive error means that the received phase ran ahead, and both paths
turn the derotator further, so the loop closes with the front's sign.

The STS sets follow other rules. A block comes every 16 pulses (128 samples
at spacing 4, 256 at spacing 8), its angle is measured against the held
channel phase, and a long STS brings thousands of blocks. The sets therefore
step by the block count rather than by the symbol, so that the integrator
keeps narrowing over the STS in the way a least-squares fit of the block
phases would. Such a fit over n blocks has a phase gain of about 4/n and a
frequency gain of about 6/n² per block, so KP should rise by one and KI by
two with every doubling of n, which is what the gear of set 4 does. Its
reset gains are those of a fit over the STS blocks alone, rounded toward
the narrower shift. The block phases at the reference tap are noisy, and
over the first few tens of blocks such a fit is far worse than the
preamble estimate. The held channel phase also rests on eight noisy
blocks, so every early sample carries its error, and an integral path would
turn that error into a frequency step before the proportional path has
taken it out. Set 3 therefore corrects the phase only and leaves the
smoothed preamble estimate in the integrator, and set 4 opens the integral
path from block 64. Set 5 ends the narrowing, so
that a long STS keeps following the offset over its last blocks. KI follows the block spacing in samples,
not N, because the integral path acts per sample.

The loop holds through the gaps between STS segments, where no block is
offered. The integrator keeps its value, so the phase that builds up in a
gap is the residual offset times the gap, and the proportional path takes
it back in the next blocks.

Clock offset
------------

The clock offset of a frame is

``ε = f_remote / f_local − 1``

the rate of the remote oscillator over ours, minus one. The carrier and the
sample clock of each side come from its own oscillator, so the received
carrier, measured against our own clock, runs ``ε·f_c`` fast, and its phase
advances by exactly ``ε·f_c / f_s`` turn per local sample, with f_s =
998.4 MS/s. The integrator is that advance in 2^-40 turn per sample, so
``ε = I·2^-40·f_s / f_c`` holds to every order, and ``C = I·R·2^-37``
before its rounding has no second-order term. Note that ``f_local / f_remote − 1``, the offset seen
from the remote side, differs from ε by ``ε²`` (0.0016 ppm at 40 ppm).

The clock offset follows the integrator continuously:

``C = clamp(floor((floor(I / 2^8)·R + 2^28) / 2^29), −2^31, 2^31 − 1)``

with R the carrier reciprocal of LOOP_RECIP, unsigned u11.21. ``C`` is
``clock_offset_t`` in 2^-16 ppm, positive when the remote oscillator runs
fast against ours. R must be

``R = round(2^21 · 998.4·10^6 · 10^6 / (256·f_c))``

for the carrier ``f_c`` in Hz, 3,900/f_c in GHz before scaling. A fast
remote raises the received carrier, the coarse word and the integrator are
then positive, and so is C. No reader applies a sign or a carrier factor.

.. list-table::
   :header-rows: 1

   * - carrier (MHz)
     - R
     - LOOP_RECIP
   * - 3,494.4
     - 1,116.07143
     - 0x8B824925
   * - 3,993.6
     - 976.5625
     - 0x7A120000
   * - 6,489.6
     - 600.96154
     - 0x4B1EC4EC
   * - 7,987.2
     - 488.28125
     - 0x3D090000
   * - 8,000
     - 487.5
     - 0x3CF00000

The 2^-21 step of R is below 10^-9 of the value, and one NCO unit is 0.0074
ppm at 8 GHz and 0.017 ppm at 3.5 GHz, so the arithmetic stays far inside
the 0.2 ppm target. The product is formed from four 16×16 blocks over four
cycles, and the clamp is registered in the fifth. ``floor(I/2^8)`` and R
are each split at bit 16, and the upper half of ``floor(I/2^8)`` keeps its
sign, so its two blocks are 17×17 signed multiplies. A clamp sets the
LOOP_SAT sticky flag once when it begins.

Drift word
----------

A fast remote clock packs its samples closer, so the grid step is
``1/(1 + ε)`` raw samples with ``ε = C·2^-16·10^-6``, and the drift word is
``−ε·2^24`` to first order:

``d = −floor((34,360·C + 2^26) / 2^27)``

where 34,360 is ``2^8·10^-6·2^27`` rounded. The constant's relative error
of 8·10^-6 and the first-order term together stay below 0.04 drift units at
40 ppm. Because C is clamped at 32 bits, ``|d|`` is at most 549,760, far
inside 24 bits, so this step cannot saturate. ``d`` is formed from two
16×16 blocks (the upper one signed) in four cycles after C.

``front_ctrl.drift`` is ``d`` when LOOP_CFG DRIFT_TRACK is set and a coarse
word has been loaded since the last restart, and the DRIFT register
otherwise. DRIFT is therefore the initial drift from the arm to the coarse
load. With DRIFT_TRACK clear it stays the whole drift, as before the loop
existed. The front integrates the drift word once per raw sample into its
interpolator phase, which sets the slips, so a 4,096-symbol preamble at
40 ppm (about 83 samples of drift) and a 524,288-chip STS are followed
sample by sample as long as the loop tracks.

Timing
------

All cycles count from the cycle ``a`` in which a phase sample is taken.

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - ``a``
     - sample taken, pre-rotation, gain set chosen
   * - ``a + 1`` to ``a + 12``
     - CORDIC steps 0 to 11, the CORDIC is busy
   * - ``a + 13``
     - angle ready, phase error formed, channel phase held for the STS
       reference sum when it is coherent, a new sample can be taken
   * - ``a + 14``
     - shifts read, ``p`` and ``q`` formed
   * - ``a + 15``
     - integrator update, fit sample offered to the fit
   * - ``a + 16``
     - new ``fine_freq`` and ``phase_step`` at the front, first smoothing
       step (S1) for a sample of set 2
   * - ``a + 17``
     - second smoothing step (S2)
   * - ``a + 18``
     - level L formed
   * - ``a + 21``
     - new clock offset
   * - ``a + 25``
     - new drift word

A ``coarse_load`` in cycle ``c`` gives ``fine_freq`` its new value in cycle
``c + 1``, which the front applies from port cycle ``c + 1``, as it did with
its own coarse register. A restart in cycle ``t`` gives zero from
``t + 1``. A detection or restart in any cycle from ``a + 1`` to ``a + 15``
drops the sample, and so does a coarse load in cycle ``a + 15``.

Frame result
------------

The frame's clock offset is the slope of the frame fit (see Frame fit),
loaded into the integrator at the end of the frame. The PI loop tracks the
carrier through the frame as before, and its integrator is only a fallback
for a frame that the fit can't solve.

When ``frame.state`` leaves ``RX_SFD`` or ``RX_STS`` (in cycle ``e``, the
first cycle in another state), the loop waits until the fit samples of the
last symbols have been offered. In cycle ``e + 26`` it pulses ``solve_req``
of the fit, unless a restart or a coarse load comes in that cycle. A restart
in cycles ``e`` to ``e + 25`` cancels the solve. The fit includes every fit
sample offered in cycle ``e + 26`` or before, which is every phase sample
taken up to cycle ``e + 11``.

In the cycle ``d`` of the fit's ``done`` one of these happens, unless a
restart or a coarse load comes in that cycle, which prevents the load and
the copy:

.. list-table::
   :header-rows: 1

   * - case
     - action in cycle ``d``
     - frame's clock offset
   * - ``result_valid``
     - fit load, ``I ← result``
     - the fitted slope
   * - no valid result, STS_RESULT clear, a level formed since the coarse
       load
     - level load, ``I ← clamp(L, −2^39, 2^39 − 1)``
     - the smoothed preamble estimate
   * - no valid result, STS_RESULT set
     - none
     - the loop at the end of the STS
   * - no valid result, no level
     - none
     - the integrator as it stands

The fit load is a level load of the result. It sends no phase step, leaves
the smoothing as it is, has priority over a level load and over an update
in the same cycle, which is dropped, and is not itself reported as a
saturation (the fit pulses its own ``sat`` for a clamped result). In cycle
``d + 6`` the loop copies ``C`` to CLOCK_OFFSET and ``fine_freq`` to
LOOP_FREQ, and from ``d + 7`` LOOP_STATUS VALID is set and
``csr.clock_offset_valid`` has pulsed for one cycle, which is what the round
controller records. ``C`` in cycle ``d + 6`` follows the integrator of cycle
``d + 1``, that is after the load. The values hold until the next frame's
result. LOOP_STATUS FIT is set from ``d + 1`` after a fit load and cleared
by a restart or a coarse load. SOLVING is set from ``e + 27`` to ``d``.

A restart in any cycle from ``e`` to ``d + 6`` cancels the copy, and a
restart or a coarse load while the fit solves aborts the solve (the fit's
clear), so no ``done`` and no copy follow. A restart cannot come that early
after a frame whose SFD was found, because RX_START is refused while the CIR
is busy. The fit gives ``done`` at most 700 cycles after ``solve_req``, so
the copy comes at most 733 cycles after ``e``. Every consumer of the frame's
clock offset (CLOCK_OFFSET, LOOP_STATUS VALID and the round controller's
record, which takes ``csr.clock_offset_valid``) waits for it.

At short symbols the integrator is often still settling at the end of a
64-symbol preamble, and it moves by a few tenths of a ppm from one symbol to
the next. The fallback therefore smooths the integrator over the updates of
gain set 2 with a double exponential smoothing, whose level follows a steady
ramp without lag, where a plain average would lag the settling integrator
and do worse. This is the smoothed preamble estimate.

S1, S2 and the level L are signed 42-bit values in 2^-16 NCO unit, like I.
For every update of set 2 (cycle ``a + 15``), with ``I`` the integrator
after it:

- for the first such update since the coarse load ``S1 = I`` (cycle
  ``a + 16``) and then ``S2 = S1`` (cycle ``a + 17``)
- for every later one ``S1 ← S1 + floor((I − S1) / 2^4)`` (cycle ``a + 16``)
  and then ``S2 ← S2 + floor((S1 − S2) / 2^4)`` with the new S1 (cycle
  ``a + 17``)
- ``L = 2·S1 − S2`` (cycle ``a + 18``)

Updates of sets 0, 1 and 3 to 5 leave S1, S2 and L unchanged. A level
formed in cycle ``a + 18`` counts from ``a + 19``, and a restart or a coarse
load discards it.

The loop hands the smoothed preamble estimate on in a level load,
``I ← clamp(L, −2^39, 2^39 − 1)``, which comes when a level has been formed
since the coarse load and either

- the channel phase of the STS becomes held, in the cycle in which the
  coherent reference sum is captured (``a + 13`` of its CORDIC sample), or
- the fit gives no valid result at the end of a frame with STS_RESULT
  clear, in the cycle of the fit's ``done``.

A restart or a coarse load in the same cycle has priority over the level
load, and the level load over an update in the same cycle, which is dropped.
A level load sends no phase step, leaves the smoothing as it is and is not
reported as a saturation. The first load starts the STS from the smoothed
estimate rather than from the raw end of the preamble, which at short
symbols still moves from one symbol to the next. The second gives a frame
that the fit can't solve and that has no STS phase samples the smoothed
estimate as its integrator.

An update of set 3, 4 or 5 (cycle ``a + 15``) sets the flag STS_RESULT from
the next cycle, and a restart or a coarse load clears it.

The fit has a valid result whenever one of its parts holds three samples
with a spread of times, which every frame whose preamble reaches the
freeze of the rake estimate gives. The fallback rows cover a frame that
ends earlier and a disabled loop. ``fine_freq``, and with it LOOP_FREQ, the
derotator and the drift word, follows the fit load and the level loads
like any other change of the integrator, so the drift word after the frame
follows the fitted offset.

Frame fit
---------

The frame fit (``eu_loop_fit``) gives the frame's clock offset as the
weighted least-squares slope of the carrier phase over the whole frame. It
runs beside the loop, which keeps tracking the carrier as before. The loop
hands it one fit sample per phase sample, and at the end of the frame it
solves for the slope, which the loop loads into the integrator. The fit
keeps two parts, the preamble with the SFD symbols (part 0) and the STS
blocks (part 1), and gives each its own intercept, so a phase step between
the two references or a constant latency per part does not bias the slope.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``clear``
     - in
     - pulse, all sums, counts and the result to zero, aborts a solve
   * - ``in_valid``
     - in
     - one fit sample, at least 13 cycles after the one before
   * - ``in_part``
     - in
     - 0 for a preamble or SFD symbol, 1 for an STS block
   * - ``in_time``
     - in
     - ``t``, ``fit_time_t``, cycles since the clear
   * - ``in_phase``
     - in
     - ``p``, ``fit_phase_t``, unwrapped carrier phase in 2^-16 turn
   * - ``in_weight``
     - in
     - ``w``, ``fit_weight_t``, energy of the sample on a scale fixed per
       part
   * - ``in_err``
     - in
     - ``e``, signed 16 bits, angle error of the sample in 2^-16 turn
   * - ``solve_req``
     - in
     - pulse at the end of the frame (``solve`` is a keyword of the
       language)
   * - ``busy``
     - out
     - the solve runs
   * - ``done``
     - out
     - one-cycle pulse at the end of the solve
   * - ``result_valid``
     - out
     - with ``done``, held: ``result`` is a fitted slope
   * - ``result``
     - out
     - signed 40 bits, slope in 2^-40 turn per sample
   * - ``sat``
     - out
     - pulse for a dropped sample of a full part or a clamped result

Sums
~~~~

The loop offers each sample with its time since the last clear, its
unwrapped phase and the angle error that it measured. ``in_weight`` is the
sample's energy, and the noise of each part is measured from its own
samples. The expected ``w·e²`` is about half the noise variance of the part
whatever the energy, so ``n_k / V_k`` is the inverse noise variance of the
part per unit of weight and ``w·n_k / V_k`` is the sample's energy over its
own noise variance. The scales of the two parts' energies may therefore
differ. For the part ``k`` of a sample taken the fit keeps the count
``n_k`` and six exact sums:

.. list-table::
   :header-rows: 1

   * - sum
     - adds
     - width
     - bound
   * - ``n_k``
     - 1
     - 14, unsigned
     - at most 16,383
   * - ``W_k``
     - ``w``
     - 26, unsigned
     - ``16,383·4,095 < 2^26``
   * - ``T_k``
     - ``w·t``
     - 47, unsigned
     - ``W_k·(2^21 − 1)``
   * - ``Q_k``
     - ``w·t²``
     - 68, unsigned
     - ``W_k·(2^21 − 1)²``
   * - ``P_k``
     - ``w·p``
     - 58, signed
     - ``W_k·2^31``
   * - ``R_k``
     - ``w·t·p``
     - 79, signed
     - ``W_k·(2^21 − 1)·2^31``
   * - ``V_k``
     - ``w·e²``
     - 56, unsigned
     - ``W_k·2^30``

Every bound follows from the count limit and the input widths, so no sum can
overflow. The longest legal frame has 4,160 preamble and SFD symbols and
8,192 STS blocks, so the limit is only reached by a stimulus outside the
frame format. Its 1.46 million cycles also fit the 21 bits of ``t``.

A sample offered with ``in_valid`` in cycle ``a`` is taken unless ``clear``
is high in that cycle, the solve is busy, the sample before it is still
being added (taken in ``a − 10`` or later), or its weight is zero. A sample
of weight zero is ignored, because it carries neither energy nor a phase.
The bound checker fails on a sample offered while the solve is busy or the
sample before is being added. A sample that finds ``n_k`` at 16,383 is not
added, its part keeps its sums, and ``sat`` pulses in cycle ``a + 1``.

Solve
~~~~~

A ``solve_req`` pulse in cycle ``s`` starts the solve when the fit is not
busy. Every sample offered in cycle ``s`` or before is included, and the
solve waits for the last of them to land. The solve uses the following
integer steps, in which every quantity not marked otherwise is exact. For an integer
``x > 0`` let ``λ(x)`` be its bit length (``floor(log2 x) + 1``) and define
a 32-bit mantissa and its exponent

``μ(x) = floor(x·2^(32 − λ(x)))``, ``ε(x) = λ(x) − 32``

so that ``2^31 ≤ μ(x) < 2^32`` and ``x ≥ μ(x)·2^ε(x)``. The product
``x·2^(32 − λ(x))`` is exact when ``λ(x) ≤ 32``. For zero, ``μ(0) = 0`` and
``ε(0) = −256``.

1. For each part, the cross sums

   ``N_k = W_k·R_k − T_k·P_k`` (106 bits, signed)

   ``D_k = W_k·Q_k − T_k²`` (94 bits, never negative)

   and the noise weight ``U_k = max(V_k, n_k)·W_k`` (82 bits). The floor
   ``n_k`` keeps a noise-free part from a zero noise estimate.
2. Part ``k`` contributes when ``n_k ≥ 3`` and ``D_k > 0``. When no part
   contributes, ``result`` is 0 and ``result_valid`` is 0.
3. The part factors are ``h_0 = n_0·U_1`` and ``h_1 = n_1·U_0`` when both
   parts contribute, and ``h_k = 1`` for the one part that contributes
   otherwise. ``h_k`` is below 2^96.
4. For each contributing part, with ``σ_k`` the sign of ``N_k`` (+1 for
   zero), the numerator and denominator terms

   ``α_k = μ(|N_k|)·μ(h_k)``, ``x_k = ε(|N_k|) + ε(h_k)``

   ``β_k = μ(D_k)·μ(h_k)``, ``y_k = ε(D_k) + ε(h_k)``

   are products of two mantissas, below 2^64.
5. With ``X`` the largest ``x_k`` and ``Y`` the largest ``y_k`` over the
   contributing parts, the terms are aligned and added:

   ``A = Σ_k σ_k·floor(α_k / 2^(X − x_k))``

   ``B = Σ_k floor(β_k / 2^(Y − y_k))``

   with the sums over the contributing parts. ``B`` is positive.
6. When ``A = 0``, ``result`` is 0 and ``result_valid`` is 1. Otherwise the
   quotient and its shift are

   ``q = floor(μ(|A|)·2^32 / μ(B))`` (33 bits)

   ``s = ε(|A|) + X − ε(B) − Y − 10``

   and the magnitude is ``m = q·2^s`` for ``s ≥ 0`` and
   ``m = floor((q + 2^(−s−1)) / 2^(−s))`` for ``s < 0``.
7. ``result = clamp(σ·m, −2^39, 2^39 − 1)`` with ``σ`` the sign of ``A``,
   and ``result_valid`` is 1. A clamp pulses ``sat`` in the cycle of
   ``done``.

Step 3 scales both parts by the common factor ``U_0·U_1``, so with both
parts the slope is

``b = [Σ_k (n_k/U_k)·N_k] / [Σ_k (n_k/U_k)·D_k]``

that is, each part's normal equations weighted by ``n_k / V_k`` and divided
by ``W_k``. With one part it is ``b = N_k / D_k``, the weighted
least-squares slope of that part. ``b`` is in 2^-16 turn per cycle, and
``result = b·2^22`` in 2^-40 turn per sample because a cycle holds four
samples. The rounding in step 6 is to nearest with ties away from zero, and
the mantissas of steps 4 to 6 are truncated. The truncations leave a
relative error of at most about 2^-28 in each part's term, far below the
2^-20 of 0.0004 ppm at 40 ppm. When the two parts' terms cancel, the error
is at most about 2^-30 of the larger part's own slope, which is a third of
an integrator LSB for a part slope of 40 ppm at 8 GHz.

Hardware
~~~~~~~~

Two 17×17 signed multipliers serve both the samples and the solve. Their
operands are selected in one cycle, multiplied in the next, and the product
is added in the third. The products of a sample (``w·t``, ``e²``, ``w·p``,
then ``w·t`` times ``t`` and ``p`` and ``w`` times ``e²``) are formed from
16-bit blocks of the operands, two blocks a cycle selected in cycles
``a + 1`` to ``a + 10``, and the last is added in cycle ``a + 12``. The
sums, and the product register of the solve, are kept in 16-bit blocks with
a two-bit carry each that moves up one block per cycle, so no add into a sum
is wider than one block. The two parts' sums of one kind share their adders.
Only the part of the sample takes the products, and the other part's blocks
only move their carries up. The solve runs a fixed program whose length does not depend
on the data. Every product is formed block by block, the carries then
settle for 10 cycles before the value is read, and a normalisation takes
two cycles. The one divider (``eu_div_iter``) settles a quotient bit every
two cycles.

``make synth-loop-fit`` maps the fit alone to 31,785 ASAP7 cells, 2,460 of
them flops. Most of them sit in the 46 blocks of the twelve sums, with their
four-input adds and column selects, and in the operand select and shifters
of the solve. Added to the 20,617 cells of ``eu_loop`` in ``make synth``
this gives about 52,400 cells, under the limit of 60,000 per unit, but the
loop has not been synthesized with the fit in it. On that netlist ``make
sta-loop-fit`` finds the longest path between two flops of the fit at
1,433 ps of the 4,006 ps cycle, at the slow corner with an ideal clock and no
wires, into a block of the solve's product register. The ports were not
timed.

Timing
~~~~~~

All cycles of the solve count from the cycle ``s`` of ``solve_req``.

.. list-table::
   :header-rows: 1

   * - cycles
     - step
   * - ``s + 1`` to ``s + 20``
     - wait for the last sample's products to settle
   * - ``s + 21`` to ``s + 176``
     - ``N_k``, ``D_k`` and ``U_k`` of part 0, then of part 1
   * - ``s + 177`` to ``s + 208``
     - ``h_0`` and ``h_1``
   * - ``s + 209`` to ``s + 266``
     - ``α_k`` and ``β_k``, alignment
   * - ``s + 267`` to ``s + 312``
     - ``A`` and ``B``
   * - ``s + 313`` to ``s + 380``
     - division
   * - ``s + 381`` and ``s + 382``
     - rounding and clamp
   * - ``s + 383``
     - ``done``, ``result`` and ``result_valid``

``busy`` is high from ``s + 1`` to ``s + 382``, and ``done`` comes in cycle
``s + 383`` for every stimulus, within the limit of 700 cycles. From
``s + 1`` ``result`` and ``result_valid`` are 0, and in the cycle of
``done`` they take the new values, which hold until the next clear or solve.
A ``solve_req`` while busy is ignored.

A ``clear`` in cycle ``c`` sets every count, sum, ``result`` and
``result_valid`` to zero from ``c + 1``, drops a sample offered in cycle
``c`` or still being added, and aborts a solve, which then gives no
``done``. A clear has priority over a solve in the same cycle.

Verification
~~~~~~~~~~~~

``make test-loop-fit`` runs the unit alone with its bound checker on seeds 1
and 2. Every solve is compared bit for bit with the frame fit model
``dv/model/eu_model_loop_fit``, which is written from this section, and
``sat`` is counted against the model's drops and clamps. The testbench also
carries its own reading of the integer steps, which checks the model, and a
least-squares fit in long double on times and phases centred per part. The
cases are:

- ``single_part``: 40 frames of one part, preamble or STS, noisy phases,
  slopes up to 40 ppm at 8 GHz
- ``two_parts_step``: 30 frames with both parts and a step of 0.37 turn
  between them, ten of them without noise, where the slope must stay within
  the phase quantisation of the truth
- ``weights_100x``: 20 frames whose STS weights are about 100 times smaller
  than the preamble's
- ``long_frame_limits``: 4,160 preamble samples and 8,192 STS blocks at
  weight 4,095, times up to 2^21 − 1 and phases near ±2^31, at ±40 ppm
- ``count_limit``: 16,388 samples in one part, five of them dropped
- ``result_clamp``: slopes beyond 40 bits, both signs
- ``clear_during_solve``: 20 clears at random cycles of a solve, then a
  new fit
- ``no_contribution``: two samples, one common time, no sample, and
  weights of zero
- ``flat_phase``, ``one_flat_part`` (``N_k = 0`` beside a sloped part),
  ``cancelling_parts`` (opposite slopes in the two parts),
  ``solve_timing`` (a solve 0 to 14 cycles after the last sample) and
  ``random`` (up to 300 random sets)

Every solve matched the model, and ``done`` came 383 cycles after the solve
in each. Against the long double fit the largest difference over both seeds
was 0.554 LSB of ``result``, which includes the rounding of half an LSB, so
the truncations of the solve stay far below the 2^-20 of 0.0004 ppm at
40 ppm. This test alone, built with the coverage options of ``make
coverage``, reached every line and 191 of 197 branches of the fit.

The bound checker ``eu_loop_fit_checker`` asserts that:

- no sample is offered while the solve runs or while the sample before is
  being added, so no sample is dropped
- the solve never takes the multipliers while a sample's products are
  formed
- every sum and product value that the solve reads has settled
- each product enters its sum at a column that the sum's shifter takes
- ``done`` is a single pulse that ends a solve, comes within 700 cycles of
  ``solve_req`` and never follows a clear
- ``result_valid`` changes only with ``done``, a clear or a solve, and
  ``sat`` pulses only for a dropped sample or a clamped result

Registers
---------

Every configuration register is RW and locked while ``bus.locked`` is high,
when a write gets PSLVERR. The results are RO. Any other address in the
range gets PSLVERR.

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
       accuracy given in the acquisition section, Coarse carrier offset.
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
     - least coherence of the STS reference sum that holds the channel
       phase, in 1/256 steps, 0 holds it always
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
     - clock offset of the last frame (see Frame result), signed, 2^-16
       ppm, positive when the remote oscillator runs fast against ours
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
     - the STS channel phase is held, the reference sum was coherent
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

Saturation
----------

Every clamp sets the STICKY bit LOOP_SAT through ``csr.loop_sat``, which
pulses once per saturating integrator update, once at the start of a
clock-offset clamp and once for every ``sat`` pulse of the frame fit. The clamp of a level load is not reported, because the
level can only pass the range when the integrator is within one trend step
of its own clamp. The interpolator phase and the NCO phase wrap by design
and are not accumulators of the loop. The drift word is bounded as given
above.

Reset
-----

``rst_n`` clears the integrator, the tracking state, the STS reference sum,
the held channel phase, the STS block count, the phase-sample pipeline, the
clock-offset and drift pipelines, the smoothing, STS_RESULT, the frame result
and the registers to their reset values. A restart or a coarse load also
restarts the smoothing and clears STS_RESULT, and a detection or restart
clears the STS block count. ``rst_n`` also clears the own phase, the cycle
count of the fit samples, the solve and copy state and FIT, and a restart
or a coarse load clears the first two and the fit. The CORDIC datapath,
the phase error registers, the phase history and the context of a fit
sample are not reset, and their valid flags keep them from being used. A
history entry is read only for a sample whose lag lies after the last
clear, and every entry of the last 256 cycles has been written since the
reset.

Limits
------

- A resumed search within one RX window loads acquisition's own coarse word
  (its base plus the new residual), so the refinement that the loop made
  during the dropped frame is lost.
- Until the freeze, the rake soft value is measured against a channel
  estimate that averages over 16 symbols, so part of a phase step comes
  back in the next soft values while the estimate follows. The reset gains
  are set for that reference, and with an ideal phase reference and a coarse word 0.8 ppm
  off they converge too slowly for a 64-symbol preamble (see the known
  issues).
- At short symbols the clock offset is limited by the phase noise of the
  symbols. On the target-1 channel of ``make sweep-offset`` the phase error
  is about 5.5° RMS per symbol and the loop makes about 61 updates in a
  64-symbol preamble. Even a least-squares fit over all symbol phases then
  has an RMS error of about 0.17 ppm at (31, 2), where N is 124, averaged
  over the sweep's carriers, and 0.08 to 0.09 ppm at (31, 4) and (63, 2).
  Target 2 cannot be met on every frame at (31, 2) with a 64-symbol
  preamble, and the smoothed result is still about 1.8 times that bound (see
  the known issues).
- The excess over that bound is a fault of the preamble estimator, not a
  limit. A least-squares fit weighs every symbol, and its integral gain
  would fall as ``6/n²`` with the symbol count n, two more octaves between
  symbol 32 and symbol 64. The preamble sets stop narrowing at STEP2, and a
  proportional-integral filter with fixed gains has, in steady state, about
  three times the frequency error of the fit at set 2's gains for N = 124
  (a reasoned figure for an ideal phase reference, not a measurement). The
  smoothing over set 2 then averages only the last 30 or so updates, and its
  trend term adds noise of its own. A frame with a coherent STS starts its
  STS from this estimate, and a frame without one reports it.

Verification
------------

``make test-loop`` runs two programs. The unit testbench builds the loop
with its checker and compares every output and the integrator with the
model ``dv/model/eu_model_loop`` in every cycle, on two seeds. Its cases
cover the registers, step and ramp responses in a closed loop with an ideal
phase reference at N = 508 and N = 60, the gain-step instants, the detector
angle against atan2, the hold in STS gaps and without samples, integrator
and clock-offset saturation, the clock offset and drift at seven carriers
from 3.5 to 8 GHz against double arithmetic, the source of the drift word,
the frame's clock offset after 16 noisy STS blocks (case sts_weak_tap, below),
the coherence rule of the STS reference sum at and next to its limit, with
blocks at 0 and 90 degrees in turn (coherence exactly 192/256) and at 0 and
180 degrees (coherence 0), where the phase must be held and 16 later blocks
must update the loop or the phase must not be held and the integrator must
not move (case sts_coherence), the smoothed frame result against the same smoothing in double arithmetic
over the clock offsets after each update (within 2 LSB), and random
stimulus.

The second program sends frames from one ``eu_top`` through the channel
model into another with a common offset of carrier and sample clock, the
loop driving the derotator and the interpolator (ENABLE and DRIFT_TRACK set,
DRIFT zero, LOOP_RECIP for 8 GHz, GAIN_AUTO set and the gain registers at
reset). Each frame must be received with RX_TS within 4 units of the truth
and CLOCK_OFFSET within 0.2 ppm. It runs on two seeds. With the frame fit
loaded at the end of each frame, seed 1 gave:

.. list-table::
   :header-rows: 1

   * - cases
     - frames
     - largest clock-offset error
     - largest RX_TS error
   * - 64-symbol preamble, (127, 4) at ±40, 17 and −3 ppm, (31, 16) at
       40 and −25 ppm, single path
     - 6
     - 0.0113 ppm
     - 1.08 units
   * - 64-symbol preamble, (127, 4) at ±40, ±20 and ±5 ppm, 30 dB nominal
       CIR peak-to-noise
     - 6
     - 0.0567 ppm
     - 3.62 units
   * - 4,096-symbol preamble, (127, 4) at 40 ppm
     - 1
     - 0.0000 ppm
     - 0.37 units

The long preamble drifts by about 83 samples over the frame, and the CIR
stays sharp with the loop's drift word. These frames carry no STS, so the
fit rests on the preamble and SFD symbols after the freeze of the rake
estimate. Before the fit the same program gave 0.034, 0.137 and 0.012 ppm
on both seeds. Seed 2 was not run with the fit.

The sweeps below were run on the design before the frame fit and the
freeze of the rake estimate, and have not been run again since.

``make sweep-offset`` receives 100 frames of the target-1 channel with
64-symbol preambles, carriers from 3.5 to 8 GHz and offsets up to ±40 ppm,
with KI lowered for N as given above. 89 frames are within 0.2 ppm, with an
RMS error of 0.164 ppm:

.. list-table::
   :header-rows: 1

   * - pair
     - N
     - frames
     - worst error
     - RMS error
   * - (31, 2)
     - 124
     - 17
     - −0.819 ppm
     - 0.302 ppm
   * - (31, 4)
     - 248
     - 17
     - 0.471 ppm
     - 0.187 ppm
   * - (63, 2)
     - 252
     - 17
     - 0.354 ppm
     - 0.145 ppm
   * - (63, 4)
     - 504
     - 17
     - 0.172 ppm
     - 0.072 ppm
   * - (127, 2)
     - 508
     - 16
     - 0.106 ppm
     - 0.048 ppm
   * - (127, 4)
     - 1,016
     - 16
     - −0.148 ppm
     - 0.051 ppm

The unit case sts_weak_tap runs 24 frames per seed at 8 GHz with offsets
from −20.7 to 40 ppm. An ideal preamble is followed by the 16 blocks of a
1,024-chip segment at spacing 4, whose angles carry noise of 0.35 of the
amplitude per rail. The first eight blocks form the reference sum and the
other eight are phase samples of set 3, which move the phase only, so the
frame reports the smoothed preamble estimate loaded at the held phase. The
largest clock-offset error is 0.004 ppm on both seeds. With the integral
path of set 3 at KI 17 it was 0.279 ppm (seed 1) and 0.249 ppm (seed 2),
because every sample carried the error of the held phase and the integral
path turned it into a frequency step. The cases sts_gear, ninth_block and
level_load check the set and gear of every STS block, that a block right
after the eighth stays out of the reference sum, and the level loads at the
held phase and at the end of a frame.

The unit case target_offset (ideal phase reference, coarse word 0.8 ppm
off, soft values at 23 dB, 24 frames per seed) misses the 0.2 ppm target
with the reset gains, at 0.790 ppm (seed 1) and 0.718 ppm (seed 2), and is
listed as a known issue. With this plant the integrator still rings at the
end of the frame, and the smoothing extrapolates the ring.

The bound checker ``eu_loop_checker`` asserts:

- a coarse load sets the integrator to the coarse word and a restart clears
  it
- the integrator changes only with a restart, a coarse load or an update
- no STS block is taken while ``sts_ref.active`` is low, and the integrator
  holds in a gap with no sample in flight
- an STS block is a phase sample only with the channel phase held, and the
  reference sum never counts more than eight blocks
- a saturating update or the start of a clock-offset clamp pulses
  ``loop_sat``, and ``loop_sat`` never pulses without one of them
- a saturating update leaves the integrator at a bound
- a phase step comes only with an update
- the drift word stays within ±2^20
- a restart or a coarse load restarts the smoothing of the frame result,
  and the smoothed value becomes valid only after a level step
- the STS block count moves only with an STS phase sample, by one, and
  saturates
- an STS phase sample uses set 3 below STEP1, set 4 below STEP2 and set 5
  otherwise, and a preamble sample never uses a set above 2
- STS_RESULT rises only with an update of set 3, 4 or 5
- the smoothing steps only with an update of set 2
- the integrator takes the level only in a level load, and a level load
  comes only with a held channel phase or at the end of a frame
- no more than eight blocks are accepted into the reference sum, also when
  blocks come in consecutive cycles
- a fit load sets the integrator to the fit's result, and a level load at
  the end of a frame comes only without a fit load and with STS_RESULT
  clear
- a solve ends within 700 cycles unless a clear aborts it, the fit's
  ``done`` comes only during a solve, and the frame result is copied only
  after a ``done``
- fit samples are offered at least 13 cycles apart
