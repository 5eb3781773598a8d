# Eucryptite-UWB

Eucryptite-UWB is the ranging baseband of a car keyless-entry anchor, in
SystemVerilog. It receives four complex 6-bit ADC samples per cycle at
998.4 MS/s, finds a frame, tracks its carrier and sample clock, builds a
1,024-tap preamble CIR and a 256-tap STS CIR, finds both first paths to 1/64
sample and timestamps them in 40-bit units of 15.65 ps. A relay checker
compares the two first paths and returns a verdict word. It sends frames with
an AES-128 STS as two ternary chips per cycle with chip-exact delayed TX. One
clock of 249.6 MHz runs the whole block, and an APB4 target configures it.

```
  adc_i/q, adc_valid                                          tx_chip, tx_en
         |                                                          ^
         v                                                          |
  +-------------+  stream   +---------+   soft    +---------+  +-----------+
  | eu_rx_front |---------->| eu_acq  |---------->| eu_loop |  | eu_tx_seq |
  | DC, AGC,    |           | detect, |           | carrier,|  +-----------+
  | interp,     |<----------| early   |           | offset, |        ^ polarity
  | derotator   |  freq, drift, coarse word       | drift   |  +------------+
  +-------------+<--------------------------------|         |  | eu_sts_gen |
         |                  |                     +---------+  | AES-128    |
         | stream           | detect, soft             ^       +------------+
         v                  v                          | STS ref     | polarity
  +--------------------------------+  STS time   +-------------+     |
  | eu_sfd  timebase, SFD, frame   |------------>| eu_sts_corr |<----+
  | and STS timer, T(B)            |             | 256 taps    |
  +--------------------------------+             +-------------+
         | frame          | T(B)                        | STS taps
         v                v                             v
  +-----------+    +-----------+     results     +-----------+   +---------+
  | eu_pcir   |--->|  eu_fp    |---------------->| eu_relay  |   | eu_tsr  |
  | 1,024     |    | first     |---------------->| verdict   |   | counter,|
  | taps      |    | paths     |                 +-----------+   | RX, TX  |
  +-----------+    +-----------+                                 +---------+
  APB4, irq <--> eu_regs (configuration, commands, status, tap windows, and
                          the unit ranges of the loop, STS, relay and key)
                   |
                   v
  +------------------------+  ToF requests  +--------------+
  | eu_round  roles, slots,|--------------->| eu_tsr_range |
  | STS schedule, records  |<---------------| 40x40, 81/42 |
  +------------------------+                +--------------+
                   | 8-word records
                   v
          eu_result_fifo (16 records, read over APB)
```

## Documents

- `doc/specification.rst`: the block as designed (time base, frame format,
  receive stream, frame timebase and origin, CIR index, timestamps, errors,
  reset), with the unit sections in `doc/units/`.
- `doc/interface.rst`: ports, encodings, register map, result record and the
  outcome wherever two requests meet.
- `doc/design_review.rst`: the review findings and what covers each.
- `sw/eu_regs.h`: the register header for software.

## Building and testing

The test command is `make ci`, which runs:

- `make lint`: Verilator `-Wall` and slang on the shipped build
  (`rtl/eu_top.f`) and on the units that are built but not instantiated yet,
  with the waivers and their reasons in `rtl/lint/waivers.vlt`.
- `make elab`: Yosys reads the whole design through slang and fails on a
  latch, a combinational loop, or an undriven or multiply driven net.
- `make formal`: SymbiYosys proofs by k-induction of the result FIFO, the
  STS sample FIFO, the APB target, the key path, the delayed TX and the round
  records (verification notes, section Formal).
- `make mutants`: the one-line faults of `dv/mutants/mutants.tsv`, each
  applied to a copy of the tree, built like the coverage models and run
  against the case of its test that kills it, or against the whole test
  until its first failing case when that case no longer does, one per core
  (the faults are deliberate test bugs and never part of the design). A
  copy builds the programs of its test one at a time, in the order the test
  runs them, so a row that the loop unit bench kills never builds the
  `eu_top` model.
- `make coverage`: the test cases in a coverage build of their own under
  `build/cov`, failing below 90% of the RTL's lines or branches or when a
  cover point of the test plan is never hit (Verification, Coverage).
- the tests that `make coverage` leaves out (`test-chain`, `test-offset`,
  `test-loopback`, `test-twr` and `test-tlm`), in the plain build.

