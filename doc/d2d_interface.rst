Bornite-NoC die-to-die adapter interface
========================================

The die-to-die adapter (``bn_d2d``) carries one vertical link of the mesh across a hybrid bond. A
pair of adapters is placed in a Z link, one at each end. Each end takes the link port of the router
on its own die, and drives and receives the lanes of the bond. The pair delivers every flit once and
in order and passes credits back, across a bond whose lanes can flip bits, fail at bring-up or
degrade in service. Each end sends one frame per cycle protected by a CRC-16 and replays the frames
that the far end could not accept. Failed lanes are replaced by spare lanes of their group, and the
link can retrain under traffic without a reset and without losing, duplicating or reordering a
flit.

The logic-side ports carry the mesh's link format unchanged, so a pair can be placed in any Z link
between two ``bn_router`` ports, and nothing in the adapter depends on the mesh's RTL. Both dies of
a stack run on one clock (360 MHz target), and the adapter has one reset. The bond's drivers,
receivers and ESD structures are outside the block. A lane is one bit per clock, registered at the
sending die (``tx_lane``) and again at the receiving die, so the crossing takes one cycle.

This document specifies what can be seen at the adapter's ports and registers. It is the reference
for the testbench and the reference model. The router's side of the link is specified in the
Bornite-NoC interface.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - legal values
     - meaning
   * - ``FLIT_W``
     - 128
     - 128 beside a ``bn_router``, any width of 1 or more for proofs
     - flit data width
   * - ``SEQ_W``
     - 6
     - 3 to 7
     - sequence number width
   * - ``LANES``
     - 184
     - a multiple of ``LANE_GROUPS``, at most 255
     - physical lanes in each direction
   * - ``LANE_GROUPS``
     - 4
     - 1 to 15
     - repair groups
   * - ``GROUP_SPARES``
     - 2
     - 1 or 2
     - spare lanes per group
   * - ``REPLAY_DEPTH``
     - 32
     - ``2**(SEQ_W-1)``
     - replay buffer entries
   * - ``TXQ_DEPTH``
     - 64
     - a power of two, at least the credit bound of the far router's input port (36 for
       ``bn_router``), at most 256
     - TX queue entries
   * - ``PATTERN_CYCLES``
     - 128
     - 16 to 16384
     - cycles of the lane pattern in training

Nine more parameters give the reset values of the timer and threshold registers (see Registers).

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - legal values
   * - ``REPLAY_TIMEOUT``
     - 64
     - 0 to 65535
   * - ``NAK_HOLDOFF``
     - 12
     - 0 to 255
   * - ``RETRAIN_REWINDS``
     - 8
     - 0 to 15
   * - ``TRAIN_TIMEOUT``
     - 1024
     - 0 to 65535
   * - ``TRAIN_ATTEMPTS``
     - 4
     - 0 to 15
   * - ``BACKOFF_CYCLES``
     - 4096
     - 0 to 65535
   * - ``TRAIN_ARM``
     - 16
     - 0 to 255
   * - ``REPAIR_THRESHOLD``
     - 32
     - 0 to 255
   * - ``REPAIR_WINDOW``
     - 65536
     - 0 to 16777215

The quantities below follow from the parameters. ``S`` stands for ``SEQ_W`` and ``F`` for
``FLIT_W``.

.. list-table::
   :header-rows: 1

   * - name
     - value
     - default
   * - ``GROUP_LANES``
     - ``LANES / LANE_GROUPS``, physical lanes per group
     - 46
   * - ``GROUP_LOGICAL``
     - ``GROUP_LANES - GROUP_SPARES``, logical lanes per group
     - 44
   * - ``FRAME_W``
     - ``LANE_GROUPS * GROUP_LOGICAL``, frame width and number of logical lanes
     - 176
   * - ``LINK_W``
     - ``13 + F``, link fields of one flit
     - 141
   * - ``BODY_W``
     - ``5 + LINK_W``, frame body
     - 146
   * - ``FR_USED``
     - ``35 + 2*S + F``, frame bits in use
     - 175
   * - ``M``
     - ``2**S``, sequence space
     - 64
   * - ``W``
     - ``REPLAY_DEPTH = M / 2``, replay window
     - 32
   * - ``VOTE_DISSENT``
     - ``LANE_GROUPS * GROUP_SPARES``, lanes that may dissent from a training bit
     - 8
   * - ``TW_SHORT_LEN``
     - 32, bits of a short training word
     - 32
   * - ``TW_MAP_LEN``
     - ``28 + LANES``, bits of a MAP word
     - 212

``FRAME_W`` must be at least ``FR_USED``. The RAM wrappers limit the shapes that can be built. At
``FLIT_W = 128`` the replay buffer is 32 entries deep in macros or at most 16 in flops, and the TX
queue is 64 or 128 entries deep. Both ends of a link must be built with the same parameters. The
size used for lint and proofs is ``FLIT_W = 8``, ``SEQ_W = 3``, ``REPLAY_DEPTH = 4``,
``TXQ_DEPTH = 8``, ``LANES = 56``, ``LANE_GROUPS = 2``, ``GROUP_SPARES = 2`` and
``PATTERN_CYCLES = 16``, which gives 26 logical lanes per group, ``FRAME_W = 52`` and
``FR_USED = 49``.

Ports
-----

Directions are seen from the adapter.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - the only clock
   * - ``rst_n``
     - in
     - 1
     - reset, active low, synchronized to ``clk`` inside (see Reset)
   * - ``psel``
     - in
     - 1
     - APB select
   * - ``penable``
     - in
     - 1
     - APB enable
   * - ``pwrite``
     - in
     - 1
     - APB write
   * - ``paddr``
     - in
     - 12
     - APB byte address
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB completion
   * - ``pslverr``
     - out
     - 1
     - APB error, valid with ``pready``
   * - ``fi_valid``
     - in
     - 1
     - flit in valid, from the local router's output link
   * - ``fi_vc``
     - in
     - 3
     - flit in virtual channel
   * - ``fi_head``
     - in
     - 1
     - flit in head flag
   * - ``fi_tail``
     - in
     - 1
     - flit in tail flag
   * - ``fi_epoch``
     - in
     - 1
     - flit in epoch
   * - ``fi_la``
     - in
     - 7
     - flit in lookahead port set
   * - ``fi_flit``
     - in
     - ``FLIT_W``
     - flit in data
   * - ``co_credit``
     - out
     - 8
     - credit out, one pulse wire per VC to the local router's output port
   * - ``fo_valid``
     - out
     - 1
     - flit out valid, to the local router's input link
   * - ``fo_vc``
     - out
     - 3
     - flit out virtual channel
   * - ``fo_head``
     - out
     - 1
     - flit out head flag
   * - ``fo_tail``
     - out
     - 1
     - flit out tail flag
   * - ``fo_epoch``
     - out
     - 1
     - flit out epoch
   * - ``fo_la``
     - out
     - 7
     - flit out lookahead port set
   * - ``fo_flit``
     - out
     - ``FLIT_W``
     - flit out data
   * - ``ci_credit``
     - in
     - 8
     - credit in, one pulse wire per VC from the local router's input port
   * - ``tx_lane``
     - out
     - ``LANES``
     - lanes to the bond, from a register
   * - ``rx_lane``
     - in
     - ``LANES``
     - lanes from the bond
   * - ``st_link_up``
     - out
     - 1
     - the link state is ACTIVE
   * - ``st_link_down``
     - out
     - 1
     - the link state is DOWN
   * - ``st_epoch_held``
     - out
     - 2
     - bit ``e`` is high while the adapter holds a flit of epoch ``e`` (see Status outputs)

