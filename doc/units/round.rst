Round controller
================

The round controller (``eu_round``) runs the schedule of the specification's
Rounds section on top of the frame units that firmware uses. It asks for each
frame through the same command pulses as CTRL, forms the intervals of every
slot from the round's own timestamps, asks the ranging engine
(``eu_tsr_range``) for the ToF and pushes one eight-word record per slot into
the result FIFO (``eu_result_fifo``, 16 records).

We split it in three modules:

- ``eu_round`` decodes the round range (0x0400) and the FIFO range (0x0600)
  and holds the configuration and the staged remote values.
- ``eu_round_sched`` is the schedule state machine of both roles, with the
  time adder, the window compare, the abort rules and the STS block offset.
- ``eu_round_record`` collects the figures of each slot's RX frame, holds the
  remote sets, drives the ranging requests and builds and pushes the records.

Connections
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - port
     - interface
     - use
   * - ``bus``
     - ``eu_reg_bus_if.unit``
     - round range, ``locked`` is the frame lock of the register block
   * - ``fifo_bus``
     - ``eu_reg_bus_if.unit``
     - FIFO range, FIFO_DATA pops in the completing cycle
   * - ``round``
     - ``eu_round_if.round``
     - frame start requests, TX time, frame abort, ACTIVE, events, and the
       STS block offset with its advance pulse
   * - ``csr``
     - ``eu_csr_if.round``
     - frame unit state and events, timestamps, clock offset, relay verdict
   * - ``fp``
     - ``eu_fp_res_if.snk``
     - first-path results of both CIRs
   * - ``rng``
     - ``eu_range_if.user``
     - ranging requests
   * - ``fifo``
     - ``eu_fifo_if.user``
     - whole-record push, word pop, level and overflow

Frame starts
------------

The register block ORs ``round.rx_start`` and ``round.tx_start`` into the RX
and TX start pulses and ``round.frame_abort`` into the abort pulse, so every
frame of a round takes exactly the path of a CTRL command one cycle later.
While ``round.active`` is high the register block passes ``round.tx_time`` to
the timestamp unit in place of TX_TIME. The timestamp unit applies its start
compare and late rule to it as to any delayed TX.

The arm rules of CTRL are not applied to the round's own starts. Instead we
start an RX only when the receive state is idle, no TX is armed and the CIR,
STS and relay work and the carrier loop's frame result (``csr.loop_busy``)
of the previous frame are done, and we arm a TX only after
the previous TX has finished. The register block checks the rules of a round
START (pair, STS layout and key, RX_WINDOW, nothing busy) and gives the
result on ``round.start_ok``.

Schedule
--------

One 40-bit adder serves the plan, and every addition has its own state, so
the adder is never chained. ``plan_time`` holds the TX RMARKER or the
expected RX RMARKER of the frame in progress, ``base_time`` holds ROUND_TIME
or, on the responder, the Poll timestamp P.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - state
     - action
   * - ``S_TX_ARM``
     - one TX start request with ``tx_time = plan_time``
   * - ``S_TX_WAIT``
     - waits for TX done. A late Poll ends the round (END 5), a late
       Response marks the slot missed. The TX timestamp is taken, and the
       next plan time is formed.
   * - ``S_RX_PLAN``
     - open time = plan time − RX_LEAD
   * - ``S_RX_CHECK``
     - an open time already behind the counter marks the slot missed
   * - ``S_RX_OPEN``
     - waits until the counter reaches the open time, then starts the RX or,
       with the frame units busy, marks the slot missed
   * - ``S_RX_RUN``
     - waits for RX done, or for an RX timeout, sample gap, PLL loss or the
       receiver falling back to idle, which is a miss
   * - ``S_POLL_TS``
     - responder, waits for the Poll timestamp
   * - ``S_STEP``
     - responder, adds SLOT_SPACING OWN_SLOT times to P + RESP_OFFSET
   * - ``S_DRAIN``
     - waits until the frame units have been idle for 4 cycles, so the
       timestamp and clock offset of the last frame have landed
   * - ``S_RECORDS``
     - waits for the record path
   * - ``S_CLOSE``
     - 4 cycles: the block offset moves to B·(M + 2), the STS counter block
       takes it, ROUND_NUM steps and ROUND_DONE is raised

The responder's Poll window is started in the cycle after START, with its
open time set to the counter at START. A window that sees an SFD timeout
keeps searching while it is open, as any RX window does, so only its closing
counts as a miss. The compares take the signed difference of open time and
counter modulo 2^40, so they hold across the counter wrap.

ABORT of ROUND_CMD, CTRL ABORT or ZEROIZE, and a low ``pll_locked`` move any
state but ``S_IDLE`` and ``S_CLOSE`` to ``S_CLOSE`` with the END code. Only
ROUND_CMD ABORT needs ``round.frame_abort``, because the other two already
reach the frame units. An abort during ``S_RECORDS`` lets a ranging request
in flight finish and drops its record, clears the slots still to push, and
starts no record in its own cycle, so nothing is pushed after it.

ACTIVE is high from START to the end of ``S_CLOSE``, which includes the
record pushes. A round START while the record path still has work (for
example a ranging record) is refused with ARM_ERROR.

STS counter block
-----------------

At START we latch B = SEGS · SEG_KCHIPS · (2 at spacing 4, 1 at spacing 8),
the AES blocks per frame. The schedule index of the frame in progress, or
M + 2 in ``S_CLOSE``, is multiplied by B in a registered 11 by 4 bit
product. ``eu_sts_regs`` adds that offset to STS_CTR with the low word and
its carry registered and an incrementer on the upper 96 bits, so the counter
block that the generator sees lags the index by two cycles. The generator
takes the block at the start of an STS, long after the index has moved. The
advance pulse writes the sum back into STS_CTR0..3 while the round still
holds the lock, so it never meets a write.

