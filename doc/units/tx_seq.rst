Transmit sequencer
==================

The sequencer plays P preamble symbols and S SFD symbols from the same code
table and SFD pattern that the receiver uses. A symbol is L code elements,
each followed by δ−1 zero chips. In preamble symbols an element is sent as
loaded. In SFD symbol ``s`` it is multiplied by pattern value ``s``, so a zero
pattern value sends a symbol of zero chips. The STS section comes with the
STS generator. Until then a frame ends after its last SFD symbol.

Two chips leave per cycle. The first chip of the frame leaves exactly
TX_PORT_LATENCY (three) cycles after the start pulse, in lane 0, or in lane 1
when the start lane is set. ``tx_en`` is high in every cycle that carries a
chip of the frame, zero chips included, and low otherwise. Outside a frame
``tx_chip`` is zero.

The sequencer reports busy from the start pulse until the cycle after the
last chip and pulses done once the last chip has left. An abort clears
``tx_en`` and the chips in the next cycle and returns the sequencer to idle
without done.
