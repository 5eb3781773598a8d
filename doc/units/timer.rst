SFD detector and frame timer
============================

The frame timer (``eu_sfd``) runs the receive state machine, owns the frame
timebase that the receive units share, detects the SFD from the rake soft
values of acquisition or from its own search at each chip offset after the
reference path, issues the per-symbol decisions for the preamble CIR and
measures the frame boundary time T(B) for the timestamp unit. In a frame with
an STS it counts the window positions of the STS correlator and ends the frame
after the last one. It is built from six modules:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``eu_sfd_timebase``
     - registered copy of the stream with frame addresses, symbol starts and
       frame count
   * - ``eu_sfd_detect``
     - soft-value window, SFD score and threshold, decisions
   * - ``eu_sfd_offset``
     - differential SFD search at chip offsets 0 to 31 after the reference
       path
   * - ``eu_sfd_boundary``
     - frame-start latch and the T(B) sum
   * - ``eu_sfd_ctrl``
     - receive state, RX window, SFD timeout, error handling, events
   * - ``eu_sfd_sts``
     - STS positions from the reference RMARKER, window lead, frame end

Cycle numbers below count the cycle in which an input is seen as ``x``.
Registered outputs change in cycle ``x+1``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``stream`` (``eu_stream_if.snk``)
     - in
     - samples, lane valid flags, skip flags and interpolator phases
   * - ``acq`` (``eu_acq_if.timer``)
     - in, ``search`` out
     - detection with ``origin_addr``, ``lost``, soft values and amplitude,
       correlator outputs ``corr_y``, pair phase ``pair_phase`` and the noise
       estimate ``noise``
   * - ``frame`` (``eu_frame_if.timer``)
     - out
     - timebase, state and decisions
   * - ``rx_time`` (``eu_rx_time_if.timer``)
     - ``counter``, ``tx_start`` in
     - ``boundary``, ``boundary_time``, ``rx_frame``, ``rx_abort``
   * - ``front_ctrl`` (``eu_front_ctrl_if.timer``)
     - out
     - ``restart``, ``agc_freeze``
   * - ``csr`` (``eu_csr_if.timer``)
     - in, status out
     - configuration, ``rx_start``, ``abort``, ``pll_locked``,
       ``rx_state``, ``rx_evt``
   * - ``sts_time`` (``eu_sts_time_if.timer``)
     - out
     - STS start, layout, window lead and window positions per lane
   * - ``relay`` (``eu_relay_if.timer``)
     - out
     - ``sfd_offset_hit`` and ``sfd_offset`` for the relay checker
   * - ``rx_en``
     - out
     - receiver enable for the front end

Configuration
-------------

Every field is latched when ``rx_start`` is accepted and held until the next
accepted ``rx_start``. The register block locks them during RX anyway.

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - ``frame_cfg.sym_samples`` (N)
     - address modulus of the timebase, 60 to 1,024, a multiple of 4
   * - ``frame_cfg.sfd_len`` (S)
     - pattern length, taken as 4 when below 4 and as 64 when above 64
   * - ``sfd_pattern``
     - pattern values p_0 to p_{S−1}, p_0 multiplies the oldest symbol
   * - ``sfd_cfg.detect_frac``
     - u0.8 fraction of the ideal score
   * - ``sfd_cfg.offset_en``
     - offset search on
   * - ``sfd_cfg.offset_frac``
     - u0.8 fraction of the differential positions for the offset search
   * - ``sfd_cfg.sfd_timeout`` (T)
     - last code symbol that may end the SFD
   * - ``sfd_cfg.rx_window`` (W)
     - RX window in cycles, zero for no limit
   * - ``sts_cfg``
     - STS layout and window margin, SEGS = 0 for a frame without an STS

Receive state machine
---------------------

Normal operation goes through these states:

- ``RX_IDLE``. Nothing is received. ``rx_start`` arms the receiver.
- ``RX_SEARCH``. Acquisition searches (``acq.search`` high) and the RX
  window runs.
- ``RX_PREAMBLE``. A preamble was detected. The timebase is set, decisions
  are issued and the SFD is searched for.