``fo_*``, ``co_credit``, ``tx_lane`` and the status outputs come from registers. With ``fo_valid``
low the other ``fo_*`` fields are unspecified, and with ``fi_valid`` low the ``fi_*`` fields are
ignored. Every output changes no earlier than 1% of the clock period after the rising edge of
``clk`` at the adapter's registers (27.8 ps at 2.777 ns), and every input, the lanes included, must
hold its value for at least that long after the edge.

The link fields of a flit are packed from bit 0 as ``{flit, la, epoch, tail, head, vc}``. This is
the order in which they travel in a frame and are kept in the TX queue and the replay buffer.

.. list-table::
   :header-rows: 1

   * - link field
     - bits at ``FLIT_W = 128``
     - bits
   * - ``vc``
     - 2:0
     - 2:0
   * - ``head``
     - 3
     - 3
   * - ``tail``
     - 4
     - 4
   * - ``epoch``
     - 5
     - 5
   * - ``la``
     - 12:6
     - 12:6
   * - ``flit``
     - 140:13
     - ``12+F``:13

Connection to a router
~~~~~~~~~~~~~~~~~~~~~~

An adapter takes one port ``p`` of a ``bn_router`` (Up or Down) and is wired by lane ``p`` of the
router's link vectors, which is bits ``[p*w +: w]`` of a vector whose field is ``w`` bits wide (8
for the credit vectors). The Up port of a router on one tier reaches the Down port of the router
above it through two adapters and the bond between them.

.. list-table::
   :header-rows: 1

   * - adapter port
     - router signal
   * - ``fi_valid``, ``fi_vc``, ``fi_head``, ``fi_tail``, ``fi_epoch``, ``fi_la``, ``fi_flit``
     - ``lo_valid_lk``, ``lo_vc_lk``, ``lo_head_lk``, ``lo_tail_lk``, ``lo_epoch_lk``,
       ``lo_la_lk``, ``lo_flit_lk``, lane ``p``
   * - ``co_credit``
     - ``dn_credit``, lane ``p``
   * - ``fo_valid``, ``fo_vc``, ``fo_head``, ``fo_tail``, ``fo_epoch``, ``fo_la``, ``fo_flit``
     - ``li_valid_lk``, ``li_vc_lk``, ``li_head_lk``, ``li_tail_lk``, ``li_epoch_lk``,
       ``li_la_lk``, ``li_flit_lk``, lane ``p``
   * - ``ci_credit``
     - ``rt_credit``, lane ``p``

Flit in has no ready. The router sends a flit only with a credit for the far router's input buffer,
so an end holds at most as many flits as that buffer has slots (six VCs of 4 and two of 6, 36 flits
for ``bn_router``). ``TXQ_DEPTH`` must be at least this bound. A flit sent without a credit is a
fault of the environment, and its effect is undefined. Credits at ``ci_credit`` are pulses, one per
freed slot of the local router's input buffer, in any number of VCs per cycle.

Reset
-----

``rst_n`` resets the whole adapter. The replay state, the TX queue, the lane maps, the repair
counters, the event counters, the error log and the registers return to their reset values.

Both the assertion and the release of ``rst_n`` are synchronized to ``clk`` by a two-stage
synchronizer, so ``tx_lane`` and every register of the adapter change only after rising edges of
``clk``, even when ``rst_n`` falls between edges. A lane register cleared between edges could hand
the far die a frame with only some of its ones cleared, which the CRC-16 is not certain to detect.
``rst_n`` must be held low for at least three rising edges of ``clk``, with ``clk`` running.

Let A1 be the first rising edge of ``clk`` at which ``rst_n`` is low, A2 the next edge and A3 the
one after it, and let E1 and E2 be the first two rising edges at which ``rst_n`` is high. Up to A2
the adapter runs as usual. It enters reset at A2, and everything that it holds at A2 is lost. From
A2 until E2:

* ``fo_valid``, ``co_credit``, ``st_link_up``, ``st_link_down`` and ``st_epoch_held`` are zero and
  ``pready`` is low in every cycle after A2,
* flits at flit in and credits at ``ci_credit`` are ignored,
* ``tx_lane`` carries the adapter's last frame, or last training cycle, in the cycle after A2, and
  is all zero from A3 until training starts after E2.

At power-on these hold from the third rising edge of ``clk`` with ``rst_n`` low.

From the cycle after E2 the adapter runs. A flit or credit presented in that cycle is taken at the
next edge, and an APB setup phase in that cycle is served. The link state is RESET until the edge
that ends that cycle, and TRAIN from then on. The first TREQ word starts on ``tx_lane`` within 4
cycles of E2.

The router on the same die must leave reset no earlier than the adapter, because flits and credits
that it sends before the adapter runs are lost. The mesh's routers also leave reset at E2, through
a two-stage synchronizer of their own, so a router and an adapter that share ``rst_n`` meet this
rule. An adapter is reset together with the router that it connects to, and a reset of one without
the other is not supported.

The two ends of a link, with the routers of both dies, are normally reset together. Both ends then
train from the start, and the flits that a router sends from the first cycle after the release
wait in its adapter and are delivered once training ends. A reset of one end alone, meaning one
adapter with the routers of its die, is a link failure that the other end contains (see Far reset
and DOWN).

Lanes
-----

Each direction has ``LANES`` physical lanes, numbered 0 to ``LANES - 1``, split into
``LANE_GROUPS`` groups. Group ``g`` holds the physical lanes ``g*GROUP_LANES`` to
``(g+1)*GROUP_LANES - 1`` and carries the logical lanes ``g*GROUP_LOGICAL`` to
``(g+1)*GROUP_LOGICAL - 1``. Frame bit ``j`` travels on logical lane ``j``. By default group ``g``
holds physical lanes ``46g`` to ``46g + 45`` and logical lanes ``44g`` to ``44g + 43``.

A lane map has one bit per physical lane, set for a lane that is not used. It holds at most
``GROUP_SPARES`` lanes per group. Each direction has its own map. The receiving end decides it in
training, uses it as its RX map and sends it to the sending end, which uses it as its TX map.

Within a group, the lanes that are not in the map carry the logical lanes in ascending order: the
``k``-th such physical lane (counting from 0 at the lowest) carries local logical lane ``k``, for
``k`` below ``GROUP_LOGICAL``. A logical lane above a failed physical lane therefore moves up by
one, and above two failed lanes by two. The physical lanes that carry no logical lane (those in the
map, and the highest lanes of a group with fewer than ``GROUP_SPARES`` lanes in its map) drive 0
while frames are sent. For example, with local lanes 3 and 10 of a group in the map, local logical
lanes 0 to 2 travel on physical lanes 0 to 2, logical 3 to 8 on physical 4 to 9, and logical 9 to
43 on physical 11 to 45. With only lane 3 in the map, logical 3 to 43 travel on physical 4 to 44,
and physical lane 45 drives 0. With an empty map, physical lanes 44 and 45 drive 0.

The sender's physical lane with local index ``p`` carries local logical lane ``p - s``, where ``s``
(0, 1 or 2) is the number of TX map lanes below ``p`` in its group. The receiver's logical lane with
local index ``l`` takes physical lane ``l + s``, where ``s`` is the number of RX map lanes below
that physical lane. Both maps are empty at reset. A new pair of maps takes effect when the ACTIVE
state is entered (see Training).

Frames
------

While the frame path is on (the ACTIVE state), each end sends one frame of ``FRAME_W`` bits per
cycle. In the table ``B`` is the first body bit, ``17 + 2*S`` (29 by default).