Every test of `make test` thus runs once in `make ci`, either in the coverage
build or in the plain one, with the same cases, assertions and time limits.
`make test` runs all of them in the plain build, with the bound checkers of
`dv/checkers/` compiled in as everywhere. The Verilated models and the
top-level test programs are compiled through ccache when it is installed,
with the cache in `build/ccache`, which the mutant copies share. The copies
are built like the coverage models, so `make mutants` starts after
`make coverage-build` and does not build the unchanged tree again. A copy
recompiles only the Verilated files that its fault changes, unless the fault
adds or removes a member or a coverage point of a unit's generated class,
whose header every file includes through the symbol table. Each mutant row
and each test prints the CPU time it took, and a row's figure includes the
program that was stopped at its first failing case. On the present design,
`bash .ci/run` passed on eight cores in a clone with an empty HOME in 17.1
minutes: lint, elab, 11 proofs, every test, coverage and 95 of 95 mutant rows
killed or proved equivalent, 2 of them waived. A
whole `bash .ci/run` of a fresh clone on two cores, with an empty cache and
HOME, of the tree with the frame fit had passed everything but the
mutants after 46 minutes, with 41 of the 93 mutant rows done, and was
stopped there. The CPU times of the
six-core run (4,182 s for the mutant rows and 1,664 s for the tests, beside
the builds) put a whole two-core run at about 70 minutes, over the aim of 60
minutes (Verification, section Per-landing check). The last whole two-core
run, of the design before the frame fit, took 49 minutes.

Outside the per-landing check, `make sweep` runs the long sweeps (every legal
(L, δ) in loopback, the 500-frame runs of target 1, the relay runs of target
3 (`sweep-target3`), the clock-offset runs of target 2 (`sweep-offset` and
`sweep-target2`), the receive-chain checks and the unit sweeps) and
`test-seeds`, the second seeds of `test-top`, `test-loopback`, `test-tlm`
and the top-level program of `test-loop`, which the per-landing check leaves
out to fit two cores,
`make formal-range` proves the ranging divider, and `make synth`
synthesizes the design for ASAP7, times the netlist and counts every unit.
After it, `make compose` checks the timing budgets of every connection
between two units on that netlist, `make gls-top` runs the netlist of the
block through cases of the STS top-level test in Verilator, and `make
gls-reset UNIT=eu_top` runs it from X through reset in Icarus.

`.ci/run` checks that the tools it needs are on the machine and calls `make ci`.
Verilator, slang, Yosys, SymbiYosys, eqy and bitwuzla come with the machine image. The
OpenSSL development package (`libssl-dev`), whose AES the STS tests use as
the reference, and ccache are installed by `.ci/run` when they are missing.

## Status

Built and running at the top level: the receive front, acquisition, the
carrier and timing loop, the frame timer with SFD detection and STS timing,
the preamble CIR, the STS generator with the key and STS registers, the STS
correlator, the first-path engine for both CIRs, the relay checker, the
timestamp part of the timestamp unit, the transmit sequencer with the STS,
and the register block. A frame with an STS goes from the transmit sequencer
of one instance through the channel model into a second instance and comes
out as an RX timestamp, a clock offset, an STS timestamp and a relay verdict.

Acquisition searches on 4-bit chips at CHIP_SHIFT. The AGC holds its code
from the detection on, so a frame far above the noise that set the gain would
clamp those chips. A search window with clamped rails raises the shift of the
next window by up to three while a run of passing windows lasts, and the
detecting window sets the tracking shift, so a strong frame is detected and
tracked on chips that do not clamp. A frame tracked at a raised shift starts
its coarse carrier pairing two windows later, so every paired output holds
chips of one shift. The pairs are limited to PRE_SYMS − 14, so a 16-symbol
preamble has its channel estimate before its SFD. After a detection the
reference path must stand above the magnitudes of the early span by 13/8 at
window 8, or the detection is lost and the frame timer ends it as at the SFD
timeout, so a detection on noise no longer holds the receiver through a
preamble that follows (`test-acq`, `test-loopback` strong_* cases,
`test-top` short_*, noise_detect_* cases).

