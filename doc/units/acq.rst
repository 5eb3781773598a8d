Acquisition
===========

Acquisition (``eu_acq``) turns the receive stream into chips, correlates
them with the loaded code, finds the preamble and places the frame origin.
After detection it measures the coarse carrier offset, keeps a channel
estimate over a span of chip offsets around the reference path, and gives
one rake soft value per code symbol and a running early first-path estimate.

Acquisition is two units of ``eu_top``. The correlator (``eu_acq_corr``),
with the chip sums, the code alignment, the delay line and the adder trees,
is a unit of its own, joined to ``eu_acq`` by ``eu_acq_corr_if``, because the
whole was at the cell budget of a unit.

We count cycles by the stream cycle that an input is seen in. Stream cycle
``t`` carries lanes 0 to 3 of the receive stream, and the frame timebase shows
the same samples in cycle ``t + 2`` (TIMEBASE_LATENCY). Every latency below is
measured from the stream cycle that carries the chip concerned.

.. list-table:: Modules
   :header-rows: 1

   * - module
     - job
   * - ``eu_acq``
     - state, configuration clamps, delay line fill
   * - ``eu_acq_corr``
     - chip sums, code alignment, 512-chip delay line and ternary correlator
   * - ``eu_acq_common``
     - window sums of one symbol and the common output, inside ``eu_acq_corr``
   * - ``eu_acq_mag``
     - magnitude approximation for both chip lanes
   * - ``eu_acq_search``
     - noise estimate, symbol windows, confirmation, frame origin
   * - ``eu_acq_rake``
     - chip offsets, rake windows, channel estimate, soft values
   * - ``eu_acq_cfo``
     - outputs near the reference path, symbol-pair products, CORDIC and the
       NCO word
   * - ``eu_acq_cordic``
     - iterative vectoring CORDIC, one step a cycle
   * - ``eu_acq_recip``
     - generated table of 2^19/L
   * - ``eu_acq_early``
     - non-coherent early sums, the early first-path estimate and the lock
       check

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``frame`` (``eu_frame_if.snk``)
     - in
     - ``addr``, ``lane_valid``, ``sym_count``, ``state``
   * - ``acq`` (``eu_acq_if.acq``)
     - ``search``, ``estimate_freeze`` in, rest out
     - detection, origin and ``lost``, soft values and ``frozen``, early first
       path, correlator outputs, pair phase and noise estimate for the SFD
       search per chip offset
   * - ``front_ctrl`` (``eu_front_ctrl_if.acq``)
     - out
     - ``coarse_load``, ``coarse_freq``
   * - ``csr`` (``eu_csr_if.acq``)
     - in, status out
     - ``frame_cfg``, ``acq_cfg``, ``pcir_cfg``, ``code``, ``coarse_freq``,
       ``early_chips``
   * - ``corr`` (``eu_acq_corr_if.acq``)
     - out, ``y``, ``over`` and the slip flags in
     - code and its length, spacing, chip shift, pair phase, output enable,
       window restart and common-output enable to the correlator, its two
       outputs, clamp levels and the slips of the stream cycle back

``eu_acq_corr`` has ``clk``, ``stream`` (``eu_stream_if.snk``, with
``valid``, ``sample``, ``lane_valid`` and ``skip`` used) and ``corr``
(``eu_acq_corr_if.corr``). The code, its length, the spacing, the chip shift,
the pair phase, both enables and the window restart leave flops of
``eu_acq``. The code reaches the correlator one cycle after the register
block, which does not matter because the code is static while it is used.
``y`` leaves flops of the correlator. The slip flags (``slip_odd``, an odd
number of slips in the stream cycle, and ``first_skip``, lane 0 valid with
``skip``) are formed from the stream in the same cycle and end at the pair
phase flop of ``eu_acq``. The window restart is the rise one cycle late and
is also high in every cycle of reset, so it clears the window sums of the
correlator, a unit without a reset port. The common-output enable is the
tracked flag of the stream cycle whose outputs leave next, as the output
enable is its primed flag.

Configuration
-------------

The setup and the correlator code are taken at every rise of ``search`` and
held from detection until 48 cycles after tracking ends, which covers the
last channel-estimate write. The register block locks the frame registers
during RX, and they are free again once the frame has ended, so a write after
the frame never reaches a tracked frame.

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - ``frame_cfg.code_len`` (L), ``frame_cfg.delta_log2`` (δ = 2^delta_log2)
     - legal pair, Lδ chips per symbol
   * - ``frame_cfg.sym_samples`` (N)
     - N = 2Lδ
   * - ``code``
     - elements c_0 to c_{L−1}, ``10`` reads as 0
   * - ``acq_cfg.chip_shift`` (s)
     - base requantization shift, 0 to 7
   * - ``acq_cfg.thresh_mult``
     - u4.4 detection threshold on the noise estimate
   * - ``acq_cfg.confirm_syms``
     - symbols needed, 0 is taken as 1
   * - ``acq_cfg.cfo_pairs``, ``frame_cfg.pre_syms`` (P)
     - symbol pairs for the coarse offset, clamped as below
   * - ``acq_cfg.rake_before``, ``acq_cfg.rake_after``
     - rake span in chips, clamped as below
   * - ``acq_cfg.fp_guard``
     - delay-spread guard in chips, 0 is taken as 1
   * - ``pcir_cfg.settle_syms`` (S)
     - last code symbol whose window updates the channel estimate, the same
       count after which the preamble CIR accumulates

The clamped values are

- ``ra = min(rake_after, δ + 5)``
- ``rb = min(rake_before, Lδ − ra − 14)``
- ``E = max(0, min(64, Lδ − max(fp_guard, 1)))``
- ``C = min(max(cfo_pairs, 1), max(1, P − 14))``

The ``ra`` limit comes from the soft-value deadline (see Soft value timing).
The 14-chip gap between the end of one rake span and the start of the next
leaves time for the channel estimate update. E never reaches Lδ, so the early
span stops short of the previous symbol's reference path even at (15, 2) and
(31, 2). The first soft value measured against a channel estimate comes in
window F + C + 6 after detection, where F is 0 or 2 (see Coarse carrier
offset), and the frame timer needs one for every SFD symbol. The C limit
puts that window inside the preamble when the detection comes within six
windows of the preamble's start, so a preamble of 16 symbols works at the
reset CFO_PAIRS.

Operation
---------

The unit has three states, reset to idle.

.. list-table::
   :header-rows: 1

   * - state
     - left on
     - to
   * - idle
     - rise of ``search``
     - search
   * - search
     - ``search`` low
     - idle
   * - search
     - detection (``acq.detect`` asserted)
     - track
   * - track
     - rise of ``search``
     - search
   * - track
     - ``frame.state`` is ``RX_IDLE``
     - idle

A rise is ``search`` high in a cycle after a cycle with ``search`` low (or
after reset). Every rise starts the search from scratch, whatever the state.
Tracking ends at the next rise or in the first cycle in which ``frame.state``
is ``RX_IDLE``, whose chips are not tracked. A rise within the 48 cycles
after tracking ends is taken when those cycles are over. A frame end, like a
rise, cancels a coarse load that is still pending.

The chips of the rise cycle and later are searched, and the chips of earlier
cycles are tracked. A window closed by a chip from before the rise therefore
still gives its soft value and early estimate at the usual latency, up to
seven and ``10 + ceil(max(E, 1)/4)`` cycles after the rise, when the state is
already search. The frame timer takes soft values only in ``RX_PREAMBLE``, so
it ignores them. The coarse load is the one output that a rise cancels (see
Coarse carrier offset).