.. list-table::
   :header-rows: 1

   * - field
     - bits by default
     - bits
     - meaning
   * - CRC
     - 15:0
     - 15:0
     - frame CRC
   * - ACK
     - 21:16
     - ``15+S``:16
     - cumulative acknowledgment, ``E - 1`` of this end's receiver
   * - NAK
     - 22
     - ``16+S``
     - negative acknowledgment
   * - SEQ
     - 28:23
     - ``16+2S``:``17+S``
     - sequence number of a sequenced frame, 0 in an idle frame
   * - CR_VALID
     - 29
     - ``B``
     - the frame carries a credit
   * - CR_VC
     - 32:30
     - ``B+3``:``B+1``
     - VC of the credit
   * - FV
     - 33
     - ``B+4``
     - the frame carries a flit
   * - vc
     - 36:34
     - ``B+7``:``B+5``
     - flit VC
   * - head
     - 37
     - ``B+8``
     - flit head flag
   * - tail
     - 38
     - ``B+9``
     - flit tail flag
   * - epoch
     - 39
     - ``B+10``
     - flit epoch
   * - la
     - 46:40
     - ``B+17``:``B+11``
     - flit lookahead port set
   * - flit
     - 174:47
     - ``B+17+F``:``B+18``
     - flit data
   * - reserved
     - 175
     - ``FRAME_W-1``:``FR_USED``
     - sent as 0, covered by the CRC, ignored by the receiver

Bits ``B`` to ``B + BODY_W - 1`` are the body (credit, flit valid and link fields). It is what the
replay buffer keeps of a frame. A frame with FV or CR_VALID set is sequenced and carries a
sequence number in SEQ. A frame with neither is idle. An idle frame is sent with SEQ and all body
bits at 0 and carries only ACK and NAK. The flit fields of a frame with FV low are sent as 0 and
ignored, and so is CR_VC with CR_VALID low.

Every frame, idle or sequenced, new or replayed, carries the ACK and NAK of the cycle in which it is
built. ACK is ``E - 1`` modulo ``M`` of the end's receiver, the last sequence number delivered
in order. At reset ``E`` is 0, so the first ACK is ``M - 1`` (63), which lies outside any window and
is ignored. NAK is 1 when the end's receiver has requested a NAK since the previous frame was built.
A frame is built in each cycle, so a request reaches the next frame, idle or not.

Frame CRC
~~~~~~~~~

The CRC is CCITT's polynomial ``x^16 + x^12 + x^5 + 1`` (0x1021). A 16-bit register ``c`` is seeded
with 0xFFFF, and the frame bits ``FRAME_W - 1`` down to 16 are shifted in, highest first. For each
bit ``b``, ``f = c[15] ^ b``, then ``c = c << 1`` (dropping bit 16), and ``c = c ^ 0x1021`` when
``f`` is 1. Bits 15:0 of the frame carry ``c ^ 0xFFFF``. A receiver computes the same value over
the received bits ``FRAME_W - 1`` to 16 and compares it with the received bits 15:0.

The seed and the inversion make a frame of all zeros or all ones fail, which is what training words
and an end in reset look like to a receiver that is still ACTIVE. At the default size an all-zero
frame would need the CRC field 0x0947 and an all-one frame 0xBA15, against 0x0000 and 0xFFFF that
they carry. At the small size the values are 0x32F7 and 0xCEC1. The idle frame sent after reset at
the default size (ACK 63, all other bits 0) is 0x3FCEFB, with CRC 0xCEFB.

The syndrome of a received frame is its CRC field XOR the CRC computed over its received bits.
Because the code is linear, a single flipped bit ``i`` gives a syndrome that does not depend on the
rest of the frame. For ``i`` below 16 it is ``1 << i``. For ``i`` of 16 or more it is the CRC,
seeded with 0 and without the final inversion, of a frame whose only set bit is ``i``. This is
``x^i mod (x^16 + x^12 + x^5 + 1)``, and the ``FRAME_W`` values are distinct. By default bit 16
gives 0x1021, bit 17 0x2042, bit 174 0xBD6D and bit 175 0x6AFB. The syndromes of the all-zero
frame (0x0947) and of the all-one frame (0x45EA) are not among them, so such frames do not count
against a lane.

Replay
------

Sequence numbers
~~~~~~~~~~~~~~~~

Sequence numbers count modulo ``M = 2**SEQ_W``. The window ``W = M/2`` equals ``REPLAY_DEPTH``.

The receiver keeps ``E``, the sequence number that it expects next. For a good sequenced frame with
sequence ``s`` it computes ``d = (s - E) mod M``. ``d = 0`` is the expected frame, ``d`` from 1 to
``W - 1`` is ahead of ``E``, and ``d`` of ``W`` or more is behind ``E`` (a duplicate).

The sender keeps ``A``, the oldest unacknowledged sequence number, and ``S``, the next new one. The
outstanding count is ``n = (S - A) mod M``, from 0 to ``W``. An ACK ``k`` from a good frame is in
the window when ``(k - A) mod M < n``, and then ``A`` becomes ``k + 1``. Such an ACK is called
progress. An ACK outside the window is ignored.

``E``, ``A`` and ``S`` are 0 after reset. They keep their values through training and FAILED, and
only reset changes them otherwise. DOWN sets ``A`` to ``S``.

Receiver
~~~~~~~~

The receiver is enabled in the ACTIVE state, its guard included (see Training). While it is enabled
it checks one frame per cycle and acts on it as follows.

.. list-table::
   :header-rows: 1

   * - frame
     - action
   * - CRC good, sequenced, ``d = 0``
     - deliver the flit (if FV) at flit out and the credit (if CR_VALID) at ``co_credit``,
       ``E`` advances by one, the error state ends
   * - CRC good, sequenced, behind ``E``
     - discard, a duplicate from a replay
   * - CRC good, sequenced, ahead of ``E``
     - discard, enter the error state, request a NAK
   * - CRC good, idle
     - no delivery
   * - CRC bad
     - discard all of it, ACK and NAK included, enter the error state, request a NAK

The ACK and NAK fields of each good frame go to the sender, whichever row applies. SEQ is read
only from good sequenced frames and the body only from the frame that is delivered. The fields of a
bad frame are not used, and its syndrome is decoded for the repair counters.

Every bad or ahead frame requests a NAK, and the sender's holdoff absorbs a burst of them. The error
state has no effect on the protocol. It is shown as STATUS.RX_ERROR, which is set by a bad or ahead
frame and cleared by a delivery, and it keeps its value while the receiver is off. A delivered flit
appears at flit out and a delivered credit as a one-cycle pulse on its VC's ``co_credit`` wire, both
in the cycle after the frame is checked. Nothing is delivered while the receiver is off.

Sender
~~~~~~

The sender builds one frame per cycle. Outside the ACTIVE state, and in the ACTIVE guard, the frame
is idle. In the ACTIVE state after the guard it is chosen in this order:

1. While a rewind runs, the next frame of the rewind, replayed from the replay buffer with the ACK
   and NAK of its cycle.
2. Otherwise, while ``n < W``, a new frame. It takes the flit at the head of the TX queue, if any,
   and the credit that the TX queue offers, if any. With either it is sequenced. It carries ``S``
   as its sequence number and is written into the replay buffer, and ``S`` advances by one. With
   neither it is idle.
3. Otherwise (the window is full) an idle frame.

A rewind sends the frames from ``A`` to ``S - 1`` again, in order, one per cycle. It starts from the
value of ``A`` after any ACK of the cycle in which it starts, and it ends when it has sent frame
``S - 1``. A frame that is acknowledged before the rewind reaches it is skipped, and the rewind goes
on from the frame after the ACK. No new frame is built while a rewind runs. A rewind that would
start while ``n = 0`` does not start and is not counted. A rewind in progress ends when the link
leaves the ACTIVE state.

