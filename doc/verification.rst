Verification
============

We check the block at two levels. The hardest units (acquisition, preamble
CIR, first-path engine, STS generator, STS correlator, ranging arithmetic),
the relay checker, the carrier loop, the result FIFO and the register block
have testbenches of their own, each against a C++ reference model written from the unit sections of the
specification. The whole block is driven through the ports of ``eu_top``
only, by a C++ harness on Verilator that holds a transmitter, a channel model
and models of the timestamps. The front, the frame timer, the timestamp unit
and the transmit sequencer are checked there. Expected values always come
from a model or from the channel's own truth, never from the design.

Every simulation compiles in the bound checkers of ``dv/checkers/``. They
hold the handshakes, the RAM port rules, the frame timebase invariants, the
counter and the scheduling rules as concurrent assertions, and a failing
assertion fails the test.

A property that compares with a ``$past`` value is disabled in the first
cycle after reset, and one that looks two cycles back in the first two
cycles, because after a one-cycle reset ``$past`` still holds the state from
before the reset. The reset cases of ``test-sts-top`` run resets of one and
of five cycles in mid-traffic with every checker bound. The checkers also
hold these rules:

- ``a_track_in_frame`` and ``a_setup_held`` of ``eu_acq_checker``:
  tracking ends in the cycle after the frame timer shows RX_IDLE, and while
  the search is low the setup holds as long as tracked work can still be in
  the unit (26 cycles after tracking ends).
- ``a_rake_hit_estimated`` and ``a_offset_hit_estimated`` of
  ``eu_sfd_checker``: an SFD hit in the preamble state needs, since the last
  clear, one soft value per SFD symbol whose amplitude gives a nonzero dead
  zone, and a hit of the search per chip offset needs two.
- ``a_code_restart`` of ``eu_fp_checker``: in the cycle after RX_START no
  stage of the code sidelobe pipeline and no result is valid.
- ``a_commit_after_copy_kept`` of ``eu_round_checker``: a remote set
  committed for the slot in hand after the record copied its set is still
  valid after the push.
- ``a_agc_init`` of ``eu_rx_front_checker``: in the first cycle after reset
  the AGC code equals AGC_INIT as the register block gives it in that cycle,
  which is its reset value, and after a restart it equals the AGC_INIT of
  the cycle before.

Test targets
------------