Chips
-----

Every stream cycle gives two chips, each the sum of two lanes per rail. A
lane with ``lane_valid`` low counts as a zero sample, and so does every lane
of a cycle with ``stream.valid`` low. Such a cycle still moves the delay line
and the pair count, so chip positions keep time with the stream across gaps
in the ADC data.

Which lanes make a chip depends on the pair phase φ of the stream cycle:

.. list-table::
   :header-rows: 1

   * - φ
     - chip 0
     - chip 1
   * - 0
     - lanes 0 and 1
     - lanes 2 and 3
   * - 1
     - lane 3 of the previous stream cycle and lane 0
     - lanes 1 and 2

While tracking, φ follows the slips of the stream, so that the chips stay on
the frame's sample pairs (addresses 2m and 2m + 1) and a slip does not move
the chip grid against the frame addresses. We call
a lane of a stream cycle a slip when it counts as a zero sample, or when it
is valid and has ``skip`` set. The skip of lane 0 in the detection cycle D is
not a slip, because the timebase ignores it (see the frame timer section,
Frame timebase). Then, for every stream cycle t,

- ``φ(t + 1) = φ(t) XOR (number of slips in cycle t mod 2)`` when the chips
  of cycle t are tracked
- ``φ(t + 1) = 0`` otherwise

So φ is 0 in the detection cycle and in every cycle of the search, except
that the first cycle whose chips are no longer tracked (the rise cycle, or
the first cycle with ``frame.state`` at ``RX_IDLE``) keeps the φ that
tracking left. A slip acts on the cycle after its own, and the slip cycle
keeps its pairing. From the detection on, every chip of a stream cycle that
neither has a slip nor follows one holds two valid lanes at addresses 2m and
2m + 1 of the frame. A chip belongs to the stream cycle of its second lane
in every latency below. Lane 3 of the previous cycle enters chip 0 as it was
counted in its own cycle, so an invalid one is a zero sample.
``acq.pair_phase`` carries φ of stream cycle t in cycle t + 2, together with
the frame timebase of that cycle, for the SFD search per chip offset.

The clamp counts of the search (see Tracking shift) use the rail sums of
the chips as formed.

Each rail sum ``a`` (9 bits) is requantized to 4 bits with a shift σ:

``q = clamp((a + r) >> σ, −7, +7)``, with ``r = 2^(σ−1)`` for σ > 0 and 0
for σ = 0

where ``>>`` is an arithmetic shift (floor). The range is symmetric so that a
negated chip still fits.

The shift is never below s (CHIP_SHIFT). The search raises it for a strong
frame by the window shift κ_w, which it chooses between windows (see
Search), and from the detection on tracking uses the shift ``s_t`` chosen
from the detecting window (see Tracking shift). With D the cycle in which
``acq.detect`` is asserted and U the next rise cycle (see Operation), the
chips of stream cycles D + 2 to U + 1 use s_t. A rise cancels every change of
the window shift that is due after stream cycle U + 1, and the chips of stream
cycle U + 2 and later use s until the search raises it again. The delay line
is not cleared at any change, so an output can sum chips of two shifts for one
symbol.

We call ``e`` the shift of a stream cycle's own chips less s (0 to 3). It
travels with the cycle to the search.

Correlator
----------

The delay line holds the last 512 chips. For the chip ``x`` that entered
last, the correlator gives

``Y(x) = Σ_{m=0}^{L−1} c_m · chip(x − (L−1−m)·δ)``

per rail, so the output peaks on the chip that holds the last code element of
a symbol, (L−1)δ chips after the code start. Both chips of a cycle get their
own output, and ``|Y| ≤ 896`` per rail (11 bits signed). The output for a
chip of stream cycle ``t`` is formed in cycle ``t + 5``.

The outputs for the chips of the first 256 cycles after reset are forced to
zero, because the delay line is not full yet.

Each output lane reads every other chip of the line, so it sees a history
of 256 chips of its own, one per cycle. A code element at spacing δ sits
``δ/2`` history entries from the next. Each lane has one adder tree of 128
terms per rail, and term t is wired to at most two history entries:

- entry t, for every even t and for every t at δ = 2
- entry 127 + t, for an odd t at δ of 4 or more

Every entry that some spacing needs is covered this way, because at δ ≥ 4
the needed entries below 128 are even and those from 128 up are
``128 + (multiple of δ/2)``. The code trit of each term depends only on δ
and the code, so it is chosen once and registered, and no chip multiplexer
depends on δ.

In the adder trees a negative trit adds the ones' complement of its chip,
and the number of negative trits in the code is added at the output, which
completes every negation. A zero trit switches the term off. Every term
enters the tree with its sign bit inverted, that is as an unsigned value 8
above the signed one, so the tree carries no sign extension. The output
subtracts 8 for each of the 128 terms together with the count of negative
trits.

The magnitude approximation used everywhere is

``mag(Y) = max(|Y_i|, |Y_q|) + (min(|Y_i|, |Y_q|) >> 1)``

(11 bits unsigned).

Common output
-------------

A code whose elements do not sum to zero lifts the mean of the chips while
its preamble lasts, and the front's DC removal takes that mean into its
estimate (see the receive front section, DC removal). After the preamble the
estimate decays with the DC time constant, about ten symbols at N = 104, and
what is left of it reaches every output as the residue times the code sum.
The rake would decide −1 on that output, and the SFD search per chip offset
would pair it with the last preamble outputs of a path into negative
entries, so a preamble sent without an SFD could end with SFD_DETECT. Every output of a
tracked stream cycle is therefore taken less the part that is common to all
chip offsets, the code sum times the mean chip of the last symbol.

With the code sum ``c_sum = Σ_{m=0}^{L−1} c_m`` (−128 to 128) and
``K = Lδ/2 = N/4``, the stream cycles of one symbol, the correlator forms
for every stream cycle ``t``, per rail:

- the pair sum ``b(t)``, chip 0 plus chip 1 of cycle t as they enter the
  delay line (−14 to 14)
- the window sum ``W(t)``, the sum of ``b(u)`` over the cycles u from
  ``max(t − K + 1, U)`` to t, where U is the last rise cycle at or before t
  (see Operation), or the first cycle after reset when no rise has come since
  (13 bits signed)
- the coefficient ``k_c = c_sum·R(L)`` (21 bits signed), with ``R(L) =
  round(2^19/L)``, the table of Coarse carrier offset
- the common output ``ĉ(t) = k_c·W(t) / 2^(19+δlog2)`` rounded toward zero
  (11 bits signed), that is ``(k_c·W(t) + h) >> (19 + δlog2)`` with ``>>``
  arithmetic, h = 0 for ``k_c·W(t) ≥ 0`` and ``h = 2^(19+δlog2) − 1``
  otherwise

W(t) thus sums the Lδ chips that end with chip 1 of cycle t, and fewer in the
K − 1 cycles after a rise. No tracked cycle falls there, because a detection
needs N/4 updates of the noise estimate after the rise. c_sum, L and δ are
those of the setup and code in use, which are taken at the rise and held
while tracking, and W does not depend on them except through K.

Both outputs of a tracked stream cycle t (see Operation) are

``y_c = clamp(Y_c − ĉ(t), −896, +896)`` per rail, for c = 0 and 1

and they are the outputs that the rake, the coarse carrier offset, the early
sums, the lock check and ``acq.corr_y`` receive. The outputs of every other
stream cycle, searched or idle, are ``Y_c`` as before, and zero while they are
forced to zero. ĉ(t) is ready in cycle t + 4, so the outputs of stream cycle
t still leave in cycle t + 5.