The relay checker looks at both CIRs at the same instant. It reads the STS
CIR at the preamble first path and at whole pulse spacings from it, holds the
STS peak and floor to what the preamble and the pulse count predict, and
decides from the STS floor whether the STS can vouch for the preamble first
path at all (STS_SHORT). A neighbour of the preamble instant at whole pulse
spacings is held to the sum of the polarity-sidelobe bar and the noise bar,
and a layout whose pulse count can never lift the STS peak to MIN_PNR over
its noise ends with STS_SHORT (none at the reset MIN_PNR). A first-path difference over FP_DIFF is not held
against the frame when the STS tap at the preamble instant stands within a
factor of 8 of the STS first path's power, because close reflections can
put the two first paths on different pulses of one genuine cluster. The STS
noise of the first-path engine holds the level of the polarity sidelobes, so
they no longer cross the STS threshold. The SFD search per chip offset breaks a tie of scores by signal strength, so
the precursors of a strong path no longer place the SFD path early. It takes
a differential entry only when both outputs of the product carry a path of
like strength, and it gives no hit while a path edge (a path that starts or
ends) lies on a nonzero place of the pattern, so the end of a preamble sent
without an SFD is not taken for one (`test-sfd-offset`, `test-top` no_sfd_*
cases). For an m-sequence the first-path engine takes the tail mean of each
class of taps 2δ apart off every tap before the threshold compare, which
removes the code copies of every path, and a tap must also reach a quarter
of the mean copy power of the tail (`test-fp`, `test-loopback`
copy_first_path_* cases). Every
frame that acquired a preamble ends with a verdict word, with
SFD_MISSING or NO_STS_FP when it ends without an STS job. The carrier loop
starts the STS from the smoothed preamble estimate and keeps narrowing
through it with gains stepped by STS block counts, on a reference tap chosen
among the five taps around the reference path. The frame's clock offset is
the weighted least-squares slope of the carrier phase over the preamble and
SFD symbols measured against the frozen rake channel estimate and over the
STS blocks, each part with its own intercept. The frame fit (`eu_loop_fit`)
solves for it at the end of the frame, and the loop loads it into the
integrator before the result is copied. The loop's gains follow the symbol
length and the STS pulse spacing in hardware (LOOP_CFG GAIN_AUTO, set at
reset). The rake channel estimate of acquisition freezes once the preamble
CIR accumulates and the estimate has four updates, so the symbols that the
CIR adds share one phase reference, which also keeps the CIR peak of a 4,096-symbol preamble at
±40 ppm within about 1 dB.

While it tracks, acquisition forms its chips on the frame's sample pairs: a
pair phase that every slip of the interpolator flips chooses which lanes make
a chip, so a slip after the freeze no longer leaves the frozen estimate on
the wrong half of the chip grid. The rake's amplitude is the power of the
estimate over its whole span, so a slip that passes over an offset lowers the
soft value of one window but not the SFD threshold. Every tracked correlator
output is taken less the part common to all chip offsets, the code sum times
the mean chip of the last symbol, so what the DC removal leaves of the mean
of a preamble whose code does not sum to zero is no longer taken for an SFD
(`test-acq` slip and common-output cases, `test-loopback` slip cases,
`test-top` no_sfd_* cases).

The round controller (`eu_round`) runs initiator and responder rounds of up
to eight slots through the same frame units, asks the ranging arithmetic
(`eu_tsr_range`, DS-TWR and compensated single-sided ToF) for each slot and
pushes the records into the result FIFO (`eu_result_fifo`). Whole rounds run
between two to nine instances joined through the channel model (`test-twr`),
and the records are checked bit for bit against the transaction-level round
model and against the channel's true distance. Every register, command,
lock and interrupt rule runs in lockstep against the transaction-level model
of the block (`test-tlm`). The register block takes the APB setup phase into
flops and answers from flops, so every transfer has one wait state.

## Measured results