- ``RX_SFD``. The SFD was found. The timer waits for the boundary B and
  emits T(B).
- ``RX_STS``. Only with SEGS above 0. The timer counts STS window positions
  from the reference RMARKER until the last window position has passed.

A frame without an STS ends at B. ``RX_CIR`` is never entered, because the
preamble CIR and the STS correlator report their own busy flags after the
frame.

The transitions, with their trigger seen in cycle ``x`` and the new state
taking effect in cycle ``x+1``:

.. list-table::
   :header-rows: 1

   * - from
     - trigger in cycle x
     - to
     - outputs from cycle x+1
   * - ``RX_IDLE``
     - ``rx_start`` with ``pll_locked`` high
     - ``RX_SEARCH``
     - ``restart`` for one cycle, ``search`` high, ``rx_en`` high
   * - ``RX_IDLE``
     - ``rx_start`` with ``pll_locked`` low
     - ``RX_IDLE``
     - ``pll_loss`` event
   * - ``RX_SEARCH``
     - ``acq.detect`` while ``acq.search`` is high
     - ``RX_PREAMBLE``
     - ``detect`` event, ``agc_freeze`` and ``rx_frame`` high
   * - ``RX_SEARCH``
     - W > 0, cycle x is window cycle W and no detection
     - ``RX_IDLE``
     - ``rx_timeout`` event, ``rx_en`` low
   * - ``RX_SEARCH``
     - ``rx_time.tx_start`` in cycle x or x−1
     - ``RX_IDLE``
     - ``rx_timeout`` event, ``rx_en`` low
   * - ``RX_PREAMBLE``
     - SFD hit in the decision stage
     - ``RX_SFD``
     - ``sfd_detect`` event, decision with ``dec_last``
   * - ``RX_PREAMBLE``
     - frame T+1 starts at the timebase output and no hit in cycle x
     - ``RX_SEARCH`` or ``RX_IDLE``
     - ``sfd_timeout`` event, ``rx_abort``
   * - ``RX_PREAMBLE``
     - ``acq.lost`` and no hit in cycle x
     - ``RX_SEARCH`` or ``RX_IDLE``
     - ``sfd_timeout`` event, ``rx_abort``
   * - ``RX_SFD``
     - T(B) sum finishing, SEGS = 0
     - ``RX_IDLE``
     - ``rx_done`` event, ``rx_time.boundary``, ``rx_en`` low
   * - ``RX_SFD``
     - T(B) sum finishing, SEGS > 0
     - ``RX_STS``
     - ``rx_time.boundary``, no event
   * - ``RX_STS``
     - ``sts_time.last``
     - ``RX_IDLE``
     - ``rx_done`` event, ``rx_en`` low

The window cycles are numbered from 1, starting in the cycle after the
accepted ``rx_start``. A detection is accepted in window cycles 1 to W.
Acquisition's ``search`` is a registered output, so a detection reported in
the very cycle that ends the search is still taken.

A TX start closes the search and wins over a detection in the same cycle. It
is held for one more cycle, so that a search armed in the cycle of the TX
start is closed too.

``rx_en`` is high in every state except ``RX_IDLE``. ``agc_freeze`` and
``rx_time.rx_frame`` are high in ``RX_PREAMBLE``, ``RX_SFD`` and ``RX_STS``,
so a TX start is refused until an STS has ended.
``csr.rx_state`` is the state register. ``frame.state`` is the state delayed
by one cycle, so it matches the timebase output: the first output cycle of a
new detection (``frame.detect``) already shows ``RX_PREAMBLE``.

``rx_start`` is ignored in any state other than ``RX_IDLE``.

Frame timebase
--------------

The timebase output is the stream delayed by exactly TIMEBASE_LATENCY = 2
cycles. ``frame.valid`` and ``frame.sample`` are plain copies.
``frame.lane_valid`` is ``stream.valid`` and ``stream.lane_valid`` of the
lane. The timebase runs in every state, so its addresses are meaningful only
when ``frame.state`` says a frame is being received.

The timebase keeps the last address given out (``last``) and the frame count
of that address. For each lane in order 0 to 3:

- a valid lane without ``skip`` gets ``last + 1 (mod N)``
- a valid lane with ``skip`` gets ``last + 2 (mod N)``, passing over one
  address
- an invalid lane gets nothing, and its address output is undefined

A valid lane whose address wrapped (``last + 1`` or ``last + 2`` reached N)
is the first lane of a new frame, and the frame count steps by one there.
``sym_start`` marks a valid lane holding address 0. Note that when ``skip``
passes over address 0 itself, the frame starts at the lane holding address 1
and no lane of that frame has ``sym_start``. Consumers that count frames use
``sym_count``, which steps in both cases.

``frame.sym_count`` is the frame count of lane 0. An invalid lane 0 belongs
to the frame of ``last``. For lanes 1 to 3 the frame count is ``sym_count``
plus one from the first lane of a new frame onward. N is at least 60, so a
cycle holds at most one frame start.

At an accepted ``acq.detect`` in stream cycle ``t`` the timebase is set:
lane 0 of cycle ``t`` gets ``acq.origin_addr`` and frame count 0, and lane
0's ``skip`` is ignored. If lane 0 is invalid, the first valid lane gets
``origin_addr`` (plus one for its own skip). Lanes 1 to 3 follow the rules
above. ``frame.detect`` is high in the output cycle ``t + 2`` together with
``sym_count`` = 0. When ``origin_addr`` is 0 and lane 0 is valid, lane 0 has
``sym_start`` but ``sym_count`` stays 0, because frame 0 is the one in
progress at detection. ``origin_addr`` must be below N.

When ``rx_start`` is accepted the timebase loads N, and the next valid lane
gets address 0 in frame 0 without a frame step. Addresses are therefore
always below the N in use.

Soft values and decisions
-------------------------

Soft values are taken when ``acq.soft_valid`` is high and the state is
``RX_PREAMBLE``. Acquisition can deliver a soft value up to seven cycles after
a rise of ``search``, from a window closed before the rise, and it keeps
tracking after a dropped frame until the next rise. Those values come while
the state is ``RX_SEARCH`` or ``RX_IDLE`` and are not taken.

Every taken value gets a decision, issued three cycles later
(``soft_valid`` in cycle ``a``, ``frame.dec_valid`` in cycle ``a + 3``) with
``dec_sym`` = ``soft_sym``. Acquisition must deliver the soft value of code
symbol ``k`` no later than the stream cycle before the one carrying the first
lane of frame ``k + 1``. The decision then appears no later than the output
cycle in which frame ``k + 1`` starts. Soft values must be at least 8 cycles
apart, because the window sum below takes that long.

The decision uses a dead zone of a quarter of the amplitude that comes with
the same soft value, ``z = max(amplitude, 0) >> 2``:

.. list-table::
   :header-rows: 1

   * - condition
     - ``dec``
   * - ``soft_re > z``
     - +1
   * - ``soft_re < −z``
     - −1
   * - otherwise (near zero, including ``soft_re`` = 0)
     - 0

A zero decision leaves the symbol out of the accumulator. SFD symbols with
pattern value 0 carry no signal, so their soft value lands in the dead zone
and they are not committed, which keeps noise out of the CIR. The same holds
for the rare preamble symbol that fades into the dead zone.

When the decision stage finds the SFD (a hit), the decision carries the last
pattern value ``p_{S−1}`` instead of the sign rule, ``dec_last`` is set and
no further decision is issued for this detection. A hit of the search per
chip offset ends the decisions with a zero decision instead (see SFD search
per chip offset). A decision is also suppressed in a cycle in which the
frame is dropped or aborted.

SFD score
---------

Let ``s_1, s_2, ...`` be the ``soft_re`` values taken since the last
detection, in arrival order, and ``n`` their number. For the value ``s_n``
the score is

``score = Σ_{j=0}^{S−1} p_j · s_{n−S+1+j}``

with p_j read as +1, −1 or 0 (``10`` reads as 0). The sum is 32-bit signed
and can't overflow (at most 64·2^23). A score is compared only when each
of the last S soft values came with a nonzero dead zone (``amplitude >> 2``),
that is when all of them were formed on a channel estimate.