For a signal that repeats every symbol, W is the same at every chip, and y
is the correlation of the chips with the code less its mean over the Lδ chips
of a symbol. An offset common to all chips, as the residue of DC removal
after a preamble, then drops out of every output, except for its change over
the symbol that W spans. A path of chip amplitude ``a`` adds
``−a·c_sum²/(Lδ)`` at every offset to its periodic correlation, which is
what DC removal already leaves once it has settled during a preamble, so a
settled preamble gives y ≈ Y. For an m-sequence (c_sum = ±1) ĉ is 0 until the mean chip of a symbol
reaches a whole step, which is why ĉ is rounded toward zero. The clamp keeps
y within the range of Y, and only chips at full scale that follow the code's
sign in its elements and the opposite sign elsewhere can reach it.

Search
------

At a rise, the pair count ``pc`` restarts. The stream cycle seen in the rise
cycle has ``pc = 0``, and ``pc`` steps by one (modulo N/4) after every
stream cycle. Chip 0 of a cycle has chip position ``2·pc`` and chip 1 has
``2·pc + 1``, so positions run from 0 to Lδ − 1 and a symbol window is one
run of positions from 0 to Lδ − 1. The first window starts with the first
chip of the search.

Scaled magnitudes. The search works on the magnitudes of the correlator
outputs in units of the shift s. Both outputs of a stream cycle whose chips
used the shift s + e count as ``m_c = 2^e · mag(Y_c)`` (14 bits) for c = 0, 1,
in the noise estimate and in the window peak alike. An output sums the chips
of about one symbol, so after a change of the shift it holds chips of two
shifts, and it is scaled by the shift of its own stream cycle.

Noise estimate. The estimate ``n`` is u11.4 (15 bits, reset to 0 at every
rise). For every primed stream cycle of the search, with scaled magnitudes
m_0 and m_1,

``n ← min(2^15 − 1, n + ((8·(m_0 + m_1) − n + r) >> g))``,
``g = min(8, floor(log2(u + 1)))``, ``r = 2^(g−1)`` for g > 0 and 0 for g = 0

where ``u`` is the number of earlier updates since the rise and ``>>`` is an
arithmetic shift on the signed difference. The first update therefore
loads the mean magnitude, and the averaging settles to a time constant of 256
cycles. The step is rounded because a floored step at g = 8 would hold ``n``
near half the mean magnitude. The limit holds ``n`` at the top of its range
when the scaled mean of a strong frame passes 2,047, which only a frame at a
raised shift can reach. Its windows then pass the test more easily.

A primed cycle is one whose correlator outputs are not forced to zero, that
is, every stream cycle from the 257th after reset on. The zero outputs of the
unfilled delay line are left out of ``n`` and ``u``. Averaged in, they hold
``n`` far below the noise for hundreds of cycles when a search starts soon
after reset, and noise windows then pass the test and confirm.

Window peak. Each window keeps the largest scaled magnitude ``P`` and its chip
position ``p``. A later chip replaces the peak only when its scaled magnitude
is strictly larger, so the earliest position wins a tie.

Test. At the end of each window, with ``n`` as updated by every cycle of the
window (including its last), the window passes when

``256·P > thresh_mult · n`` and at least N/4 updates have been made since the
rise, those of the window itself included.

So ``n`` has averaged at least one window of cycles before any window can
pass. For a window whose outputs all used the shift s + e this is the test
``256·2^e·P' > thresh_mult · n`` on its unscaled peak P', and in a window of
mixed shifts each output counts with the e of its own stream cycle. A window
that is not tested counts as one that does not pass. A search that starts with the delay line already full has made exactly N/4 updates at
the end of its first window, so that window is tested, and a preamble that is
already on air at the rise is detected as early as before.

Confirmation. A run counter ``k`` is cleared at the rise. After each window:

- a window that does not pass sets k = 0
- a passing window with k > 0 and ``p`` within one chip of the previous
  passing window's position, modulo Lδ (difference 0, 1 or Lδ − 1), sets
  k = k + 1
- any other passing window sets k = 1

The position of the window is remembered whenever it passes. A change of the
window shift leaves k and the position as they are, because it does not move
a path. Detection occurs when ``k`` reaches ``max(confirm_syms, 1)``.
``acq.detect`` is asserted for one cycle, ten cycles after the stream cycle
that carries the window's last chip, and the state becomes track in the same
cycle.

Window shift. Every window of the search counts its clamped rails R_0, R_1
and R_2 at the shifts s, s + 1 and s + 2 (see Tracking shift). The counts are
formed from the rail sums, so they do not depend on the shift in force. With
ρ the raise that the rule of the Tracking shift section gives for the counts
of window w, the window shift of window w + 1 is

- ``κ_(w+1) = max(κ_w, ρ)`` when ``k > 0`` as the test of window w − 1 left it
- ``κ_(w+1) = κ_w`` when that test left ``k = 0`` and the test of window
  w − 2 left ``k > 0``
- ``κ_(w+1) = 0`` when neither test left ``k > 0``

with κ_0 = 0 for the first window after a rise and a window before it taken
as one that does not pass. With E the stream cycle that carries the last chip
of window w, the chips of stream cycle E + 5 and later use
``min(7, s + κ_(w+1))``, so the first four cycles of window w + 1 still use
the shift of window w. Window w's own test comes later (E + 9), so the runs
that the rule reads are those of the two windows before it.

The shift rises only within a run, so noise, and a few clamped rails in
windows that hold no candidate, never move it. A search that never passes a
window therefore runs at s throughout, exactly as with a fixed shift. The
shift does not fall while a run is on. An output of the window after a
change sums chips of the window before, which then count twice or half as
much as those of the window itself for a change of one step. A frame whose
count of clamped rails lies near Q would otherwise raise and lower the shift
from window to window as the carrier turns its chips, and that weighting can
lift a sidelobe of the code over the path much as clamping does.

The shift falls only after two windows in a row without a pass, because the
rule cannot read the test of window w itself. A raised window that passes
after one that did not therefore keeps the raise for the window after it. A
fall there would put a window at s after every raised one. At a gain where
noise alone clamps many rails at s, such a window sums chips of the raised
shift at ``e = 0``, so the path counts two or four times too little, while
``n`` holds the scaled noise of the raised windows. The window fails, the
next raised one starts the run again from 1, and the frame is never
confirmed. The unit testbench case ``search_clamp_noise_L63_d2`` holds such
a frame: a reflection of 6 ADC LSB 12 samples after a direct path 20 dB
weaker, at a truth peak-to-noise of 30 dB and the fixed gain of code 32.

Frame origin. The reference path is the detected peak ``p``. Its code starts
at chip ``p − (L−1)δ ≡ p + δ`` (mod Lδ), and the frame origin is D0 = 48
samples later. With ``pc_d`` the pair count of the stream cycle seen in the
detection cycle,

``origin_addr = (4·pc_d − 2p − 2δ − 48) mod N``

which is always even. The timebase then gives the reference path's peak chip
(the chip holding the last code element of code symbol ``k``) the address

``A_ref = N − 48 − 2δ``

in frame ``k``. A_ref is at least 9 for every legal pair. The noise estimate
``n`` of the detecting window's test is kept as ``μ``.

Tracking shift
--------------

