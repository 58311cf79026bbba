Die-to-die adapter microarchitecture
====================================

The adapter (``bn_d2d``) is built from six units around one frame path in each direction. On the
send side the TX queue presents the next flit and credit, the sender builds a frame per cycle in two
stages (F0 and F1), and the lane repair unit shifts the frame onto the physical lanes. On the
receive side the lane repair unit registers the raw lanes and shifts them back onto the logical
lanes, and the receiver checks and delivers in one stage. The link controller owns the lanes outside
the ACTIVE state. It drives the training words and the lane pattern, and reads the raw lanes through
its vote. The registers unit holds the APB slave. The block runs from one clock (2.777 ns at the
ASAP7 slow corner) and one active-low reset. The common wrapper ``bn_reset_sync_clk`` synchronizes
both its assertion and its release with two flops that take ``rst_n`` as data, so the internal
reset changes only after rising edges of ``clk``.

.. code-block:: text

                fi_*, ci_credit                                            tx_lane
                      |                                                       ^
                      v                                                       |
   co_credit <-- bn_d2d_txq --> bn_d2d_tx (F0, F1, replay RAM) --> bn_d2d_lanes (TX mux)
                      ^              ^                                  ^
                      | fo_valid     | ACK, NAK, E                      | lc_tx_pat, maps
                      |              |                                  |
   fo_* <-------- bn_d2d_rx <------------- bn_d2d_lanes (RX mux) <------+------- rx_lane
                      |                         | ln_rx_raw             |
                      +-----------------> bn_d2d_ctl -------------------+
                                               ^
                                               |
                                  APB <--> bn_d2d_regs

The port-level behavior is specified in ``doc/d2d_interface.rst``. This document describes how the
RTL implements it and is the reference for the unit interfaces.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - prefix
     - job
   * - TX queue
     - ``bn_d2d_txq``
     - ``tq_``
     - flit FIFO of ``TXQ_DEPTH`` entries in a 1R1W RAM with a front register and bypass, per-VC
       pending credits and their round robin, the ``acc`` and ``dlv`` counts, drop and credit
       return in DOWN
   * - sender
     - ``bn_d2d_tx``
     - ``tx_``
     - frame choice, sequence numbers, the pointers ``A``, ``S`` and the rewind pointer, the replay
       buffer in a one-port RAM, holdoff and replay timers, the rewind count, frame CRC
   * - lane repair
     - ``bn_d2d_lanes``
     - ``ln_``
     - TX lane multiplexers and TX lane register, RX raw lane register and inverse multiplexers,
       the select registers of both directions
   * - receiver
     - ``bn_d2d_rx``
     - ``rx_``
     - CRC check, sequence check and ``E``, delivery registers, NAK requests, syndrome decode,
       repair counters and their window
   * - link controller
     - ``bn_d2d_ctl``
     - ``lc_``
     - link states and training steps, step timer, attempts and back-off, retrain triggers, the
       arming count, FRESH and DOWN, error pulses
   * - vote
     - ``bn_d2d_vote``
     - in ``lc_``
     - the near-unanimous vote over the raw lanes, two stages
   * - word sender
     - ``bn_d2d_tword_tx``
     - in ``lc_``
     - serializes TREQ, TACK, MAP, READY and DOWN words with their CRC
   * - word parser
     - ``bn_d2d_tword_rx``
     - in ``lc_``
     - SYNC hunt, type, payload and CRC of received words
   * - lane pattern
     - ``bn_d2d_prbs``
     - in ``lc_``
     - PRBS15 generator for all lanes and the checker with its failed-lane vector
   * - map logic
     - ``bn_d2d_map``
     - in ``lc_``
     - RX map from pattern failures and exclusion candidates, REPAIRED, SPARE_FAIL and LANE_EXCESS
   * - registers
     - ``bn_d2d_regs``
     - ``rg_``
     - APB slave, control and timer registers, status, error log, event counters, read mux
   * - CRC
     - ``bn_d2d_crc``
     - \-
     - the frame CRC as one XOR tree per bit, one instance in the sender and one in the receiver

``bn_rr_arb`` picks the credit, and the RAMs sit behind ``bn_ram_1r1w`` and ``bn_ram_1p``. The
bound checkers of ``rtl/d2d/checkers`` hold the unit invariants (``bn_d2d_txq_chk`` to
``bn_d2d_regs_chk``) and the top-level ones (``bn_d2d_chk``).

Pipeline
--------

Cycles count from the arrival of a flit at flit in, for a flit that meets an empty TX queue and a
sender that can take it.