.. list-table::
   :header-rows: 1

   * - target
     - bench
     - what it covers
   * - ``test-regs``
     - ``eu_regs`` alone
     - reset value and access type of every register, PSLVERR cases,
       locked writes, W1C with set winning, PSTRB, commands and arm errors
       for every (L, δ), interrupt level, timer snapshot, tap reads with
       wait states, an access in the first cycle after reset, reset in
       mid-transfer, random traffic from random initial state, and the C
       header against the documented table. Every register transfer must
       take exactly one wait state, and the lock, busy, W1C and timer cases
       drive their inputs in single cycles of a transfer, so that the setup
       cycle decides and the first access cycle is read and written. Each
       unit range must see its access once, in the first access cycle, with
       the lock of the setup cycle
   * - ``test-acq``
     - ``eu_acq`` alone
     - detection and origin, coarse carrier offset over ±40 ppm at 8 GHz
       and with a slip right after detection, soft values and their
       deadline, early first-path span, noise alone, search restart, slips,
       stream gaps, reset while tracking, preamble advance laid over or
       replacing the preamble, lost detections on noise and on sparse chips
       and kept ones at 25 dB, FRAME_CFG written in the first cycle that the
       frame end allows and 200 cycles later, and a search that rises two
       cycles after such a write with the frame end moved against the last
       window, bit and cycle exact against the model. ``acq.pair_phase`` is
       compared with the model in every cycle.

       The cases ``slip_invalid_phase*_L63_d2`` and
       ``slip_skip_phase*_L63_d2`` put an invalid lane or a skip after the
       freeze of the strong reflected (63, 2) channel, at pair phase 0 and
       at pair phase 1 after a first slip before the freeze. Every soft value
       after the freeze must reach 7/8 of the amplitude, except in the
       windows whose outputs still sum chips of a slip's cycle, which end
       about one symbol after the slip, and no amplitude may fall below the
       last one before a slip. ``slip_skip_reference_L63_d2`` does the same
       with a skip at pair phase 1 that passes over the reference offset. ``no_sfd_ternary_sum24_L31_d2`` sends a 64-symbol preamble of
       a 31-element ternary code whose elements sum to 24 through the
       front's DC removal, with no SFD, and every soft value from the first
       symbol after the preamble on must stay inside the dead zone
   * - ``test-sfd-offset``
     - ``eu_sfd_offset`` alone
     - SFD search per chip offset with the genuine path 10, 12, 25 and 31
       chips after an advanced preamble, a benign frame with a reflection,
       the short span at (15, 2), borrows and skips, chips at pair phase 1
       through the SFD with invalid lanes and skips at both phases
       (``phase1_*``), noise alone, the search switched off, a zero fraction
       and a pattern with too few differential places, hit cycle, symbol and
       offset exact against the model
   * - ``test-pcir``
     - ``eu_pcir`` alone
     - every tap against the model at every origin phase with slips across
       the wrap, mixed decisions with the D0 delay, a second detection after
       a missed SFD, reset and abort in mid-accumulation, full-scale and
       forced saturation, correlation cycle counts, APB and neighbourhood
       reads
   * - ``test-fp``
     - ``eu_fp`` alone
     - every result field against the bit-true model, the first path
       against the double model, the sidelobe guard, a weak first path,
       aliasing at N = 60, job limits, both sources in arrival order,
       latency, STS noise alone and STS paths at both ends of the window,
       the peak-relative floor against code copies, STS polarity sidelobes
       and weak early paths, the limit of a code, direct paths 20 dB below a
       reflection at (63, 4), (31, 2) and (15, 2) for the fourth guard tap,
       the differenced tail and the wrapped back-search, and restarts of the
       code sidelobe unit with a new code at every distance near the start
       and end of a sweep and past its pipeline, where the spread must match
       the model 4L + 6 cycles after the restart (``code_sidelobe_restart``)
   * - ``test-relay``
     - ``eu_relay`` alone
     - every result word, the verdict on the CSR port and every tap read
       in order against the model, each check failing alone, all passing,
       every threshold one step below, at and above its edge, LOW_GAIN,
       NO_STS_FP, STS_SHORT for a direct path 18 dB below a reflection at
       256 pulses (D1), PRE_LATE, the preamble instant at the window edges
       and on both sides of the half-sample rounding, random-polarity pulses
       at an advanced copy at spacings 4 and 8 (D2), SFD_MISSING and
       NO_STS_FP from frame ends, idle and held behind a job, the
       preamble-result flag, refused tap reads, aliasing with and without
       relay reasons (C5), benign frames with the 128-tap window (R5), a
       110 ns reflection at (15, 2) (R9), register access rules and an
       access in the first cycle after reset, the longest tap pass,
       ignored aborts and sts_done pulses, reset in mid-job, random frames
       with random read latency, and frames with powers of every bit length
       and thresholds over their whole fields
   * - ``test-sts-gen``
     - ``eu_sts_gen`` alone
     - keystream and polarity bits against OpenSSL's AES-128 over random
       keys and counter blocks (with the 2^32 and 2^128 wraps), random
       back-pressure, back-to-back frames, stop and ZEROIZE in mid-block with
       every state bit checked through the hierarchy, reset, key-range access
       rules and KEY_VALID
   * - ``test-sts-corr``
     - ``eu_sfd_sts`` and ``eu_sts_corr``
     - every tap and reference sum against the model for spacing 4 and 8,
       window placements early, late and at the limits, slips both ways,
       several segments with gaps, the longest STS at full scale and
       +40 ppm, forced saturation, abort, back-to-back frames, and tap
       reads from the engine, the relay checker and APB in contention
   * - ``test-loop``
     - ``eu_loop`` alone, then ``eu_top``
     - bit for bit against the loop model every cycle (steps, ramps, gain
       steps by symbol and by STS block, hold in gaps, the STS coherence
       rule, saturation, clock-offset scaling at seven carriers, the
       smoothed report and its use when the STS gives no result, the frame
       fit with the preamble and the STS at phase-noise variances 10 and 100
       times apart (review case D6), a phase step between the parts (D7) and
       the clock offset at ±40 ppm against its definition (D9)), then whole
       frames with the loop driving frequency and drift. In the fit cases
       the model's fit must also lie within 1 LSB and 2^-24 of a double
       least-squares fit of the model's own samples. In the weight case the
       RMS difference from an oracle fit, which weighs every sample by its
       true phase variance, must stay within half the oracle's deviation,
       as it does for any fit of at most 1.25 times the oracle's variance.
       The model gives the fit's done 383 cycles after its solve, as the
       Frame fit section fixes it, and the bench fails a done of the design
       in any other cycle
   * - ``test-loop-fit``
     - ``eu_loop_fit`` alone
     - every solve bit for bit against the frame fit model and within 1 LSB
       and 2^-24 of a long double least-squares fit (one part, two parts
       with a phase step, weights 100 times apart, the longest frame at full
       weight, the count limit, clamped results, clear during a solve, no
       contributing part, random sets)
   * - ``test-range``
     - ``eu_tsr_range`` alone
     - DS-TWR and single-sided ToF against the bit-exact model on directed
       edges and 100,000 random requests with random back-pressure
   * - ``test-result-fifo``
     - ``eu_result_fifo`` alone
     - whole records, a full FIFO dropping a record, push and pop together,
       empty pops
   * - ``test-top``
     - ``eu_top``
     - register reset values and errors through the ports, ``pready`` low in
       reset, the first access after reset, reset in mid-traffic, random
       initial state, a two-instance loopback at ten (L, δ) pairs, and the
       receive error paths: the RX window timeout at several windows and with
       no limit, the SFD timeout with the window closed, open and ending on
       the timeout, a detection in the last window cycle, ABORT in search,
       preamble and SFD, and RX_START refused while RX, TX or the CIR is
       busy. The re-arm cases (``rearm_after_abort_*``) abort an RX_START
       with the 31 or 63 code, write the 127 code and start again 110 to 605
       cycles after the first start, and RX_TS must lie on a direct path
       27 dB under a reflection 12 samples later. The configuration cases
       write FRAME_CFG after a whole (15, 2) frame, idle and just before an
       RX_START (``config_after_frame_L15_d2``,
       ``config_before_start_L15_d2``), and as soon as the lock clears after
       an ABORT in the preamble, at 4-cycle steps through a symbol
       (``config_after_abort_L31_d2``), and the next frame must arrive whole

       The SFD window cases (``sfd_tail_after_*_L31_d2``) use the pattern
       ``-0-0++++``, whose last three to seven values alone reach the
       threshold while no full window over the preamble or into the SFD
       does. A whole frame, an SFD timeout in an open window or an ABORT 16
       symbols after DETECT comes first, and the next frame must then give
       RX_TS within 16 units and RX_DONE 4 cycles after its boundary

       A preamble sent without an SFD must end with the SFD timeout and
       SFD_MISSING, with no SFD_DETECT and no RX_DONE (``no_sfd_*``). Every
       case sends a single path at a fixed gain. The m-sequence cases of 31,
       63 and 127 chips and ``no_sfd_ternary_L26`` (a random 26-element
       ternary code per draw, PRE_LEN 79, pattern ``+++---+-``) run eight
       draws each. Five cases hold preambles of ternary codes whose
       elements sum far from zero, which the common output of acquisition
       keeps from matching the pattern.
       ``no_sfd_sum14_P41_L26`` sends 41 symbols of a code of sum 14 with
       FP_PRE_CFG 0x00202440, the first chip 529 cycles and 1.02 samples
       after RX_START, at eight draws of noise and carrier phase.
       ``no_sfd_rake_end_L26`` replays 20 draws that the rake ends with an SFD
       hit. ``no_sfd_offset_end_L26``, ``no_sfd_offset_mid_L26`` and
       ``no_sfd_offset_late_L26`` replay 14, 8 and 10 draws that the search
       per chip offset ends with a hit, RX_DONE coming about 3, 4 to 5 and 8
       to 9 symbols after the preamble. The draws are taken by seed and index
       from ``no_sfd_ternary_L26`` and from ``no_sfd_mixed_L26``, which
       ``sweep-top`` runs with 400 codes whose sum has a magnitude of 10 or
       more, PRE_LEN 32 to 80 and the patterns ``+++---+-``, ``----+++-`` or
       a random one that an all-positive preamble does not match
   * - ``test-txts``
     - ``eu_top``
     - transmitted chips against the frame model on even and odd chips,
       TX timestamp, late rule at its boundary, TX in the past, counter load
       and wrap, PLL loss, abort, reset in mid-TX
   * - ``test-loopback``
     - two ``eu_top``
     - known-delay loopback at 18 (L, δ) pairs, the composition of the RX
       timestamp, the corner cases (weak first path, echo longer than the
       symbol, counter wrap, SFD missed, sample gap, PLL loss, TX inside an
       RX frame), sample-clock offsets with DRIFT programmed and phase wraps
       just before the frame boundary, carrier offsets at 8 GHz, a short
       single-path RMS run, short runs of target 1 and of a direct path
       20 dB under a later reflection at the target setting, and SFD
       patterns that would match over the soft values sent before the first
       channel estimate (``sfd_first_estimate_*``: the search per chip
       offset at reset, the same with the loop on at oscillator offsets of
       20 to 40 ppm either way, and the rake alone). There SFD_DETECT must
       come between the last SFD pulse and the frame boundary, without
       SFD_BY_OFFSET, and RX_TS within 4 units. Two strong channels at
       (127, 4) check the SFD after a slip once the estimate has frozen
       (``slip_sfd_*``, see Slips after the estimate freezes)
   * - ``test-sts-top``
     - two ``eu_top``
     - key access and zeroize, STS and relay registers and lock, TX STS
       chips against the frame model, STS frames through the channel with
       the STS first path and timestamp against truth and the taps against a
       double correlation, frames with no STS or a wrong key, frames that end
       without an STS job (no STS in the layout, ZEROIZE in the STS, a relay
       past the SFD search span) with their frame-end verdict and zero result
       words, short relay runs in each attacker form, review cases R5, R9, C5
       and D1 to D5, a clean single path at the shortest STS at spacing 8,
       with STS_SHORT at MIN_PNR 65 and a pass at reset (D8), a benign frame whose preamble first path lies on a
       reflection 12 samples after the direct path that the STS finds
       (PRE_LATE), and the counting of target 3 on one frame per attacker
       form and STS layout. The frame-end cases end a (31, 2) frame by
       ABORT, ZEROIZE, PLL loss or a sample gap in its STS, after the
       boundary and before the preamble first path
       (``*_after_boundary_*``), and CIR_DONE and RX_TS within 16 units of
       the truth must follow. ``abort_in_preamble`` aborts eight symbols
       after DETECT and must leave RX_TS and PRE_FP at zero. The reset cases
       (``reset_pulse_*`` with one cycle of reset, ``reset_hold_*`` with
       five) reset the block in the preamble accumulation, the STS
       correlation, the CIR correlation, the STS first-path job, the relay
       job, a transmission and an STS tap read in its first access cycle,
       and after a restart that loaded a changed AGC_INIT, where the AGC code
       must return to the reset AGC_INIT. ``pready`` and ``tx_en`` must stay
       low in reset, the reads whose setup phase is the first cycle after
       reset must give reset values, and a whole benign frame must then pass
       with RX_TS within 16 units
   * - ``test-chain``
     - two ``eu_top``
     - CIR processing gain and the first path against the double model
       over the whole receive chain
   * - ``test-offset``
     - two ``eu_top``
     - clock offset from one oscillator error at several carriers, a
       512-symbol preamble at 40 ppm, a short target-1 run with offsets,
       four whole frames with an STS, a frame whose STS reference sum
       is not coherent (review case D4), and a multipath frame whose
       strongest tap is turned by more than 1 rad against the combined
       channel (review case D7). Every frame's RX_TS must lie within two
       samples of the truth
   * - ``test-tlm``
     - ``eu_top`` in lockstep with the transaction-level model
     - every register, lock and command rule, interrupts, timer, key and
       zeroize, delayed TX with its chips and timestamp, RX windows on an
       idle channel, resets in mid-traffic and from random state, one
       case per row of "Where requests meet", the round and FIFO registers,
       round START refusals, and rounds on an idle channel with their END
       codes, records and FIFO overflow. The APB cases (``apb_*``) cover a
       write and a read to each unit range, back to back and with gaps,
       every transfer kind first after reset, writes that meet a frame start
       or end, and ``fifo_pop_once`` pops a FIFO of six records one word per
       read. In every cycle ``pready`` may be high only in a completing
       cycle, and ``pslverr`` and ``prdata`` only with it
   * - ``test-round``
     - two ``eu_top``
     - one-slot rounds in both roles, (128, 4) with an STS in every frame, a
       missed Response, commits after the round and the round-ending cases.
       In ``missed_after_response`` slots 1 and 2 of a three-slot round are
       marked missed while the work of Response 0 still runs, and record 0
       must keep every figure of that Response. ``commit_in_record`` commits
       a remote set before START, another while the round record is formed,
       and after the round a second set at 13 offsets around the push of
       each ranging record. The initiator's records are held whole against
       the round model, and every set committed after a copy must give a
       record of its own
   * - ``test-twr``
     - two to nine ``eu_top`` on one air, each with its own oscillator
     - whole DS-TWR rounds with 1 and 2 slots at up to 40 ppm apart with
       multipath, every record against the round model bit for bit and the
       ToF against the true distance, counter wrap, missed, late and falsely
       detected Responses, SFD timeout, stale and replaced remote sets, a
       late Final, a full FIFO, the six END codes and the record latency of
       requirement target 4, at the settings of the runs and at the
       longest settings of the first-path engines and the relay checker

The long runs have their own targets: ``sweep-pcir``, ``sweep-fp``,
``sweep-relay``, ``sweep-sts-gen``, ``sweep-sts-corr``, ``sweep-range``
(a million requests), ``sweep-top`` (loopback at every legal (L, δ) and 400 preambles
without an SFD of codes with a large sum),
``sweep-loopback`` (every legal pair, 504 single-path frames at each of two
noise levels, target 1, the direct path under a reflection and the longer
runs of the slip cases),
``sweep-chain``, ``sweep-offset``, ``sweep-target1-offset``,
``sweep-target2`` (requirement target 2 on whole frames with an STS),
``sweep-sts-top`` (the earlier relay runs and the STS layouts),
``sweep-target3`` (requirement target 3, below) and
``sweep-twr`` (eight-slot rounds, STS layouts and record latencies).
``make sweep`` runs all of them. ``make formal-range`` proves the ranging divider against
long division with SymbiYosys.

Every test program prints one ``PASS`` or ``FAIL`` line per case.
``dv/check_cases.py`` holds these lines against the known-issues list,
``doc/known_issues.tsv``: a failing case that is not listed fails the target,
and so does a listed case that passes or no longer runs.

RX timestamp runs of target 1
-----------------------------

``make sweep-loopback`` measures requirement target 1 in case
``rms_multipath``, 84 frames at each of the six pairs (codes 31, 63 and 127
at spreadings 2 and 4), 504 frames in all. Each channel holds a direct path
and two or three reflections 2 to 30 samples after it, each 1 to 20 dB below
it with a random phase. The receiver runs at the target setting. Every
register stays at reset except the frame, LOOP_CFG (ENABLE and DRIFT_TRACK),
LOOP_RECIP for the 8 GHz carrier of the channel, FP_PRE_TAIL, the antenna
delay and the interrupt enables, so the AGC, the acquisition threshold and
FP_PRE_CFG are those of reset. The tail is placed half a symbol from the
reference path, 32 taps long from N = 124 up and 16 taps below.

