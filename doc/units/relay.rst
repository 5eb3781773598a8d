Relay and integrity checker
===========================

The relay checker (``eu_relay``) compares the preamble and STS first paths
of a frame on the reference path's time scale and checks that the STS
channel agrees with the preamble channel. An attacker can predict and
advance the preamble but not the STS polarities, so a relay shows up as a
preamble path ahead of the STS path, as an STS peak weaker than the
preamble predicts, or as energy ahead of the STS first path. We run four
checks, each with its own thresholds and its own evaluated and failed bit,
and an aliasing rule that judges whether the preamble CIR can be trusted.
When the frame timer found the SFD by its search per chip offset, a fifth
reason (SFD_LATE) compares the path that carried the SFD with the preamble
first path.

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
     - streaming pass over the STS taps for the early energy and aliasing

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - use
   * - ``fp`` (``eu_fp_res_if.snk``)
     - preamble result (``src`` = ``CIR_PRE``) and STS result (``CIR_STS``)
   * - ``rx_time`` (``eu_rx_time_if.snk``)
     - ``boundary`` and ``boundary_time`` give T(B), ``rx_abort`` drops the job
   * - ``facts`` (``eu_relay_if.relay``)
     - ``sts_done``, lead ``w``, ``pulses`` and ``acc_syms``, and from the
       frame timer ``sfd_offset_hit`` and ``sfd_offset``
   * - ``rd`` (``eu_sts_rd_if.user``)
     - reads of the STS taps
   * - ``bus`` (``eu_reg_bus_if.unit``)
     - the range 0x0380 to 0x03FF
   * - ``csr`` (``eu_csr_if.relay``)
     - ``frame_cfg``, ``sts_cfg.spacing8``, ``ts_cfg.rx_ant_dly``, ``code``,
       ``relay_busy`` and ``relay_done``

Operation
---------

The unit keeps the last preamble result and the T(B) of the last boundary
at all times. A preamble result counts for a frame when it arrived after the
previous verdict, so it may come before ``sts_done`` or between
``sts_done`` and the STS result.

``sts_done`` starts a job. The unit samples ``lead``, ``pulses``,
``acc_syms``, ``sfd_offset_hit``, ``sfd_offset``, N
(``frame_cfg.sym_samples``) and the window size (256 taps with
``sts_cfg.spacing8``, else 128), raises ``relay_busy`` and counts the
code weight, which is the number of elements among the first L
(``frame_cfg.code_len``) that are ``01`` or ``11``, four elements a cycle.
When the STS result arrives the unit forms the reference-scale times, runs
the products below, makes the tap pass if the STS job found a path, forms
the scaled energy, and writes every result register in one cycle.
``relay_done`` pulses in that cycle and ``relay_busy`` falls with it.
Another STS result that arrives while no job waits is ignored.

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
   a·2^k    = (a.m, a.e + k), zero stays zero
   a < b    = b not zero and (a zero, or a.e < b.e,
              or a.e = b.e and a.m < b.m)

Each ⊗ truncates, so a scaled product lies at most about 2^−14 below the
exact one per factor. Because of the truncation the grouping matters, and
the values are formed exactly as follows:

.. code-block:: text

   Q      = S(acc_syms) ⊗ S(weight)
   M2     = S(pulses) ⊗ S(pulses)
   Q2     = Q ⊗ Q
   A_pk   = S(P_pre_peak) ⊗ M2          B_pk = S(P_sts_peak) ⊗ Q2
   A_fp   = S(P_pre_fp) ⊗ M2            B_fp = S(P_sts_fp) ⊗ Q2
   R_pk   = S(PEAK_FRAC) ⊗ A_pk
   R_lo   = S(POWER_LO) ⊗ B_fp          R_hi = S(POWER_HI) ⊗ B_fp
   T_gain = S(MIN_PNR) ⊗ S(noise)
   T_alias = S(ALIAS_MULT) ⊗ S(noise)
   E_lim  = (S(EARLY_MULT) ⊗ S(noise)) ⊗ S(n)

``noise`` is the STS result's noise floor, ``P`` are the peak and
first-path powers of the two results (taken as 0 without a preamble result)
and ``n`` is the number of taps in the early region.

Per-pulse normalisation
~~~~~~~~~~~~~~~~~~~~~~~

A path of amplitude ``a`` per pulse and sample gives an STS tap of
``a·pulses``, because every pulse adds one sample with its polarity removed.
The preamble accumulator holds ``a·acc_syms`` per code element, and the
cyclic correlation sums L elements weighted by ±1 or 0 with no shift, so
the preamble tap is ``a·acc_syms·weight`` (a correlation gain of 1). The
STS peak that the preamble predicts is therefore