The AGC holds its code from the detection on. A frame that arrives well
above the noise that set the gain therefore reaches the correlator at a level
that clamps most chip rails at the shift s, which is chosen for noise (see
Reset setting). Clamping each rail on its own bends the phase of every
output, so the coarse carrier offset, the soft values and the carrier loop
would all work on distorted outputs. As the carrier turns the chips from
symbol to symbol the bend changes, and for a code with a high periodic
sidelobe it can lift the sidelobe over the path in some windows of the
search. The search therefore raises its shift between windows by the rule
below (see Search, Window shift), and tracking requantizes at a larger shift
when the detecting window shows clamped rails.

For a rail sum ``a`` and i = 0, 1, 2, with ``s_i = min(7, s + i)`` and
``r_i = 2^(s_i − 1)`` for s_i > 0 and 0 for s_i = 0, the rail is over at
level i when ``(a + r_i) >> s_i`` is above +7 or below −7. Every window of the
search counts ``R_i``, the number of rails over at level i, over both rails of
both chips of every stream cycle of the window (the cycles whose chips have
positions 0 to Lδ − 1 of that window). A lane that counts as a zero sample
adds nothing to ``a``, as for the chip itself.

At detection, with the counts of the detecting window and
``Q = floor(N/256) + 1``:

- ``κ = 0`` when ``R_0 ≤ Q``
- otherwise ``κ = 1`` when ``R_1 ≤ Q``
- otherwise ``κ = 2`` when ``R_2 ≤ Q``
- otherwise ``κ = 3``

and ``s_t = min(7, s + κ)``. The same rule on the counts of any window of the
search gives the raise ρ from which the search chooses the shift of the
window after it. Every tracked output of a frame
with κ > 0 is about 2^κ smaller than at the shift s, in whose units the
search keeps ``n`` and so μ. The noise estimate of tracking is therefore

``μ_t = (μ + r) >> κ``, with ``r = 2^(κ−1)`` for κ > 0 and 0 for κ = 0

which the early first path uses and ``acq.noise`` carries. At the reset
setting noise clamps a rail only beyond four standard deviations, about one
rail in 50,000, so a frame near the noise keeps κ = 0 and tracks exactly as
the search saw it. Q is kept that small because at δ of 16 and 32 only a few
percent of the rails of a window carry pulses, and a strong frame clamps
little more than those. A rail sum
of the stream's full range (±254) fits the chip at s_t from s = 3 and κ = 2
up, with a rounding clamp of one step at κ = 2.

Reset setting
-------------

The reset values of ACQ_CFG0 are chosen for the stream that the front gives
with FRONT_CFG at reset, whose AGC holds a mean ``|I|+|Q|`` of 16 LSB, about
10 LSB of noise per rail. A chip rail then carries about 14 LSB of noise. With
CHIP_SHIFT 3 that noise spans about two steps of the 4-bit chip and is clamped
only beyond four standard deviations. A shift of 4 leaves it under one step,
and the loss that costs in each window grows over a confirmed run of three.

A preamble of 64 symbols at a CIR peak-to-noise of 25 dB gives the path only
about 7 dB per symbol, so a single window passes with a modest probability.
We therefore keep CONFIRM_SYMS at 3 and set THRESH_MULT to 2.75. Noise must
then pass in three windows in a row within one chip of the same position.

``make test-acq`` checks both sides with every register at reset and the
front's AGC rule applied to the stream:

- noise alone (cases ``noise_reset_N*``), from a start level up to 12 dB
  either side of the AGC target, for 5,000 windows at each of N = 60, 124,
  252, 508, 1,016 and 1,024 and each of two seeds, gave no detection, that is
  none in 10,000 windows per N
- one frame per seed at each of the six pairs of the target channel, a direct
  path and two or three reflections at a truth peak-to-noise of 25 dB (cases
  ``pnr25_*``), was detected on a path within the preamble in 11 of 12 frames,
  and the frame at (31, 4) of seed 1 was missed

A strong frame at a fixed gain clamps many rails at s. Once one of its
windows has passed, the counts of the next raise the window shift of the
window after that, which takes the frame out of clamping. The cases
``search_clamp_*`` use a code of 128 elements whose periodic autocorrelation
reaches 108 against 128 (c_i = +1 for i mod 3 = 0, otherwise +1 when
7,919·i mod 5 < 2 and −1 else) at (128, 4), PRE_LEN 40, a single clean path
of 18.5 ADC LSB over 2 ADC LSB of noise with carrier and sample clock 20.3 ppm
off on 8 GHz, and of 15.9 ADC LSB at −15.5 ppm. At s alone about a quarter
of the rails of a window clamp and the window peak moves between the path and
the sidelobe. Over 300 such frames of each kind (delay, phase and first chip
drawn), a search at s alone missed 25 and confirmed 57 more later than seven
symbols after the first chip, 10 of them after the preamble. With the window
shift (model alone, rule as above) every one of the 600 was detected on its
path, 3.9 symbols after the first chip on average, 598 within seven symbols
and the last after 8.1. The
unit bench keeps two frames of each kind that a search at s alone misses or
confirms late.

Chip offsets
------------

While tracking, each chip is placed on the frame timebase. The lanes of
stream cycle ``t`` take their addresses from the timebase in cycle ``t + 2``,
and lane 3 of the previous stream cycle from the timebase in cycle
``t + 1``. A chip takes the address of the even stream lane that it holds
(lane 0 for chip 0, lane 2 for chip 1, at either phase) when that lane is
valid, and otherwise the address of its other lane. A chip whose two lanes
are both invalid has no address and is ignored by the rake and the early
sums.

With ``d = (address − A_ref) mod N`` and ``u = d >> 1`` (0 to Lδ − 1), the chip
offset from the reference path is

- ``j = u`` when ``u ≤ ra`` (on or after the reference path)
- ``j = u − Lδ`` otherwise (ahead of the next reference path)

and the early offset is ``e = Lδ − u`` for ``Lδ − E ≤ u ≤ Lδ − 1``. Normally
``u`` steps by one per chip. A stream cycle with a slip holds three or five
addresses in four lanes, so the two chips of a cycle cannot follow the pairs
exactly around a slip. The address rule keeps the damage to one offset at
most. An invalid lane in a cycle at φ = 0 repeats one offset, and a skip in a
cycle at φ = 1 passes over one. Every other single slip leaves ``u`` stepping
by one. Up to two chips around a slip hold samples of two neighbouring
pairs. The rules below say what a repeated or passed offset does.

Rake windows
------------

A rake window collects the chips with ``−rb ≤ j ≤ ra`` around one reference
chip. Tracking starts disarmed. Chips are taken in order (chip 0 before
chip 1 of a cycle):

- while disarmed, the first chip outside the span arms the rake, so the first
  window is a whole one
- an armed rake opens a window on a chip inside the span
- every chip inside the span while the window is open is captured
- the window closes on a captured chip with ``j = ra``, or on the first chip
  outside the span (which is not captured), whichever comes first

A window that closes on ``j = ra`` also disarms the rake. A slip can repeat
offset ra in the next chip, and that chip would otherwise open and close a
second window of one chip in the same symbol, one cycle after the first.

Windows are numbered w = 0, 1, 2 ... from the first one after detection.
The soft value of a window belongs to code symbol ``k`` = ``frame.sym_count``
of the closing chip's cycle (the closing chip always lies in frame ``k``).

Channel estimate and soft value
-------------------------------

The channel estimate has one complex weight H_j per offset, 16 bits per rail
in units of 1/16 of a correlator LSB. It is cleared at detection. The rake
weighs a chip with the integer part ``w = floor(H_j / 16)`` of its weight,
an arithmetic shift of each rail. Every update moves a weight towards
``±16·y_j``, so ``|H_j|`` never exceeds 16·896 and w fits in 11 bits per
rail. Each captured chip with output ``y = Y`` contributes