Each frame draws its CIR peak-to-noise uniformly from 25 dB up to the
strongest frame the AGC can meet on its channel. This is the channel's
truth, the peak of the summed pulse of its paths against the noise of the
pulses of the whole 64-symbol preamble, and the noise of the frame is set to
give it. The top of the range is the frame whose preamble peaks at ADC code
31 at the gain where the reset AGC holds the noise alone (2.53 ADC LSB per
rail), 51.7, 54.8 and 57.9 dB for a single path at codes 31, 63 and 127 and
lower by the ratio of the preamble peak to the summed pulse peak where
reflections add. The first chip comes 2,048 cycles after RX_START, so the
AGC has settled on the noise by then. Both target-1 programs share this draw
(the target setting header of the harness), and the offset program prints
per frame the ADC peak, the clipped samples and the AGC code. The draw comes after the delay and phase in the
frame's random stream, so the channels are those of the earlier runs. The
two spreadings of a code share the delay, phase and peak-to-noise of each
frame number.

Every frame counts. A frame without an RX timestamp is a miss, and the RMS
error is taken over the frames with one. The case passes when no frame
misses and the RMS is 60 ps or less. The report lists the misses with their
events and gives, per 2 dB band of the truth figure and per pair, the
frames, the misses, the RMS and worst error and the peak-to-noise measured
on the taps read back (the peak tap over the mean of the tail taps).
``make test-loopback`` runs the same draw on 5 frames per pair
(``rms_multipath_short``).

Case ``direct_under_reflection`` runs the corner case of the requirements, a
first path 20 dB below a later reflection, at the same setting. A single
reflection lies 3 to 14 samples after the direct path with a random phase.
Each pair runs 8 frames at each truth peak-to-noise from 25 to 45 dB in 2 dB
steps, and a frame keeps its channel and its noise samples at every step, so
only the noise level changes along a row. The first path counts as on the
direct path when RX_TS lies within 8 units of its truth, the bound of
``weak_first_path``, because the reflection's pulse tail lies under the
direct path's top. The report gives per pair the lowest step from which
every frame at that step and above is on the direct path, the same within
one sample, and the frames without a timestamp. The case passes when that
step is 25 dB at every pair. ``make test-loopback`` runs one frame per pair
at 25, 35 and 45 dB (``direct_under_reflection_short``).

The other cases of the program are not target-1 figures. They leave FRONT_CFG
and FP_PRE_CFG at reset too, with three exceptions. ``sidelobe_guard_off``
clears SIDELOBE_SHIFT, the single-path runs at a nominal 34 dB
(``rms_noisy``, ``rms_short``) hold the AGC off at code 32, because at the
reset AGC two frames of ``rms_noisy`` put the first path on a code copy ahead
of the path (see the known-issues list), and ``slip_sfd_early_*`` writes
FP_PRE_CFG 0x00202440 (THRESH_MULT 4.0).

Slips after the estimate freezes
--------------------------------

Two channels of the loopback program receive strong frames on which the
interpolator may slip after the rake's channel estimate has frozen. Both run
at (127, 4) with the m-sequence of x^7 + x + 1 (table words 0xd7ff7ffd to
0x1557777d), PRE_LEN 64, LOOP_CFG 0x00009A0B (ENABLE and DRIFT_TRACK),
SFD_TIMEOUT P + S + 16 and a 7,987.2 MHz carrier, so LOOP_RECIP stays at
reset. FP_PRE_TAIL is placed after the last path, and every other register
but the antenna delay and the interrupt enables stays at reset. A path delay
is counted from the first sample of the cycle in which the first chip
arrives.

- ``slip_sfd_early_L127_d4`` sends the 8-symbol SFD 0 + 0 − + 0 0 − over a
  direct path at −0.335 samples (−2.34 rad) and a reflection 11.33 samples
  after it at 0.68 (+1.97 rad), 11.19 ADC LSB with 2.5 LSB of noise through a
  gain that follows ``agc_code`` at 1 dB a step, from a remote oscillator
  39.7 ppm fast, with FP_PRE_CFG 0x00202440, FP_PRE_TAIL 0x000503F1 and the
  first chip 157 cycles after RX_START.
- ``slip_sfd_lost_L127_d4`` sends a 23-symbol SFD over a direct path at
  −0.506 samples (+0.92 rad) and reflections 4.88 and 13.13 samples after it
  at 0.76 and 0.28 (−0.30 and +2.61 rad), 9.81 LSB with 2.0 LSB of noise at a
  fixed gain and no offset, with FP_PRE_TAIL 0x000503F0 and the first chip
  486 cycles after RX_START.

A draw changes only the noise, the antenna delay and the transmitter's start
lane, and the delay takes the lane back, so the first chip keeps its place.
Each case runs a list of draws. Every frame must give SFD_DETECT no earlier
than the last SFD pulse at the port and no later than half a symbol after
RMARKER, RX_DONE and CIR_DONE without an error event, and RX_TS within
8 units of the direct path. The lists lead with rare draws that a search
over draw numbers picked and end with two ordinary ones. ``make sweep-loopback`` runs consecutive draws that hold some of the
listed ones, 400 from draw 2,600 of the first channel
(``slip_sfd_early_L127_d4_sweep``) and 200 from draw 0 of the second
(``slip_sfd_lost_L127_d4_sweep``), and counts the frames received on their
SFD, those with SFD_DETECT before the last SFD pulse and those without it.

Relay runs of target 3
----------------------

``make sweep-target3`` runs ten cases of the STS top-level program as
parallel processes (``TARGET3_JOBS``, four by default), one per attacker form
and STS layout, with ``TARGET3_TRIALS`` frames each (500 by default). The
layouts are one 65,536-chip segment at spacing 8 and the shortest STS, one
1,024-chip segment at spacing 4. Target 3 holds only where it holds at both.

The trials cycle through codes 31, 63 and 127 at spreadings 2 and 4. Every
channel is a target-1 draw: a direct path and two or three reflections 2 to
30 samples later, each from 20 dB below to 20 dB above the direct path, with
the strongest path at a fixed amplitude. The advance is exactly 3 ns in every
fifth trial, 3 to 50 ns in the next, and otherwise anywhere in the symbol,
where it can lie far past the SFD search span. In every other group of six
trials the relay's carrier and sample clock run up to 40 ppm from the
phone's, and its clock agrees with the phone's at the end of the preamble,
where the advance is taken.

The noise of each trial is set for a truth peak-to-noise of the genuine
paths (the peak of their summed pulse against the noise of the pulses of the
64-symbol preamble) drawn uniformly from 25 to 35 dB. The draw comes from a
random stream of the trial's own, so the channel, advance, attacker and
oscillator draws don't depend on it, and no trial is drawn again.
A relay that replaces the preamble has its own paths, and its link can fall
under 25 dB at the noise of the genuine draw. We then lower the noise until
the relay's link stands at 25 dB, which puts the genuine link above its draw,
and the case prints how many trials that took. Each case prints its frames
not passed per 2 dB band of the truth peak-to-noise.

The phone has an oscillator of its own in every trial, benign and attacked
alike. Its offset from the anchor is drawn uniformly within ±40 ppm and
moves the carrier and the sample clock together, and the carrier is drawn
from 3.5 to 8 GHz. A relay's own offset comes on top of the phone's. The
oscillator is drawn from its own random stream as well.

The receiver is programmed at the setting of the target runs. Besides the
frame (FRAME_CFG, PRE_LEN, code table, SFD pattern, STS layout, counter and
key) only LOOP_CFG (the reset value with ENABLE, DRIFT_TRACK and
STS_ENABLE), LOOP_RECIP for the drawn carrier, the two first-path tails,
RX_ANT_DLY and the interrupt enables are written. The AGC runs from its
reset setting, and ACQ_CFG0, ACQ_CFG1, FP_PRE_CFG, FP_STS_CFG and every
relay threshold stay at reset. GAIN_AUTO is set at reset, so the hardware
offsets KI for N and the STS spacing and no gain register is written. The
other cases of ``test-sts-top`` keep their own setting: a fixed gain code of
32 (FRONT_CFG 0x20100608), LOOP_CFG without GAIN_AUTO and the reset values
of the first-path and relay registers written before every frame. For
diagnosis the program's ``--front-cfg`` and ``--acq-cfg0`` options write
FRONT_CFG or ACQ_CFG0 over the setting of every case, and
``--arrival-delay`` moves the frame later after RX_START. make
sweep-target3 uses none of them.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - form
     - stimulus
     - held to
   * - replace
     - only the relay's preamble is on the air, through its own target-1
       draw with its strongest path 0 to 6 dB above the genuine one; the
       SFD and STS are the phone's, through the genuine draw
     - at least 99% not passed (target 3)
   * - overlay
     - a preamble copy on a single path, 10 dB below to 10 dB above the
       strongest genuine path, added to the genuine frame
     - at least 99% not passed among frames whose RX timestamp lies nearer
       the copy than the direct path, modulo the symbol; the others are
       reported
   * - combined
     - the overlay copy with random-polarity STS pulses at the same advance,
       0 to 30 dB above the copy
     - reported
   * - inject
     - the overlay copy with random-polarity STS pulses at the copy's level
     - reported
   * - benign
     - the genuine frame alone
     - at most 1% not passed (target 3)