The threshold uses the amplitude that came with the previous soft value,
``A = max(amplitude_{n−1}, 0)``, and the number ``M`` of nonzero values among
p_0 to p_{S−1}. The SFD is found when

``256 · score ≥ detect_frac · M · A`` and ``detect_frac · M · A > 0``

which is exact, with no rounding. The hardware compares ``score`` with
``ceil(detect_frac · M · A / 256)``, which gives the same result for integer
scores, and never detects while that threshold is zero. Acquisition sends
zero soft values and a zero amplitude until its first channel estimate, and
those windows must not match an SFD. A ``detect_frac`` of zero or an
all-zero pattern therefore never finds an SFD.

The threshold scales with the amplitude, so it gives no protection after a
detection on noise. The soft values are then noise at the amplitude's own
level, and the score can pass the threshold anywhere in a later preamble. An
SFD found inside a preamble therefore points at a false detection in
acquisition rather than at the detection fraction. Acquisition's lock check
ends most detections on noise at window 8, before a preamble that follows is
reached (see the acquisition section, Lock check).

The window holds the last 64 soft values. The full sum is not formed after
the last value arrives, which would miss the decision deadline. Instead, as
soon as ``s_{n−1}`` has been shifted in, the partial sum of the S−1 older
terms

``Q = Σ_{j=0}^{S−2} p_j · s_{n−S+1+j}``

is formed serially over the window, 16 terms a cycle in four passes with a
two-stage adder tree. It is ready in time for a soft value that comes 8
cycles after the previous one. The threshold product
``detect_frac · M`` is formed at arm, and the product with ``A`` is split
into a 16-bit and a 7-bit block and summed over three cycles in the same
interval. When ``s_n`` arrives, one add (``Q ± s_n``) and one compare are
left, and these fit the three-cycle decision latency.

SFD search per chip offset
--------------------------

A relay that advances the preamble leaves acquisition tracking the advanced
copy, so the rake's channel estimate holds only that path. The genuine SFD
then arrives some chips after the reference path and the rake soft values of
the SFD symbols carry noise (see the acquisition section, Preamble-only
advance). The timer therefore also searches for the SFD at each chip offset
after the reference path, differentially from symbol to symbol so that the
search needs no channel estimate. The frame boundary keeps following the
reference path, so the preamble CIR and the STS window stay where they are,
and the relay checker sees the genuine first path in the STS CIR against the
advanced one in the preamble CIR.

The search covers offsets ``j = 0`` to ``J − 1`` with ``J = min(32, N/4)``.
Relay advances of 3 to 50 ns put the genuine path 1.5 to 25 chips after the
advanced one, so 32 offsets cover them. A genuine path more than ``J − 1``
chips after the reference path is not searched.

Inputs. Acquisition gives the two correlator outputs of stream cycle ``t`` in
cycle ``t + 6`` (``acq.corr_y``, which is the frame timebase cycle plus four),
less the output common to every offset (see the acquisition section, Common
output), the pair phase φ of stream cycle ``t`` in cycle ``t + 2``
(``acq.pair_phase``, with the frame timebase of that cycle) and its noise
estimate μ_t (``acq.noise``, u11.4, held from detection, in units of the
tracked outputs, see the acquisition section, Tracking shift).

Offsets. Each chip of a timebase cycle takes its lanes by the pair phase that
comes with the cycle, its address and its offset
``u = ((address − A_ref) mod N) >> 1`` exactly as in acquisition (see the
acquisition section, Chips and Chip offsets), with ``A_ref = N − 48 − 2δ``.
At φ = 1 chip 0 takes lane 3 of the timebase cycle before. A chip whose
``u`` equals that of the last chip with an address before it, in the same
cycle or an earlier one, repeats an offset after a slip and is ignored.
Only chips of timebase cycles that show ``RX_PREAMBLE`` are used.