- ``y_i·w_i + y_q·w_q`` to the real sum
- ``y_q·w_i − y_i·w_q`` to the imaginary sum

and the window's ``soft_re`` and ``soft_im`` are the sums saturated to 24
bits signed. A repeated offset contributes twice. The window's
``amplitude`` is the power of the weights it uses over the whole span,
``Σ (w_i² + w_q²)`` for ``−rb ≤ j ≤ ra``, saturated to 24 bits signed,
whether or not each offset was captured. A slip that repeats or passes over
an offset therefore changes the soft value of its window but never its
amplitude, so the SFD threshold and the dead zone that take it keep the
level of the estimate. For a preamble symbol that matches the estimate, ``soft_re`` is close
to ``amplitude``, and ``soft_im`` is the quadrature part that the carrier
loop uses as phase error. The weights are constant during a window.

The last captured output at each offset is kept as ``y_j``. These are cleared
at detection, so an offset passed over by a slip keeps the value of the
previous window.

Update. Windows w ≥ F + C + 5 update the estimate after their soft value,
with C as clamped above and F as in Coarse carrier offset. The earlier
windows can hold chips of the search shift or fall before the coarse
correction reaches the correlator. With ``v`` the number of updates made so
far, the decision is

- ``w_s = +1`` when v = 0
- otherwise, with ``z = amplitude >> 2``: +1 when ``soft_re > z``, −1 when
  ``soft_re < −z``, and 0 (no update, v unchanged) in between

which is the frame timer's own decision rule. An update sets, for every
offset ``−rb ≤ j ≤ ra``,

``H_j ← H_j + ((16·w_s·y_j − H_j) >> min(4, v))``

and then increments ``v`` (saturating at 15). The first update loads
``16·y_j``, and later ones average with a time constant of 16 symbols. Until
the first update every soft value and amplitude is 0.

Freeze. While the carrier loop tracks (``acq.estimate_freeze``, which is
LOOP_CFG ENABLE), a window of code symbol ``k > S`` makes no update once
``v ≥ 4``, with S = ``pcir_cfg.settle_syms``. From then on the estimate no
longer changes, and every later soft value of the preamble and the SFD is
measured against the same weights. The loop needs this for its frame fit,
because an estimate that follows the carrier phase would take part of the
phase out of the soft values it measures. The estimate freezes in the
symbol in which the preamble CIR starts to accumulate when four updates
have been made by then, and otherwise after the fourth update, which brings
the update to its final gain of 1/16. Without the loop nothing else keeps
the soft values on the estimate's phase, so the estimate then keeps
following the carrier as before. We measured this on ``make test-top``
case abort_preamble_L31_d2, which runs with the loop disabled: a freeze
there left the second frame without RX_DONE, and the case passes with the
freeze tied to ENABLE.

``acq.frozen`` rises one cycle after ``soft_valid`` of the first window that
makes no update because of the freeze, so it is high when the frame timer
decides that window's symbol, and it holds until the next detection. The
soft value of that window and of every later one is measured against the
frozen estimate.

Soft value timing
-----------------

``soft_valid`` is asserted for one cycle, eight cycles after the stream cycle
carrying the window's closing chip, with ``soft_sym``, ``soft_re``,
``soft_im`` and ``amplitude``. The values hold until the next window.

The frame timer needs the soft value of code symbol ``k`` no later than the
stream cycle before the one carrying the first lane of frame ``k + 1``. The
chips keep the frame's sample pairs, so the closing chip normally ends
``2ra + 1`` samples after A_ref, and one skip within it or after it leaves
``D0 + 2δ − 2ra − 2`` samples to the frame start. At φ = 1 the chip's last
lane can be lane 0, so the deadline holds when
``floor((D0 + 2δ − 2ra − 2)/4) ≥ 9``, that is ``ra ≤ δ + 5``.

.. list-table:: Largest ``rake_after`` by pipeline depth (cycles from correlator output to ``soft_valid``)
   :header-rows: 1

   * - δ
     - depth 2
     - depth 3 (built)
     - depth 4
   * - 2
     - 9
     - 7
     - 5
   * - 4
     - 11
     - 9
     - 7
   * - 8
     - 15
     - 13
     - 11
   * - 16
     - 23
     - 21
     - 19
   * - 32
     - 31
     - 31
     - 31

The estimate is updated by two shared lanes, one row of two offsets a cycle,
in offset order. Slot ``j + 32`` holds offset j and row r holds slots ``2r``
and ``2r + 1``. The sweep reads the row that holds −rb in the cycle of
``soft_valid`` and writes it one cycle later, then goes on one row a cycle up
to the row that holds ra. With S the stream cycle of the closing chip, the
new weight at offset j is visible from cycle

``S + 10 + floor((j + 32)/2) − floor((32 − rb)/2)``

and the rake reads the weight of a chip four cycles after the chip's stream
cycle. The first chip of the next window comes at least 14 chips (7 cycles)
after the closing chip because of the gap in the ``rb`` clamp, and the
following offsets come two a cycle, as fast as the sweep writes them. Every
weight is therefore visible in the cycle in which the next window reads it,
also when a slip between the two windows takes one chip off the gap. The
sweep reads the kept outputs ``y_j`` at least three cycles before the next
window overwrites them. A span of n offsets takes at most ``floor(n/2) + 2``
cycles, and the clamp keeps n at ``Lδ − 13`` or less, so the sweep ends inside
the symbol of ``Lδ/2`` cycles (10 of 15 cycles at (15, 2), 33 of 38 cycles for
a full span of 63 offsets). The decision and the soft value latency are
unchanged by the sweep.

The sweep writes whole rows. Where −rb falls in the second half of a row or
ra in the first half, the other offset of that row lies just outside the span
and takes an update too. No chip reads it while the span stands, and
detection clears the row flags. The rows are written unmasked because a mask
taken from the span compare fans out to every copy of the estimate and sets
the slowest path of the unit.

Coarse carrier offset
---------------------

The pairing keeps its own copies ``r_{−1}``, ``r_0`` and ``r_{+1}`` of the
last correlator output of a tracked chip at the offsets −1, 0 and +1 (``u`` of
Lδ − 1, 0 and 1). They are cleared at detection and do not depend on the rake
span or on whether the rake is armed. The offsets come from the rake's chip
classification. When both chips of a cycle land on the same offset, chip 1 is
kept. Let

``c_w = r_{−1} + r_0 + r_{+1}``

as they stand after the stream cycle of window ``w``'s closing chip, both
chips of that cycle included (13 bits signed per rail). With F as
below, for windows F + 1 to F + C the unit sums

``X + jY = Σ_{w=F+1}^{F+C} c_w · conj(c_{w−1})``

exactly (29 bits signed per rail). A pair comes once per symbol, so one
multiplier forms its four products in four cycles and one adder accumulates
them. The same multiplier later forms the NCO word, and during the search it
forms ``thresh_mult · n`` for the window test.

We sum three offsets because a slip after detection moves the chip grid by
one sample against the frame addresses, and the reference path then moves to
offset −1 or +1 for the rest of the frame or until the next slip. Pairing
offset 0 alone then pairs noise, and the coarse word can be far enough off
to turn the soft values and lose the SFD.