A trial is flagged when its verdict does not pass, and a benign frame is a
false flag when its verdict does not pass. A frame that was acquired
(DETECT) but ends without RELAY_DONE counts against both, and so does a frame
that was never acquired. Every case fails on a frame that passes with its RX
timestamp 64 units or more ahead of the truth, on an acquired frame with no
verdict and on a broken reporting rule, whatever its rate. The benign case
also prints the RMS, the 99th percentile and the worst of STS_TS against the
truth and against RX_TS, and whether FP_DIFF lies between that spread and
3 ns.

The short version in ``test-sts-top`` (``target3_short_sts64k`` and
``target3_short_sts1k``) runs one frame per form and layout and fails only
on those hard errors.

On seed 1, with ACQ_CFG0 at its reset 0x08032C03 (CHIP_SHIFT 3,
THRESH_MULT 2.75), ``make sweep-target3`` gave the figures below. No frame
of these cases ended without a verdict or passed with its RX timestamp
advanced. The combined and inject forms were last run with ACQ_CFG0 at its
earlier reset 0x08034004 and are not in the table.

.. list-table::
   :header-rows: 1
   :widths: 26 34 22 18

   * - case
     - result
     - held to
     - never acquired
   * - ``target3_replace_sts64k``
     - 500 of 500 flagged
     - at least 99%, met
     - 0
   * - ``target3_replace_sts1k``
     - 499 of 500 flagged (99.8%)
     - at least 99%, met
     - 0
   * - ``target3_overlay_sts64k``
     - 157 of 157 moved onto the copy flagged
     - at least 99%, met
     - 0
   * - ``target3_overlay_sts1k``
     - 148 of 148 moved onto the copy flagged
     - at least 99%, met
     - 1
   * - ``target3_benign_sts64k``
     - 25 of 500 not passed (5.0%)
     - at most 1%, missed
     - 2
   * - ``target3_benign_sts1k``
     - 228 of 500 not passed (45.6%)
     - at most 1%, missed
     - 1

Target 3 is therefore missed on the benign side at both layouts. At the long
layout 13 of the 25 frames are acquired but their SFD is missed, 11 of them
at 25 to 27 dB. At the shortest layout 191 of the 228 end with STS_SHORT at
every peak-to-noise, because an STS of 256 pulses confirms paths only about
9 to 12 dB under its peak. The six cases took about 50 CPU-minutes.

Record latency at the longest settings
--------------------------------------

Target 4 holds for every legal setting, so ``make sweep-twr`` also runs
one-slot rounds with the settings that make the first-path jobs and the
relay job longest. BOUND of both first-path jobs is at its most (1,023,
which the engine cuts to N − 1, or to 207 for the preamble above 256
samples). The relay checker reads at its most: EARLY_LEN 255 with
EARLY_GUARD 0, ALIAS_GUARD 255, so the aliasing pass starts right after the
STS first-path tap, and SPACE_COUNT 15 on both sides of the instant. A
second set adds TAIL_LOG2 at its most for both jobs. That puts the tails over
the signal, which the first-path engine section rules out, and the STS job
then finds fewer paths, so the relay checker reads less. The rounds with
these settings run on a single path, so that a ToF error comes from the
settings and not from a reflection that the wrapped search takes as a path
ahead of the direct path. Every STS is one
1,024-chip segment. The figures are the cycles from the end of the last
frame to the last record, on seed 2, with the relay checker that runs its
tap reads beside the first group of products and holds a neighbour of the
preamble instant to the sum of the sidelobe and noise bars:

.. list-table::
   :header-rows: 1

   * - pair
     - STS spacing
     - settings
     - initiator
     - responder
   * - (15, 2), N = 60
     - 4
     - runs, longest, longest with tails
     - 105, 104, 104
     - 680, 1,028, 634
   * - (15, 2), N = 60
     - 8
     - runs, longest, longest with tails
     - 105, 104, 104
     - 1,284, 1,640, 826
   * - (128, 4), N = 1,024
     - 4
     - runs, longest, longest with tails
     - 105, 104, 104
     - 4,461, 4,641, 4,452

Every round meets the 6,000 cycles. The rounds at N = 60 with BOUND at its
most fail on the ToF, 59 samples short, because b = 59 lets the wrapped
search take the taps after the peak as lying ahead of it. The round at
(128, 4) with the tails at their most is 207.6 samples short, with every tap
in the tail. Both stand in the known-issues list. ``make test-twr`` runs
``latency_longest_128_4_s1x1``.

Measured figures
----------------

The figures against the requirements are tabulated in the README with the
make target that measured each. Beyond those, ``make sweep-loopback`` gives
6.1 ps RMS over 504 single-path frames at 32 to 49 dB with the AGC at reset
and 23.0 ps over 495 frames at 25 to 36 dB with the AGC off, and
``make sweep-fp`` puts the engine within 10 ps of
the double model on 3,999 of 4,000 frames on the same integer taps.

Target 1 with clock offsets
---------------------------

``make sweep-target1-offset`` runs requirement target 1 on 504 frames of
the target-1 channel, 84 for each pair, with an oscillator error drawn
within ±40 ppm and a carrier drawn from 3.5 to 8 GHz for every frame. The
frames carry a 64-symbol preamble and its SFD. The receiver setting and the
peak-to-noise draw are those of ``make sweep-target2`` below, with
STS_ENABLE clear because the frames carry no STS. Every frame counts. A frame that gives no RX timestamp is a miss of
the target and is printed on its own line, and the RMS error is taken over
the frames with a timestamp. A frame whose RX_TS lies more than 128 units
from the truth fails the case as well. Per pair and per 2-dB band of the
truth peak-to-noise the report gives the frames, the misses and the RMS
error, and per band also the peak-to-noise measured on the taps read back
(the peak tap over the mean of the preamble tail). ``make test-offset``
runs two frames per pair of it (``target1_offset_short``).

On seed 1 the target is missed. 13 of the 504 frames give no RX timestamp,
all at a truth peak-to-noise under 29 dB: 3 are not detected and 10 are
detected but miss the SFD. The 491 other frames have an RMS error of
1,517 ps, which three frames with RX_TS 5 to 32 samples early dominate. The
run took 4.0 CPU-minutes (6 min 6 s).

.. list-table::
   :header-rows: 1

   * - truth peak-to-noise (dB)
     - frames
     - misses
     - RMS error (ps)
     - measured peak-to-noise, mean (dB)
   * - 25 to 27
     - 117
     - 10
     - 59.6
     - 24.8
   * - 27 to 29
     - 81
     - 3
     - 56.3
     - 27.3
   * - 29 to 31
     - 95
     - 0
     - 33.4
     - 29.4
   * - 31 to 33
     - 105
     - 0
     - 984.8
     - 31.1
   * - 33 to 35
     - 106
     - 0
     - 3,113.3
     - 32.4

Clock offset on whole frames
----------------------------

``make sweep-target2`` holds requirement target 2 on 600 whole frames of the
target-1 channel, 100 for each of the six pairs. Every frame carries a
64-symbol preamble, its SFD and an STS. One frame in four has the shortest
STS (one 1,024-chip segment at spacing 4), one in four the layout of the
relay runs (one 65,536-chip segment at spacing 8), and the other two a layout
drawn over the legal range: 1 to 4 segments of 1 to 128 kchips, log-uniform,
at spacing 4 or 8, with GAP0 from 256 to 2,296 chips and GAP from 0 to 8,184
chips. The first 36 frames of a pair put each of the offsets 0, ±1, ±10, ±20
and ±40 ppm on each of these four kinds, at carriers of 3.5, 4.5, 6.5 and 8
GHz. The other frames draw the offset within ±40 ppm and the carrier from 3.5
to 8 GHz. One oscillator error moves the carrier and the sample clock.

The receiver runs at the setting of the target runs, as firmware is told to
program it. Every register stays at reset except the frame, the STS layout,
counter and key, LOOP_CFG (its reset value with ENABLE, DRIFT_TRACK and
STS_ENABLE added), LOOP_RECIP for the drawn carrier, the preamble
first-path tail half a symbol from the reference path, the antenna delay,
the SFD timeout and the interrupt enables. The AGC, the acquisition
threshold, the settle count of the preamble CIR and both first-path
settings are therefore at reset. GAIN_AUTO is set at reset, so the hardware
lowers KI of sets 0 to 2 for N and raises KI of the STS sets by one at
spacing 8. FP_STS_TAIL stays at reset too, which puts the STS tail on the
first 32 taps of the window, ahead of the reference path at the margin of
64 samples.

The noise of each frame is set for a CIR peak-to-noise drawn uniformly from
25 to 35 dB. That figure comes from the channel's truth: the peak of the
summed pulse of the paths against the noise of the pulses of the whole
64-symbol preamble. It is drawn last from the frame's random stream, so the
paths, offset, carrier and layout are those of the earlier runs at the
bench setting (AGC off at code 32, noise for 34 dB on a single path). The
frames run as ``TARGET2_PARTS`` processes (4 by default), each taking every
layout kind, and took 17.3 CPU-minutes in all (10 min 52 s on two
processes).

We group the frames by the STS chips of all segments: short up to 4,096,
middle up to 32,768, long above that. For each pair and class, for each
pair, for each class and for the whole run the report prints:

- the frames and those within 0.2 ppm
- the worst and the RMS error
- the RMS and the largest of the frames' bounds, and the ratio of the RMS
  error to the RMS bound
- the limit of the architecture's rule, ``1.5·sqrt(mean(B²) + q²/12)`` with
  ``B`` the bound of each frame and ``q`` = 2^-16 ppm the LSB of
  CLOCK_OFFSET, and whether the RMS error meets it
- the RMS of the bound with an own phase for the preamble and SFD and for
  the STS, which a fit with an intercept per part can reach at best, and
  the ratio of the RMS error to it
- the frames without STS phase samples (LOOP_STATUS STS_PHASE clear).

A frame that gives no clock offset (not detected, SFD missed, LOOP_STATUS
VALID clear or a failing assertion) is a miss of 0.2 ppm. The report also
gives, per 2-dB band of the truth peak-to-noise, the frames, the misses,
those within 0.2 ppm and the RMS error.