Windows. A chip with ``u < J`` lies in the span. In chip order, a chip in the
span opens a window when none is open, and every chip in the span is
captured. The window closes on a captured chip with ``u = J − 1`` or on the
first chip outside the span, whichever comes first. The symbol ``k`` of the
window is ``sym_count`` of the timebase cycle of its first chip. The first
window after a detection can be partial, which does no harm because the
offsets it misses have no history yet.

History. Every offset keeps a record: the last output ``z`` captured there,
a history of 16 two-bit entries and the symbol of that capture modulo 32.
The records sit in two register-file banks by offset parity, so the two
chips of a cycle, which normally hold consecutive offsets, each have their
own port. When both chips of a cycle are captured and their offsets have the
same parity, which only a slip that passes over an offset causes, the second
chip is not processed. It still opens or closes a window.

For a processed chip at offset ``j`` with output ``y`` in the window of
symbol ``k``, with ``g = (k − stamp) mod 32``:

- ``d = y_i·z_i + y_q·z_q`` (the real part of ``y·conj(z)``, 23 bits signed)
- the rail sums are ``r_y = |y_i| + |y_q|`` and ``r_z = |z_i| + |z_q|``, with
  ``z`` taken as 0 when ``j`` was not captured since the last clear, and the
  pair is balanced when ``4·r_y ≥ r_z`` and ``4·r_z ≥ r_y``
- the history moves up by ``g`` places, and the places of symbols without a
  capture stay empty. It starts empty when ``j`` was not captured since the
  last clear, or when g is 0 or 16 or more
- the new entry at place 0 is valid when ``j`` was captured since the last
  clear, ``g = 1``, ``|d| > λ`` and the pair is balanced, and negative when
  ``d < 0``, with ``λ = 2·(μ_t >> 4)²``
- the chip is a path edge when ``j`` was captured since the last clear,
  ``g = 1``, the pair is not balanced and ``max(r_y, r_z) ≥ 8·(μ_t >> 4)``,
  and the edge has the height ``max(r_y, r_z)``
- the strength is ``s = r_y + r_z``
- the record then holds ``y``, the new history and ``k`` modulo 32

The level λ keeps noise offsets out of the score, and the balance keeps out
the symbol in which a path starts or ends. A product of a path output with
noise clears λ by far, because one factor carries the path, and its sign is
random. At the end of a preamble without an SFD the older places still hold
preamble entries, which agree with most differential patterns in most
places, so one or two such entries at the newest places would pass θ one to
three symbols after the preamble (pattern +1 +1 +1 −1 −1 −1 +1 −1 at
(31, δ 2), for example). The outputs of a path that carries the SFD keep
their level from symbol to symbol, and at the SNR where the search finds an
SFD at all, noise moves the two rail sums apart by a factor of 4 only
rarely.

Pattern. With ``p_{−1} = +1`` for the last preamble symbol, the differential
pattern is ``P_m = p_m·p_{m−1}`` for m = 0 to S − 1, zero when either value is
zero. Place ``a`` of a history meets ``P_{S−1−a}`` for ``a < min(S, 16)`` and
zero beyond, so a pattern longer than 16 symbols is searched on its last 16
differential positions. With M the number of nonzero places, the threshold is

``θ = ceil(offset_frac · M / 256)``, and θ = 0 when M < 8.

The pattern is read one value a cycle from the cycle after ``rx_start`` is
accepted, so it must not change during RX (the register block locks it).

Score. After each processed chip its offset scores

``score_j = Σ_a (+1 when the entry is valid and agrees with P_a in sign, −1 otherwise)``

over the places ``a`` where the pattern is nonzero. An empty entry counts
against the offset. A code sidelobe a few chips after a path carries energy
only where the SFD changes sign, and without that rule its few valid entries
would pass the threshold one symbol early at short codes. The best offset of a window is the processed offset with
the highest score of at least θ. Among equal scores the larger strength ``s``
wins, and among equal scores and strengths the earlier offset. The
precursors of a strong path, one and two chips ahead of it, can stand above
λ in every SFD symbol and then score as fully as the path. With the earlier
offset alone taking the tie, the search placed a path up to two chips early
(``make test-sts-top``, cases c2_sfd_late_5ns and c2_sfd_late_20ns).

