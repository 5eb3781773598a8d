Transmit sequencer
==================

The sequencer plays P preamble symbols and S SFD symbols from the same code
table and SFD pattern that the receiver uses. A symbol is L code elements,
each followed by δ−1 zero chips. In preamble symbols an element is sent as
loaded. In SFD symbol ``s`` it is multiplied by pattern value ``s``, so a zero
pattern value sends a symbol of zero chips. With STS_CFG.SEGS at 0 the frame
ends after its last SFD symbol. Otherwise the STS follows, as described
below.

Two chips leave per cycle. The first chip of the frame leaves exactly
TX_PORT_LATENCY (three) cycles after the start pulse, in lane 0, or in lane 1
when the start lane is set. ``tx_en`` is high in every cycle that carries a
chip of the frame, zero chips included, and low otherwise. Outside a frame
``tx_chip`` is zero.

The sequencer reports busy from the start pulse until the cycle after the
last chip and pulses done once the last chip has left. An abort clears
``tx_en`` and the chips in the next cycle and returns the sequencer to idle
without done.

STS section
-----------

After the last SFD chip the sequencer plays the STS layout of the
specification. GAP0 zero chips come first, then each segment of
``SEG_KCHIPS·1024`` chips, with GAP zero chips between segments. In a
segment, every fourth chip (every eighth with SPACING8) is a pulse. A pulse
is +1 when the generator's polarity bit is one and −1 when it is zero, and
all other chips are zero. ``tx_en`` stays high through the gaps and
segments, and busy and done cover the STS as they cover the rest of the
frame.

Gaps and segments are whole multiples of 8 chips and RMARKER follows a whole
number of symbols, so every pulse falls on the first chip of a pair. The
chip pipeline and the lane shift are therefore the same as for the preamble.
Two counters run over the STS, one for the pair within the current gap or
segment and one for the segments left. A gap of zero chips is skipped.

The generator is started in the cycle after the last SFD pair, with the
counter block in the STS registers. Its first bit is valid 12 cycles later,
and GAP0 of at least 256 chips leaves 128 cycles before the first pulse.
In each cycle that carries a pulse the sequencer raises ``sts.ready`` and
takes ``sts.pol``. The generator is stopped after the last segment and on
an abort.

An abort, which ZEROIZE and a loss of PLL lock also raise, ends the STS in
the next cycle like any other part of the frame.

Verification
------------

``make test-txts`` checks every chip at ``tx_chip`` and ``tx_en`` against
the model of the specification, with the polarities computed by OpenSSL's
AES-128. The STS cases are:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - case
     - frame
   * - ``sts_1seg_s4_even``
     - one segment of 1,024 chips, spacing 4, lane 0
   * - ``sts_1seg_s8_odd``
     - one segment of 2,048 chips, spacing 8, GAP0 with bits 2:0 set, lane 1
   * - ``sts_4seg_s4_odd``
     - four segments, spacing 4, GAP0 512 and GAP 64, lane 1
   * - ``sts_4seg_s8_even``
     - four segments, spacing 8, GAP 0, lane 0
   * - ``sts_gap_layout_even``, ``sts_gap_layout_odd``
     - two or three segments with long gaps, up to GAP0 and GAP of 65,528
   * - ``sts_back_to_back``
     - STS frames with new counter blocks, a frame without STS between them
       and a new key
   * - ``sts_abort``
     - ABORT in a segment and ZEROIZE in GAP0, then a new STS frame
   * - ``sts_arm_error``
     - TX_START refused with ARM_ERROR without a key, with three key words,
       after ZEROIZE, and for each illegal layout
   * - ``sts_registers``
     - STS and key ranges over APB, including the lock