Record path
-----------

The collector is pointed at a slot when the schedule starts an RX whose
figures belong in a record (Response j on the initiator, the Final on the
responder). Until the next such start or the end of the round it takes the
RX timestamp, the clock offset pulse of the loop, both first-path results and
the relay verdict into that slot. Valid flags are cleared at START, and every
data word leaves the record masked by its flag.

After the last frame the record sequence visits the slots of the round in
order (the initiator's M slots, the responder's OWN_SLOT):

#. ``R_PREP`` forms the local round and reply intervals with two 40-bit
   subtractors and copies the remote set, then decides which ToF the values
   allow.
#. ``R_REQUEST`` and ``R_RESPONSE`` run one ranging request, with the local
   round and reply in ``ra`` and ``da`` and the remote ones in ``rb`` and
   ``db``. The DS-TWR formula is symmetric in the two ends, so both roles
   use the same mapping. The single-sided request takes the local round as
   ``r``, the remote reply as ``d`` and the slot's clock offset.
#. ``R_PUSH`` pushes the record and invalidates the remote set when its round
   number matched, unless a commit for the slot replaced the set from
   ``R_PREP`` on.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - interval
     - initiator, slot j
     - responder
   * - local round
     - RX(Response j) − TX(Poll)
     - RX(Final) − TX(Response)
   * - local reply
     - TX(Final) − RX(Response j)
     - TX(Response) − RX(Poll)

A commit for the round that just ended and a slot with a local interval,
with R_VALID or D_VALID set, sets a pending bit when it arrives from
``R_PREP`` of the slot's round record on. A commit from ``R_PREP`` of a
ranging record of the slot on sets the bit again, and that record's push
leaves it set. Pending slots are served after the round records, in slot
order, and give records with RANGING set. The pushed flags, the pending
bits and the slot figures are cleared at the next START, and the
configuration of the finished round is kept in ``run_cfg`` so that firmware
can rewrite ROUND_CFG in between.

Record timing
-------------

A record costs 3 cycles without a ToF and about 200 with one (the ranging
request takes about 193 cycles). The initiator's records follow the Final's
TX done and the end of the last Response's work, so M = 8 records with a ToF
each take about 1,600 cycles. The responder's record follows the end of the
Final's relay work.

The worst case of the specification is the responder at (128, 4) with the
shortest STS (one segment of 1,024 chips, 640 cycles from RMARKER to the end
of the frame). The preamble CIR section gives 4,383 cycles from the last SFD
decision to the last tap, so the preamble first path comes some 3,800 cycles
after the end of the frame, and the STS first path and the relay verdict
follow it. ``make test-round`` measured the responder's record 4,202 cycles
after the end of the Final's STS in that case, and the initiator's 11 cycles
after the end of its Final, against 6,000 (requirement target 4). The relay
checker's own bound (relay unit, section Timing) is at most 175 cycles at N
of 512 or more, so at (128, 4) the relay pass is already inside that figure.
Its longest job, 906 cycles at N = 60 with every relay register at its
most, comes with a preamble correlation far shorter than 4,383 cycles.

Area
----

Every table is in flops: eight slot entries of about 190 bits, eight remote
sets of 90 bits and the 16-record FIFO of 4,096 bits. The datapath is one
40-bit adder and comparator in the schedule, two 40-bit subtractors in the
record path and the small B·i product. ``make synth`` has not been run with
the round controller, so no cell count is given.

Verification
------------

``dv/checkers/eu_round_checker.sv`` is bound into ``eu_round`` and checks
the ranging handshake (stable request, one request in flight, a response only
while awaited), whole records (length field, no push while a request is open,
no two pushes in a row, pushes only in the record sequence, the slot of a
round record), the frame starts (only in a round, never together, RX only
with the frame units idle, TX only with the TX idle) and the close (advance
followed by ROUND_DONE, ROUND_NUM stepping by one, block offset zero outside
a round).

``make test-round`` has seven cases, all at (31, 4) but one:

- ``one_slot`` runs, without an STS, one initiator and one responder through the channel
  model, checks that each pushes its round record within 6,000 cycles of the
  Final, commits the other end's intervals and checks that the ranging
  records give the channel delay within 8 time units.
- ``third_of_three`` does the same with M = 3 and the responder at
  OWN_SLOT 2, so the initiator must mark slots 0 and 1 missed.
- ``long_symbols_sts`` does the same at (128, 4) with one 1,024-chip STS
  segment in every frame, built with the counter block of its schedule
  index, and checks the STS first path and the verdict in both round
  records.
- ``missed_slot`` runs an initiator alone and checks the MISSED record, with
  RESP_OFFSET written in two halves.
- ``abort_counter`` aborts a round of two slots with a one-segment STS and
  checks the lock, the refused CTRL start and second START, END 2, the
  ROUND_NUM wrap, an empty FIFO and STS_CTR moved on by 8 across a word
  carry.
- ``end_codes`` ends rounds by a late Poll, CTRL ABORT, ZEROIZE, PLL loss and
  a responder window without a Poll, and checks each END code, ROUND_DONE,
  the empty FIFO and one ROUND_NUM step per round.
- ``sts_counter`` runs an initiator alone with a one-segment STS (B = 2) and
  checks the Poll and the Final chip by chip at the port against frames built
  with STS_CTR and STS_CTR + 4, and STS_CTR + 6 after the round.