.. list-table::
   :header-rows: 1

   * - cycle
     - unit
     - work
   * - 0
     - TX queue, sender F0
     - The flit is presented at the head through the bypass. F0 chooses the frame (replay, new or
       idle), takes the flit and the credit, picks ``SEQ``, ``ACK`` and ``NAK``, writes the body
       into the replay RAM for a new frame or issues the read for a replayed one, and loads the F0
       registers.
   * - 1
     - sender F1, lane repair
     - F1 selects the body from the F0 register or the RAM's read data, computes the CRC and
       assembles the frame. The TX multiplexers shift it onto the physical lanes, and the TX lane
       register loads.
   * - 2
     - bond, lane repair
     - ``tx_lane`` crosses the bond, and the far end's raw lane register loads ``rx_lane``.
   * - 3
     - lane repair, receiver
     - The inverse multiplexers give the logical frame. The receiver computes the CRC, compares it,
       checks the sequence number and acts on the receiver table. The delivery registers, ``E``,
       the ACK, NAK and NAK-request registers toward the sender and the syndrome register load.
   * - 4
     - receiver
     - The flit is at flit out and the credit on ``co_credit``. The syndrome is matched against the
       single-bit table, and the logical hit is mapped to a physical lane.
   * - 5
     - receiver
     - The repair counter of that lane adds one.

A credit pulse at ``ci_credit`` in cycle 0 is offered through the credit bypass and rides the frame
built in cycle 0, so it reaches the far ``co_credit`` in cycle 4 as well.

The ACK round trip is eight cycles. A frame built in F0 in cycle ``t`` is checked at the far end in
``t + 3``, the far end's next F0 carries the new ACK in ``t + 4``, that frame is checked here in
``t + 7``, and the sender applies the ACK in ``t + 8``. About nine frames are therefore in the
window at full rate, against ``W = 32``. A NAK takes the same path: a bad frame checked in cycle
``c`` sets the NAK of the far end's frame built in ``c + 1``, the sender sees it in ``c + 5`` and
its first replayed frame is checked at the far end in ``c + 8``, so in-order delivery resumes about
ten cycles after the bad frame arrived. The NAKs drawn by the frames that were in flight behind the
bad one reach the sender up to seven cycles after the rewind started, inside the default holdoff of
12.

The vote runs beside cycles 3 and 4. The raw lane register of cycle 2 feeds a per-group popcount
register in cycle 3, and the sum and the threshold compares register the voted bit in cycle 4
(``VOTE_LAT`` = 2).

Sender
------

F0 holds the frame choice and all pointer state. Its inputs in a cycle are the TX queue's head flit
(``tq_flit_valid``, ``tq_flit_link``) and offered credit (``tq_cr_valid``, ``tq_cr_vc``), and the
receiver's registered ACK and NAK of the previous cycle (``rx_ack_valid``, ``rx_ack_seq``,
``rx_nak``). The ACK is applied first, which gives the ``A`` from which a rewind of the same cycle
starts. The rewind trigger is the OR of a NAK outside the holdoff, the replay timer and
``lc_enter_active``, each gated by ``n > 0``. The frame is then chosen:

* a rewind in progress, or one that starts in this cycle, reads the replay RAM at ``R mod W`` and
  advances ``R``, where ``R`` is the rewind pointer, loaded with ``A`` at the start and moved up to
  ``A`` when an ACK passes it,
* otherwise a new frame, taken when ``lc_active``, ``n < W`` and a flit or credit is offered, writes
  its body into the RAM at ``S mod W`` and advances ``S`` (``tx_flit_take``, ``tx_cr_take``),
* otherwise an idle frame.

The F0 registers hold the body of a new frame, the sequence number, ``ACK`` (``rx_ack_e``) and the
NAK flag, which is set by ``rx_nak_req`` and cleared as each frame is built. F1 takes the body from
the RAM's read data when F0 issued a read and from the F0 register otherwise, assembles the frame
with the reserved bits at 0, and computes the CRC with ``bn_d2d_crc``. ``tx_frame_f1`` goes to the
lane repair unit in the same cycle.

The replay buffer has a single port. A new frame writes it in F0, and a replayed frame reads it in
F0 with the data in F1. Rewinds build no new frames, so a read and a write never fall in one cycle,
and the last read of a rewind may be followed by a write in the next cycle. The wrapper's read data
holds until the next read, and F1 reads it only in the cycle after its read.

