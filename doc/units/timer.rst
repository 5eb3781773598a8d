SFD detector and frame timer
============================

The frame timer (``eu_sfd``) runs the receive state machine, owns the frame
timebase that the receive units share, detects the SFD from the rake soft
values of acquisition, issues the per-symbol decisions for the preamble CIR
and measures the frame boundary time T(B) for the timestamp unit. In a frame
with an STS it counts the window positions of the STS correlator and ends the
frame after the last one. It is built from five modules:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``eu_sfd_timebase``
     - registered copy of the stream with frame addresses, symbol starts and
       frame count
   * - ``eu_sfd_detect``
     - soft-value window, SFD score and threshold, decisions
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
     - detection with ``origin_addr``, soft values and amplitude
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
no further decision is issued for this detection. A decision is also
suppressed in a cycle in which the frame is dropped or aborted.

SFD score
---------

Let ``s_1, s_2, ...`` be the ``soft_re`` values taken since the last
detection, in arrival order, and ``n`` their number. For the value ``s_n``
the score is

``score = Σ_{j=0}^{S−1} p_j · s_{n−S+1+j}``

with p_j read as +1, −1 or 0 (``10`` reads as 0). The sum is 32-bit signed
and can't overflow (at most 64·2^23). A score is compared only when
``n ≥ S``.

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
acquisition rather than at the detection fraction.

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
SFD timeout, TX start, detection, RX window timeout. ``abort`` in the same cycle as ``rx_start``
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
  ``48 + addr``, which is exact because the address does not wrap within 15
  cycles of B. From cycle ``g + 1`` each lane adds its own steps.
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
cycle ``g + 2`` reach at most position 49 + 3·2 + 3·8 = 79 even with a skip on
every lane, which leaves at least 178 positions (about 44 cycles).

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