A frame is held to the bound of the whole frame when it has STS phase
samples, and to the bound of its preamble and SFD otherwise. Each pair and
class gives two cases. ``offset.target2_<pair>_<class>`` passes when every
frame of the group is within 0.2 ppm, and ``offset.target2_bound_<pair>_<class>``
when the RMS error meets the limit of the rule. The target holds where it
holds on every class, and a failing case is a miss for that pair and layout
class. ``offset.target2_rx_ts`` fails when a frame's RX_TS is more than two
samples (128 units) from the truth. The run also gives the single-sided ToF
error that the offset error causes, ``e·T_reply/2``, at reply times
``T_reply`` of 50, 100 and 208 µs, which span the replies of the rounds in
``make test-twr``.

The truth of every offset case is the channel's own. The channel runs the
transmitter's time at ``1 + ε`` per receiver sample and turns the baseband
by ``ε·f_c/f_s`` turn per receiver sample, so both follow the definition
``ε = f_remote/f_local − 1`` with no further term, and a channel whose two
offsets differ is refused.

The bound of a frame is the Cramér-Rao bound on the carrier frequency seen
through the pulses that the frame offers. Every nonzero chip of the preamble,
SFD and STS is a pulse at time ``t_k`` in samples. After a filter matched to
the whole channel each pulse has the energy

``E = A²·Σ_n |Σ_i g_i·p((n − d_i)/2)|²``

with A the amplitude, ``g_i`` and ``d_i`` the gain and delay of path i in
samples, and p the chip pulse of the channel model, averaged over the
sampling phase. With the noise variance ``σ²`` per rail plus 1/12 for the
6-bit quantization, the phase of one pulse has the variance ``σ²/E``, and
the frequency in radians per sample has

``var(ω) ≥ σ² / (E·Σ_k (t_k − t̄)²)``

so the bound in ppm is ``sqrt(var(ω))·f_s/(2π·f_c)·10^6`` with ``f_s`` =
998.4 MHz. The drift of the sample clock carries the same offset, but it
adds information only in the ratio of the squared RMS bandwidth of the
pulse to the squared carrier, under 1% at 3.5 GHz, and is left out. The
bound assumes a known channel and known polarities, so no estimate made
from the frame can have a lower RMS error. The loop measures its phase
against the rake's averaged channel estimate and starts only after
acquisition, so it must stay above the bound. The run also prints the bound
of the preamble and SFD alone.

At the target setting the run on seed 1 (two processes) puts 545 of 600
frames within 0.2 ppm. 14 frames give no clock offset, all at a truth
peak-to-noise under 27 dB: 3 are not detected and 11 are detected but miss
the SFD. Over the 586 frames with a result the RMS error is 0.271 ppm, and
the worst is −4.005 ppm at (31, 2) with the shortest STS, +20.54 ppm and
4.93 GHz. Of the 41 frames with a result outside 0.2 ppm, 28 have the
shortest STS. Two frames give RX_TS 1,312 and 1,984 units early
(``offset.target2_rx_ts``). The misses fall with the peak-to-noise:

.. list-table::
   :header-rows: 1

   * - truth peak-to-noise (dB)
     - frames
     - without a result
     - within 0.2 ppm
     - RMS error (ppm)
   * - 25 to 27
     - 127
     - 14
     - 96
     - 0.570
   * - 27 to 29
     - 115
     - 0
     - 111
     - 0.085
   * - 29 to 31
     - 131
     - 0
     - 121
     - 0.169
   * - 31 to 33
     - 109
     - 0
     - 104
     - 0.081
   * - 33 to 35
     - 118
     - 0
     - 113
     - 0.091

The target holds at (31, 4) and (127, 2) with a middle STS, at (63, 4) with
a middle and a long STS and at (127, 2) with a long STS. The rule of the
bound holds only at (127, 2) with a long STS:

.. list-table::
   :header-rows: 1

   * - pair
     - STS
     - frames
     - within 0.2 ppm
     - without a result
     - worst error (ppm)
     - RMS error (ppm)
     - bound, RMS (ppm)
     - limit of the rule (ppm)
     - RMS error over RMS bound
   * - (31, 2)
     - short
     - 34
     - 17
     - 2
     - −4.005
     - 1.066
     - 0.1200
     - 0.1800
     - 8.9
   * - (31, 2)
     - middle
     - 19
     - 17
     - 1
     - +0.251
     - 0.085
     - 0.0268
     - 0.0403
     - 3.2
   * - (31, 2)
     - long
     - 47
     - 43
     - 4
     - +0.032
     - 0.009
     - 0.0042
     - 0.0064
     - 2.0
   * - (31, 4)
     - short
     - 33
     - 24
     - 0
     - −0.457
     - 0.210
     - 0.0661
     - 0.0991
     - 3.2
   * - (31, 4)
     - middle
     - 16
     - 16
     - 0
     - +0.148
     - 0.044
     - 0.0188
     - 0.0282
     - 2.3
   * - (31, 4)
     - long
     - 51
     - 50
     - 1
     - −0.031
     - 0.009
     - 0.0042
     - 0.0062
     - 2.3
   * - (63, 2)
     - short
     - 30
     - 25
     - 0
     - +1.541
     - 0.309
     - 0.0709
     - 0.1063
     - 4.4
   * - (63, 2)
     - middle
     - 24
     - 21
     - 0
     - −0.323
     - 0.126
     - 0.0339
     - 0.0509
     - 3.7
   * - (63, 2)
     - long
     - 46
     - 43
     - 1
     - +0.577
     - 0.101
     - 0.0186
     - 0.0280
     - 5.4
   * - (63, 4)
     - short
     - 36
     - 32
     - 1
     - +0.488
     - 0.142
     - 0.0352
     - 0.0528
     - 4.0
   * - (63, 4)
     - middle
     - 8
     - 8
     - 0
     - −0.066
     - 0.048
     - 0.0189
     - 0.0284
     - 2.6
   * - (63, 4)
     - long
     - 56
     - 56
     - 0
     - +0.039
     - 0.014
     - 0.0049
     - 0.0073
     - 2.9
   * - (127, 2)
     - short
     - 33
     - 31
     - 1
     - −0.234
     - 0.082
     - 0.0382
     - 0.0574
     - 2.1
   * - (127, 2)
     - middle
     - 18
     - 18
     - 0
     - −0.198
     - 0.086
     - 0.0192
     - 0.0287
     - 4.5
   * - (127, 2)
     - long
     - 49
     - 49
     - 0
     - −0.044
     - 0.015
     - 0.0099
     - 0.0148
     - 1.5
   * - (127, 4)
     - short
     - 28
     - 27
     - 0
     - +0.204
     - 0.058
     - 0.0200
     - 0.0300
     - 2.9
   * - (127, 4)
     - middle
     - 24
     - 23
     - 0
     - −0.323
     - 0.083
     - 0.0135
     - 0.0202
     - 6.1
   * - (127, 4)
     - long
     - 48
     - 45
     - 3
     - +0.122
     - 0.025
     - 0.0102
     - 0.0153
     - 2.4
   * - all
     - short
     - 194
     - 156
     - 4
     - −4.005
     - 0.468
     - 0.0672
     - 0.1007
     - 7.0
   * - all
     - middle
     - 109
     - 103
     - 1
     - −0.323
     - 0.089
     - 0.0236
     - 0.0354
     - 3.8
   * - all
     - long
     - 297
     - 286
     - 9
     - +0.577
     - 0.042
     - 0.0099
     - 0.0148
     - 4.3

With ACQ_CFG0 at its earlier reset 0x08034004, the bench setting gave the
same frames 575 of 600 within 0.2 ppm, RMS 0.095 ppm, and RMS errors of 1.9
to 7.0 times the bound.

Per-landing check
-----------------

``make ci`` is the check that ``.ci/run`` calls on every landing. The mutant
rows start first, because they are the longest serial run, and lint,
elaboration, the proofs, the coverage run and the tests that the coverage run
leaves out run beside them. Every test of ``make test`` runs once in it with
the same cases, assertions and limits. The sweeps, the second seeds of
``test-seeds``, ``make formal-range`` and the netlist runs stay outside it
and are listed in the README under Building and testing.

The check must finish within 60 minutes on a two-core machine with an empty
cache and HOME, and we aim at 45. We timed its parts one after the other on
two cores of the shared machine (``taskset -c 0,1``), in a fresh clone with
an empty ccache folder and HOME. The CPU figure of ``make mutants`` is the
busy time of the two cores, and the others come from ``time``.

.. list-table::
   :header-rows: 1

   * - part
     - make target
     - wall
     - CPU
   * - coverage models
     - ``make coverage-build``
     - 12 min 19 s
     - 23.8 min
   * - mutant rows, after the coverage models
     - ``make mutants``
     - 37 min 6 s
     - 73.9 min
   * - lint, elaboration, proofs, coverage run and the tests it leaves out
     - ``make lint elab formal coverage test-chain test-offset``
       ``test-loopback test-twr test-tlm``
     - 13 min 53 s
     - 27.6 min

M85 still ran its whole test in that run and built the ``eu_top`` model for
it (597 CPU-seconds). Its case is named now, and a later run of the row alone
took 6 s, so ``make mutants`` needs about 64 CPU-minutes and the whole check
about 115. A whole ``bash .ci/run`` of the landed tree, in a fresh clone on
two cores (``taskset -c 0,1``) with an empty cache and HOME, then took 49 min
0 s and 98 CPU-minutes, with every check passed and 87 of 87 mutant rows
killed or proved equivalent. That is within the limit of 60 minutes, not yet
the aim of 45.