| figure | result | target | make target |
|---|---|---|---|
| RX timestamp RMS at the target setting, two or three reflections, codes 31, 63, 127 at two spreadings, truth CIR peak-to-noise drawn from 25 dB up to the strongest frame the AGC can meet | 45.0 ps over 502 of 504 frames, 26.4 to 64.6 ps per pair (over 60 ps at (31, 4) and (127, 2)), 15.2 to 77.1 ps per truth band. 2 frames give no timestamp (SFD missed at 25.8 and 46.2 dB) | 60 ps on every frame and pair (target 1), missed | `sweep-loopback` (case rms_multipath) |
| the same with an oscillator error within ±40 ppm and a carrier from 3.5 to 8 GHz per frame | 235.8 ps over 499 of 504 frames, because one frame at (127, 2) gives RX_TS 5.1 samples early, 30.3 to 65.9 ps on the other five pairs. 5 frames give no timestamp, three at 25.4 to 28.1 dB and two detected on noise before their first chip | 60 ps (target 1), missed | `sweep-target1-offset` |
| clock offset at the bench setting (AGC off at code 32, SETTLE_SYMS 24), 64-symbol preamble without an STS, 0 to 40 ppm, 3.5 to 8 GHz, multipath | 86 of 100 within 0.2 ppm, RMS 0.138 ppm, worst 0.466 ppm at (31, 2), 2.9 to 3.4 times the phase-noise bound per pair | 0.2 ppm (target 2), missed at short symbols | `sweep-offset` |
| clock offset at N of 504 samples or more | worst 0.187 ppm | 0.2 ppm | `sweep-offset` |
| clock offset at the target setting on whole frames, 64-symbol preamble, SFD and an STS layout drawn per frame, 0 to 40 ppm, 3.5 to 8 GHz, multipath, truth CIR peak-to-noise drawn from 25 to 35 dB | 543 of 600 within 0.2 ppm, RMS 0.265 ppm, worst -4.005 ppm at (31, 2) with the shortest STS. 15 frames, all at 25 to 27 dB, give no offset. 287 of 297 with a long STS, 101 of 109 middle and 155 of 194 short, at 1.9 to 8.6 times the phase-noise bound per pair and class | 0.2 ppm (target 2), missed. RMS within 1.5 times the bound, missed on every pair and class | `sweep-target2` |
| single-sided ToF error caused by the clock-offset error of those frames, replies of 50, 100 and 208 us | worst 100.1, 200.3 and 416.5 ps, RMS 6.6, 13.3 and 27.6 ps | | `sweep-target2` |
| relays that replace the preamble at the target setting, advances from 3 ns across the symbol, half on their own oscillator, the phone within ±40 ppm of the anchor, target-1 channel on both links | 500 of 500 flagged with one 65,536-chip STS segment, 499 of 500 with one 1,024-chip segment | 99% (target 3), met at both layouts | `sweep-target3` |
| overlay copies that moved the preamble first path | 156 of 156 and 150 of 150 flagged | 99%, met at both layouts | `sweep-target3` |
| frames of any attack form passed with RX_TS a sample or more early | none of the 4,000 trials of the four attack forms and no benign frame | none, met | `sweep-target3` |
| benign target-1 frames not passed at the target setting, the phone within ±40 ppm of the anchor | 25 of 500 (5.0%) with the long STS, 13 of them SFD_MISSING. 221 of 500 (44.2%) with the shortest, 186 of them STS_SHORT | 1% (target 3), missed at both layouts | `sweep-target3` |
| STS timestamp against the direct path, benign target-1 frames, long STS | 3,143 ps RMS over 485 frames (200.8 units), 99th percentile 1,117.1 units, worst +1,783.4 units | | `sweep-target3` |
| STS timestamp against RX_TS, the same frames | RMS 340.0 units, 99th percentile 1,732.0 units, worst -1,893.0 units | under FP_DIFF (128 units), missed | `sweep-target3` |
| round record latency after the Final, (128, 4) with one 1,024-chip STS segment and multipath | 4,469 cycles (responder), 4,467 at most over five drawn rounds | 6,000 cycles (target 4), met | `test-twr`, `sweep-twr` |
| round record latency of the initiator, 1, 2 and 8 slots | 104 to 105, 200 to 201 and 776 cycles | 6,000 cycles (target 4), met | `test-twr`, `sweep-twr` |
| round record latency at the longest first-path and relay settings, one 1,024-chip STS segment | 1,648 cycles at N = 60 (spacing 8), 4,651 at (128, 4), against 1,288 and 4,469 at the settings of the runs | 6,000 cycles (target 4), met | `sweep-twr` |
| first path against the double model, whole receive chain | 501 of 504 within 10 ps, two frames without RX_TS | 98% | `sweep-chain` |
| CIR processing gain against 10log10 of the pulses | within 0.10 dB on all six pairs | 1 dB | `sweep-chain` |
| 4,096-symbol preambles at ±40 ppm on the six pairs, single path, RX timestamp error | at most 1.30 units | | `sweep-offset` |
| the same, CIR peak against the frame without an offset | -1.08 to +0.37 dB, 10 of 12 within 1 dB | 1 dB | `sweep-offset` |
| ranging arithmetic against the bit-exact model | 1,000,000 random requests, no mismatch | bit for bit | `sweep-range` |
| RTL coverage over the make test cases, `test-chain`, `test-offset`, `test-twr`, `test-tlm` and all but one case of `test-loopback` left out | 98.9% of lines, 97.3% of branches, 56 of 56 cover points | 90% of lines and of branches, every cover point | `coverage` |
| divider against long division | proved by k-induction at 87/42, 16/8 and 8/4 bits | | `formal-range` |