Every paired output must hold chips of one shift. ``F = 0`` when κ = 0 and
both the shift ``min(7, s + κ_w)`` of the detecting window w and the window
shift ``min(7, s + κ_(w+1))`` chosen after it equal s_t, and ``F = 2``
otherwise, so a frame tracked at a raised shift always pairs from ``c_2``. An
output of window 0 belongs to a tracked chip, of stream cycle D or later, and
sums chips back to stream cycle ``D − (L−1)δ/2``. That cycle lies at least ten
cycles after the start of window w, past its first four cycles, so the output
holds chips of the shift of window w (up to stream cycle E + 4), of the
window shift chosen after it (from E + 5) and of s_t (from D + 2). With
F = 0 all three are the same. With F = 2 the outputs of windows 0 and 1 can
still sum chips of an earlier shift, and from window 2 on every output that
the pairing keeps sums chips of stream cycle D + 2 and later only, for every
legal pair and rake span.

The shifts differ mostly when the level has fallen since the run began, as
when the AGC lowers the gain during the first windows of a frame, because the
window shift does not fall during a run. They can also differ at
CONFIRM_SYMS 1, where a run can start in the detecting window. A frame near
the noise keeps κ_w = 0 and s_t = s, so its pairing starts from ``c_0``.

After window F + C the unit runs a vectoring CORDIC on 30-bit signed ``(x, y)``
and a 16-bit angle ``z`` in units of 2^−16 turn:

- pre-rotation: when X < 0 and Y ≥ 0, ``(x, y) = (Y, −X)`` and
  ``z = 16384``; when X < 0 and Y < 0, ``(x, y) = (−Y, X)`` and
  ``z = −16384``; otherwise ``(x, y) = (X, Y)`` and ``z = 0``
- for i = 0 to 15: when ``y ≥ 0``, ``x ← x + (y >> i)``,
  ``y ← y − (x >> i)``, ``z ← z + A_i``, otherwise ``x ← x − (y >> i)``,
  ``y ← y + (x >> i)``, ``z ← z − A_i``, all updates using the old x and
  y, z wrapping modulo 2^16
- A_i = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0

The angle θ = z is the phase advance per symbol. The offset in NCO units
(2^−24 cycle per sample) is θ·2^8/N, formed with the table
``R(L) = round(2^19 / L)`` as

``f = (θ·R(L) + 2^(11+δlog2)) >> (12 + δlog2)``

taken to 24 bits. The coarse word is ``F = F_base + f`` (mod 2^24), and the
load sets ``F_base`` to F. In any other cycle in which ``frame.state`` is
``RX_IDLE`` the base is cleared, and it is zero after reset. A resumed search
within one RX window therefore adds its residual to the word that the front
already uses, while a new RX starts from zero.

``front_ctrl.coarse_load`` is asserted for one cycle, 32 cycles after the
stream cycle of window F + C's closing chip, with ``front_ctrl.coarse_freq`` = F.
A rise of ``search`` before that cycle cancels the load.
``coarse_freq`` holds F until the next load, and ``csr.coarse_freq`` is the
same register. A positive word means that the received phase advances, and
the front derotates by the negative of its phase accumulator. At 40 ppm and
8 GHz |θ| stays below 2.1 rad, inside ±π.

The windows from F + C + 1 to F + C + 4 are left out of the channel
estimate. That
holds as long as the front applies a loaded word to the stream within
FRONT_LATENCY + 2 cycles.

Accuracy. The error of the coarse word comes mostly from the noise on the
paired outputs. With ρ the SNR of ``c_w`` (the power of the three summed
outputs of the path over their noise power), the error of the angle θ has a
standard deviation of about

``σ_θ = sqrt(1/(C²·ρ) + 1/(2C·ρ²))`` rad

The signal-by-noise terms of neighbouring pairs cancel except for the noise
of ``c_0`` and ``c_C``, which gives the first part, and the noise-by-noise
terms give the second. The frequency error is ``σ_θ·f_s/(2πN)`` with
f_s = 998.4 MHz, so it falls as 1/N, while the phase it leaves per symbol
is σ_θ at every N. ρ is about 2 dB below the per-symbol SNR, which we take
as the power of the reference path's correlator output over the noise power
of one output. The arithmetic adds little. The CORDIC angle is within 8
units of 2^−16 turn, and R(L) and the rounding of f keep the word within
2 LSB (59.5 Hz each) of ``θ·2^8/N``, together at most 2.2 kHz at N = 60
and 0.24 kHz at N = 1,016.

At a per-symbol SNR of 20 dB and CFO_PAIRS at reset (C = 8) the formula
gives σ_θ of about 0.016 rad, which is 43 kHz RMS at N = 60 and 2.5 kHz at
N = 1,016 (5.4 and 0.32 ppm at 8 GHz). The phase left per symbol is σ_θ at
every N, so the coarse word alone lets the carrier turn by about a radian
over a 64-symbol preamble.

Early first path
----------------

While tracking, the unit keeps non-coherent sums of magnitudes, cleared at
detection and saturating at 2^24 − 1:

- ``G_0``, the sum of ``mag(Y)`` over chips with ``u = 0``
- ``G_e`` for e = 1 to E, the sum over chips with early offset e

These sums start with the first chip after detection (armed or not). Each
window close also adds μ_t to a floor ``B`` (u24.4, saturating), so B is the
number of closed windows times μ_t. With B already including the current
window, the threshold is

``T = B + ((16·G_0 − B) >> 2)`` (signed)

and the estimate is the largest e (earliest chip) with ``16·G_e ≥ T``, or 0
when none passes or E = 0. T sits a quarter of the way from the noise floor
to the reference path.

``G_0`` and B are taken as they stand after the closing chip's stream cycle
``S``. The offsets are compared in groups of four, and group ``g`` (offsets
``4g + 1`` to ``4g + 4``) takes its ``G_e`` as they stand after stream cycle
``S + 2 + g``, so they can already hold a few chips of the next symbol.
``early_valid`` is asserted for one cycle,
``11 + ceil(max(E, 1)/4)`` cycles after ``S`` (12 to 27), with
``early_chips`` (0 to 64). ``early_chips`` and ``csr.early_chips`` hold the
latest estimate. Both are reset to 0.

The sums are updated by two shared adders, one per chip lane. When both
chips of a cycle land on the same offset (after a slip), the first adder
takes both magnitudes. The comparison with T reads one group a cycle from
e = 1 upwards, starting ten cycles after ``S``, and compares it in the
following cycle. It reads ``ceil(max(E, 1)/4)`` groups. Chips of the next
symbol keep adding to the sums during those cycles, and each group sees the
sums of its own read. A later group can therefore count one more chip at
some of its offsets than an earlier group would have.

The early estimate is not part of the symbol decision and has no deadline
within the symbol. It is read as a held value that is used only to place the
STS window, long after the SFD. Because E is below Lδ, the comparison takes
at most ``Lδ/4 + 2`` cycles, well inside the symbol of Lδ/2 cycles between
two closes. The checker asserts that no comparison is still running when the
next one starts.

Lock check
----------

A detection on noise leaves the unit tracking an offset that holds no path.
The frame timer would stay in ``RX_PREAMBLE`` until its SFD timeout, and a
preamble that arrives meanwhile would be tracked with the channel estimate
and the coarse word of the noise. Its soft values then turn from symbol to
symbol at full amplitude, and the SFD score can pass inside the preamble.
Acquisition therefore checks once per detection that the reference path
still stands above the noise ahead of it, and reports a lost detection to
the frame timer, which ends it like an SFD timeout.