A rewind starts for any of these reasons:

* A NAK from a good frame, while ``n > 0`` and outside the holdoff. For ``NAK_HOLDOFF`` cycles after
  a rewind starts, for any reason, NAKs are ignored.
* The replay timer. It counts the cycles in which the window is not empty, and restarts from 0 at
  each progress and at each rewind start. When it reaches ``REPLAY_TIMEOUT``, or 65,536 for a value
  of 0, a rewind starts. A value of 1 to 7 is below the ACK round trip of 8 cycles and rewinds
  before the first ACK of a frame returns, so delivery stays exactly once and in order, at a lower
  rate. A ``RETRAIN_REWINDS`` that such rewinds reach within one round trip also asks for retrains.
* The end of the ACTIVE guard. The sender rewinds to the oldest unacknowledged frame when it enters
  the ACTIVE state, so frames lost during training are sent again.

The room for a new frame is judged on ``n`` before the ACK of the cycle. No new frame is built in a
cycle with a rewind trigger, even when that cycle's ACK empties the window and the rewind therefore
does not start.

A rewind that starts during a rewind restarts it from the current ``A``. NAKs and the replay timer
act only in the ACTIVE state after the guard, and the holdoff and the timer hold their counts while
the link is elsewhere. ACKs are applied from all good frames, in the guard too.

The sender counts the rewinds since the last progress. When the count reaches ``RETRAIN_REWINDS``,
the sender asks for a retrain and the count returns to 0. Progress also returns it to 0, and the
count is kept through training. A value of 0 never asks.

The replay buffer holds the bodies of the frames in the window. The sender keeps the flit valid and
epoch of each window entry, so that it can report the epochs that it holds and count dropped flits.

TX queue and credits
~~~~~~~~~~~~~~~~~~~~

A flit accepted at flit in enters the TX queue, a FIFO in the order of acceptance. A flit that
arrives while the queue is empty can be taken into a new frame in its cycle of arrival, and then it
is not stored. Flits wait in the queue while the link is not ACTIVE, while a rewind runs and while
the window is full.

A credit pulse at ``ci_credit`` adds one to the pending count of its VC. A new frame takes at most
one credit. The credit offered is chosen round robin over the VCs whose pending count is not zero or
whose ``ci_credit`` wire pulses in that cycle, starting after the VC of the last credit taken. A
pulse can ride a frame built in its own cycle. Credits wait while no new frame is built.

Each end keeps two counts per VC:

* ``acc``: flits accepted at flit in, minus credits pulsed at ``co_credit``. It is the number of
  flits whose slot in the far router's input buffer the local router still counts as taken.
* ``dlv``: flits delivered at flit out, minus credits taken into frames. It is the number of flits
  delivered to the local router whose credits have not yet left this end.

Their sums over the VCs are read in the CREDITS register. For each VC, the local router's credit
count for that VC plus ``acc`` equals the depth of the far router's input buffer for that VC,
except for credits in the one cycle between ``co_credit`` and the router's counter.

Link states
-----------

.. list-table::
   :header-rows: 1

   * - value
     - state
     - lanes carry
     - receiver
     - sender
   * - 0
     - RESET
     - zeros after the last frame (see Reset)
     - off
     - idle frames, not sent
   * - 1
     - TRAIN
     - training words and the lane pattern
     - off
     - idle frames, not sent
   * - 2
     - ACTIVE
     - frames
     - on
     - idle frames in the guard, then new and replayed frames
   * - 3
     - FAILED
     - zeros
     - off
     - idle frames, not sent
   * - 4
     - DOWN
     - DOWN words
     - off
     - off, window emptied

``st_link_up`` is high in ACTIVE and ``st_link_down`` in DOWN. While the link is not ACTIVE, flits
wait in the TX queue and credits in the pending counts, except in DOWN.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - when
   * - any
     - RESET
     - edge A2 of a reset (see Reset)
   * - RESET
     - TRAIN (REQ)
     - the edge that ends the cycle after E2
   * - TRAIN
     - TRAIN (REQ)
     - a failed attempt while fewer than ``TRAIN_ATTEMPTS`` attempts in a row have failed, or a
       TREQ received in step MAP or READY (not a failed attempt, see Steps)
   * - TRAIN
     - ACTIVE (GUARD)
     - step READY ends
   * - TRAIN
     - FAILED
     - the ``TRAIN_ATTEMPTS``-th failed attempt in a row
   * - TRAIN
     - DOWN
     - step REQ ends with both of the last two TREQs received carrying FRESH, at an end that has
       been ACTIVE since its reset
   * - ACTIVE
     - TRAIN (REQ)
     - a retrain trigger (see Retrain)
   * - FAILED
     - TRAIN (REQ)
     - ``BACKOFF_CYCLES`` cycles after entering FAILED (one cycle for 0), or a good TREQ received
       in FAILED
   * - DOWN
     - \-
     - left only through reset

An end has been ACTIVE (STATUS.BEEN_ACTIVE) from the first good frame, idle or sequenced, that its
receiver checks in the ACTIVE state after reset. Only reset clears it. The entry into ACTIVE alone
does not set it, because a good frame is what shows that the far end reached ACTIVE too. An end
whose far end lost the last READY word and trained again therefore still counts as fresh, and the
two ends train again without a DOWN.

Training
--------

Voted channel
~~~~~~~~~~~~~

In training a sender drives the same bit on all ``LANES`` physical lanes in each cycle, those in its
TX map included, so the channel carries one bit per cycle. The receiver counts the ones over all
``LANES`` received lanes. A count of ``LANES - VOTE_DISSENT`` or more gives a 1, a count of
``VOTE_DISSENT`` or less gives a 0, and any other count gives no bit. By default a bit counts only
when at most eight lanes dissent, so the channel works with two failed lanes in every group, and a
data frame cannot pass for a training bit. The vote takes ``VOTE_LAT`` (2) cycles after the
receiver's lane register.

Training words
~~~~~~~~~~~~~~

A training word is sent on the voted channel as its fields in this order, each field highest bit
first:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - value
   * - SYNC
     - 8
     - 0xE4
   * - TYPE
     - 4
     - the word type
   * - PAYLOAD
     - 4, or ``LANES`` for MAP
     - see below
   * - CRC
     - 16
     - over the TYPE and PAYLOAD bits

.. list-table::
   :header-rows: 1

   * - TYPE
     - word
     - payload
     - length
   * - 1
     - TREQ
     - bit 0 FRESH, bits 3:1 zero
     - 32
   * - 2
     - TACK
     - zero
     - 32
   * - 3
     - MAP
     - the sender's RX map, lane ``LANES - 1`` first
     - ``28 + LANES`` (212)
   * - 4
     - READY
     - zero
     - 32
   * - 5
     - DOWN
     - zero
     - 32

Types 0 and 6 to 15 are not sent. Payload bits shown as zero are sent as 0 and ignored by the
receiver. The word CRC uses the frame CRC's shift rule over the TYPE bits and then the PAYLOAD bits,
in the order sent, from the seed 0xFFFF and without a final inversion. The short words are, as
32-bit values with the first bit sent in bit 31:

.. list-table::
   :header-rows: 1

   * - word
     - value
   * - TREQ, FRESH 0
     - 0xE410F3C1
   * - TREQ, FRESH 1
     - 0xE411E3E0
   * - TACK
     - 0xE420C592
   * - READY
     - 0xE440A934
   * - DOWN
     - 0xE450BB05