The rows of the sweeps (every make target named sweep-*) were measured on
the design before the tracked chips followed the frame's sample pairs, the
rake amplitude became the power of its span and the tracked outputs lost
their common part, and those sweeps have not been run on the present design
yet. The twelve 4,096-symbol rows of `sweep-offset` were run again with the
pairing alone and gave the same CIR peaks within 0.02 dB.

The rows of targets 1, 2 and 3 are measured at the target setting, which
programs the receiver as firmware is told to: every register at reset except
the frame, the loop (LOOP_CFG with ENABLE and DRIFT_TRACK added, STS_ENABLE
too for a frame with an STS, and LOOP_RECIP for the carrier), the first-path
tails, the antenna delays, the SFD timeout and the interrupt enables. So the
AGC is on, ACQ_CFG0 is 0x08032C03 (THRESH_MULT 2.75, CHIP_SHIFT 3) and both
first-path THRESH_MULT fields are 15.9. The channel's CIR peak-to-noise is
its truth, the peak of the summed pulse of its paths over the noise of the
pulses of the 64-symbol preamble. The rows of targets 2 and 3 draw it
uniformly from 25 to 35 dB for every frame. The target-1 rows draw it from
25 dB up to the strongest frame the AGC can meet on the frame's channel, the
frame whose preamble peaks at the top ADC code at the gain that the AGC
holds on the noise alone (51.7, 54.8 and 57.9 dB for a single path at codes
31, 63 and 127, less where reflections add in the preamble), and their first
chip comes 2,048 cycles after RX_START so that the AGC has settled on the
noise. Every frame counts, and a frame without a result is a miss. The
peak-to-noise measured on the taps read back lies 1.3 to 2.1 dB under the
truth. The other rows run at the settings that their programs write, which
the verification notes give.

Target 1 is missed at the target setting. In the loopback run 2 of 504
frames give no timestamp, both detected and then timed out on the SFD at
25.8 and 46.2 dB, and the 502 others give 45.0 ps RMS, which is within
60 ps over all but not at (31, 4) (60.7 ps) and (127, 2) (64.6 ps). With an
oscillator error on every frame 5 frames give no timestamp, two of them
detected on noise while the AGC still raised its gain before the frame,
which the lock check now ends without a timestamp instead of with a false
SFD, and one frame at (127, 2) gives RX_TS 5.1 samples early, which takes
that run to 235.8 ps. Neither frame nor the two strong frames that timed out
were examined. The corner case of a first path 20 dB under a later
reflection is not met at this setting either: no pair puts RX_TS within
8 units of such a direct path on every frame at any peak-to-noise from 25
to 45 dB (known issues).

The bench-setting rows of `sweep-offset` were measured on the present
design. The receive-chain rows
(`sweep-chain`) and the latency rows (`sweep-twr`) were measured on the
present design too. The ranging row was measured before the register block
took the APB setup phase into flops, and `sweep-range` has not been run
since.

Target 2 is missed at the target setting. The frame's clock offset is the
weighted least-squares slope of the carrier phase over the whole frame (the
third attempt). 15 frames at 25 to 27 dB give no offset because the
detection or the SFD is missed. Of the 57 frames not within 0.2 ppm, 39 have
a short STS, where the fit rests mostly on the preamble and SFD. No pair and
class meets the architecture's rule of 1.5 times the bound, and (127, 2) with
a long STS comes closest at 1.94 times. No frame gives RX_TS beyond 128
units of the truth. Each miss is listed per pair and layout class with its
bound in the known issues.

The target-3 rows come from `make sweep-target3` at the target setting with
the phone on its own oscillator, 500 trials per form and layout. Target 3 is
counted as the architecture defines it, at two STS layouts, one 65,536-chip
segment at spacing 8 and one 1,024-chip segment at spacing 4. Relays that
replace the preamble are flagged in 500 of 500 and 499 of 500 trials, every overlay frame whose
first path moved onto the copy is flagged, no frame of any form passes with
RX_TS advanced, and every acquired frame ends with a verdict. The target is
missed on benign frames at both layouts:

- With the long STS, 25 of 500 are not passed. 13 end with SFD_MISSING,
  nine fail the power ratio, one the first-path difference and one the
  early energy, one has SFD_LATE, and two were never acquired.
- With the shortest STS, 221 of 500 are not passed, 186 of them with
  STS_SHORT: 256 pulses leave the polarity sidelobes about 24 dB under each
  path, so the STS can't vouch for a direct path far below a reflection
  (review case D1). The verdict then names no relay but does not pass. 15
  end with NO_STS_FP, 10 with LOW_GAIN and 9 with SFD_MISSING.