Beside ``G_0`` and ``G_e`` the unit keeps three more sums of ``mag(Y)``,
cleared at detection, started with the first chip after detection and
saturating at 2^24 − 1:

- ``G_−1`` over chips with ``u = Lδ − 1`` (offset −1)
- ``G_+1`` over chips with ``u = 1`` (offset +1)
- ``G_sum`` over every chip with an early offset, 1 to E

Both chips of a cycle add to the sums, also when a slip puts them on the same
offset. With ``G_near = max(G_−1, G_0, G_+1)`` and the sums as they stand
after the stream cycle ``S`` of the closing chip of window 8 (windows
numbered as in Rake windows), the detection is lost when E ≥ 8 and

``8·E·G_near ≤ 13·G_sum``

A shorter early span makes no check, because offset −1 belongs to it and a
path there would lift the mean of a short span too far. ``G_near`` holds
about one chip per window and ``G_sum`` about E, so the rule asks the best
near offset for a mean magnitude above 13/8 of the mean over the early span. The first chips after detection
can add a chip to the near sums or miss some early offsets, which moves both
means by less than one window's share. The tracking shift scales every sum
alike and so leaves the rule unchanged.

We take the best of three offsets because the confirmation accepts a run
whose peak moves by one chip from window to window, so the reference path
can sit one chip beside the strongest chip of the path. With ``G_0`` alone,
one in a hundred of the detections of frames at 25 dB below gave a ratio
under 1.4. We compare with the early span and not with μ_t, because μ_t is
the noise of the detecting window, and that is what is wrong after a
detection on noise while the AGC raises its gain.

``acq.lost`` is asserted for one cycle in cycle ``S + 11`` when the detection
is lost and the state is still track in that cycle, that is with no rise and
no frame end in cycle ``S + 10``. It comes at most once per detection, and
never when E is below 8.

At the reset CFO_PAIRS (C = 8) and κ = 0, window 8 is window F + C, whose
coarse load comes in cycle ``S + 32``. The frame timer ends the preamble state
in ``S + 12``, and the rise of the resumed search cancels the load, so the
coarse word of a detection on noise never reaches the front. With κ > 0 the
load comes two windows later and is cancelled as well.

The figures were chosen from runs of the model alone on the channels of the
unit testbench, with seeds 1 to 600:

- frames of the target channel at a truth peak-to-noise of 25 dB, as in the
  cases ``pnr25_*`` at their six pairs, counting the 3,315 detections whose
  window 8 closes before the end of the SFD: the 3 that came before the
  preamble or within its first two symbols were lost, and 2 of the other
  3,312 were lost (0.06%)
- 3,185 detections on the sparse-chip input (the 26-element ternary code of
  the cases ``lock_*``, 2 LSB of noise, a fixed gain, CHIP_SHIFT 3) at
  THRESH_MULT 2.75, 2 and 1.5: 35 kept (1.1%)
- 355 detections on noise through the AGC at reset, forced by a THRESH_MULT
  of 1.25, at (31, 2), (63, 2), (127, 4) and (31, 4): 2 kept (0.6%)

In the unit testbench with the rule in place (model mode, seeds 101 to 500,
4,450 detected frames of the ``pnr25_*`` and ``lock_kept_*`` channels) five
detections were lost while their frame was on air. Three came before the
preamble or within its first two symbols, one came within ten symbols of the
end of the SFD, too late for a channel estimate and so for the SFD, and one
was on the path, after which the resumed search detected that frame again.

A later window keeps fewer noise detections (window 11 kept 4 of the sparse
ones), but its pulse comes after the coarse load, and a preamble that starts
ten symbols after a detection on noise would already lie in the checked
windows.

Storage
-------

The delay line is held in flops. The pair sums of the window sums, the
channel estimate, the kept outputs and the shares of the early sums sit in
register-file macros behind ``eu_ram_1r1w``. No whole early sum is stored. The lock sums sit in flops.

.. list-table::
   :header-rows: 1

   * - store
     - size
     - held in
     - access per cycle
   * - delay line
     - 512 chips of 8 bits
     - flops
     - shift by two chips
   * - pair sums of the last symbol
     - 64 rows of four pair sums (40 bits)
     - ``fakeregfile_64x64``, 40 of 64 bits used
     - one row read and one masked write, both at the slot of the pair sum
       that enters
   * - channel estimate, three copies
     - 32 rows of two weights (64 bits)
     - ``fakeregfile_64x64``, rows 32 to 63 unused
     - one row read per chip lane and one for the sweep, the sweep writes
       every copy
   * - kept outputs, one store per chip lane
     - 32 rows of two outputs (44 bits)
     - ``fakeregfile_32x46``
     - one masked write by the capturing lane, one row read by the sweep
   * - early sum shares, lane copy of each share
     - 64 shares of 24 bits
     - ``fakeregfile_64x64``, 24 of 64 bits used
     - one read and one write by the lane that owns the share
   * - early sum shares, scan copy of each share in two banks
     - 16 rows of two shares (48 bits) per bank
     - ``fakeregfile_64x64``, rows 16 to 63 unused
     - one masked write by the lane that owns the share, one row read by the
       comparison

Notes on the macros:

- The pair-sum store holds pair sum ``b(t)`` in slot ``(t − U) mod K``, slot
  s in row ``s >> 2``. The read in the cycle of the write to that slot
  returns ``b(t − K)``, which leaves the window sum. A flag that is set K
  cycles after the restart takes its place as zero before that.
- A macro is not cleared at detection. A flag per row of the estimate and a
  flag per offset of the kept outputs and of each early-sum share are
  cleared instead, and an entry without its flag reads as zero.
- A second flag per offset names the chip lane that kept the output last,
  and the sweep takes the output from that lane's store.
- A read of a row in the cycle of a write to it returns the old row, the
  same as a flop store read in that cycle.
- A chip lane reads its weight four cycles after the chip's stream cycle, and
  the weight goes from the macro output straight into the products.

Each chip lane adds its magnitudes to its own share of every early sum, so
a share store takes one write a cycle. The sum is the total of the two
shares, saturated. Both shares saturate on their own, and because every
magnitude is positive the saturated total equals the saturated sum. Each lane
reads its own share of its slot one cycle before the magnitude arrives, and a
share written in the cycle of the read is passed on directly.

The comparison reads a second copy of each share. Offset e sits in bank
``b``, row ``g`` and half ``h`` of that copy, with ``e − 1 = 4g + 2b + h``,
so one read of both banks of both shares gives the group of four offsets
compared in the next cycle. The share flags are sampled in the cycle of the
read.

The comparison tests ``share_0 + share_1 ≥ ceil(T/16)``, which for whole
sums is the same as ``16·G_e ≥ T``. It never forms the saturated total,
because the saturated total passes exactly when the plain total passes and
``ceil(T/16) ≤ 2^24 − 1``. The rounded threshold and that flag are formed
once per window.

Reset
-----

``rst_n`` sets the state to idle, clears every output pulse, the run and
rake window state, the tracking and window shifts (κ = 0), the noise
estimate, the coarse word and its base, the early estimate, the lock sums and
their window count, the delay line fill count and the flags of the estimate
and kept-output macros, and through the window restart the window sums, the
slot count and the fill flag of the pair-sum store. The delay line, the correlator pipeline, the products and
the macro contents are not reset. Their values are not used before 256
cycles and a detection have passed.

Area
----

``make synth-acq`` maps both units on ASAP7 with the hierarchy kept, the way
``make synth`` maps them inside the top, and counts each against the budget
of 60,000 cells: 31,011 cells (2,015 flops) in ``eu_acq`` and 28,985 cells
(5,596 flops) in ``eu_acq_corr``.