Path edges. A weaker path beside a strong one, such as the next chip of the
pulse, a reflection or a code sidelobe, ends with it, and the end of a weak
path often stays balanced in noise. Each window therefore keeps the largest
edge height of its processed chips, ``E_k`` (0 when it has no edge, and for a
symbol without a window). The window of symbol ``k`` is barred when, for some
place ``a < min(S − 1, 16)``, ``P_{S−1−a}`` is nonzero and ``2·E_{k−a} ≥ s``,
with ``s`` the strength of the best offset of window ``k``. So a strong path's
end bars every window whose scored places still hold it, except at place
S − 1. A relay's advanced preamble ends at place S − 1 or later, so its edges
never bar the genuine SFD.

The bar must reach that far back. With a ternary code every offset of the span
carries code sidelobes of the path. In the window where the preamble ends they
give entries of random sign at their full level. A sidelobe offset then passed
θ as soon as its end entry met a negative place of the pattern, four or more
symbols after the preamble (``make test-sfd-offset``, case
preamble_end_sidelobes_ternary26_d2). The outputs of that case also carry a
common output at every offset that decays over ten symbols after the
preamble, as DC removal leaves it for a code whose sum is not zero. Its
products are positive and clear λ, so they agree with the positive places of
the pattern. Acquisition takes that output off the outputs it gives, but the
bar does not depend on that. A pattern
value of zero leaves its path without signal, so the edges it causes fall on
places where ``P`` is zero. A path that carries the SFD also shows code
sidelobes where the SFD changes sign, and their edges stay far below half the
path's strength. Without the bar the neighbours of a strong path took the
preamble's end for the SFD (``make test-sfd-offset``, cases preamble_end_*).

When θ is above 0, ``offset_en`` is set, some offset passed and the window is
not barred, the search reports a hit for symbol ``k`` with the best offset, 12
cycles after the stream cycle of the closing chip.

.. list-table:: Search figures
   :header-rows: 1

   * - item
     - value
   * - offsets
     - 0 to 31 after the reference path, fewer when N/4 < 32
   * - differential places
     - last 16 of the pattern, at least 8 nonzero
   * - hit latency
     - 12 cycles after the stream cycle of the closing chip
   * - storage
     - 32 records of 59 bits in two 128 x 64 register-file macros, 16 words
       used in each
   * - cells
     - 9,260 including the two macros, 1,773 um2 (``make synth-sfd-offset``,
       before placement, measured before the strength, the balance and the
       path edges were added and not run since)

A detection, a drop, an abort and ``rx_start`` mark every offset as not
captured, close the open window, drop the chips in the pipeline and set the
edge heights of earlier windows to 0. The
records themselves are not cleared.

Taking an offset hit. The decision stage takes an offset hit in the cycle it
arrives when the state is ``RX_PREAMBLE`` and the last two rake decisions were
both 0, each with a nonzero dead zone, that is when the rake has lost the
reference path. The zero values that acquisition sends before its first
channel estimate don't count. A rake hit in the
same cycle wins. In a benign frame the rake finds the SFD itself. Without the
rule, loopback frames at codes of length 15 and 31 had the search find the
SFD one symbol early at an offset two chips after the path
(``make test-loopback``), for a reason we have not isolated.
The SFD is then found at symbol ``k``, and B is the start of frame ``k + 1``
as for a rake hit. The chips of symbol ``k`` run up to 31 chips after the
reference path, so the hit can arrive after frame ``k + 1`` has started at the
timebase output and after the decision of symbol ``k`` has been issued. It
always arrives before frame ``k + 2`` starts, and the boundary unit keeps the
latest frame start, so T(B) is formed from frame ``k + 1``.

The decision with ``dec_last`` then goes to the next symbol that has no
decision yet. Its ``dec_sym`` is that of a soft value decided in the same
cycle, otherwise the larger of the last decided symbol plus one and the frame
that started last at the timebase output, and ``dec`` is 0. The preamble CIR
ends its accumulation there without a further symbol, and the decision
deadline holds.