Beside the RAM, the sender keeps a live bit, flit valid and epoch per window entry in flops. The
live bit is set when the entry is written and cleared when an ACK passes it. ``tx_epoch_held`` is
the OR over live entries of each epoch. In the first DOWN cycle ``tx_ev_drop`` is the number of live
entries with a flit, and every live bit clears with ``A`` set to ``S``.

The replay timer has one bit more than ``rg_replay_timeout``, and a register value of 0 is compared
as 65,536. The holdoff counter, the replay timer and the rewind count hold while ``lc_active`` is
low, and a rewind in progress ends. A rewind ends when ``R`` reaches ``S``.
``tx_retrain_req`` pulses when the rewind count reaches ``rg_retrain_rewinds``.

TX queue
--------

The queue holds its flits in ``bn_ram_1r1w`` (``TXQ_DEPTH`` x ``LINK_W``) behind a front of two flop
slots, so the head is presented from flops. A RAM read reserves the front slot that its data lands
in one cycle later, and a read is issued whenever the RAM holds entries and a slot will be free, so
one pop per cycle is sustained.

A flit that arrives while the queue is empty is presented combinationally at the head
(``tq_flit_valid`` with the arriving flit) and, when taken, is never stored. One that is not taken
goes into the front. Arriving flits are written into the RAM only while the front is full, so the
head slot is loaded whenever the queue is not empty, and the order is kept.

Credits. Eight pending counters count ``ci_credit`` pulses not yet taken. The request vector of the
round robin (``bn_rr_arb``) is each VC's counter not zero OR its ``ci_credit`` pulse of the cycle,
so a pulse can be offered in its own cycle. ``tx_cr_take`` clears the grant, and the counter of that
VC adds its pulse and subtracts the take.

Counts. ``tq_acc_cnt`` holds ``acc`` per VC (plus one per flit accepted, minus one per ``co_credit``
pulse of the VC), and ``tq_dlv_cnt`` holds ``dlv`` (plus one per ``fo_valid`` of ``fo_vc``, minus
one per credit taken). ``tq_epoch_held`` comes from two per-epoch counts of the flits in the queue,
front stage included, and ``tq_count`` is the occupancy.

DOWN. With ``lc_down`` the queue empties, arriving flits are counted and dropped, pending counts
clear and no credit is offered. ``tq_drop_credit[v]`` is a register set in every cycle in which
``acc`` of VC ``v`` is not zero, and each pulse subtracts one. ``tq_ev_drop`` is the queue's
occupancy in the first DOWN cycle plus an arriving flit.

Lane repair
-----------

Each physical lane has a 3:1 multiplexer that picks local logical lane ``p``, ``p - 1`` or ``p - 2``
of its group. Its select is held one-hot in ``GROUP_SPARES + 1`` pick registers, so that the frame
bit passes one AND-OR gate between the CRC and the TX lane register, and a lane in the TX map has no
pick set. An unused lane at the top of a group would pick a logical lane past the group's last,
whose input is tied low, so it drives 0 as well. The TX lane register loads ``lc_tx_frame ? muxed
frame : lc_tx_pat``. It has no reset of its own and is cleared at the clock edge after the
synchronized reset asserts, so the lanes never change between edges.

The raw lane register loads ``rx_lane`` in every cycle and feeds the controller (``ln_rx_raw``).
Each logical lane has a 3:1 multiplexer that picks physical lane ``l``, ``l + 1`` or ``l + 2`` of
its group from the raw register, so ``ln_rx_frame`` is combinational and belongs to cycle 3. The RX
selects are exported (``ln_rx_sel``) for the syndrome's lane mapping.

Both sets of selects are computed from the maps (``lc_tx_map``, ``lc_rx_map``) and loaded on
``lc_map_load``. Per group, level ``s`` of a prefix OR marks the lanes with more than ``s`` map
lanes at or below them. Level 0 is the prefix OR of the map, level ``s`` the prefix OR of the map
ANDed with level ``s - 1`` shifted up one lane, and each takes log2(``GROUP_LANES``) gate levels. A
TX lane ``p`` is shifted by the number of levels set at lane ``p - 1``. An RX logical lane ``l``
moves up past the ``s``-th map lane when level ``s`` is set at lane ``l + s``. With map lanes
``f1 < f2`` this gives 0 below ``f1``, 1 while ``l + 1 < f2``, and 2 above. A map never holds more
than ``GROUP_SPARES`` lanes of a group, because the controller clips a larger far map. The selects
reset to the empty maps.

Receiver
--------