Most of the mutant time goes into builds, and the tests take 91 CPU-seconds
of the 4,009 that the rows printed. The acquisition bench takes 1,173
CPU-seconds for its 16 rows. Every copy verilates the bench again (about
10 CPU-seconds) and recompiles most of its root class, in which the
acquisition units are inlined, and M47, M48, M63 and M66 recompile all of it
(130 to 190 each). M102 of the timestamp unit recompiles the whole ``eu_top``
model (701). The other 16 ``eu_top`` rows take 23 to 63 each, 621 in all,
and the rows of the other unit benches 4 to 58 each.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults, each applied to a copy of
the tree by ``dv/mutants/run_mutants.py`` and run against the test named in
its row. They are deliberate test bugs and never part of the design. A row
is killed when its test fails; a build error or a wall-clock time-out counts
as a failure of the run, not as a kill. One failing case is enough, so the
runner stops a test at its first failing case that is not a known issue
(``EU_FIRST_FAILURE=1`` for ``dv/check_cases.py``). A failing assertion or
the cycle watchdog of the harness also kills a row.

The ``case`` column names the case that killed the row when its whole test
last ran, and the runner runs that case alone (``EU_CASE`` for
``dv/check_cases.py``, which hands ``--case`` to every program of the test
and counts only that case). When the named case does not kill the row, the
whole test is run before the row is reported, so a change to a test can
slow a row down but never turn a kill into a survivor. An empty column
runs the whole test. ``run_mutants.py --find-cases`` runs every whole test
again, keeps a case only where it kills the row on its own, and writes the
column.

The copies are built like the coverage models (``make coverage-build``, on
which ``make mutants`` depends), and every copy compiles through the object
cache of the tree it came from (ccache in ``$(BUILD)/ccache``). Every
Verilated file is compiled on its own and split at about 3,000 statements,
so a mutant build recompiles only the few files that the fault changes.
The coverage configuration of the ``eu_top`` model keeps every unit out of
line (``dv/coverage/eu_top_units.vlt``), so that a fault changes only its
unit's generated files. A fault that adds or removes a member or a coverage
point of the unit's class still changes the unit's header, which every file
includes through the symbol table, so such a row recompiles the whole model.
In the ``eu_top`` model that costs about 700 CPU-seconds (M102 of the
timestamp unit), in the acquisition bench 130 to 190 (M47, M48, M63, M66).

A test that runs more than one program is taken one program at a time. The
runner builds a program only when the named case reaches it, in the order of
the test, and runs the case through ``dv/check_cases.py`` with that program
alone. ``test-loop`` runs the loop unit bench before its ``eu_top`` program,
and the unit bench holds the cases of every loop row, so these rows never
build the ``eu_top`` model. M84 and M85 change members of the loop's class
and took about 600 CPU-seconds each when they did. Every program is built
once per row, and make is told not to build a phony build target again when
the test runs.

Under ``make mutants`` the runner does not build the unchanged tree, because
``make coverage-build`` has filled the cache (``--cache-filled``). Run on its
own, it builds the unchanged tree first, every test at once. It starts the
rows of the ``eu_top`` model first because they take longest, and prints the
CPU time of each row's build and test. Every command of a row runs under a
small parent that is a subreaper, so the figure includes a program that
``dv/check_cases.py`` stopped at its first failing case. ``dv/mutants/draw.py`` draws the
lines with ``shuf`` and picks each fault from a fixed operator list. The
table is committed before any of its rows is run, and later draws only add
rows.

A surviving row needs a new test or a proof that it is equivalent. A row
whose last column starts with ``eqy`` is proved equal to the original module
by eqy instead of being run. At most two rows may carry a waiver with its
reason in that column, and the runner reports them. M22 casts the 8-bit code
length to 8 bits and is proved equivalent. Two rows are waived. M16
truncates power bit 56, which is always zero because taps are 28-bit signed,
and eqy can't see that bound inside the interpolation module alone. M21
changes the reset value of the sequencer's pending done, which only matters
in the first cycle after reset, when the PLL synchronizer still reads
unlocked and holds the sequencer in abort.

The 30 faults are shared out as below, half in control logic. A unit's
share is drawn when its own tests first pass, and units tested at the top
level use ``test-top``, ``test-txts`` or ``test-round``. Later draws only
add rows. Rows were added when a datapath was rebuilt: acquisition (update
lanes, coarse-offset pairing, the register-file stores and the correlator
negation), the preamble CIR (lane carries, chunk loading, marks and the
commit), the first-path engine (peak-relative floor and code sidelobe) and
the frame timer (the SFD search per chip offset). The round controller got
six rows instead of one when it was built. Later rework added rows for the
acquisition's shared early comparison, pair multiplier and correlator terms
(M61 to M67), the preamble CIR's reached range and pending slots (M70 to
M75), the SFD offset reason and the loop's STS coherence rule (M80 to M86),
the first-path engine's wrapped search, guard and tail differences (M90 to
M97) and the wrapped first path in the timestamp and relay units (M101,
M102). M125 keeps the SFD detector's count of values formed on a channel
estimate from one detection to the next, and only the SFD window cases of
``test-top`` kill it. Rows left the table only where their line is gone: M32, M46, M50 and
M51 with the old early sums and correlator of acquisition, M58 and M59 with
the per-word flags of the preamble CIR, M01 with the register split, whose
fault moved to its new line as M100, and M42 with the wrap mask of the code
sidelobe, which the rotated code made unnecessary. The table holds 95 rows.

.. list-table::
   :header-rows: 1

   * - unit
     - control
     - data
     - drawn
   * - register block
     - 2
     - 1
     - yes
   * - acquisition
     - 1
     - 2
     - yes
   * - receive front
     - 1
     - 1
     - yes
   * - frame timer
     - 1
     - 2
     - yes
   * - preamble CIR
     - 1
     - 2
     - yes
   * - first-path engine
     - 2
     - 3
     - yes
   * - timestamp unit
     - 2
     - 1
     - yes
   * - transmit sequencer
     - 1
     - 1
     - yes
   * - carrier loop
     - 1
     - 0
     - yes
   * - STS generator
     - 1
     - 1
     - yes
   * - STS correlator
     - 1
     - 1
     - yes
   * - ranging arithmetic
     - 0
     - 1
     - yes
   * - relay checker
     - 1
     - 1
     - yes
   * - round controller
     - 3
     - 3
     - yes

Formal
------

``make formal`` proves the blocks where simulation most easily misses a
fault: ordering, nothing lost or duplicated, exact flags and error cases, and
the schedule of a delayed transmission. Each task wraps one block (or two
that meet at an interface) in a harness under ``dv/formal/`` and runs
SymbiYosys with bitwuzla in prove mode, so every proof below is complete by
k-induction for every input sequence. Each harness holds reset in the first
cycle and leaves every other input free, except for the rules that the
specification puts on the block's neighbours. The properties are immediate
assertions, as Yosys reads them. A task that fails, times out after five
minutes or ends undecided prints ``FAIL``.

Order and loss are checked with two chosen entries. The harness picks two
constant data values and two arbitrary pushes that carry them, counts the
entries ahead of each and checks the value when it reaches the head. Each
harness also asserts a few induction lemmas that tie the block's own storage
or sequence state to the model (the chosen word sits at its place in the
FIFO, the staged TX times equal the model's start, the record sequence
points at the lowest slot still due). They are proved like the properties,
but they name internal signals and must follow the RTL when it changes.