``csr.sfd_offset`` reports where the SFD was found: bit 5 set and the offset
in bits 4:0 for a hit of the offset search, zero for a rake hit. It holds
until the next detection or ``rx_start``. The same two values go to the
relay checker as ``relay.sfd_offset_hit`` and ``relay.sfd_offset``, which
turns an SFD found on a path after the preamble first path into a relay
reason (see the relay section, SFD_LATE).

Frame boundary and T(B)
-----------------------

At every frame start at the timebase output (cycle ``f``) the timer latches
the counter ``rx_time.counter`` of that cycle, the lane, the interpolator
phase that the stream carried with that lane's sample, and the frame number.
The phase is taken with the boundary sample itself, so a phase wrap between
RMARKER and B does not move T(B).

When the SFD is found at code symbol ``k``, B is the start of frame ``k + 1``.
Once that frame start has been latched, the boundary time is

``T(B) = C_B − 256·RX_PORT_LATENCY + 64·lane_B + φ_B − 64·g  (mod 2^40)``

where ``g`` is 1 when ``skip`` passed over address 0 and the frame starts at
address 1, and 0 otherwise. The dropped grid point lies one sample before the
lane holding address 1, so it is placed there. The 40-bit sum is split into
two 20-bit halves with a carry. ``rx_time.boundary`` and ``rx_done`` are
high for one cycle in cycle ``f + 3``, and the state returns to ``RX_IDLE``
in the same cycle.

SFD timeout and resumed search
------------------------------

The last SFD symbol must be code symbol T or earlier. If frame T+1 starts at
the timebase output in cycle ``f`` while the state is still
``RX_PREAMBLE``, and no hit is decided in that cycle, then in cycle ``f + 1``
the ``sfd_timeout`` event and ``rx_time.rx_abort`` pulse and the frame is
dropped. A hit in cycle ``f`` wins over the timeout, because a decision that
meets its deadline can arrive in exactly that cycle.

A hit of the offset search for symbol T can arrive after frame T+1 has
started, and the timeout then wins. T must be at least the last SFD symbol
plus one for the offset search to find the SFD.

Acquisition ends a detection that it has lost (``acq.lost``, see the
acquisition section, Lock check). A lost pulse seen in cycle ``f`` while the
state is ``RX_PREAMBLE`` acts exactly as the timeout in that cycle: the same
``sfd_timeout`` event and ``rx_abort`` in cycle ``f + 1``, the same drop, the
same resumed search and the same SFD_MISSING verdict. A hit in cycle ``f``
wins over the pulse as it does over the timeout, and a pulse in the cycle of
the timeout gives one timeout. In any other state the pulse is ignored, so a
detection late in a short preamble whose SFD has been found before window 8
closes is not lost.

If at least one window cycle is left after cycle ``f`` (W = 0, or cycle
``f`` is before window cycle W), the state returns to ``RX_SEARCH``.
``acq.search`` stays low in cycle ``f + 1`` and is high again from ``f + 2``,
so acquisition sees a new search. ``restart`` is not pulsed, and the AGC
keeps its gain. The next detection sets the timebase again, pulses
``frame.detect`` again and starts a fresh soft-value count, which is what
makes the preamble CIR start from an empty accumulator. Otherwise the state
goes to ``RX_IDLE`` and ``rx_en`` drops, with only the ``sfd_timeout``
event.

Errors and abort
----------------

.. list-table::
   :header-rows: 1

   * - case (seen in cycle x)
     - states
     - action in cycle x+1
   * - ``csr.abort``
     - any but ``RX_IDLE``
     - ``RX_IDLE``, no event, ``rx_abort`` if a frame was detected
   * - ``csr.pll_locked`` low
     - any but ``RX_IDLE``
     - ``pll_loss`` event, ``RX_IDLE``, ``rx_abort`` if a frame was detected
   * - ``stream.valid`` low
     - ``RX_PREAMBLE``, ``RX_SFD``, ``RX_STS``
     - ``sample_gap`` event, ``rx_abort``, ``RX_IDLE``

