Design review findings
======================

The plan was reviewed before any RTL was written, by reviewers who worked
concrete cases through it. A second reading of the plan against the
requirements added the cases C1 to C6, and a later change to the
preamble accumulator added C7. After the first full build missed targets 2
and 3, the relay checker, the clock-offset rule and the counting of both
targets were amended, and a reading of the amended plan for failures
between its parts added D1 to D5, and a reading of the whole-frame
clock-offset fit and the layouts that the checker can't judge added D6 to
D10. Every finding below holds for the plan
as it was read, and the fix is part of the specification. The last column
names the test or run that shows the fix, or says plainly that it does not
exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - The frame origin sits after the tracked peak, so adding the CIR index
       as a positive delay puts the RX timestamp one symbol late, and STS
       pulse times counted from the frame boundary come D0 samples late.
     - serious
     - Reference path and frame origin defined. A path at index i has its
       RMARKER at T(B) + (i − N)·64.
     - ``test-loopback`` (compose and known-delay cases) and ``test-top``
       (loopback cases) on a few pairs, ``sweep-loopback`` and
       ``sweep-top`` at every legal (L, δ). STS half: ``test-sts-top``
       ``known_delay_*`` and ``sweep-sts-top`` layout cases check the STS
       timestamp against the channel's delay. They fail where the STS first
       path lands on a polarity sidelobe, a listed known issue.
   * - R2
     - Whole-sample slips leave the accumulated CIR at the mean timing
       error while RMARKER carries the error of the moment, about 290 ps
       RMS at 20 ppm over 56 symbols.
     - serious
     - Fractional timing interpolator driven by the drift phase, phase at
       the boundary added to the RX timestamp.
     - ``test-loopback``: ``sco_*`` and ``sco_wrap_*`` at +20 and −40 ppm
       at (127, 4) and (31, 16) with DRIFT programmed, and
       ``sco_no_drift_p20_127_4``. ``sweep-loopback``: ``sco_sweep`` from
       −40 to +40 ppm, 192 frames, one SFD miss listed as a known issue.
       With the loop driving the drift: ``sweep-offset`` over −40 to +40 ppm
       on six pairs and 4,096-symbol preambles at ±40 ppm, and
       ``sweep-target1-offset`` (55.9 ps RMS over 504 frames).
   * - R3
     - At δ = 2 and odd L, two even/odd banks cannot take four addresses
       that straddle the symbol wrap in one cycle.
     - serious
     - Eight banks interleaved by address modulo 8.
     - ``test-pcir``: ``slips_*`` at (127, 2), (31, 2) and (15, 2) at every
       origin phase with skips and invalid lanes across the wrap, and
       ``repeated_skips_*``
   * - R4
     - An STS counter block advanced per event drifts apart between
       initiator and responders.
     - serious
     - Counter block from round base and schedule index.
     - ``test-twr``: ``round_2slot``, ``missed_response`` and
       ``false_detection`` check the STS chips of every TX frame at the port
       against STS_CTR + B·i and STS_CTR after the round, and
       ``sweep-twr``: ``slots8`` with eight responders
   * - R5
     - A 64-chip early first-path span wraps onto the previous symbol's
       peak at (31, 2).
     - serious
     - Span min(64, Lδ − guard), back-search bound clamped below N.
     - ``test-acq``: ``early_trailing_*`` and ``early_leading_*`` at
       (31, 2) and (15, 2). ``test-relay``: R5 cases on the 128-tap window.
       ``sweep-sts-top``: ``r5_benign`` counts false flags at (31, 2) and
       (15, 2) with STS spacing 4: 12 of 99 and 25 of 43 frames not passed,
       listed as a known issue (the STS sidelobe and strong-reflection
       weaknesses, not the span).
   * - R6
     - Accumulator contents after reset or an aborted frame leak into the
       next CIR.
     - serious
     - Written flag per word, cleared in one cycle.
     - ``test-pcir``: ``reset_mid_accumulation``,
       ``abort_mid_accumulation``, ``random_initial_state``. ``test-top``:
       loopback with a reset in mid-accumulation and ``abort_preamble_*``. ``test-loopback``:
       ``pll_loss_rx``.
   * - R7
     - Under a preamble-only advance the SFD arrives on the genuine path
       and a soft value at the tracked offset is near zero.
     - serious
     - Rake soft values over a span weighted by the channel estimate.
     - ``test-acq``: ``advance_overlay_*`` and ``advance_replace_*``
       (acquisition only). ``sweep-sts-top``: ``relay_target`` counts SFD
       detections and flags over 489 overlay relays: 248 lose the SFD when
       the copy is the strongest path, listed with C2.
   * - R8
     - Tap writes into the single-port RAM after each block stretch
       correlation to 5,248 cycles.
     - serious
     - 32-tap shadow register.
     - ``test-pcir``: ``corr_cycles_*``, at most 4,383 cycles from the last
       SFD decision to the last tap. ``test-twr``: ``latency_128_4``, the
       record 4,394 cycles after the Final at (128, 4) with one 1,024-chip
       STS segment and gap 0.
   * - R9
     - A reflection longer than a 60-sample symbol aliases ahead of the
       first path.
     - serious
     - STS CIR shows the channel length, aliasing reason.
     - ``test-loopback``: ``long_echo_15_2`` (preamble half).
       ``test-sts-top`` and ``sweep-sts-top``: ``r9_long_echo_15_2``
       (ALIASED set, verdict not passed, at STS spacing 8 because the echo
       lies outside the 128-tap window at spacing 4). ``test-relay``: R9
       cases on synthetic taps.
   * - R10
     - An RMARKER on an odd chip never matches a counter stepping by 256.
     - minor
     - Compare bits 39:8, bit 7 selects the lane.
     - ``test-txts``: ``frame_*_even``, ``frame_*_odd``, ``late_boundary``
       and ``late_past``
   * - R11
     - δ = 64 is never legal, and two writes can pass through an illegal
       pair.
     - minor
     - δ from 2 to 32, pair checked at arm.
     - ``test-regs``: ``arm_pairs``
   * - R12
     - Accumulator and STS taps overflow by one step at the extremes.
     - minor
     - Samples clamped to ±127, accumulation stops at 4,128 nonzero
       symbols.
     - ``test-pcir``: ``full_scale_longest_no_sat``,
       ``full_scale_negative_no_sat``, ``forced_overflow_sat``.
       ``test-sts-corr``: the longest STS at full scale and +40 ppm without
       saturation and a forced saturation. ``sweep-sts-top``:
       ``r12_full_scale``.
   * - R13
     - A responder's TX could start inside the Poll it is receiving.
     - minor
     - TX refused with the late flag inside an RX frame.
     - ``test-loopback``: ``tx_inside_rx``
   * - R14
     - A back-search that reads the tap RAM tap by tap searches a RAM.
     - minor
     - Streaming first-path engine with a crossing map.
     - ``test-fp``: every case against the bit-true model
   * - R15
     - "tx_en dropped at once" on PLL loss contradicts the synchronizer.
     - minor
     - Bound of synchronizer latency plus one cycle.
     - ``test-txts``: ``pll_loss``
   * - R16
     - An initiator's record cannot wait for the phone's remote values.
     - minor
     - Records carry every ToF the present values allow.
     - ``test-twr``: ``round_1slot`` and ``round_2slot`` commit the
       responder's values before the Final and the initiator's after the
       round, and check the ranging record against the model
   * - C1
     - After an SFD timeout, search resumes without a new arm, so a second
       detection finds the written flags set and adds onto the dropped
       frame's sums, leaving a ghost path about 10 dB above the real one.
     - serious
     - Written state (now the reached range of C7), delayed-sample
       validity and symbol count cleared at every detection.
     - ``test-pcir``: ``sfd_missed_redetect_search`` and
       ``sfd_missed_redetect_direct``. ``test-loopback``: ``sfd_missed``.
       ``test-top``: ``sfd_timeout_open_*``.
   * - C2
     - An attacker who advances the preamble and leaves no genuine copy
       trains the channel estimate only at the advanced offset, so the
       later SFD gives a noise soft value and the frame is lost without a
       verdict.
     - serious
     - SFD correlation per chip offset of the span, the strongest used.
     - The frame timer searches for the SFD at chip offsets 0 to 31 after the
       reference path (frame timer section, SFD search per chip offset), and
       ``test-sfd-offset`` holds the search to its model. The offset goes to
       the relay checker, whose SFD_LATE reason fails a verdict when that
       path lies later than the preamble first path by more than the
       first-path threshold (``test-relay``: ``sfd_late_c2`` and its
       neighbours). ``test-sts-top``: ``relay_replace_3ns`` and
       ``relay_replace_20ns`` are flagged, and ``c2_sfd_late_5ns`` and
       ``c2_sfd_late_20ns`` must be flagged with SFD_LATE. The search still
       places the SFD path about one chip early, a weakness in the
       known-issues list.
   * - C3
     - A slip between RMARKER and the frame boundary shifts the RX
       timestamp by one sample when the phase at RMARKER is combined with
       the time of the boundary.
     - serious
     - Phase latched with the boundary sample itself.
     - the frame timer checker's ``a_boundary_time`` in every simulation.
       ``test-loopback``: ``sco_wrap_*`` (a wrap 23 to 25 samples before B)
       and ``sco_wrap_scan_*`` (a wrap in every raw slot within six samples
       of B).
   * - C4
     - With the origin D0 after the code start, each accumulated frame
       holds parts of two code symbols weighted by one decision, which
       loses 3.7 dB at (31, 2) over an alternating SFD.
     - serious
     - Samples delayed by D0 ahead of the accumulator, so a commit covers
       one code symbol and takes its own decision.
     - ``test-pcir``: ``d0_decisions_*``, the peak at N − D0 within
       0.01 dB of the coherent sum
   * - C5
     - A late echo of the genuine frame makes the checker report aliasing
       instead of a relay, hiding a preamble advance.
     - serious
     - Aliasing is reported in addition to the relay reasons, and such a
       verdict never passes.
     - ``test-relay``: C5 cases on synthetic taps. ``test-sts-top``:
       ``c5_relay_late_echo`` (a 20 ns relay with a late echo keeps its
       relay reason beside ALIASED). The relay checker's bound checker
       asserts that ALIASED never comes with PASS.
   * - C6
     - Remote values of an earlier round combine with a later round's
       timestamps into a plausible but wrong distance.
     - serious
     - Remote values committed with a round number and used only for that
       round and slot.
     - ``test-twr``: ``stale_remote`` (a set of an earlier round is never
       used) and ``replaced_remote``
   * - C7
     - The written flags were replaced by a reached range (first and last
       address since the detection). With δ = 2 and odd L, two skips in one
       cycle across the frame wrap put two pairs of requests in one bank,
       and a single pending slot would drop the second.
     - serious
     - Two pending slots. The range relies on a skip passing over exactly
       one address, which the frame timer guarantees and its checker
       asserts.
     - ``test-pcir``: ``double_skip_wrap_L31_d2`` and
       ``double_skip_wrap_L15_d2``, plus the C1 and R6 cases above on the
       new accumulator
   * - D1
     - With the shortest STS (256 pulses at spacing 4), a floor that the
       polarity sidelobes never cross lies about 14 dB under the strongest
       path. A benign direct path 16 to 20 dB under a reflection is found by
       the preamble but not by the STS, and the first-path difference flags
       a relay.
     - serious
     - The STS noise of the first-path engine includes the sidelobe level,
       and the relay checker's depth rule compares the preamble first path
       with what that floor lets the STS confirm. Below it the checks that
       need it are not evaluated, STS_SHORT is set, and the verdict does not
       pass and names no relay.
     - ``test-relay``: ``sts_short_direct_18db_d1`` and the depth-rule
       edges. ``test-sts-top``: ``d1_weak_direct_sts1k``, and
       ``late_preamble_fp_reflection`` for the long STS, where the STS finds
       a direct path 20 dB under a reflection that the preamble misses and
       the frame passes with PRE_LATE. ``sweep-target3`` runs every form at
       the shortest STS as well.
   * - D2
     - A preamble copy 15 dB under the strongest path, 20 ns early, with
       random-polarity STS pulses at the same advance. The incoherent STS
       energy at the copy's instant matches the preamble's prediction, so a
       power-only comparison at that instant passes with RX_TS 20 ns early.
     - serious
     - The STS gain check holds the STS peak and floor to what the preamble
       and the pulse count predict. At the preamble instant the STS tap must
       stand above its own taps at whole pulse spacings by the gain of its
       pulse count, on the late side when no early neighbour is inside the
       window.
     - ``test-relay``: the spacing-rule cases at spacings 4 and 8 and
       ``spacing_copy_near_window_start_d2``. ``test-sts-top``:
       ``d2_combined_127_4``. ``sweep-target3``: the combined form, under
       the rule that no frame passes with RX_TS advanced.
   * - D3
     - A relay on its own oscillator, or with an advance past the SFD search
       span, leaves an acquired frame with no STS path or no SFD, and the
       frame ended with no verdict. The harness never sent either.
     - serious
     - Every acquired frame ends with a verdict word and RELAY_DONE, with
       SFD_MISSING when no SFD came and NO_STS_FP when no STS path was
       found. The harness gives the relay its own oscillator in half of the
       trials and draws advances across the whole symbol.
     - ``test-relay``: the frame-end verdicts, idle and behind a job.
       ``test-sts-top``: ``d3_relay_15ppm`` and ``d3_advance_300ns``.
       ``test-round`` and ``test-twr`` (``sfd_timeout``): the verdict of a
       missed slot in the round record. ``sweep-target3``: the replace form.
   * - D4
     - Target 2 counted on the long STS alone would pick the layout that
       passes, and a frame whose STS phase samples fail the coherence rule
       would report a raw integrator value.
     - serious
     - Target 2 is measured over STS layouts drawn per frame, the shortest
       included, per pair and layout class beside the phase-noise bound.
       Without coherent STS phase samples, the smoothed preamble estimate is
       loaded into the integrator at the end of the frame and becomes the
       frame's offset.
     - ``sweep-target2`` (600 frames, short version ``target2_short`` in
       ``test-offset``). ``test-offset``: ``incoherent_sts_127_4``.
       ``test-loop``: ``sts_fallback``.
   * - D5
     - Counting the overlay form by attacker level counts frames whose
       preamble first path stayed genuine as misses, and leaves out frames
       at lower levels whose first path did move onto the copy.
     - serious
     - The overlay form is held to 99% on every frame whose preamble first
       path moved onto the copy, at any level, and the other frames are
       reported.
     - ``sweep-target3``: the overlay form, counted that way.
       ``test-sts-top``: ``d5_overlay_below_strongest``.
   * - D6
     - At (31, 2) with an 8-symbol SFD and one 1,024-chip STS at spacing 8,
       weighting each phase sample of the clock-offset fit by its energy
       misweights the STS against the preamble by a factor that moves with
       the code length, the requantization shift, the block length and the
       signal power. A 10 times misweight gives 1.47 times the bound.
     - serious
     - Each sample's weight is its energy over its own noise variance. The
       frame fit measures the noise of each part from its own samples
       (``w·e²``) and scales the part by ``n/V``.
     - ``test-loop``: ``fit_weights`` (listed, within 0.84 and 0.58
       deviations of an oracle fit against the 0.5 asked).
       ``test-loop-fit``: the weight cases. ``sweep-target2``: the ratio to
       the bound per class at both spacings.
   * - D7
     - The preamble phase is measured against the rake's channel estimate
       and the STS phase against one reference tap, so the fit sees a phase
       step at the first STS block. A step of 0.5 rad biases the slope by
       about 0.44 ppm at 6.5 GHz.
     - serious
     - The rake estimate freezes when the preamble CIR starts to
       accumulate, so every later preamble and SFD sample shares one
       reference that does not follow the phase. The STS part gets its own
       intercept in the fit.
     - ``test-loop``: ``fit_phase_step``. ``test-offset``:
       ``tap_phase_63_4`` (reference tap 1.42 rad from the combined phase).
   * - D9
     - With 4 × 131,072 chips the bound falls under the rounding of an
       integrator in NCO units, and the second-order difference between
       ε and ε/(1 + ε) at 40 ppm alone is about four times the bound.
     - serious
     - The rule is 1.5 times the root of the bound's mean square plus
       q²/12. The integrator keeps 16 bits below the NCO word, and the fit
       loads it at that resolution. The clock offset is defined exactly as
       ε = f_remote/f_local − 1.
     - ``test-loop``: ``offset_definition`` at ±40 ppm.
       ``sweep-target2``: the long class.
   * - D10
     - The plan said that the SFD and STS bring the short codes within
       target, but the shortest STS adds only about four symbols' worth of
       pulses at L = 31, and about 18% of such frames at low carriers stay
       over 0.2 ppm at the bound.
     - minor
     - The plan says which layouts reach the target, and the rest are
       listed with their own bound.
     - ``sweep-target2``: the bound of every miss in its report and in the
       known issues.
   * - D8
     - Target 3 run at the shortest legal STS (one 1,024-chip segment at
       spacing 8, 128 pulses), where the checker was taken to be unable to
       pass, fails every benign frame by construction.
     - serious
     - Target 3 runs at one 1,024-chip segment at spacing 4. A layout whose
       pulse count can never lift the STS peak to MIN_PNR over the STS noise
       ends with STS_SHORT and no gain or relay reason, and the relay
       section lists those layouts. At the reset MIN_PNR of 16 that is no
       legal layout: 128 pulses let the peak stand up to 64 over the noise,
       and a clean single path passes there.
     - ``test-relay``: ``sts_short_layout_128_d8``,
       ``sts_short_layout_128_advanced_d8`` (MIN_PNR 65),
       ``layout_128_judged_at_reset`` and ``edge_min_pnr_layout_d8`` (the
       verdict changes from judged to STS_SHORT between MIN_PNR 64 and 65).
       ``test-sts-top``: ``d8_sts_short_128``, a clean single path at
       MIN_PNR 65 and at reset.
       ``sweep-sts-top``: ``layout_1x1_s8_g256_8_m64`` passes at reset.