``P_pre · pulses² / (acc_syms · weight)²``

and ``A/B`` above is the preamble-to-STS power ratio per pulse. This holds
only while the front gain is the same for the preamble and the STS.

Tap pass
~~~~~~~~

With ``t_fp = floor(g / 64)`` the STS first-path tap:

.. code-block:: text

   region_hi   = max(0, t_fp − EARLY_GUARD)           (exclusive)
   region_lo   = max(0, region_hi − EARLY_LEN)
   alias_limit = t_fp + max(0, N − ALIAS_GUARD)

The pass reads the taps from ``region_lo`` to ``region_hi − 1`` and then
those from ``alias_limit + 1`` to the last tap of the window, in increasing
order, one read at a time. No other tap is read, and with N of 512 or more
the second part is always empty. Each tap's power ``P = I² + Q²`` is
exact. The energy ``E`` is the exact sum over the region. A tap after
``alias_limit`` crosses when ``not (S(P)·2^4 < T_alias)``. A read answered
with ``err`` ends the pass. The pass is skipped when the STS job found no
path.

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
     - ``gap > FP_DIFF``
   * - 1
     - STS peak
     - ``B_pk·2^8 < R_pk``, the STS peak is below PEAK_FRAC/256 of the
       predicted peak
   * - 2
     - early energy
     - ``E_lim < S(E)·2^4``, the region holds more than EARLY_MULT/16 times
       the noise floor per tap
   * - 3
     - power ratio
     - ``A_fp·2^4 < R_lo`` or ``R_hi < A_fp·2^4``, the first-path power
       ratio per pulse is outside POWER_LO/16 to POWER_HI/16

The peak check uses the peak powers and the power-ratio check the
first-path powers, so a relay that rebuilds the strongest path but not the
first one is still caught by the power ratio.

Evaluation
~~~~~~~~~~

.. code-block:: text

   NO_STS_FP = not sts.found
   LOW_GAIN  = sts.found and S(P_sts_peak) < T_gain
   sts_ok    = sts.found and not LOW_GAIN
   pre_ok    = a preamble result came since the last verdict and pre.found
   scale_ok  = acc_syms ≠ 0 and weight ≠ 0 and pulses ≠ 0
   read_ok   = no tap read was answered with err

   evaluated[0] = sts_ok and pre_ok
   evaluated[1] = sts_ok and pre_ok and scale_ok
   evaluated[2] = sts_ok and region_hi > region_lo and read_ok
   evaluated[3] = sts_ok and pre_ok and scale_ok
   failed       = evaluated and the rule of each check
   ALIASED      = sts.found and read_ok and a tap after alias_limit crosses
   SFD_LATE     = sfd_offset_hit and late > FP_DIFF
   PASS         = evaluated = 1111 and failed = 0000 and not ALIASED
                  and not SFD_LATE

SFD_LATE needs no STS result, so it is judged with NO_STS_FP and LOW_GAIN
as well. It covers a relay that sends only the preamble, advanced, and
leaves no genuine preamble on the air (review case C2). Acquisition then
tracks the attacker's copy, the rake's channel estimate holds no genuine
path, and the SFD is found only by the search per chip offset, on the
genuine path. The STS of such a frame may also fail to give a path,
because the genuine STS lies away from the reference tap (see the loop
section, STS reference sum). When the rake finds the SFD, ``sfd_offset_hit``
is low and SFD_LATE stays clear. The search covers offsets up to 31 chips,
so a genuine path further behind is not seen by this reason. In the frames
we ran it placed the SFD path up to two chips early (``make test-sts-top``,
cases c2_sfd_late_5ns and c2_sfd_late_20ns), so an advance of a few
nanoseconds can go without SFD_LATE and is left to the other checks.

ALIASED is judged at low gain as well, and it never clears a failed bit. A
verdict with ALIASED never passes, because a delayed copy of the genuine
signal is enough to make the STS channel look long (review case C5). With
ALIASED set the RX timestamp of the frame is unreliable.

Registers
---------

The thresholds are RW and reset as below. A write while ``bus.locked`` is
high gets err and has no effect, and reads are always allowed. Writes honour
the byte strobes. The results at 0x03C0 to 0x03E0 are read only, and a
write gets err. Every other address of the range, and any address that is
not a multiple of four, gets err.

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
     - 0x00000064
   * - 0x0394
     - RELAY_ALIAS
     - RW
     - 0x000010FF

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
     - time units the STS first path, or the path of an SFD found by the
       search per chip offset, may lie after the preamble first path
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
     - limit of the mean region power over the noise floor, 1/16 steps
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
     - lowest STS peak-to-noise power ratio for the checks
   * - RELAY_ALIAS
     - 7:0
     - ALIAS_MULT
     - aliasing crossing over the noise floor, 1/16 steps
   * -
     - 15:8
     - ALIAS_GUARD
     - samples taken off N for the aliasing limit

