# Eucryptite-UWB

Eucryptite-UWB is the ranging baseband of a car keyless-entry anchor, in
SystemVerilog. It receives four complex 6-bit ADC samples per cycle at
998.4 MS/s, finds a frame, builds a 1,024-tap preamble CIR, finds the first
path to 1/64 sample and timestamps it in 40-bit units of 15.65 ps. It sends
frames as two ternary chips per cycle with chip-exact delayed TX. One clock of
249.6 MHz runs the whole block, and an APB4 target configures it.

```
            adc_i/q, adc_valid                           tx_chip, tx_en
                   |                                           ^
                   v                                           |
            +-------------+   stream   +---------+       +-----------+
 agc_code <-| eu_rx_front |----------->| eu_acq  |       | eu_tx_seq |
            +-------------+      |     +---------+       +-----------+
                   ^             |      detect |  soft         ^ start
                   | ctrl        v             v               |
                   |        +-------------------------+   +---------+
                   +--------| eu_sfd  timebase, SFD,  |-->| eu_tsr  |<-- counter
                            | frame timer, boundary   |   +---------+
                            +-------------------------+        ^
                                  | frame                      | first path
                                  v                            |
                            +-----------+   taps, job    +-----------+
                            | eu_pcir   |--------------->|  eu_fp    |
                            | 8 banks,  |<---------------| noise,    |
                            | tap RAM   |  reads         | peak, fit |
                            +-----------+                +-----------+
   APB4, irq  <-->  eu_regs  (configuration, commands, status, tap readout)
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
  (`rtl/eu_top.f`), with the waivers and their reasons in
  `rtl/lint/waivers.vlt`.
- `make test`: the unit and top-level testbenches registered in
  `dv/*/test.mk`, with the bound checkers of `dv/checkers/` compiled in.
- `make elab`: Yosys reads the whole design through slang and fails on a
  latch, a combinational loop, or an undriven or multiply driven net.
- `make mutants`: the one-line faults of `dv/mutants/mutants.tsv`, each
  applied to a copy of the tree and run against the test that must catch it
  (the faults are deliberate test bugs and never part of the design).

Outside the per-landing check, `make sweep` runs the long sweeps (every legal
(L, δ) in loopback, the 500-frame RMS runs and the unit sweeps), and
`make synth` synthesizes the design for ASAP7 and times the netlist.

`.ci/run` checks that the tools it needs are on the machine and calls `make ci`.
Verilator, slang, Yosys, eqy and bitwuzla come with the machine image. The
OpenSSL development package (`libssl-dev`), whose AES the STS tests use as
the reference, is installed by `.ci/run` when it is missing.

## Status

Built and running at the top level: the receive front, acquisition, the carrier
and timing loop, the frame
timer with SFD detection, the preamble CIR, the first-path engine, the
timestamp part of the timestamp unit, the transmit sequencer with the STS,
the STS generator with the key and STS registers, and the register block.
A frame goes from the transmit sequencer of one instance through the
channel model into a second instance and comes out as an RX timestamp.

The STS correlator and the STS timing of the frame timer are built, joined to
the STS generator, the first-path engine, the relay checker and the loop, and
run in their own testbench (`make test-sts-corr`). No top-level test receives a
frame with an STS yet, so no received frame reaches the relay checker.

Not built yet: the ranging arithmetic and the round controller with its
result FIFO. The relay checker is built and answers in its range, and
`make test-relay` runs it on synthetic first-path results and STS taps.

Measured with `make sweep-loopback`, for codes 31, 63 and 127 at two
spreadings each: RX timestamp error of 46.1 ps RMS over 501 frames with a
direct path and two or three reflections at 25 to 35 dB CIR peak-to-noise,
against the 60 ps target. On a single path it is 6.1 ps RMS over 504 frames
at 32 to 49 dB and 21.3 ps over 502 frames at 26 to 36 dB. Carrier and
sample-clock offsets are measured on single paths only, with the drift
programmed and the loop's drift tracking off. `make sweep-fp`: the fixed-point first path is
within 10 ps of the double model on 3,999 of 4,000 frames.

`make synth` maps the design to ASAP7 with the register-file and single-port
macros, keeping the unit hierarchy, and times the netlist at the slow corner
with ideal clocks and no wires: 509,092 cells and 73,065 um2, and a worst
setup slack of +1.58 ns at 249.6 MHz, on a port-to-port path from the APB
address to the read data. It then counts the cells of every unit against the
budget of 60,000 cells and fails when a unit is over it:

| unit | cells | flops | area (um2) |
|---|---:|---:|---:|
| eu_acq | 120,837 | 12,518 | 15,790 |
| eu_fp | 59,343 | 6,859 | 8,074 |
| eu_loop | 15,257 | 1,060 | 1,919 |
| eu_pcir | 120,169 | 11,696 | 19,860 |
| eu_regs | 6,365 | 1,041 | 871 |
| eu_relay | 20,224 | 2,081 | 2,611 |
| eu_rx_front | 55,109 | 3,046 | 7,013 |
| eu_sfd | 24,418 | 3,367 | 3,376 |
| eu_sts_corr | 61,308 | 13,707 | 10,314 |
| eu_sts_gen | 17,288 | 787 | 1,991 |
| eu_tsr | 3,157 | 306 | 412 |
| eu_tx_seq | 1,863 | 85 | 198 |
| eu_top, own cells | 3,754 | 1,103 | 637 |

The flow flattens four unit tops into the top (eu_rx_front, eu_sfd, eu_pcir
and eu_sts_regs). The parts of the first three keep their hierarchy and count
with their unit, while their glue and the whole of eu_sts_regs count with the
top.
eu_acq, eu_pcir and eu_sts_corr are over the budget. These are figures
before placement. No placement or routing has been run.

Known issues, missing features and missed or unmeasured targets are listed,
one line and a reason each, in `doc/known_issues.tsv`. The verification plan
and the mutant table are described in `doc/verification.rst`.