Cycle 3 runs from the raw register through the inverse multiplexers, one ``bn_d2d_crc`` tree and the
16-bit compare to the good flag, and in parallel through the 6-bit difference ``SEQ - E`` and its
compares. The receiver table is then an AND-OR of a few terms, and its outcome enables the delivery
registers (``fo_valid``, ``fo_link``, ``rx_co_credit``) and ``E``. While ``lc_rx_en`` is low no
frame is checked and no event leaves the unit.

The registered outputs of cycle 3 are:

* toward the sender, ``rx_ack_valid`` and ``rx_ack_seq`` and ``rx_nak`` from each good frame,
  ``rx_ack_e`` (``E - 1``) and ``rx_nak_req`` for each bad or ahead frame,
* toward the controller, ``rx_bad`` and ``rx_good``,
* the error state ``rx_err_state``, and the event pulses ``rx_ev_good``, ``rx_ev_bad``,
  ``rx_ev_flit`` and ``rx_ev_nak``,
* the syndrome, with a flag for a bad frame.

In cycle 4 the syndrome is compared with the ``FRAME_W`` single-bit syndromes, a constant table that
a constant function computes at elaboration. The result is one-hot over the logical bits, or zero
for a multi-bit error. It is mapped to the physical lanes through the RX selects (lane ``p`` is hit
when logical ``p``, ``p - 1`` or ``p - 2`` is hit with the select that points at ``p``) and
registered. In cycle 5 the counter of the hit lane adds one and saturates at 255.

The window counter counts checked frames while ``lc_rx_en`` is high and is compared with
``rg_repair_window``. When it reaches the value, it and every repair counter clear, and a pending
increment of that cycle is dropped. ``rx_at_thr[p]`` compares each counter with
``rg_repair_threshold`` and is low for a threshold of 0. ``rx_repair_cnt`` exports all counters to
the registers.

Link controller
---------------

The controller holds the link state, the training step, a 16-bit step timer, the attempt count, the
back-off counter, ``been_active``, the arming count and the latched auto-repair lanes. It drives
``lc_tx_frame`` (ACTIVE), ``lc_rx_en`` (ACTIVE), ``lc_active`` (ACTIVE after the guard),
``lc_enter_active`` (the guard's last cycle), ``lc_down``, and ``lc_map_load`` (the guard's first
cycle, with the new map registers). Outside the ACTIVE
state ``lc_tx_pat`` carries the word sender's bit on every lane, the pattern, or zeros.

The step timer saturates at 65,535. Its next value, one bit wider, is compared with the step limit,
which is ``rg_train_timeout`` or 65,536 for a register value of 0, so the limit is reached in the
65,536th cycle of a step as well.

Vote. The first stage counts the ones of each group's raw lanes (46 lanes into 6 bits) and registers
the counts. The second adds the ``LANE_GROUPS`` counts, compares the sum with ``LANES -
VOTE_DISSENT`` and ``VOTE_DISSENT``, and registers the bit and its valid flag.

Word sender. A shift register is loaded with the next word, SYNC, TYPE, payload and CRC, and shifts
out one bit per cycle. The CRC is computed serially as the TYPE and payload bits leave the shift
register, and is then shifted out. The sender reports the end of each word to the step logic, which counts TREQs and decides at word
ends.

Word parser. An 8-bit hunt register compares with SYNC. A bit counter, the type register, a payload
shift register of ``LANES`` bits and a serial CRC register (seeded at TYPE) read the rest of the
word. An invalid voted bit clears it. At the last CRC bit it reports one event: TREQ with FRESH,
TACK, MAP with its payload, READY, DOWN, or a MAP-type word with a bad CRC. The step logic decides
which events count in the current step, and holds the flag of the far TACK for the attempt.

Lane pattern. The generator is a ``LANES``-bit register that holds ``p[n]`` to ``p[n + LANES - 1]``.
Each cycle it shifts down by one lane and takes ``p[n + LANES]``, the XOR of its lanes
``LANES - 15`` and ``LANES - 14``, at the top. Its start value ``p[0]`` to ``p[LANES - 1]`` is a
constant. The checker has a twin register whose start value is the constant for the first compared
pattern cycle, loaded when the parser reports the far TACK, so that pattern cycle ``VOTE_LAT + 1``
is the first compared whatever the parser's latency. Each compared cycle ORs the XOR of the raw
lanes and the expected lanes into a sticky failed-lane vector, until pattern cycle
``PATTERN_CYCLES - 1``.