The directed review cases D1, D2, both of D3 and D5 pass in `test-sts-top`
on the present design, D2 with STS_SHORT rather than a relay reason. The
earlier relay runs of `sweep-sts-top` have not been repeated on the present
design. Each cause is listed in the known issues.

`make synth` maps the design to ASAP7 with the register-file and single-port
macros, keeping every unit of `eu_top` as a module of its own, and times the
netlist at the slow corner with ideal clocks and no wires. On the present
design it gives 512,175 cells and 80,107 um2, a worst setup slack of +1.32 ns
at 249.6 MHz and a worst hold slack of +2.6 ps (an ADC input into the first
register of the receive front). The worst setup path is the early-sum scan
mask of acquisition, one inverter driving many flops, which placement
buffers. The run then counts the cells of every unit against the budget of
60,000 cells and fails when a unit is over it. Every unit is under it, and
eu_loop is the largest at 54,425:

| unit | cells | flops | area (um2) |
|---|---:|---:|---:|
| eu_acq | 32,522 | 2,642 | 6,382 |
| eu_acq_corr | 37,691 | 5,804 | 5,997 |
| eu_fp | 26,374 | 3,476 | 3,524 |
| eu_fp_stream | 40,740 | 5,266 | 5,612 |
| eu_loop | 54,425 | 4,532 | 7,406 |
| eu_pcir | 50,707 | 8,512 | 12,686 |
| eu_regs | 7,669 | 1,259 | 1,035 |
| eu_relay | 27,320 | 3,194 | 3,580 |
| eu_result_fifo | 21,630 | 4,116 | 3,026 |
| eu_round | 16,544 | 3,117 | 2,405 |
| eu_rx_front | 50,035 | 3,346 | 6,475 |
| eu_sfd | 38,308 | 5,260 | 5,836 |
| eu_sts_corr | 11,395 | 1,167 | 1,979 |
| eu_sts_corr_acc | 54,071 | 13,003 | 8,766 |
| eu_sts_gen | 17,730 | 947 | 2,044 |
| eu_sts_regs | 2,331 | 289 | 302 |
| eu_tsr | 3,146 | 328 | 417 |
| eu_tsr_range | 17,719 | 1,947 | 2,441 |
| eu_tx_seq | 1,814 | 85 | 193 |
| eu_top, own cells | 4 | 2 | 1 |

The same source moves by a few hundred cells between runs of the flow. These
are figures before placement.

We lay the block out unit by unit, because at about 450,000 cells a routed
run of the whole design does not fit on one machine. `make pnr UNIT=<unit
top>` takes the unit with its interface ports as the top through the stock
OpenROAD flow to detailed route and the final reports, on `PNR_CORES`
threads (2 unless set). Every unit uses the same config (`syn/pnr.mk`, which
adds the unit settings to `syn/config.mk`) and the same SDC
(`syn/unit.sdc`). The SDC puts a 4.0 ns clock on clk and gives every other
port its own minimum and maximum delay from the timing budgets of the
specification: 30% of the cycle for a unit output, 60% for a unit input and
10% for the route between them. For hold, every input is taken to change
100 ps after the clock edge and every output must hold that long, which is
a margin of 20 ps after a clock-tree allowance of 80 ps. Ports that are
combinational from the unit's inputs take their own shares from `syn/budgets.tsv`, which
`syn/budgets.tcl` reads for the SDC and for `make compose`. rst_n is left
out of the timing repair before placement, where its net is still
unbuffered, and is timed from placement on. Hold is repaired to a margin of
20 ps before detailed route, because the extraction after it can take hold
slack from paths into the register-file macros. `syn/pnr_check.py` then fails
unless every net is routed, the detailed router ends with no violation, and
setup and hold slack are non-negative at the slow (WC) and fast (BC) corners
after extraction, and it names the worst path of a failing slack. It also
prints the clock latency to the earliest and latest flop of the unit at both
corners, to compare with the allowance.

The units are not assembled into a layout of the block on these machines.
The budgets stand in for that assembly: `make compose` times the netlist of
`make synth` with ideal clocks and the route allowance as a wire delay on
every connection between two units, and fails when a driver's output
arrives after its share, when a receiver needs more than its share from its
port to its flops, or when the shares of a connection add up to more than
one cycle. It also finds every unit output that is combinational from the
unit's inputs and fails when its share leaves no time for the path through
the unit. A second pass at the fast corner (BC) checks hold on the same
connections. The netlist has ideal clocks, so the allowance moves both sides
of a connection alike, and the pass fails when a driver's output changes
less than 20 ps after the edge or a receiver needs its input held longer
than that. Clock skew between the units is not modelled for setup and must
come out of the route allowance.