RELAY_PRE_FP and RELAY_STS_FP hold PRE and STS as 32-bit two's complement.
STS_FP has the PRE_FP layout with ``g``, the STS peak index and the found
bit, the three powers are the STS result's powers shifted right by 25, and
STS_TS_LO and STS_TS_HI hold TS.

Suggested settings
------------------

The reset values are the settings we suggest for the benign-versus-relay
separation:

- FP_DIFF of 128 (two samples, about 60 cm). Both first paths come from
  the same channel and are interpolated to well under a sample at the
  peak-to-noise that MIN_PNR allows, so a benign gap stays far below this.
  An advance smaller than two samples is not flagged. The same limit
  applies to SFD_LATE, where the SFD path is known to one chip, so an SFD
  path two chips after the reference path is flagged when the preamble
  first path lies less than two samples after the reference path.
- PEAK_FRAC of 64 (−6 dB) and a power band of 0.25 to 4 (±6 dB). The
  per-pulse ratio of a benign frame is 1 up to noise and wrong preamble
  decisions,
  while an attacker who can't predict the STS polarities leaves the STS
  peak far below the preamble's prediction.
- EARLY_LEN of 16, EARLY_GUARD of 8 and EARLY_MULT of 4.0. The guard keeps
  the chip pulse's own precursors (1.5 and 2.5 chips ahead) out of the
  region. Sixteen noise taps sum to a chi-square value with 32 degrees of
  freedom, which exceeds four times its mean with a probability far below
  10^−9.
- MIN_PNR of 100 (20 dB), below which the STS first path itself is not
  reliable enough to judge a relay.
- ALIAS_MULT of 255 (15.9, 12 dB) and ALIAS_GUARD of 16. A noise tap
  crosses with a probability of about e^−16 (10^−7), so the at most 211
  taps that a pass reads past the limit at N = 60 give a false ALIASED in
  about 2·10^−5 of the frames. At 8.0 the figure would be 7 %. A 110 ns
  reflection at (15, 2) (review case R9) lies 110 samples after the first
  path, beyond the limit of 44, and is flagged when it stands 12 dB above
  the noise and falls inside the STS window.

Timing
------

The products take 3 cycles each, 45 before the pass and 3 after it. A read
costs one cycle plus the latency of the correlator's answer, and the next
read is presented in the cycle after the answer. ``make test-relay``
measured:

.. list-table::
   :header-rows: 1

   * - case
     - cycles from the STS result to ``relay_done``
   * - N = 1,024, 16-tap region, answer 1 to 4 cycles after the request
     - 136 to 148
   * - STS job without a path, no pass
     - 75
   * - longest pass (195 reads), answer 1 cycle after the request
     - 451
   * - random frames, answer 1 to 5 cycles after the request
     - up to 953 (``make sweep-relay``: up to 1,082 over 3,000 frames)

The first row includes frames whose STS result came 5 cycles after
``sts_done``, which wait for the code weight. The pass dominates at small
N. The budget of 1,500 cycles after the frame for both first paths, the
relay checker and ranging therefore holds at N = 60 only when the STS
correlator answers a read in the cycle after the request.

Reset and abort
---------------

Reset clears the job, the thresholds (to their reset values), the results
and the preamble result. ``rx_abort`` while ``relay_busy`` is high drops
the job without results or ``relay_done``. A read in flight is still
completed, so ``relay_busy`` falls once its answer has come. The STS result
must follow every ``sts_done``, because until it comes ``relay_busy`` holds
the register lock, and only ``rx_abort`` or reset end the wait.

Checker
-------

``eu_relay_checker`` is bound to ``eu_relay`` and holds these properties:

- ALIASED never comes with PASS, PASS comes exactly when every check was
  evaluated, none failed and ALIASED is clear, and no unevaluated check
  fails
- with NO_STS_FP or LOW_GAIN no check is evaluated
- SFD_LATE never comes with PASS, PASS comes only with SFD_LATE clear, and
  SFD_LATE needs an SFD found by the search per chip offset
- the verdict register takes the verdict with ``relay_done``
- ``relay_busy`` rises only after ``sts_done``, ``relay_done`` ends a busy
  period and is one cycle long, and a busy period ends only with
  ``relay_done`` or after an abort
- a read request and its address are held until ``ack`` or ``err``, reads
  come only while busy and stay inside the window