``stream.valid`` low during ``RX_SEARCH`` is no error. Acquisition handles
it. Every case that ends the frame also cancels a pending boundary, and no
decision is issued in cycle x. In ``RX_STS`` it also pulses ``sts_time.stop``
in cycle x+1, and the correlator drops the STS. ZEROIZE reaches the timer as
``csr.abort``.

When several conditions meet in one cycle the first in this list wins:
abort, PLL loss, sample gap, end of frame at B or after the STS, SFD hit,
SFD timeout or lost detection, TX start, detection, RX window timeout. ``abort`` in the same cycle as ``rx_start``
leaves the receiver idle.

STS timing
----------

The STS is counted in timebase positions from the reference RMARKER, which
is D0 = 48 samples before B. Every valid lane is one position, and a lane
with ``skip`` is one more, because the passed-over address is a position
that carries no sample. The count therefore follows every slip, exactly as
the frame addresses do.

Cycle ``g`` below is the cycle in which the T(B) sum finishes, two cycles
after B left the timebase (cycle ``f`` of the boundary section). In a frame
with SEGS above 0:

- In cycle ``g`` the timer takes the position count from the timebase
  address. The lanes up to the last valid lane of cycle ``g`` hold positions
  ``48 + addr``, which is exact because the address does not wrap before
  cycle ``g``. A rake hit puts ``g`` within 15 cycles of B, and a hit of the
  offset search within ``J/2 + 2`` cycles, which is below N/4. From cycle
  ``g + 1`` each lane adds its own steps.
- In cycle ``g`` the window lead is latched. It is
  ``w = min(2·E + MARGIN, W − 1)`` samples, with W = 256 at spacing 8 and
  128 at spacing 4, and E the last ``acq.early_chips`` delivered with
  ``acq.early_valid`` before cycle ``g`` and after the last detection (0
  when none came). The clamp keeps the reference path at a tap of the
  window.
- In cycle ``g + 1`` the first window position ``a = 2·GAP0 − w`` and the
  last one ``e = 2·c_last − w + W − 1`` are formed, where ``c_last`` is the
  chip offset of the last pulse.
- ``sts_time.start`` pulses in cycle ``g + 2`` with ``cfg`` (the layout
  latched at ``rx_start``) and ``lead`` = w. Both hold until the next start.

For every timebase cycle ``x`` from ``g + 2`` on, ``sts_time`` carries in
cycle ``x + 1``:

.. list-table::
   :header-rows: 1

   * - signal
     - high for
   * - ``lane_valid[l]``
     - a valid lane whose position ``q`` lies in ``a`` to ``e``
   * - ``skip[l]``
     - a lane with ``skip`` whose passed-over position ``q − 1`` lies in
       ``a`` to ``e``
   * - ``last``
     - a valid lane with ``q ≥ e`` in cycle ``x``, once per frame

Positions before ``a`` and after ``e`` are not given. ``sts_time`` lags the
frame timebase by one cycle, so the correlator delays ``frame.sample`` by one
register to match. ``last`` moves the state to ``RX_IDLE`` with the
``rx_done`` event one cycle later, in cycle ``x + 2``.

The first window position comes well after the timer is live. GAP0 is at
least 256 chips and ``w`` at most 255, so ``a ≥ 257``. The lanes before
cycle ``g + 2`` reach at most position 49 + 3·2 + 3·8 = 79 after a rake hit,
and 48 + 8·20 = 208 after a hit of the offset search, even with a skip on
every lane. That leaves at least 49 positions (about 12 cycles).

An abort, PLL loss or sample gap in ``RX_STS`` ends the frame like any other
frame state and pulses ``sts_time.stop`` one cycle later, and no ``last``
follows. An error in cycle ``g + 1`` suppresses ``sts_time.start`` instead.

Events
------

``csr.rx_evt`` bits are one-cycle pulses in the cycle after their trigger, as
given above. ``detect`` pulses for every accepted detection, including one
after a resumed search.

Reset
-----

``rst_n`` puts the state to ``RX_IDLE``, clears every event, output pulse and
valid flag, and sets the latched N to 1,024 with the next address at 0. Samples,
the soft-value window and the partial sums are not reset. They are never
used before a detection and S new values have overwritten them.