On the netlist above, the setup pass of `make compose` passes and the hold
pass fails. All 393 port pairs between the
units and the block pins (7,328 connected bits) meet their shares, and the
41 unit outputs that are combinational from their inputs have budgets that
leave time for the path through the unit. On the netlist before the frame
fit the tightest connections were the
preamble taps from eu_pcir into eu_fp (137 ps left of the driver's share),
the delayed TX start from eu_tsr into eu_sfd (185 ps left of the receiver's)
and the STS ready of eu_tx_seq into eu_sts_gen (196 ps). The register path
meets its shares because eu_regs takes the APB setup phase into flops and
answers from flops after one wait state (Interface, section APB transfers).

At BC, 390 of the 393 pairs meet the hold budget. The three that fail end on
the write data or address of register-file macros with no logic ahead of
them. The macro's library hold time of 50 ps is longer than the 20 ps
margin, so the receiver needs its input held 30 ps longer:

| driver | receiver | bits | earliest change | hold need | budget |
|---|---|---:|---:|---:|---:|
| eu_acq_corr corr.y | eu_acq corr.y | 44 | 132 ps | 130 ps | 100 ps |
| eu_sfd frame.sample | eu_pcir frame.sample | 64 | 128 ps | 130 ps | 100 ps |
| eu_sfd frame.addr | eu_pcir frame.addr | 40 | 129 ps | 130 ps | 100 ps |

Times are from the clock edge with the allowance included. Every receiver
needs more than its budget. The connections themselves hold on this netlist
except frame.sample and frame.addr into eu_pcir, which miss by 2 ps and
1 ps.

`make gls-reset UNIT=<unit top>` runs the synthesized netlist of the unit in
Icarus with the ASAP7 cell models of the flow (`GLS_STAGE=route` runs the
routed netlist instead). With `UNIT=eu_top` it takes the netlist of `make
synth` and the RAM macro models of `dv/gls/`. The flops start at X, reset is
held for four cycles with the inputs at zero and the PLL locked, and the
check fails if an output is X in any of the 32 cycles after reset. Only data
that a valid or start output qualifies may hold X, because datapath
registers are not reset. These are named in `syn/gls_reset.py` by the last
word of the port (timestamps and tx.start_lane) or in full (the range
request and FIFO record of eu_round, which rng.req_valid and fifo.push
qualify).

The layouts below were run under the composing budgets, one unit at a time
on four cores of the machine (`PNR_CORES=4`). The cells column counts the
unit's own synthesis. eu_sts_regs, eu_regs and eu_loop were laid out on the
present RTL with the hold margin of 20 ps, and eu_tsr, eu_round and
eu_result_fifo on the present RTL before that margin, all under the hold
allowance of 80 ps. eu_tx_seq, eu_tsr_range and eu_sts_gen met the earlier
hold budget of 20 ps, with no clock-tree allowance, on earlier RTL and have
not been laid out again.

| unit | cells after synthesis | routed nets | router DRC violations | setup slack WC / BC | hold slack WC / BC | make target |
|---|---:|---:|---:|---:|---:|---|
| eu_tx_seq | 1,848 | 2,648 of 2,648 | 0 | +232.5 / +325.5 ps | +7.6 / +9.0 ps | `pnr UNIT=eu_tx_seq` |
| eu_sts_regs | 2,351 | 2,500 of 2,500 | 0 | +287.6 / +781.5 ps | +29.4 / +20.4 ps | `pnr UNIT=eu_sts_regs` |
| eu_tsr | 3,425 | 3,825 of 3,825 | 0 | +42.2 / +239.3 ps | +22.5 / +16.5 ps | `pnr UNIT=eu_tsr` |
| eu_regs | 7,707 | 9,310 of 9,310 | 0 | +159.2 / +261.9 ps | +37.6 / +28.8 ps | `pnr UNIT=eu_regs` |
| eu_tsr_range | 17,464 | 19,947 of 19,947 | 0 | +820.6 / +1,015.6 ps | +52.3 / +27.6 ps | `pnr UNIT=eu_tsr_range` |
| eu_sts_gen | 17,929 | 17,590 of 17,590 | 0 | +148.8 / +286.2 ps | +36.5 / +19.7 ps | `pnr UNIT=eu_sts_gen` |
| eu_loop | 53,183 | 53,845 of 53,845 | 0 | +283.4 / +357.5 ps | +23.4 / -2.4 ps, missed | `pnr UNIT=eu_loop` |
| eu_round | 16,721 | 18,009 of 18,009 | 0 | +65.7 / +250.6 ps | +34.2 / +25.8 ps | `pnr UNIT=eu_round` |
| eu_result_fifo | 5,536 | 5,562 of 5,562 | 0 | +204.9 / +568.5 ps | +28.5 / +23.8 ps | `pnr UNIT=eu_result_fifo` |
| eu_relay | not laid out under these budgets | | | | | |
| eu_sfd | not laid out | | | | | |
| eu_rx_front | not laid out | | | | | |
| eu_pcir | not laid out | | | | | |
| eu_acq_corr | not laid out | | | | | |
| eu_acq | not laid out | | | | | |
| eu_sts_corr_acc | not laid out | | | | | |
| eu_sts_corr | not laid out | | | | | |
| eu_fp_stream | not laid out | | | | | |
| eu_fp | not laid out | | | | | |

| unit | netlist | outputs checked | qualified data X after reset | result | make target |
|---|---|---:|---:|---|---|
| eu_tsr | synthesized | 8 | 2 of 3 | pass | `gls-reset UNIT=eu_tsr` |
| eu_tsr | routed | 9 | 2 of 3 | pass | `gls-reset UNIT=eu_tsr GLS_STAGE=route` |
| eu_regs | routed | 48 | 18 of 18 | pass | `gls-reset UNIT=eu_regs GLS_STAGE=route` |
| eu_tsr_range | routed | 9 | none | pass | `gls-reset UNIT=eu_tsr_range GLS_STAGE=route` |
| eu_sts_gen | routed | 8 | none | pass | `gls-reset UNIT=eu_sts_gen GLS_STAGE=route` |
| eu_loop | synthesized | 7 | none | pass | `gls-reset UNIT=eu_loop` |
| eu_relay | synthesized | 7 | none | pass | `gls-reset UNIT=eu_relay` |
| eu_top | synthesized | 8 | none | pass | `gls-reset UNIT=eu_top` |
| eu_tx_seq | routed | 7 | none | pass | `gls-reset UNIT=eu_tx_seq GLS_STAGE=route` |
| eu_sts_regs | routed | 6 | none | pass | `gls-reset UNIT=eu_sts_regs GLS_STAGE=route` |
| eu_round | routed | 23 | 8 of 8 | pass | `gls-reset UNIT=eu_round GLS_STAGE=route` |
| eu_result_fifo | routed | 3 | 1 of 1 | pass | `gls-reset UNIT=eu_result_fifo GLS_STAGE=route` |

eu_regs carries the registered APB path. Its routed netlist leaves the
access fields of each unit range (wdata, strb and secure, which the range
select qualifies) at X after reset, as datapath registers may. eu_loop is
missed after three attempts. The first ran under the earlier budgets, which
gave its register bus inputs 40% of the cycle, and failed setup before
routing (-241 ps after placement). The second and third meet every check
but hold at BC, -7.4 ps without the hold margin and -2.4 ps with it, on the
write data of the loop feed's phase-history register files, which its
own_phase flops drive with no logic between (known issues). Its routed tree
reaches the flops after 250 to 308 ps at WC and 150 to 176 ps at BC. eu_round
passed on its second attempt, under the hold allowance of the specification
(section Timing budgets), after the first stopped in clock-tree synthesis
with the hold repair at its cap. Its routed tree reaches the flops after 162
to 192 ps at WC and 92 to 110 ps at BC, more than twice the allowance, so the
allowance does not spare a unit of this size its input hold buffers (known
issues). The other units were not reached in the time of the runs, and the
largest need up to 18 GB of memory each. The synthesized-netlist rows of
eu_loop and eu_relay are of earlier versions of those units. The units are
not assembled into a layout of the block, and `make compose` stands in for
that assembly.

The synthesized netlist of the whole block passes `make gls-top`: the check
of the cell functions and four cases of the STS top-level test (register
access, a frame sent, a benign and a relayed frame received) on Verilator,
with the same verdicts as on the RTL. It also leaves reset with every
output known in `make gls-reset UNIT=eu_top`. Both ran on the netlist of the
present `make synth`. How the netlist is prepared for Verilator is
described in Verification, section Netlist simulation.

Known issues, missing features and missed or unmeasured targets are listed,
one line and a reason each, in `doc/known_issues.tsv`. The verification plan
and the mutant table are described in `doc/verification.rst`.