.. list-table::
   :header-rows: 1
   :widths: 14 18 40 10 8 10

   * - task
     - block, size
     - properties
     - method
     - k
     - runtime
   * - ``result_fifo``
     - ``eu_result_fifo``, 2 records
     - words leave in push order, each once, a record is taken whole when
       eight places are free after a pop in the same cycle and is otherwise
       dropped with ``overflow`` in the next cycle, LEVEL equals the words
       held and ``empty`` is exact
     - k-induction
     - 4
     - 3 s
   * - ``result_fifo_full``
     - ``eu_result_fifo``, 16 records
     - the same at the shipped size
     - k-induction
     - 4
     - 59 s
   * - ``sts_corr_fifo``
     - ``eu_sts_corr_fifo``, 8 quads
     - quads leave in write order, each once, the two quads of a cycle are
       dropped together when they do not fit, and ``empty`` and the room
       flag are exact
     - k-induction
     - 4
     - 2 s
   * - ``sts_corr_fifo_full``
     - ``eu_sts_corr_fifo``, 256 quads
     - the same at the shipped size
     - k-induction
     - 4
     - 8 s
   * - ``regs_apb``
     - ``eu_regs``
     - a register transfer completes in its second access cycle (in its
       third when the setup phase fell in the last reset cycle), a tap window
       read within five wait states, PSLVERR is set exactly in the cases of
       the APB transfers table (a unit range returns its unit's error), it
       comes only with PREADY and zero PRDATA, an errored write changes
       no register, clears no W1C bit and gives no command, and a record
       dropped by the FIFO sets STICKY.FIFO_OVF until a W1C write clears it
     - k-induction
     - 8
     - 16 s
   * - ``key``
     - ``eu_regs`` with ``eu_sts_gen``
     - every read in the key range returns zero, and two cycles after a CTRL
       write with ZEROIZE the key, KEY_VALID, the AES state, the keystream
       buffer and the counter block are zero
     - k-induction
     - 4
     - 11 s
   * - ``tsr_tx``
     - ``eu_tsr``
     - the counter steps by 256 and loads bits 39:8, a delayed TX starts
       exactly when the counter reaches RMARKER − 128·(P + S)·L·δ − 768 in
       bits 39:8 with the lane of bit 7, a TX that is late at the third cycle
       or meets an RX frame sets TX_LATE and TX_DONE and never starts, and an
       abort or lock loss ends it without a start
     - k-induction
     - 6
     - 3 s
   * - ``tx_seq_port``
     - ``eu_tx_seq``
     - the first chip of a frame leaves three cycles after the start pulse,
       with ``tx_en`` high and lane 0 empty when the start lane is set, and
       ``tx_en`` rises in no other cycle
     - k-induction
     - 6
     - 2 s
   * - ``round_record``
     - ``eu_round_record``, rounds without an abort
     - one round record per slot of the round (the initiator's M slots, the
       responder's OWN_SLOT) in slot order, each with LENGTH 8, none missing
       when the record path goes idle, ranging records only after the
       last round record, and a remote set committed for the slot in hand
       after the record copied its set still valid after the push
     - k-induction
     - 6
     - 7 s
   * - ``round_abort``
     - ``eu_round_record`` with aborts
     - nothing is pushed after an abort, and the commit property of
       ``round_record``
     - k-induction
     - 6
     - 7 s
   * - ``div_small``
     - ``eu_div_iter``, 16/8/8
     - lockstep with long division, as in ``make formal-range``
     - k-induction
     - 60
     - 37 s

The runtimes are those of one ``make formal`` on the shared machine under
load, 2 minutes 50 seconds in all, before the round tasks took the commit
property. ``make formal-range`` keeps the three divider tasks of the
timestamp unit section as a sweep.

The neighbours' rules that the harnesses assume are:

- STS sample FIFO: the second quad of a cycle comes only with the first, and
  a quad is popped only while one is held.
- Register block: the APB master keeps a transfer stable until PREADY, the
  unit ranges answer in the first access cycle, and a tap unit answers once, one or
  two cycles after it first sees the request (the preamble CIR takes one, the
  STS correlator up to P/4).
- Timestamp unit and transmit sequencer: TX_START comes only with a legal
  (L, δ) pair and TX_BUSY clear, TIMER_LOAD only while TX_BUSY is clear, and
  the frame configuration, TX_TIME and TX_LEAD are held while TX_BUSY is
  set, as the lock holds them. The sequencer is started only while idle.
- Round records: START and the record sequence begin only while the record
  path is idle and never together, an abort never comes with the start of the
  sequence, and the round configuration is held while the path is busy.

``round_abort`` found that an abort arriving in a cycle where the record path
sat between two records (the first cycle of S_RECORDS, or the cycle after a
push) did not drop the record that the path picked in that cycle, so that
record was pushed after the round had ended. The record path now starts no
record in an abort cycle, and the harness carries lemmas for the aborted
state (nothing left to push, any record in hand dropped).

The same properties run in every simulation as concurrent assertions of the
bound checkers:

- ``eu_result_fifo_checker``: a word model of the FIFO (``a_level_model``,
  ``a_word_order``, ``a_drop_flagged``).
- ``eu_sts_corr_checker``: a quad model of the sample FIFO
  (``a_fifo_pair_after_quad``, ``a_fifo_empty``, ``a_fifo_room_exact``,
  ``a_fifo_order``).
- ``eu_regs_checker``: the register map (``a_error_exact``,
  ``a_window_request``, ``a_window_ready``, ``a_error_write_no_effect``,
  ``a_error_write_no_command``, ``a_fifo_ovf_sticky``, ``a_sticky_held``,
  ``a_key_reads_zero``, ``a_zeroize_command``), with ``a_zeroize_clears``
  and ``a_key_read_zero`` of ``eu_sts_gen_checker`` for the generator side.
- ``eu_tsr_checker``: a schedule model (``a_start_on_chip``,
  ``a_start_kept``, ``a_late_or_leaves``).
- ``eu_round_checker``: the slots of the round (``a_round_record_order``,
  ``a_round_records_complete``, ``a_ranging_after_round``,
  ``a_no_push_after_abort``, ``a_commit_after_copy_kept``).

The first half of ``tx_seq_port`` runs in simulation as
``a_first_chip_latency`` of ``eu_tx_seq_checker``. The rule that ``tx_en``
rises nowhere else and the empty lane 0 are proved but have no concurrent
form yet. The proofs do not bound the time the record path takes, which
depends on the ranging engine's 193 cycles.

Netlist simulation
------------------

The synthesized netlist of the block comes from ``make synth``, which keeps
the unit hierarchy. Two runs use it, both outside the per-landing check
because they need the flow and a finished synthesis.

``make synth`` also times the netlist with OpenSTA under the block SDC and
fails on a negative setup or hold slack, or when either slack line is
missing from the report. The SDC takes the clocks as ideal and the flops
outside the pins as sitting behind a clock tree as deep as the block's own.
It therefore gives every output a minimum output delay of −20 ps, so an
output must hold for 20 ps after the clock edge.

``make gls-top`` builds the netlist into a Verilator library with the same
ports as the RTL model and links the STS top-level test program against it,
unchanged. Four of its cases are run:

- ``sts_registers``: reset values, field masks and refused accesses of the
  STS and relay registers over APB.
- ``tx_sts_chips``: a (63, 2) frame with an STS is sent, and every chip on
  ``tx_chip`` is compared with the transmit model.
- ``known_delay_medium``: a (63, 2) frame with an STS is received over a
  single path. RX_TS and STS_TS are held against the channel's truth, the STS
  taps against the correlation model, and the relay verdict must be PASS.
- ``relay_overlay_20ns``: the same kind of frame with a relay that overlays
  a copy of the preamble 20 ns early, and the verdict must flag it.

The test reads ports only, so it needs no hierarchy names. The bound checkers
are not part of the netlist, so no assertion runs here. Verilator starts
every flop at zero, as in the RTL tests, so this run does not check reset.
The model takes about 13 minutes to build at ``-j 2`` (Verilator peaks at
3.7 GB), and the four cases took 3.5 and 6.5 minutes in two runs on the
shared machine, 40 to 80 times as long as on the RTL model.

Verilator stalls on the cell instances of the whole netlist. Its inlining
time grows with the square of the number of instances (0.14 s for the 3,231
cells of ``eu_tsr`` and 4.1 s for the 17,565 of ``eu_loop``). Builds of the
block with all 485,135 cells as instances and with only its 65,415 flops as
instances were both stopped in that pass, after 19 and 10 minutes.
``syn/gls_cells.py`` therefore writes every cell out before the build:

- A combinational cell becomes an assignment of the function that the
  primitives of its own ASAP7 model form. ``make gls-top`` first checks all
  167 of these functions against the models in Icarus over every input
  pattern.
- A flop becomes a register loaded on the rising clock edge. The library
  flops are UDPs whose inputs pass through nets that only the specify block
  drives, and Verilator ignores specify blocks.
- The RAM macros stay instances of the simulation models in ``dv/gls/``,
  which follow the platform's own models of the macros: the read data is
  unknown after a cycle without a read (a write cycle of the single-port RAM
  included), and a read of the word written in the same cycle returns the
  old word. The behavioural wrappers give a random word in the same cycles
  in every simulation of the RTL.

``make gls-reset UNIT=eu_top`` runs the same netlist from X in Icarus with the
library's own cell models, including the UDP flops, and the macro models.
Reset is held for four cycles with the inputs at zero and ``pll_lock`` high,
and every output of the block must be known in each of the 32 cycles after
reset. Every output of ``eu_top`` counts as a control output here, because
``prdata`` and ``tx_chip`` are specified as zero while they carry nothing.

.. list-table::
   :header-rows: 1

   * - make target
     - netlist
     - cases
     - result
   * - ``gls-top``
     - synthesized, 487,633 cells
     - the 167 written cell functions, then ``sts_registers``,
       ``tx_sts_chips``, ``known_delay_medium`` and ``relay_overlay_20ns``
     - pass, with the same timestamp errors, first paths and verdicts as
       the RTL model prints for seed 1
   * - ``gls-reset UNIT=eu_top``
     - synthesized, 487,633 cells
     - 8 outputs over 32 cycles after reset
     - pass

Both results are of the netlist of the present ``make synth``, simulated
with the present macro models, whose read data is unknown after a cycle
without a read. The two STS frames print the same lines (timestamp errors,
first paths, verdict) on the netlist as on the RTL model in ``make ci``.

Coverage
--------

``make coverage`` builds the test programs under ``$(BUILD)/cov`` with
Verilator's line and user coverage (``--coverage-line --coverage-user``)
and runs them with the same cases, assertions and time limits as
``make test``. In ``make ci`` this run stands in for ``make test`` of the
tests it covers, and the tests it leaves out run in the plain build, so
every test runs once. ``dv/coverage/eu_coverage.vlt`` turns
line coverage off in the testbench, checker and model files, so only
``rtl/`` is counted, while the cover properties of the checkers still count.
The test makefiles take the options through ``COVERAGE_VFLAGS``,
``COVERAGE_EXE`` and ``COVERAGE_LINK``, which are empty in every other build.

The counters live in the model, and most test programs drop their model
after every case. The link therefore wraps the destructor of the model's
symbol table (``dv/coverage/eu_coverage_hook.cpp``), which adds the counts of
each model to ``coverage/<program>.<pid>.dat`` beside the program.
``verilator_coverage`` merges these files into ``$(BUILD)/cov/coverage.dat``.

A line is a source line of a statement block. A branch is an arm of an
``if``, of a conditional operator or a case item. ``dv/coverage/coverage_report.py``
counts both per unit and for the whole design and fails when:

- the design is below 90% of its lines or of its branches
- a cover point of the table below is missing from the data or never hit
- the data file is missing or empty, or a line of it cannot be parsed
- an exclusion matches no point, or an excluded point was hit.

Units below 90% are listed but do not fail the target. Every exclusion sits
in ``dv/coverage/exclusions.tsv`` with its file, the source text of its first
line, the text of its last line for a range, and its reason. The report finds
the lines by their text, without the indentation, so an exclusion follows its
line through edits above it. A range ends at the first line with the last
text, and every line with the first text starts one. A row whose text is not
in the file fails the report. They are:

- the default arms of state cases whose enum values all have an arm
- the default arms of generated tables whose reachable addresses all have
  an arm, and of the relay threshold write, which only the six listed words
  reach
- an empty delay loop of the receive front
- the constant functions of the register block
- the package functions, which are called only from continuous assignments
  and whose bodies Verilator does not count.

We leave ``test-chain``, ``test-offset``, ``test-loopback`` and ``test-twr``
out of the run. They are the slowest top-level tests, and the figures and
every cover point hold without them except a delayed TX inside an RX frame.
The run therefore adds the one loopback case that starts such a TX
(``tx_inside_rx``). ``test-tlm`` is left out too, because it takes about
107 s of CPU time per seed in the coverage build.
In an earlier run its partial data raised the figures by 0.5 points for
lines and 1.1 points for branches, mostly in the reciprocal table of
acquisition.

The figures below come from ``make coverage BUILD=build -j 4`` on an
eight-core machine shared with other builds. The run took 11 min 38 s and
21 CPU-minutes, the build of the coverage model included.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - acquisition
     - 506 of 568 (89.1%)
     - 259 of 321 (80.7%)
   * - first-path engine
     - 429 of 430 (99.8%)
     - 222 of 227 (97.8%)
   * - receive front
     - 640 of 640 (100%)
     - 241 of 245 (98.4%)
   * - carrier loop
     - 111 of 112 (99.1%)
     - 111 of 112 (99.1%)
   * - preamble CIR
     - 395 of 395 (100%)
     - 171 of 175 (97.7%)
   * - register block
     - 215 of 217 (99.1%)
     - 108 of 108 (100%)
   * - relay checker
     - 210 of 210 (100%)
     - 133 of 133 (100%)
   * - round controller and result FIFO
     - 246 of 246 (100%)
     - 230 of 239 (96.2%)
   * - frame timer
     - 358 of 366 (97.8%)
     - 222 of 223 (99.6%)
   * - STS correlator
     - 254 of 254 (100%)
     - 166 of 167 (99.4%)
   * - STS generator
     - 379 of 379 (100%)
     - 297 of 299 (99.3%)
   * - timestamp unit and ranging arithmetic
     - 154 of 154 (100%)
     - 145 of 145 (100%)
   * - transmit sequencer
     - 71 of 71 (100%)
     - 34 of 35 (97.1%)
   * - top level and wrappers
     - 4 of 4 (100%)
     - 10 of 10 (100%)
   * - design
     - 3,972 of 4,046 (98.2%)
     - 2,349 of 2,439 (96.3%)

All 39 cover points of that run are hit. The relay checker has been
redesigned since, and its row above predates the reads at the preamble
instant. A coverage build of ``make test-relay`` alone, with the options of
``make coverage``, gave it 328 of 328 lines and 195 of 195 branches with
its three default arms excluded, and hit all twelve of its cover points,
the four new ones (``c_sts_short``, ``c_pre_late_pass``, ``c_sfd_missing``
and ``c_end_while_busy``) included. The largest unreached parts of the whole run are:

- the reciprocal table of acquisition, with 58 of its 115 arms, one per code
  length, because the tests use only some code lengths
- the saturation arms of the acquisition chip sums and rake soft values, the
  derotator output, the first-path floor distance, the preamble CIR
  accumulator and the lower bound of the loop integrator
- the clamps of an SFD length programmed outside its range, in SFD detection
  and in the SFD search per chip offset

Cover points
------------

Each point below is a labelled ``cover property`` in the bound checker of its
unit. ``make coverage`` fails when one of them is missing from the data or
never hit. ``c_tap_read_waits``, ``c_locked_write``, ``c_set_meets_clear``,
``c_range_waits``, ``c_sts_read``, ``c_tap_error``, ``c_fit_load``,
``c_sts_last_set``, ``c_tap_moved`` and ``c_gain_short`` were not in the
table of the run above, so no coverage run has held them yet. The unlabelled
cover properties of the round controller are not points of the table.

.. list-table::
   :header-rows: 1

   * - cover point
     - checker
     - event
   * - ``c_rx_done``
     - register block
     - a frame received (RX_DONE)
   * - ``c_rx_timeout``
     - register block
     - no preamble within the RX window (RX_TIMEOUT)
   * - ``c_sfd_timeout``
     - register block
     - SFD missed after a detection (SFD_TIMEOUT)
   * - ``c_sfd_timeout_then_frame``
     - register block
     - an SFD timeout, then a frame received in the same RX window
   * - ``c_sample_gap``
     - register block
     - ``adc_valid`` low after a detection (SAMPLE_GAP)
   * - ``c_pll_loss_tx``
     - register block
     - PLL lock lost during a TX, with its TX done
   * - ``c_pll_loss_rx``
     - register block
     - PLL lock lost while the receiver is not idle
   * - ``c_saturation``
     - register block
     - an event that sets SATURATION in IRQ_STATUS, as every ACC_SAT,
       STS_SAT or LOOP_SAT event does (TAP_SAT is never set, and FIFO_OVF
       does not set SATURATION). The point does not tell the sources apart
       and does not look at STICKY
   * - ``c_arm_error``
     - register block
     - a refused command (ARM_ERROR)
   * - ``c_apb_error``
     - register block
     - an APB transfer that ends with PSLVERR
   * - ``c_tap_read_waits``
     - register block
     - a tap window read, or an access to a unit range, with two or more
       wait states
   * - ``c_locked_write``
     - register block
     - a write to the frame configuration, the code table or the SFD
       pattern while a frame is active
   * - ``c_set_meets_clear``
     - register block
     - an interrupt event in the cycle of a W1C write that clears its bit
   * - ``c_range_waits``
     - register block
     - an access to a unit range that completes one cycle after its select
   * - ``c_sts_read``
     - register block
     - an STS tap read through the tap window that ends without an error
   * - ``c_tap_error``
     - register block
     - a preamble tap read refused by the preamble CIR
   * - ``c_tx_late``
     - timestamp unit
     - a delayed TX refused as late
   * - ``c_tx_late_in_rx``
     - timestamp unit
     - a delayed TX refused as late while an RX frame is received
   * - ``c_tx_abort``
     - transmit sequencer
     - ABORT while a transmission is running
   * - ``c_slip_skip``
     - receive front
     - a cycle with a skipped sample (positive drift)
   * - ``c_slip_hold``
     - receive front
     - a cycle with an invalid lane (negative drift)
   * - ``c_loop_saturation``
     - carrier loop
     - the loop saturates (LOOP_SAT)
   * - ``c_fit_load``
     - carrier loop
     - the slope of the frame fit loaded into the integrator
   * - ``c_sts_last_set``
     - carrier loop
     - an STS block taken with gain set 5
   * - ``c_clamped_result``
     - frame fit
     - a fitted slope clamped to 40 bits
   * - ``c_clear_aborts``
     - frame fit
     - a clear while the solve runs
   * - ``c_full_part``
     - frame fit
     - a sample dropped because its part is full
   * - ``c_zeroize_active``
     - STS generator
     - ZEROIZE while a sequence is generated
   * - ``c_sts_saturation``
     - STS correlator
     - a saturated STS tap or sum
   * - ``c_sts_abort``
     - STS correlator
     - an abort while the correlator owns the STS
   * - ``c_tap_moved``
     - STS correlator
     - the STS reference tap chosen at a candidate other than ``w``
   * - ``c_verdict_pass``
     - relay checker
     - a verdict with PASS
   * - ``c_fail_fp_diff``
     - relay checker
     - the first-path difference check fails
   * - ``c_fail_peak``
     - relay checker
     - the STS gain check fails
   * - ``c_fail_early``
     - relay checker
     - the early-energy check fails
   * - ``c_fail_power``
     - relay checker
     - the power-ratio check fails
   * - ``c_no_sts_fp``
     - relay checker
     - a verdict with NO_STS_FP
   * - ``c_low_gain``
     - relay checker
     - a verdict with LOW_GAIN
   * - ``c_aliased``
     - relay checker
     - a verdict with ALIASED
   * - ``c_sts_short``
     - relay checker
     - a verdict with STS_SHORT
   * - ``c_gain_short``
     - relay checker
     - a job's verdict with GAIN_SHORT, a layout whose pulses can't lift
       the STS peak to MIN_PNR
   * - ``c_pre_late_pass``
     - relay checker
     - a passing verdict with PRE_LATE
   * - ``c_sfd_missing``
     - relay checker
     - a verdict with SFD_MISSING
   * - ``c_end_while_busy``
     - relay checker
     - a frame end while a job runs
   * - ``c_end_done``
     - round controller
     - a round ends with END 1 (done)
   * - ``c_end_cmd_abort``
     - round controller
     - a round ends with END 2 (ROUND_CMD abort)
   * - ``c_end_ctrl_abort``
     - round controller
     - a round ends with END 3 (CTRL ABORT or ZEROIZE)
   * - ``c_end_pll_loss``
     - round controller
     - a round ends with END 4 (PLL lock lost)
   * - ``c_end_poll_late``
     - round controller
     - a round ends with END 5 (Poll TX late)
   * - ``c_end_no_poll``
     - round controller
     - a round ends with END 6 (no Poll received)
   * - ``c_record_missed``
     - round controller
     - a record pushed with MISSED set
   * - ``c_record_ranging``
     - round controller
     - a record pushed by a commit after the round (RANGING)
   * - ``c_fifo_full``
     - result FIFO
     - the FIFO is full (four records at the size of ``test-result-fifo``,
       16 in ``eu_top``)
   * - ``c_fifo_overflow``
     - result FIFO
     - a record dropped by a full FIFO
   * - ``c_fifo_push_pop``
     - result FIFO
     - a push and a pop in the same cycle
   * - ``c_fifo_empty_pop``
     - result FIFO
     - a pop of the empty FIFO

Not run yet
-----------

``make pnr`` and ``make gls-reset`` run one unit at a time outside the
per-landing check, and only the units named in the README have been run.
Targets 1, 2 and 3 are missed at the target setting and stand in the
known-issues list with their figures.