At ``LANES = 184`` a MAP word of an empty map has the CRC 0xFDE9, and one with lanes 0 and 45 in the
map has 0xD8C0.

The receiver's word parser takes the voted bits. It hunts for SYNC in the last eight bits received
since it was reset or finished a word, then reads TYPE, then a payload whose length follows from
TYPE, then the CRC. A type that is not sent returns it to hunting. A cycle without a valid bit
resets the parser, and after each word it hunts again. A word with a good CRC is received. A word
with a bad CRC is ignored, except that a word whose TYPE reads MAP and that ends in step PRBS or MAP
fails the attempt (MAP_CRC).

Steps
~~~~~

Training runs through the steps below, shown in STATUS.STEP. Each step has a timer that starts at 0
when the step is entered.

.. list-table::
   :header-rows: 1

   * - value
     - step
     - the end sends
     - the step ends
   * - 0
     - REQ
     - TREQ words, back to back, FRESH set while the end has not been ACTIVE since its reset
     - when at least two TREQs have been sent and the last two received agree with the end's own
       history (see below). A TREQ in progress is completed, and the TACK follows it.
   * - 1
     - ACK
     - one TACK word
     - when the TACK is sent
   * - 2
     - PRBS
     - the lane pattern for ``PATTERN_CYCLES`` cycles, then zeros
     - when the pattern is sent and the far pattern checked
   * - 3
     - MAP
     - one MAP word, then zeros
     - when the MAP word is sent and a far MAP word received (in step PRBS or MAP)
   * - 4
     - READY
     - READY words, back to back
     - at the end of a READY word, when a far READY was received (in step MAP or READY) before
       that word's last bit
   * - 5
     - GUARD
     - idle frames, for ``ACTIVE_GUARD`` (8) cycles
     - after 8 cycles, in the ACTIVE state

REQ. TREQs received with a good CRC count, including one that made an ACTIVE end join (see Retrain).
The step can end at the end of a TREQ word once at least two TREQs have been sent and two received.
If both of the last two TREQs received carry FRESH and the end has been ACTIVE since its reset, it
enters DOWN and logs FAR_RESET. If both carry FRESH and the end has not been ACTIVE, or neither
carries FRESH and the end has been ACTIVE, it goes on to ACK. Any other pair (one TREQ with FRESH
and one without, or two without FRESH at a fresh end) does not end the step, and the end keeps
sending TREQs until the last two received agree. A surviving end that joins on the last TREQ that
the far end sent before its reset, and then receives the far end's first FRESH TREQ, therefore does
not train on with the replay state of before that reset. A TACK received in REQ is not a TREQ and is
ignored.

ACK and PRBS. The TACK is followed at once by the lane pattern. A far TACK received in step ACK or
PRBS starts the check of the far pattern, which follows that TACK's last bit. TREQs received in
steps ACK and PRBS are ignored. They are either the far end's last REQ words, sent before it saw
this end's second TREQ, or the words of a far end that has started again. A restart on them could
follow the far end's own restart for ever. A far end that starts again during this end's pattern
check makes that check fail on most lanes, so this end's attempt fails with SPARE_FAIL, or with
TRAIN_TIMEOUT when the far TACK never came. A TREQ received in step MAP or READY restarts training
at REQ. Such a restart is not a failed attempt, and the TREQ that causes it counts as the first TREQ
received in the new step REQ.

MAP. The end computes its RX map from the pattern check (see Lane maps), sends it in one MAP word
within 16 cycles of entering the step, and takes the payload of the first good MAP word received
in step PRBS or MAP as its TX map, because the far end can finish its pattern check first. A MAP word
received in another step is ignored.

READY. A READY received in step MAP or READY counts. The far end sends READY words until it has
received one, so one of them arrives in time. The new RX and TX maps take effect in the last cycle
of step READY, so the first frame of the guard already uses them. When the step ends, the state
becomes ACTIVE with step GUARD.
STATUS.STEP reads GUARD for the rest of the ACTIVE state, and REQ in RESET, FAILED and DOWN.

GUARD. The lanes carry frames, with the new maps, and the receiver is enabled. The sender builds
idle frames. After ``ACTIVE_GUARD`` cycles the sender rewinds to its oldest unacknowledged frame and
new frames may follow. The ends enter the guard a few cycles apart, and the first frames that one
end receives in the guard may be the far end's last READY words, or a frame sent with the old maps,
which fail their CRC.

A word in progress when its step ends is completed first. When an attempt fails or restarts, the
word in progress is cut, and in the next cycle physical lane ``i`` carries ``i mod 2``, so that the
far vote gives no bit and the far parser drops the cut word. TREQ words follow from the cycle after,
or the zeros of FAILED when the failure enters it. A step's words otherwise follow the previous
step's words with no gap.

Lane pattern
~~~~~~~~~~~~

The pattern is PRBS15 (``x^15 + x^14 + 1``). The sequence ``p`` starts with ``p[0]`` to ``p[14]``
all ones, and ``p[k] = p[k-15] ^ p[k-14]`` for ``k`` of 15 or more. In pattern cycle ``n``, from 0
to ``PATTERN_CYCLES - 1``, physical lane ``i`` drives ``p[n + i]``. Pattern cycle 0 is the cycle
after the TACK's last bit on ``tx_lane``. In pattern cycle 0, lanes 31 to 0 carry 0x20007FFF, and in
cycle 1 they carry 0x10003FFF. Every lane sees the sequence at a different phase, so a stuck lane,
an open lane and two shorted neighbours all differ from their expected bits.

The receiver compares each received lane ``i`` with ``p[n + i]`` in pattern cycles
``VOTE_LAT + 1`` (3) to ``PATTERN_CYCLES - 1``. Pattern cycles 0 to 2 are not compared, because the
end of the TACK is known only after the vote. A lane with one mismatch or more fails the pattern.

Lane maps
~~~~~~~~~

The RX map is built at the start of step MAP, group by group.

1. The lanes that failed the pattern go into the map. If a group has more than ``GROUP_SPARES`` of
   them, the attempt fails and SPARE_FAIL is logged with the lowest such group.
2. The exclusion candidates follow, in ascending lane order, while their group has fewer than
   ``GROUP_SPARES`` lanes in the map. A candidate is a lane set in LANE_EXCLUDE or REPAIRED, a lane
   whose repair counter is at the threshold, or a lane latched by an auto-repair trigger. A
   candidate already in the map takes no further place. Candidates left over are dropped, and
   LANE_EXCESS is logged with the lowest group that dropped one. The attempt goes on.
3. A lane placed in the map by step 2 whose repair counter was at the threshold, or that was latched
   by an auto-repair trigger, is set in REPAIRED. REPAIRED is sticky and only reset clears it.

When step 1 fails, step 2 is not applied and LANE_EXCESS is not logged in that attempt. A group
never has more than ``GROUP_SPARES`` lanes in the map. The TX map is the far end's RX map. A good
MAP word that names more than ``GROUP_SPARES`` lanes of a group, which only a far end with other
parameters can send, is clipped to the lowest ``GROUP_SPARES`` lanes of each such group. RX_MAP
and TX_MAP show the maps in use, which change in the last cycle of step READY, one cycle before the
ACTIVE state is entered.

Failed attempts and FAILED
~~~~~~~~~~~~~~~~~~~~~~~~~~

An attempt fails when:

* a step other than GUARD has run for ``TRAIN_TIMEOUT`` cycles, or 65,536 for a value of 0,
* a MAP word with a bad CRC ends in step PRBS or MAP (MAP_CRC),
* a group has more pattern failures than spares (SPARE_FAIL),
* a DOWN word is received in any step (FAR_DOWN).