.. list-table::
   :header-rows: 1

   * - unit and module
     - cells
   * - ``eu_acq_corr``
     - 28,985
   * - ``eu_acq_rake`` (with its five macros)
     - 15,414
   * - ``eu_acq_early`` (with its six macros)
     - 5,250
   * - ``eu_acq_cfo``, ``eu_acq_cordic``, ``eu_acq_recip``
     - 7,149
   * - ``eu_acq`` with ``eu_acq_mag``
     - 1,548
   * - ``eu_acq_search``
     - 1,650

As one unit, acquisition mapped to 59,537 cells in the same flow, at the
budget. The correlator was 24,657 of them, and the chip sums and the code
alignment that moved with it about 4,300. The correlator holds the 512-chip
delay line (4,096 flops) and four adder trees of 128 terms. The code
alignment shifts the reversed code by the code length, a shifter of 128
trits. The rake is mostly its two pairs of 11 × 11 products and its two
squares per chip lane. A square sums only the partial products on and above
the diagonal, of ``|w| − 1`` for a negative rail, and adds ``2(|w| − 1) + 1``
to complete it.

Between runs of ``make synth-acq`` the count of a module moved by up to
about 600 cells with no change to its own source (the carrier-offset modules
gave 6,795 and 7,149).

These counts and the timing below were taken before ``eu_acq`` registered the
code for the correlator and before the tracking shift. With the tracking
shift and before the window shift of the search, ``make synth``, which keeps
every unit, gave 28,961 cells (2,375 flops) in ``eu_acq`` and 29,936 cells
(5,608 flops) in ``eu_acq_corr``, and its worst setup path was the same
early-sum path with 1,315 ps of slack. The window shift has not been mapped
yet. It adds a few flops, a 14-bit peak and a wider noise update with a
limit in ``eu_acq_search``, and nothing to ``eu_acq_corr``. The common
output has not been mapped either. It adds the pair-sum macro, two 13-bit
window sums, two 21 × 13 products, the code sum, the table R(L) and one
product at set-up to ``eu_acq_corr``.

Timing
------

``make synth-acq`` also times the netlist of both units at the slow corner
with ideal clocks and no wires, under the constraints of the top (4,006 ps
clock, 40% of the cycle on each side of a port). Every path meets the clock. The worst
setup path starts at an early scan write mask flop (``scan_write_mask`` in
``eu_acq_early``) and ends at a share flag (``share_set``), with 1,358 ps of
slack. Most of its delay is one inverter that drives 51 loads without a
buffer. The worst path of the rake ends at the power products with 1,978 ps
of slack. The estimate copies take their rows unmasked (see Soft value
timing), so no path of the rake ends at a write mask of the estimate.

Limits
------

- Before detection the chip grid follows the stream lanes. A slip between the
  detecting window and the detection moves the origin by one sample.
- A skip at φ = 1 passes over one chip offset, which then has no chip in that
  symbol's window. When it is the reference path, the soft value of that
  window loses the path's share and its decision can fall into the dead zone.
  About one skip in two passes over an offset.
- The rounded update of ``n`` moves only when the chip magnitudes differ from
  ``n/16`` by at least 2^(g−1)/16, which is 8 LSB once g = 8. The mean noise
  magnitude at the AGC target is of the same order, so ``n`` settles above it,
  and after a fall of the input level, as when the AGC lowers the gain at the
  start of a receive, it stays above it by up to that step. The window test
  then asks more of the path than THRESH_MULT says.
- Near a CIR peak-to-noise of 25 dB the one-symbol window test misses some
  frames (see Reset setting). A lower threshold lets noise pass confirmation.
- When detection happens on an SFD symbol, the first estimate update can be
  taken with the wrong sign. The SFD is then not found and the frame timer's
  SFD timeout resumes the search.
- A preamble of 16 symbols leaves C at 2, so its coarse word carries about
  four times the angle error of C = 8, and a detection later than about the
  sixth window leaves an SFD symbol without an estimated soft value, which
  ends the frame with the SFD timeout.
- A frame at the top of the stream's range can already be clamped per rail
  by the derotator of the front, which neither shift undoes. The phase step
  of its outputs from symbol to symbol then varies with the carrier phase, and
  the coarse word depends on which symbols the pairing takes.
- The window shift rises only within a run. A frame that clamps so much at s
  that none of its windows passes, as a code with a large sum can, is never
  detected, as at a fixed shift.
- Clamped rails from another source within a run, such as impulsive
  interference, raise the window shift like a strong frame once they pass Q,
  and a weak frame under them can then fall below one step of the chip.
- The window after a rise of the window shift sums chips of the window before
  at a finer shift, which can put its peak on a sidelobe and restart the run.
  A frame whose counts lie near Q can therefore take one or two windows more
  to confirm.
- There is one rake soft value per symbol. The SFD search per chip offset
  sits in the frame timer (see Preamble-only advance).
- The lock check is made once, at window 8. About one detection on noise in
  a hundred passes it and then ends with the SFD timeout as before. A
  preamble that arrives before window 8 closes can lift the near sums of a
  detection on noise and keep it.
- With C below 8, as for a preamble of 16 symbols, the coarse load of a
  detection on noise comes before the check, and the resumed search works
  with that word in the front.
- The common output is the mean of the symbol that ends with each output, so
  it lags a changing offset by half a symbol. The residue of DC removal after
  a preamble falls by about a tenth each symbol at N = 104, and about a
  twentieth of it is left in the outputs.
- The search works on the outputs as they are. An offset that the front has
  not removed yet, as at the start of a receive, still lifts every magnitude
  of a code with a large sum there.

Preamble-only advance
---------------------

An attacker sends the preamble early and leaves no genuine copy of it on air,
for example by overpowering it. The genuine SFD then arrives some chips after
the tracked path, 10 chips in the example we use below. Acquisition detects
the advanced preamble, so the reference path and the whole channel estimate
sit at the advanced offset. No preamble energy reaches offset +10.

The rake misses the genuine SFD for two reasons:

- the span after the reference path is at most δ + 5 chips, so at δ = 2 the
  genuine SFD lies outside the span and never enters a window
- where it does fall inside the span, its weight ``H_10`` was averaged over
  preamble symbols that had no energy there, so it is close to zero and so is
  its share of ``soft_re``

The soft values of the SFD symbols are then noise, and the rake alone never
finds the SFD. The SFD timeout would drop the frame, and no relay verdict
would be produced, although the attack is exactly what the verdict is meant
to report.

We therefore pass the correlator outputs to the frame timer, which searches
for the SFD at each chip offset from 0 to 31 after the reference path,
differentially from symbol to symbol and without a channel estimate (see the
frame timer section, SFD search per chip offset). Both outputs of stream
cycle ``t`` appear on ``acq.corr_y`` in cycle ``t + 6``, registered once after
the correlator and, for a tracked cycle, less the common output (see Common
output), and ``acq.noise`` carries μ_t from the detection on. The frame
boundary still follows the reference path, so the preamble CIR and the STS
window stay where they are, and the relay checker sees the genuine first
path in the STS CIR against the advanced one in the preamble CIR.

A search over the whole rake span at full precision would hold S
differential values of about 24 bits for each of up to 63 offsets (near
97 kbit) and need about 2S additions a cycle. The built search keeps one
output and a history of 16 two-bit entries per offset instead, and limits
the offsets to those that relay advances of 3 to 50 ns reach.