Map logic. The map is built in a few cycles at the start of step MAP, well inside its 16. Per group,
a count of the failed-lane vector decides SPARE_FAIL. The candidates (``rg_lane_exclude``,
``lc_repaired``, ``rx_at_thr`` and the latched lanes) without the failed lanes go through two
priority encoders per group, which take the lowest and the next candidate while the group has room.
The remaining candidates decide LANE_EXCESS. The map register, REPAIRED and the error pulses load at
the end. The far map is taken from the parser's payload register, and a far map with more than
``GROUP_SPARES`` lanes in a group fails the attempt.

Retrain triggers are an OR of ``rg_retrain``, ``tx_retrain_req``, the auto-repair term and a TREQ
event while armed. The auto-repair term is the OR over lanes of ``rx_at_thr & ~lc_rx_map`` within
the groups whose map count is below ``GROUP_SPARES``, and its lane vector loads the latch in the
trigger's cycle. ``lc_err`` carries one pulse per error kind, with ``lc_err_group`` from the map
logic.

Registers
---------

The APB slave completes every transfer in its first access-phase cycle. Writes decode the address
to one register. The read mux is two-level, a register group and a word within it, over the 16
control and status words, 32 lane words, 12 counters and 64 repair counter words. Each event
counter is a 32-bit saturating incrementer, and DROPPED adds ``tx_ev_drop + tq_ev_drop``. The error
log takes ``lc_err`` and ``lc_err_group`` with ``lc_state``.

.. list-table::
   :header-rows: 1

   * - counter
     - event input
   * - FRAMES_TX
     - ``tx_ev_frame``
   * - FRAMES_RX
     - ``rx_ev_good``
   * - FLITS_TX
     - ``tx_ev_flit``
   * - FLITS_RX
     - ``rx_ev_flit``
   * - CRC_ERR
     - ``rx_ev_bad``
   * - NAK_TX
     - ``tx_ev_nak``
   * - NAK_RX
     - ``rx_ev_nak``
   * - REWINDS
     - ``tx_ev_rewind``
   * - TIMEOUTS
     - ``tx_ev_timeout``
   * - RETRAINS
     - ``lc_ev_retrain``
   * - TRAIN_FAILS
     - ``lc_ev_train_fail``
   * - DROPPED
     - ``tx_ev_drop``, ``tq_ev_drop``

RAM macros
----------

.. list-table::
   :header-rows: 1

   * - array
     - wrapper
     - shape
     - macros at the default size
   * - TX queue
     - ``bn_ram_1r1w``
     - 64 x 141
     - three ``fakeregfile_64x64``, 51 bits of padding
   * - replay buffer
     - ``bn_ram_1p``
     - 32 x 146
     - four ``fakeram_32x46``, 38 bits of padding

Arrays of 4,096 bits or less stay in flops inside the wrappers, which covers both RAMs at the small
size. ``bn_ram_1p`` maps a 32-word array onto ``fakeram_32x46`` banks over the width, in the same
way as ``bn_ram_1r1w`` does for its register files, and ``dv/ram`` holds the simulation model of
each macro. Both wrappers read in one cycle and hold the read data until the next read.

Timing budget
-------------

The estimates below come from logic depth, with the macro clock-to-output of about 0.22 ns and a
32-bit add of about 1.1 ns at the slow corner. No synthesis has been run on the adapter.

.. list-table::
   :header-rows: 1

   * - stage
     - path
     - estimate
   * - F0
     - arriving flit or front register, head mux, frame choice, replay RAM write data and address,
       F0 registers
     - about 1.0 ns, the pointer compares run on registered state
   * - F1
     - replay RAM read data, body mux, CRC tree over 160 bits (about eight XOR levels), TX lane
       3:1 mux, frame or pattern mux, TX lane register
     - about 1.2 ns
   * - cycle 3
     - raw register, inverse 3:1 mux, CRC tree and compare, sequence compare, receiver table,
       enables of about 150 delivery flops
     - about 1.3 ns
   * - syndrome
     - 176 compares of 16 bits, one-hot to physical map, register
     - about 0.6 ns
   * - vote
     - popcount of 46 lanes, then a sum of four 6-bit counts and two compares
     - about 0.8 ns each stage
   * - repair counters
     - 8-bit saturating add and window clear, 24-bit window compare
     - about 0.9 ns

The three frame stages each fit one cycle without retiming. The enables of the delivery registers
and of the TX lane register are the largest fan-outs (about 150 and 184 flops) and are buffered in
synthesis. The bond crossing itself is a register-to-register path between dies and is timed by the
integrator.