A failed attempt counts in STATUS.ATTEMPTS and in TRAIN_FAILS. While fewer than
``TRAIN_ATTEMPTS`` attempts in a row have failed, training restarts at REQ. The
``TRAIN_ATTEMPTS``-th failed attempt in a row puts the end into FAILED and logs LINK_FAILED in the
same cycle as the attempt's own error. Its word in progress is cut as for any failed attempt, and
after the cycle of ``i mod 2`` the end drives zeros on all lanes in FAILED. After ``BACKOFF_CYCLES``
cycles it starts training at REQ with ATTEMPTS cleared. A value of 0 never enters FAILED, and
ATTEMPTS then stops at 15. Reaching ACTIVE also clears ATTEMPTS.

An end in FAILED keeps watching the voted channel. A good TREQ ends the back-off at once, and the end
starts training at REQ with ATTEMPTS cleared. That TREQ counts as the first of the two that step REQ
needs. Two ends whose failures
began about one back-off apart therefore meet at the first TREQ of either end and do not take turns
backing off.

``TRAIN_TIMEOUT`` must cover the longest step. At least
``PATTERN_CYCLES + TW_MAP_LEN + TRAIN_ARM + 256`` cycles (612 at the reset values) is safe, and the
reset value of 1024 meets this.

Retrain
~~~~~~~

An end in the ACTIVE state, guard included, enters TRAIN at step REQ and counts one in RETRAINS on
any of these triggers:

* a write of 1 to CTRL.RETRAIN,
* the sender's request after ``RETRAIN_REWINDS`` rewinds without progress, which logs REWIND_LIMIT,
* an auto-repair trigger (see Lane repair counters),
* a good TREQ received while armed.

A write of RETRAIN, the sender's request and an auto-repair trigger act one cycle after they arrive.

An ACTIVE end is armed while at least ``TRAIN_ARM`` frames in a row have failed their CRC, which is
what it receives once the far end has left the ACTIVE state. The run is counted only after the
guard, and a good frame ends it. While armed, the end watches the voted channel and joins training
on a good TREQ, which counts as the first TREQ received in step REQ. The FRESH check is then made in
REQ. With ``TRAIN_ARM`` at 0 an ACTIVE end is always armed, in the guard too. A TREQ is not looked
for while the end is not armed.

Training keeps the replay state. The receiver keeps ``E``, and the sender rewinds on entering
ACTIVE, so a retrain loses, duplicates and reorders nothing. Frames in flight when the link leaves
the ACTIVE state are lost and sent again after it.

Lane repair counters
--------------------

Each physical lane has an 8-bit repair counter that saturates at 255 (REPAIR_CNT). When a bad
frame's syndrome equals the syndrome of a single flipped bit ``j``, one is added to the counter of
the physical lane that carried logical lane ``j`` under the RX map in use. A multi-bit error that
matches a single-bit syndrome counts in the same way, and any other bad frame counts nowhere. The
count is added within 3 cycles of the frame's check.

Every frame checked while the receiver is enabled, good or bad, counts toward the repair window.
When the frames counted since the last clear reach or pass ``REPAIR_WINDOW``, all repair counters
and the window count return to 0. A value of 0 never clears. The window count holds while the
receiver is off and is cleared only by the window itself and by reset. The clear takes effect at the
check of the frame that completes the window, so the error of one of the last 3 frames of a window
may be counted in either window. A clear and an addition to a counter in one cycle give 0.

A lane is at the threshold while its counter is at least ``REPAIR_THRESHOLD``. A threshold of 0
puts no lane at the threshold.

Auto-repair is enabled by CTRL.AUTO_REPAIR, which is set at reset. In the ACTIVE state, a lane that
is at the threshold, is not in the RX map in use, and lies in a group with fewer than
``GROUP_SPARES`` lanes in that map triggers a retrain. Each lane that meets these conditions in the
trigger's cycle is latched, and the latched lanes are exclusion candidates at the next map
computation. A lane at the threshold in a group without a free spare triggers nothing, and at the
next training it is a candidate that is dropped and reported as LANE_EXCESS. Lanes at the
threshold are exclusion candidates at each training, whether or not auto-repair is enabled.

Far reset and DOWN
------------------

A reset of one end alone cuts wormhole packets and leaves the surviving router's counters and
buffers out of step with the reset router. The surviving end therefore does not return to the ACTIVE
state without a reset of its own.

Seen from the surviving end, which has been ACTIVE since its own reset:

1. Once the far end is in reset, its lanes are all zero after its last frame, so each frame fails
   its CRC. After ``TRAIN_ARM`` of them the end is armed. After its release the far end trains with
   FRESH set.
2. The surviving end joins on the first good TREQ (or receives it in step REQ, if it was training
   already). When step REQ ends with both of the last two TREQs carrying FRESH, it enters DOWN and
   logs FAR_RESET. An end in FAILED joins on the first good TREQ in the same way.
3. In DOWN the end sends DOWN words back to back on all lanes and listens to nothing. Its receiver
   delivers nothing. Its sender sets ``A`` to ``S`` and sends no frame. The TX queue is emptied,
   pending credits are dropped, ``ci_credit`` is ignored, and each flit that arrives at flit in is
   accepted and dropped. Every ``dlv`` count returns to 0, because those credits will not be sent.
4. Each VC whose ``acc`` is above 0 pulses its ``co_credit`` wire in every cycle until ``acc`` is 0,
   starting within 2 cycles of the DOWN entry or of a flit's arrival. The local router therefore
   gets back the credits of all flits that it sent and does not wait on the port.
5. DROPPED counts the flits that the end discards: those in the TX queue and in the unacknowledged
   frames of the window at the DOWN entry, and each flit accepted in DOWN.

The end leaves DOWN only through a reset of its own, which the system applies together with the
reset of its die's routers.

Seen from the reset end: during its reset it drives zero lanes after its last frame (see Reset) and
delivers no flit or credit. After the release it trains. It has not been ACTIVE since its reset, so
it does not enter DOWN, and the surviving end's DOWN words fail each of its attempts with FAR_DOWN.
After ``TRAIN_ATTEMPTS`` of them it enters FAILED, backs off, and tries again, until the surviving
end is reset. Flits that its router sends meanwhile wait in its TX queue, bounded by the router's
credits. After the surviving end's reset both ends are fresh, train as at a normal bring-up, and the
waiting flits are delivered.

An end that has not been ACTIVE since its reset does not enter DOWN. If the far end is reset during
bring-up, the two ends simply train again, and nothing has been exchanged that a reset could put out
of step.

Status outputs
--------------

``st_link_up`` and ``st_link_down`` follow the link state (see Link states).

``st_epoch_held[e]`` is high while the adapter holds a flit of epoch ``e`` that it accepted at flit
in and that is not known to be delivered: a flit in the TX queue, or in a frame of the window that
is not yet acknowledged, built frames not yet sent included. It rises in the cycle after the edge
that accepts the flit and falls no earlier than the cycle after the edge at which the last such
frame is acknowledged or the flit is dropped in DOWN. A flit is delivered to the far router before
its frame is acknowledged, so the flag of the end that accepted a flit covers it until the far
router holds it.

A mesh that places adapters in its vertical links must count, for each epoch, the OR of both ends'
``st_epoch_held`` flags of each link in its drain detection, like a busy router. A flit can wait in
an adapter through a whole retrain, which is longer than two drain sweeps. ``bn_noc`` as released
has no adapters in its links and no input for the flags, so a mesh built with adapters needs that
input.

Registers
---------

The APB slave follows AMBA APB3 with 32-bit data and 12-bit byte addresses. ``pready`` is high in
the access phase of every transfer after reset, so each access completes in its first access-phase
cycle, and ``pslverr`` is valid then. ``pready`` is low during reset (see Reset), and its value
outside an access phase is unspecified. An address with ``paddr[1:0]`` not zero is unmapped.

.. list-table::
   :header-rows: 1

   * - address
     - register
     - access
     - reset
     - content
   * - 0x000
     - INFO
     - RO
     - parameters
     - see the table below. The default instance reads 0x402024B8.
   * - 0x004
     - CTRL
     - RW
     - 0x00000001
     - [0] AUTO_REPAIR, [4] RETRAIN (write 1 to request, reads 0)
   * - 0x008
     - STATUS
     - RO
     - \-
     - see the table below
   * - 0x00C
     - REPLAY_TIMEOUT
     - RW
     - ``REPLAY_TIMEOUT``
     - [15:0] replay timer limit in cycles, 0 for 65,536
   * - 0x010
     - NAK_HOLDOFF
     - RW
     - ``NAK_HOLDOFF``
     - [7:0] cycles after a rewind start in which NAKs are ignored
   * - 0x014
     - RETRAIN_REWINDS
     - RW
     - ``RETRAIN_REWINDS``
     - [3:0] rewinds without progress that ask for a retrain
   * - 0x018
     - TRAIN_TIMEOUT
     - RW
     - ``TRAIN_TIMEOUT``
     - [15:0] cycles allowed per training step, 0 for 65,536
   * - 0x01C
     - TRAIN_ATTEMPTS
     - RW
     - ``TRAIN_ATTEMPTS``
     - [3:0] failed attempts in a row that enter FAILED
   * - 0x020
     - BACKOFF_CYCLES
     - RW
     - ``BACKOFF_CYCLES``
     - [15:0] cycles spent in FAILED
   * - 0x024
     - TRAIN_ARM
     - RW
     - ``TRAIN_ARM``
     - [7:0] bad frames in a row that arm an ACTIVE end
   * - 0x028
     - REPAIR_THRESHOLD
     - RW
     - ``REPAIR_THRESHOLD``
     - [7:0] repair counter threshold
   * - 0x02C
     - REPAIR_WINDOW
     - RW
     - ``REPAIR_WINDOW``
     - [23:0] frames per repair window
   * - 0x030
     - ERR_STATUS
     - RW1C
     - 0
     - [7:0] one sticky bit per error kind
   * - 0x034
     - ERR_INFO
     - RO
     - 0
     - [2:0] KIND, [6:4] STATE, [11:8] GROUP of the first error
   * - 0x038
     - CNT_CTRL
     - WO
     - \-
     - [0] CLEAR, write 1 to clear every event counter
   * - 0x03C
     - CREDITS
     - RO
     - 0
     - [7:0] sum of ``acc`` over the VCs, [15:8] sum of ``dlv`` over the VCs, each saturating at
       255
   * - 0x040 + 4k
     - LANE_EXCLUDE[k]
     - RW
     - 0
     - lanes excluded by firmware, lane ``32k + b`` in bit ``b``, ``k`` = 0 to 7
   * - 0x060 + 4k
     - RX_MAP[k]
     - RO
     - 0
     - RX map in use, same layout
   * - 0x080 + 4k
     - TX_MAP[k]
     - RO
     - 0
     - TX map in use, same layout
   * - 0x0A0 + 4k
     - REPAIRED[k]
     - RO
     - 0
     - lanes excluded by their repair counters, same layout
   * - 0x100 + 4k
     - CNT[k]
     - RO
     - 0
     - [31:0] event counter ``k``, ``k`` = 0 to 11
   * - 0x200 + 4k
     - REPAIR_CNT[k]
     - RO
     - 0
     - repair counter of lane ``4k + b`` in bits ``8b+7:8b``, ``k`` = 0 to 63

.. list-table::
   :header-rows: 1

   * - INFO bits
     - field
   * - 7:0
     - ``LANES``
   * - 11:8
     - ``LANE_GROUPS``
   * - 15:12
     - ``GROUP_SPARES``
   * - 23:16
     - ``REPLAY_DEPTH``
   * - 31:24
     - ``TXQ_DEPTH``, 0 for 256

.. list-table::
   :header-rows: 1

   * - STATUS bits
     - field
     - meaning
   * - 2:0
     - STATE
     - link state (see Link states)
   * - 6:4
     - STEP
     - training step (see Steps)
   * - 8
     - BEEN_ACTIVE
     - the end has been ACTIVE since its reset
   * - 9
     - RX_ERROR
     - the receiver's error state
   * - 10
     - REWINDING
     - a rewind is in progress
   * - 15:12
     - ATTEMPTS
     - failed training attempts in a row
   * - 22:16
     - WINDOW
     - outstanding frames ``n``
   * - 31:24
     - TXQ
     - flits in the TX queue, saturating at 255

Bits not listed read as zero, and writes to them are ignored. LANE_EXCLUDE, RX_MAP, TX_MAP and
REPAIRED bits of lanes at or above ``LANES`` read as zero (bits 31:24 of word 5 and words 6 and 7 by
default), and so do REPAIR_CNT bytes of such lanes (words 46 to 63 by default).

Reads of configuration registers return the value written. STATUS, CREDITS, the maps and REPAIR_CNT
show the state of a cycle no more than 4 cycles before the access phase. A counter read includes
every event at least 8 cycles before the setup phase, and none after the access phase.

Writes take effect at the edge at which the write completes:

* The timer and threshold registers are used from the next cycle. Each is compared as "reaches or
  passes", so a value written below a running count acts at the next cycle, or at the next event for
  counts of events (rewinds, failed attempts).
* CTRL.RETRAIN written with 1 in the ACTIVE state starts a retrain. Outside the ACTIVE state it is
  ignored. CTRL.AUTO_REPAIR is written in the same access either way.
* LANE_EXCLUDE is read when a map is computed, so a write acts at the next step MAP that starts
  after it.
* CNT_CTRL written with bit 0 set clears all twelve event counters. Repair counters are not cleared.
  A write with bit 0 clear has no effect.

The following accesses answer ``pslverr`` and change nothing:

* an unmapped address, which is any address other than the registers above (0x0C0 to 0x0FC, 0x130
  to 0x1FC and 0x300 upward included),
* a write to a read-only register,
* a read of CNT_CTRL.

A read answered with ``pslverr`` returns 0.

Errors
------

The adapter logs eight kinds of error. ``ERR_STATUS`` bit ``k`` is kind ``k``.

.. list-table::
   :header-rows: 1

   * - kind
     - name
     - condition
     - outcome
   * - 0
     - LINK_FAILED
     - ``TRAIN_ATTEMPTS`` failed attempts in a row
     - FAILED
   * - 1
     - LANE_EXCESS
     - exclusion candidates dropped for lack of spares
     - training goes on
   * - 2
     - FAR_RESET
     - FRESH TREQs at an end that has been ACTIVE since its reset
     - DOWN
   * - 3
     - TRAIN_TIMEOUT
     - a training step not finished within ``TRAIN_TIMEOUT`` cycles
     - the attempt fails
   * - 4
     - MAP_CRC
     - a MAP word with a bad CRC in step PRBS or MAP
     - the attempt fails
   * - 5
     - SPARE_FAIL
     - more lanes of a group fail the pattern than it has spares
     - the attempt fails
   * - 6
     - FAR_DOWN
     - a DOWN word received in training
     - the attempt fails
   * - 7
     - REWIND_LIMIT
     - ``RETRAIN_REWINDS`` rewinds without progress
     - retrain

Each error sets its bit of ERR_STATUS. Writing 1 to a bit clears it, and writes to bits 31:8 are
ignored. Several errors may be logged in one cycle, for example a failed attempt's own kind with
LINK_FAILED.

ERR_INFO is loaded by the errors of a cycle in which ERR_STATUS was zero (or would be zero after a
clear completing in that cycle). KIND is the lowest kind logged in that cycle, and STATE the link
state in that cycle before any change that the error causes. GROUP is the group logged with the
error when KIND is LANE_EXCESS or SPARE_FAIL, and 0 otherwise. ERR_INFO then keeps its value while
ERR_STATUS is not zero, even after the bit of its own kind is cleared, and it reads zero while
ERR_STATUS is zero.

Counters
--------

The twelve event counters are 32 bits wide and saturate at 0xFFFFFFFF. A CNT_CTRL clear and an
event in one cycle give 0. FRAMES_TX and NAK_TX count a frame by the cycle in which it is built. The
frame built in the last ACTIVE cycle is on ``tx_lane`` in the first cycle after ``st_link_up``
falls, and it is counted.

.. list-table::
   :header-rows: 1

   * - k
     - counter
     - adds one per
   * - 0
     - FRAMES_TX
     - frame built in the ACTIVE state and sent on the lanes, guard and idle frames included
   * - 1
     - FRAMES_RX
     - good frame received, idle frames and duplicates included
   * - 2
     - FLITS_TX
     - flit sent for the first time (taken into a new frame)
   * - 3
     - FLITS_RX
     - flit delivered at flit out
   * - 4
     - CRC_ERR
     - bad frame received while the receiver is enabled
   * - 5
     - NAK_TX
     - frame built in the ACTIVE state and sent on the lanes with NAK set
   * - 6
     - NAK_RX
     - good frame received with NAK set, whether or not it starts a rewind
   * - 7
     - REWINDS
     - rewind started, for any reason
   * - 8
     - TIMEOUTS
     - rewind started by the replay timer
   * - 9
     - RETRAINS
     - entry into TRAIN from the ACTIVE state
   * - 10
     - TRAIN_FAILS
     - failed training attempt
   * - 11
     - DROPPED
     - flit dropped in DOWN

Latency and throughput
----------------------

Latency is counted from the cycle in which a flit or credit is presented at one end to the cycle in
which it is seen at the other end's outputs, with the link ACTIVE and no rewind running.

.. list-table::
   :header-rows: 1

   * - figure
     - target
   * - flit in to flit out at the far end, zero load
     - at most 4 cycles
   * - ``ci_credit`` to ``co_credit`` at the far end, zero load
     - at most 4 cycles
   * - throughput, traffic spread over the VCs and credits returned at once by the receiving router
     - one flit per cycle in each direction
   * - throughput with one corrupted frame in 1,000
     - at least 0.95 flits per cycle in each direction
   * - replay recovery after one corrupted frame
     - in-order delivery resumes within 16 cycles of its arrival
   * - retrain
     - traffic resumes within 1,000 cycles of a retrain trigger, at the reset values and default
       parameters, with no flit lost, duplicated or reordered
   * - repair
     - any two failed lanes per group, at bring-up or in service

Events that meet
----------------

.. list-table::
   :header-rows: 1

   * - events in one cycle or on one resource
     - outcome
   * - NAK and ACK in one frame
     - the ACK is applied first, then the rewind starts from the new ``A``. If the ACK empties the
       window, no rewind starts.
   * - a NAK in the holdoff
     - ignored, counted in NAK_RX only. A frame still missing is recovered by the replay timer.
   * - a NAK while the window is empty
     - ignored, no holdoff starts
   * - the replay timer and a NAK in one cycle
     - one rewind, counted once in REWINDS and once in TIMEOUTS, and the holdoff starts
   * - a rewind trigger during a rewind
     - the rewind restarts from the current ``A``, counted in REWINDS. A NAK can do this only after
       the holdoff.
   * - the ``RETRAIN_REWINDS``-th rewind without progress
     - the rewind starts and is counted, REWIND_LIMIT is logged and the link retrains
   * - RETRAIN written in TRAIN, FAILED or DOWN
     - ignored
   * - RETRAIN written in the ACTIVE state
     - the end enters TRAIN at REQ and counts a retrain. The far end joins once it is armed. Frames
       in flight are sent again after training.
   * - RETRAIN written at both ends
     - both enter TRAIN, and training runs as at a bring-up
   * - two retrain triggers in one cycle
     - one retrain, counted once. REWIND_LIMIT is logged if the sender's request is among them.
   * - LANE_EXCLUDE written in the ACTIVE state
     - no effect until the next training, whose map uses it
   * - LANE_EXCLUDE written in training
     - used by this attempt if written before its step MAP starts, else by the next
   * - a lane reaching the repair threshold during a retrain
     - a candidate at this training if reached before the map is computed. Otherwise it is a
       candidate at the next, and in the ACTIVE state it may trigger auto-repair. Counters move only
       from frames checked before the receiver turned off.
   * - a lane at the threshold in a group without a free spare
     - no trigger. At the next training it is dropped and LANE_EXCESS is logged.
   * - repair window clear and a repair count in one cycle
     - the clear wins, the counter reads 0
   * - CNT_CTRL clear and an event in one cycle
     - the clear wins, the counter reads 0
   * - ERR_STATUS write-1-to-clear and a new error of that bit
     - the new error wins, the bit stays set, and ERR_INFO records the new error if the clear would
       have left ERR_STATUS zero
   * - errors logged in one cycle
     - every bit is set, and ERR_INFO records the lowest kind
   * - a reset of one end alone
     - the surviving end enters DOWN if it has been ACTIVE since its reset, and the reset end fails
       its attempts with FAR_DOWN until the surviving end is reset (see Far reset and DOWN)
   * - a reset of one end during bring-up, before either end was ACTIVE
     - both ends train again, and no end enters DOWN
   * - an APB access whose setup phase is in the cycle after E2
     - served. Reads return reset values, and a write takes effect (RETRAIN is ignored because the
       state is not ACTIVE).
   * - a flit or credit presented in the cycle after E2
     - taken at the next edge
   * - flits arriving in DOWN
     - accepted, dropped, counted in DROPPED, and their credits returned on ``co_credit``
   * - a far TREQ in step ACK or PRBS
     - ignored. A far end that has started again fails this end's pattern check.
   * - a far TREQ in step MAP or READY
     - training restarts at REQ. This is not a failed attempt, and ATTEMPTS is unchanged.
   * - two TREQs of which one carries FRESH and the other does not, at the end of step REQ
     - the step does not end, and TREQs go on until the last two agree with the end's history
   * - a DOWN word received in training
     - the attempt fails with FAR_DOWN. The end does not enter DOWN.
   * - a TACK, MAP or READY word received in a step that does not take it
     - ignored
   * - a good TREQ at an ACTIVE end that is not armed
     - not seen
   * - one end enters the guard, and the far end, which did not receive that end's READY, times
       out in step READY
     - the far end trains again with FRESH set. The first end has received no good frame in
       ACTIVE, so it has not been ACTIVE. It joins on the TREQs once armed, and both ends train
       again without a DOWN.
   * - one end in FAILED while the other trains
     - the end in FAILED joins on the first good TREQ (see Failed attempts and FAILED)
   * - a flit and a credit both ready for a new frame
     - one frame carries both
   * - a flit arriving at an empty TX queue in a cycle in which a new frame is built
     - the flit rides that frame and is not stored
   * - ``ci_credit`` pulses on several VCs in one cycle
     - each adds to its pending count, and one is taken per new frame
