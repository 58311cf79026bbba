Die-to-die adapter verification
===============================

The adapter is checked at its ports against a transaction-level reference model, in a standalone
testbench that joins two adapters through a model of the bond, and in a link test that places a pair
of adapters between two routers. The model and every test are written from ``doc/d2d_interface.rst``
without reference to the RTL. The TX queue, the sender, the lane repair, the receiver and the link
controller each have a testbench of their own, and bound checkers in ``rtl/d2d/checkers`` hold the
unit invariants in every simulation. The replay, window and TX queue rules are also proved at a
small size, the credit rules across a pair to a bounded depth, and the link messages and replay
pointers are model-checked. ``make test`` runs the standalone list, the link list and the unit
testbenches, and the README gives the measured results (Measured results, Die-to-die adapter).

Reference model
---------------

The model (``dv/d2d/model/bn_d2d_ref_pkg.sv``) is an SV package that holds the adapter's sizes and
frame layout, one stream per direction and one router-port model per end. It gives:

* the frame CRC, the training words with their CRC and the lanes of each pattern cycle, which
  ``smoke`` compares with the values of the specification at the default size,
* the lane map that each training must choose for a receiving end from the lanes that fail the
  pattern, LANE_EXCLUDE, REPAIRED and the lanes whose repair counter reached the threshold,
  together with the lanes that join REPAIRED, the lanes that find no spare and the group of
  SPARE_FAIL or LANE_EXCESS,
* for each direction, the flits that must come out at flit out in the order of acceptance, and the
  flits that a reset or DOWN dropped, which must never come out,
* the credits per VC that each router is owed, and the accesses that must answer with ``pslverr``.

Link states, error logs and counters are not modelled. Each test states the states, the ERR_STATUS
bits and the first error's ERR_INFO that its stimulus must give, and the bench compares the twelve
counters once the test's traffic has drained. FLITS_TX, FLITS_RX and RETRAINS are exact, and
TRAIN_FAILS and DROPPED must lie within the bounds that the test gives. CRC_ERR equals the frames
that the bond corrupted, or lies up to 8 below that when a retrain cut frames in flight. On a clean
link NAK_TX, REWINDS and TIMEOUTS are zero and NAK_RX equals the far NAK_TX, except that with the
replay timer below the acknowledgment round trip REWINDS equals TIMEOUTS. Otherwise REWINDS lies
between TIMEOUTS and the sum of NAK_RX, TIMEOUTS and the retrains, and the directed tests with one
fault at a time compare the NAK, rewind and timeout counts exactly. FRAMES_TX and FRAMES_RX run
every cycle, so they are compared within 8 frames, the pipeline between the two ends that the
specification leaves free. Repair counters are compared exactly with the single-bit errors that the
bond put on each lane, saturating at 255, in the tests where no window clears them.

Standalone testbench
--------------------

``tb_d2d`` joins two adapters, end A and end B, through a bond model (``dv/d2d/tb/bn_d2d_bond.sv``)
that carries ``tx_lane`` of each end to ``rx_lane`` of the other. Each end has a router-port model
and an APB bus-functional model, and the clock period is 2.777 ns.

The bond model can apply, per direction and lane:

* random errors in 1 of a set number of frames, a set share of them bursts over neighbouring frame
  lanes and consecutive frames,
* stuck-at-0, stuck-at-1 and inverted lanes, and open lanes that read a random value each cycle,
* shorted neighbours, which both read the AND or the OR of the two driven values,
* lanes that degrade in service, flipped once in a set number of cycles,
* the loss of chosen frames (a new flit, a replayed frame, a NAK frame, any frame, the idle frame
  after a burst, the frame with a given sequence number, or every frame until a NAK) on a chosen
  lane, and the loss of training words of one type, which are inverted on every lane.

The router-port model stands for one ``bn_router`` port. Its send side keeps one credit counter per
VC at the input-buffer depths of ``bn_router`` (4 flits, and 6 for the two RSP VCs), sends only with
a credit, and mixes single flits on every VC with five-flit line RSPs on VCs 3 and 7. Every flit
carries a unique tag in its data, except a set share whose data are all zeros or all ones. Its
receive side keeps the input buffer per VC, takes each flit at flit out, fails on an overrun, on a
head inside an open packet or on a body flit without its head, frees each slot at once or after a
random delay, and returns it as a pulse on ``ci_credit``. Consumption can be held per VC. A flit
that the adapter puts out up to A2 of its reset, while the router is in reset too, is counted as
lost rather than delivered.

The checks are:

* exactly-once in-order delivery per direction against the model, and no delivery of a flit that a
  reset or DOWN dropped,
* no input-buffer overrun, no credit at ``co_credit`` for a VC that is owed none, and CREDITS.acc
  under traffic against the flits that the router model has not had credited,
* after each drain, both ends idle and healthy, with CREDITS zero, STATUS in ACTIVE with an empty
  window and queue, BEEN_ACTIVE set, ``st_epoch_held`` clear, and the counters and ERR_STATUS that
  the test expects,
* RX_MAP, TX_MAP and REPAIRED after each training against the model, TX_MAP of one end equal to
  RX_MAP of the other, and the MAP word on the voted channel carrying the receiver's map,
* on the bond, the CRC, reserved bits and idle-frame contents of every frame read through the map
  in use, the CRC of every training word, and the lane pattern against the PRBS,
* in the reset of an end, with A2, A3 and E2 as the specification's Reset section names the edges,
  ``fo_valid``, ``co_credit``, ``st_link_up``, ``st_link_down`` and ``st_epoch_held`` zero in every
  cycle after A2 until E2, and ``tx_lane`` all zero from A3, at power-on from the third edge with
  ``rst_n`` low, and no lane or status output unknown afterwards. A reset released after fewer than
  three edges with ``rst_n`` low fails the run.
* ``tx_lane`` changing only at rising edges of ``clk``, also when ``rst_n`` falls between edges.

The adapter (``SIM_DUT``) starts from a random two-state value drawn from the seed. Tests are
selected with ``+TEST`` and seeded with ``+SEED``, a cycle watchdog ends every test (``+CYCLES``
raises it), and ``dv/d2d/tests/d2d_tests.txt`` lists the runs of ``make test``. Every run is at the
default size of 184 lanes in four groups with two spares each, 128-bit flits, a 32-entry replay
buffer and a 64-entry TX queue. The small size of the specification runs in the unit testbenches,
in lint and elaboration, and in the proofs.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - unit
     - testbench
     - what it checks
   * - TX queue
     - ``dv/unit/d2d_txq``
     - order through the bypass, the front slots and the RAM, the credit offers with their round
       robin and same-cycle pulses, ``acc`` and ``dlv``, the epoch flags, a full queue, a reset
       with a flit in its first cycle, and the drop and credit return in DOWN, at 64 entries and
       at 8 entries in flops
   * - sender and replay buffer
     - ``dv/unit/d2d_replay``
     - the frame choice, the window limit, rewinds by NAK, by the timer and on entry into ACTIVE,
       a rewind during a rewind, the holdoff, also across a training, the replay timer, the
       retrain request after rewinds without progress, acknowledgments outside the window, and
       REPLAY_TIMEOUT, NAK_HOLDOFF and RETRAIN_REWINDS at 0, where the timer recovers a lost NAK
       at 65,536 cycles, against a reference of the sender rules and a model of the far receiver,
       at the small size, with a 16-entry buffer in flops, and at the default size with RAM macros
   * - lane repair
     - ``dv/unit/d2d_lanes``
     - every map of up to ``GROUP_SPARES`` failed lanes in each group with the other groups
       random, edge maps and random maps, TX and RX selects, lanes that drive 0, map inputs that
       change outside a load, and frames through both multiplexers, at 184 lanes, at 56 lanes and
       at 92 lanes with one spare per group
   * - receiver
     - ``dv/unit/d2d_rx``
     - every row of the receiver table and the acknowledgment, E around the sequence space, the
       single-bit syndrome of every frame bit under three maps, two-bit errors that never count,
       saturation, the repair window, the threshold at 0, 1, a middle value and the maximum, the
       receiver off, in DOWN and before ``run``, and a reset with a frame in its first cycle, at
       the default size and at the small size (``tb_d2d_rx_small``)
   * - link controller
     - ``dv/unit/d2d_ctl``
     - training with failed lanes in each group against a bond model, SPARE_FAIL with the
       back-off, MAP_CRC, step timeouts, LANE_EXCLUDE beyond the spares, RETRAIN in ACTIVE, in
       steps PRBS and MAP and in the guard, the retrain request after rewinds, auto-repair with
       and without a free spare, a one-end reset, data frames that spell TREQ, a scripted far end
       for the word rules and FRESH, and arming, at the small and the default size

Link test
---------

``tb_d2d_link`` places two ``bn_router`` instances of one column of the 4x4x4 mesh, on tiers 1 and 2
(nodes 21 and 37), and joins the Up port of node 21 to the Down port of node 37 through a pair of
adapters and a bond model that flips single bits at a set rate and can degrade one lane. The
testbench drives the Local input of each router, mostly with packets for the far router and also for
other nodes of its tier and of the column's other tiers, and takes the flits of every output but the
link with changing backpressure. A scoreboard checks that every flit leaves at its expected output
exactly once, in order per source, destination and VC class. A monitor on each direction checks that
flits leave the far adapter in the order in which they entered, that every credit pulse to the
sending router was given by the far router on its VC, and that the sending router never has more
flits out than the far buffer holds. Both adapters' flit counters are compared with the monitors,
and no flit may be dropped. The die model of each adapter (``dv/d2d/link/tb_d2d_link_die.sv``)
checks its outputs in reset, the three edges of its reset and the edges at which ``tx_lane``
changes, as the standalone testbench does.

Runs with ``+MOVED_MAP`` load a configuration in which the other columns of partition 0 ride this
column's elevator, and switch both routers to it at idle, so that traffic to those columns crosses
the link and leaves on horizontal ports. ``dv/d2d/link/link_tests.txt`` lists nine runs.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``link_smoke``
     - flits offered as soon as the routers run, held through training and delivered, the control,
       timer, error and lane registers of both adapters at their reset values, zero-load flit and
       credit latency of at most 4 cycles each way, and clean traffic both ways with the frame and
       flit counters, no CRC error, NAK, rewind, timeout or retrain, and no outage. Seed 2 runs with
       ``+MOVED_MAP`` and checks that flits crossed toward the moved columns.
   * - ``link_errors``
     - single-bit errors both ways under traffic, in 1 of 1,000 cycles and then in 1 of 100, with
       REPAIR_WINDOW 0. CRC_ERR equals the flips on lanes that carry frames, NAKs are sent and
       received, every rewind follows a NAK or a timeout, nothing retrains, and each lane's repair
       counter rises by exactly the flips on it. Seed 2 runs with ``+MOVED_MAP``.
   * - ``link_repair``
     - a random lane of a random group and direction that fails in 1 of 4 cycles under traffic,
       with background errors and REPAIR_WINDOW 2048. Auto-repair retrains, the link is back and
       the first flit out within 1,000 cycles of leaving ACTIVE, and RX_MAP, REPAIRED and the far
       TX_MAP hold that lane alone. The lane then keeps failing but carries no frame, and nothing
       retrains. Seed 3 runs with ``+MOVED_MAP``.
   * - ``link_retrain``
     - RETRAIN written at each end in turn and then at both, under traffic. Each write takes the
       link out of ACTIVE within 8 cycles, a second write during training is ignored, and the link
       is up with the first flit out within 1,000 cycles, with one outage per retrain and nothing
       lost, duplicated, reordered or dropped. Seed 2 runs with ``+MOVED_MAP``.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``smoke``
     - the model's frame CRCs, lane pattern and training words against the specification, then
       bring-up from reset with the first TREQ on time after the release, FRESH in the last TREQ of
       each end and the MAP words checked, traffic both ways without errors with every frame and the
       lane pattern checked on the bond, and line RSPs alone on both RSP VCs with slow receivers
   * - ``first_cycle``
     - a flit and an APB read at each end in the first cycle after a power-on reset, and again
       after a reset of both ends in mid-traffic. The reads answer without a wait state, and the
       flits are offered at once, held through training and delivered.
   * - ``random_err``
     - random traffic both ways with line RSPs, random consumption delays, some flits all zeros
       or all ones, and single-bit and burst errors at 1 in 1,000 frames and at 1 in 100. A third
       run at 1 in 100 makes half of the errors bursts and 40% of the flits all zeros or all ones.
       CREDITS is read under traffic, and every flit is delivered once and in order.
   * - ``rx_bad_frame``
     - five data frames from A lost one at a time under full load. Each is replayed, CRC_ERR at B
       counts five, and B's error state ends.
   * - ``rx_duplicate``
     - A sends 36 flits on all its credits while B's frames are lost, three times, with
       REPLAY_TIMEOUT 40. The window fills to 32, the timer rewinds, and B discards the frames
       that it already has.
   * - ``rx_ahead``
     - one data frame from A lost under full load. The frames behind it arrive ahead of B's E and
       draw further NAKs, which fall in the holdoff, so A rewinds once and never times out.
   * - ``rx_idle``
     - idle frames deliver nothing. A bad idle frame puts B in its error state, which good idle
       frames do not end and a flit does, a lost credit-only frame is replayed, and a NAK with an
       empty window starts no rewind.
   * - ``lost_nak``
     - four lost data frames whose NAK frames are all lost on the way back. The replay timer
       recovers each, and A receives no NAK.
   * - ``nak_holdoff``
     - four lost data frames whose first replay is lost too, so that its NAK falls in the
       holdoff. A rewinds for each, and fewer NAK rewinds than NAKs are counted.
   * - ``timer_nak``
     - a lost flit and its lost NAK start A's replay timer, and a later idle frame toward B is
       lost one cycle later at each point, so that its NAK reaches A from well before the expiry
       to after it. Every point counts one rewind, TIMEOUTS steps once from 0 to 1, and a NAK and
       an expiry in one cycle start one rewind.
   * - ``timer_in_rewind``
     - about 30 frames outstanding with every acknowledgment lost and REPLAY_TIMEOUT lowered to 8,
       so that each timer rewind restarts the one in progress. REWINDS equals TIMEOUTS and the
       replay runs on the lanes, every run starts at the oldest frame, and nothing is lost,
       duplicated or reordered.
   * - ``timer_zero``
     - REPLAY_TIMEOUT 0 at A, and one new flit from A lost together with B's NAK frame for it. A's
       window holds the flit and B stays in its error state while the timer runs, and the flit is
       delivered once, 65,536 to 65,600 cycles after its send. A counts one timeout, one rewind and
       no NAK received, B one NAK sent and no rewind or timeout, and A's NAK for the lost NAK frame
       reaches B with its window empty.
   * - ``timer_zero_replay``
     - REPLAY_TIMEOUT 0 and NAK_HOLDOFF 16 at A, and one new flit from A lost and then its first
       replay, so that B's second NAK falls in the holdoff. The flit is delivered once, 65,536 to
       65,600 cycles after its send, A counts two rewinds, one by NAK and one by the timer, and two
       NAKs received, and B counts two NAKs sent and two CRC errors.
   * - ``timer_below_ack``
     - REPLAY_TIMEOUT 1 and then 7 at both ends, below the acknowledgment round trip, under random
       traffic both ways with line RSPs and credits returned at once. Each end times out, REWINDS
       equals TIMEOUTS, ERR_STATUS holds nothing but REWIND_LIMIT and a retrain is accepted only
       with it, and the rate over 3,000 cycles is printed. At 1 each direction delivers 0.222 flits
       per cycle with about 1,460 rewinds per end, and at 7 it delivers 0.533 with about 208 rewinds
       per end, all by the timer, with no retrain and nothing lost, duplicated or reordered
       (``make test``, seed 1).
   * - ``rewind_in_rewind``
     - NAK_HOLDOFF 2, so that the NAKs of the frames ahead of a lost frame and of its lost replay
       restart a running rewind, then three times REPLAY_TIMEOUT 20 with 22 frames from B lost, so
       that the timer replays the window, and a frame of that replay lost too
   * - ``ack_nak``
     - bursts from A while B's frames are lost until its first NAK. With the idle frame after the
       burst lost, the NAK frame carries the ACK of the whole burst, empties the window and starts
       no rewind. With a frame of the burst lost, the NAK frame acknowledges the frames before it
       and the one replay run starts at the lost frame.
   * - ``rewind_limit``
     - every frame from A corrupted by an inverted lane with auto-repair off at B. A rewinds
       without progress until REWIND_LIMIT and a retrain, and the training maps the lane out.
   * - ``window_wrap``
     - acknowledgments held off until A's window is full at 32 with 4 flits queued, from five
       starting sequence numbers, three of which wrap inside the window, with no rewind or timeout,
       then a run that wraps the sequence numbers many times with no frame beyond the window and no
       replay
   * - ``txq_bound``
     - the link held in training by stuck lanes while A's router sends until its credits run out.
       STATUS.TXQ and CREDITS.acc show 36 and ``st_epoch_held`` the queued epoch, and every flit is
       delivered once the faults are cleared and the link comes up.
   * - ``train_timeout``
     - twelve lanes stuck at 0 in each direction leave no usable voted channel, so every attempt
       times out. Both ends log TRAIN_TIMEOUT and LINK_FAILED and reach FAILED after
       ``TRAIN_ATTEMPTS`` attempts with their lanes idle, RETRAIN written in FAILED is ignored,
       and with the faults removed the link comes up after ``BACKOFF_CYCLES``.
   * - ``train_ack_timeout``
     - TRAIN_TIMEOUT written below one TACK word once STATUS shows step ACK, and restored before
       step REQ can time out. That end logs TRAIN_TIMEOUT with one failed attempt, the far end,
       which never saw the TACK, times out in PRBS, and the link comes up with TRAIN_TIMEOUT back
       at its reset value and the queued flits delivered.
   * - ``train_map_crc``
     - every MAP word from A fails its CRC at B. B fails each attempt with MAP_CRC until FAILED
       with LINK_FAILED, A stays in training without an error, and the link comes up after B's
       back-off.
   * - ``train_spare_fail``
     - three lanes of group 1 fail the pattern at B, so B fails each attempt with SPARE_FAIL in
       group 1 until FAILED. A times out waiting for B's MAP word, its next TREQ ends B's back-off
       early, and with one lane healed the other two are mapped out.
   * - ``fail_cut``
     - B held in reset from power-on while A trains alone, with TRAIN_TIMEOUT 76, 81 and 87 ending
       step REQ inside a TREQ word, and attempts that enter FAILED with BACKOFF_CYCLES 3000 or 0 or
       restart at REQ. Every failed attempt cuts its word within 4 cycles of the timeout, counted
       from the attempt's first TREQ bit, with exactly one cycle of lane ``i`` at ``i mod 2``,
       followed by zeros for the back-off or at once by a TREQ. No cut follows in the 200 cycles
       after TRAIN_TIMEOUT is written 0, and TRAIN_FAILS, ERR_STATUS and ERR_INFO are checked.
   * - ``attempts_written``
     - B held in reset and A's attempts timing out after 40 cycles. TRAIN_ATTEMPTS lowered from 10
       to 2 after four failed attempts puts A into FAILED at the fifth, with ATTEMPTS 5, idle lanes
       and LINK_FAILED. With TRAIN_ATTEMPTS 0, A keeps training with ATTEMPTS at 15 after 17 failed
       attempts and logs no LINK_FAILED, and TRAIN_ATTEMPTS 2 written after a failed attempt puts it
       into FAILED at the next one.
   * - ``timeout_written``
     - B held in reset, and A with TRAIN_ATTEMPTS 2 left in step REQ for 1,500 cycles with
       TRAIN_TIMEOUT 0 after one failed attempt. TRAIN_TIMEOUT 1024, below the running count, is
       written back to back with TRAIN_ATTEMPTS 4. A enters FAILED with ATTEMPTS 2 and LINK_FAILED,
       both registers read back their values, the lanes are zero in the back-off, and training
       starts again with ATTEMPTS 0 after BACKOFF_CYCLES 300.
   * - ``ready_lost``
     - every READY word from A lost in the first attempt. A enters ACTIVE alone, receives no good
       frame and so has not been ACTIVE. B times out in READY and trains again with FRESH, and A
       joins without DOWN (link model, ``BEEN_ACTIVE_AT=0``).
   * - ``ready_lost_timer_zero``
     - as ``ready_lost``, with TRAIN_TIMEOUT 0 written at B in its first cycle and only B's router
       sending, 0.3 flits per cycle from its first cycle. B's step READY ends after 65,536 cycles
       (within 8, seen through STATUS), with one TRAIN_TIMEOUT, A joins on B's TREQs without DOWN,
       and every flit arrives once and in order.
   * - ``treq_late``
     - four bring-ups. With A's first TREQ lost, B's last TREQs reach A in ACK and PRBS and are
       ignored, with no failed attempt (link model, ``TREQ_RESTARTS=0``). With B's pattern cut by
       a timeout in PRBS, A ignores B's TREQs there and fails in MAP with SPARE_FAIL. With A's
       TACK lost, B fails in PRBS and A restarts from MAP on B's TREQ. With A's MAP word lost, B
       fails with MAP_CRC and A restarts from READY.
   * - ``fresh_mixed``
     - RETRAIN at B under traffic with TRAIN_ARM 0 at A, and B reset alone once its first TREQ,
       without FRESH, is on the lanes, so that A joins on it. It runs three times, with no FRESH
       TREQ of B corrupted and with the first or the second. A stays in REQ on the mixed pair and
       enters DOWN with FAR_RESET within one word of the second intact FRESH TREQ, never sends a
       TACK, delivers nothing more, returns every credit, and drops the flits that B never delivered
       (up to 8 more). B fails with FAR_DOWN and stays out of ACTIVE until A is reset, and the link
       is then clean (link model, ``FRESH_MUST_MATCH=false``).
   * - ``tack_in_req``
     - a retrain at B in which A's second TREQ is corrupted on every lane, so that B stays in REQ
       while A sends its TACK and pattern. B ignores that TACK, B's REQ step and A's PRBS step time
       out with one failed attempt each, B sends its only MAP word after A's second TACK, and the
       link comes up with nothing lost (link model, ``TACK_IN_REQ=true``).
   * - ``treq_in_pattern``
     - a retrain at A, which B joins and so leads by about one word. B starts again once while A
       checks B's pattern (its TRAIN_TIMEOUT lowered in PRBS) and once in its ACK, so that its
       first new TREQ reaches A in ACK. A restarts on neither and fails with SPARE_FAIL in group 0,
       or with TRAIN_TIMEOUT in PRBS. B fails once or twice by timeout, and the link comes up with
       nothing lost (link model, ``TREQ_RESTARTS=1`` with resets).
   * - ``guard_frame``
     - B's first READY word corrupted, so that B enters ACTIVE one word before A and A receives
       good idle frames from its first guard cycle. RETRAIN takes A out of ACTIVE inside its guard
       and B is reset alone. A has been ACTIVE and enters DOWN with FAR_RESET, and B fails with
       FAR_DOWN until A is reset (link model, ``BEEN_ACTIVE_AT=1``).
   * - ``repair_bringup``
     - two failed lanes of random kinds, or a shorted pair, in every group and direction at
       bring-up, with the maps and MAP words against the model, then traffic with errors and every
       lane's repair counter against the single-bit errors on it (two seeds)
   * - ``lanes_walk``
     - two stuck lanes moved in steps of three lanes over group 2 and one over group 1 in the other
       direction, each placement from a reset of both ends and carried by traffic
   * - ``repair_group3``
     - one failed lane of each kind at eight positions of group 3, in each direction, and one lane
       in each direction at once, with the lanes of every group in the maps checked
   * - ``repair_service``
     - with a lane of group 0 stuck from bring-up and REPAIR_THRESHOLD 8 at B, two lanes of group
       1 that degrade in service one after the other, each mapped out by the retrain that its
       repair counter starts
   * - ``repair_counter``
     - errors aimed at four lanes, one of them behind a stuck lane, with the window and
       auto-repair off. Each counter is exact, a spare lane and two flipped lanes count nothing,
       a counter saturates at 255, a threshold of 0 starts no retrain, and a window of 1,000
       frames clears every counter.
   * - ``lane_excess_counter``
     - two stuck lanes of group 1 and a third that degrades. Nothing retrains while the group has
       no spare, and the next training logs LANE_EXCESS for group 1 with the link up.
   * - ``lane_excess_exclude``
     - LANE_EXCLUDE written at B with the link up, three lanes of group 0 and two of group 2 beside
       a stuck lane there. It takes effect at the next training, which maps two lanes in each of the
       two groups, drops lanes 25 and 120, logs LANE_EXCESS for group 0 and comes up. With the
       exclusions lifted, a retrain leaves the stuck lane alone in the map.
   * - ``d2_long``
     - a long random run at one corrupted frame in 1,000 with auto-repair on, REPAIR_WINDOW 4096
       and REPAIR_THRESHOLD 4, with no retrain and no counter at the threshold
   * - ``active_long``
     - more than 65,536 cycles ACTIVE under light traffic, full load around the 65,536th cycle,
       TRAIN_TIMEOUT at 65535 at one end, no retrain and no rewind (watchdog raised with
       ``+CYCLES``)
   * - ``d1_treq``
     - data frames whose flits and lookahead bits spell TREQ words on most lanes, with TRAIN_ARM 1
       and frames corrupted so that the receivers watch the voted channel. No TREQ appears on the
       voted channel and the link never goes down.
   * - ``reset_a``, ``reset_b``
     - a reset of end A, or end B, alone in mid-traffic with line RSPs crossing and the surviving
       router's RSP VC full. The surviving end enters DOWN with FAR_RESET and returns every credit,
       DROPPED counts the survivor's flits that the reset end never put out at flit out (up to 8
       more), flits arriving in DOWN are dropped and credited, no partial packet is delivered,
       RETRAIN written in DOWN is ignored, and the reset end fails with FAR_DOWN and stays out of
       ACTIVE. A register read falls in the first cycle after the one-end reset. The surviving end
       is then reset with its router model, with a flit and a read in its first cycle, and traffic
       resumes.
   * - ``reset_off_edge``
     - end A, then B, then A again reset alone for 8 edges under traffic with line RSPs, with
       ``rst_n`` falling 10%, 50% and 90% of the clock period after an edge. The reset end's lanes
       carry good frames up to the cycle after A2 and zeros from A3 until E2, never change between
       edges, and start a FRESH TREQ within 4 cycles of E2. The survivor enters DOWN as in
       ``reset_a``, with one retrain and nothing delivered after the reset end's last frame, the
       reset end logs FAR_DOWN and delivers nothing, and after each reset the survivor is reset too
       and traffic resumes.
   * - ``epoch_held``
     - flits of one epoch held in the TX queue and the window through a retrain, with
       ``st_epoch_held`` checked against the router models in every cycle, and the flags low once
       the flits are delivered
   * - ``retrain_mid``
     - RETRAIN written at each end in turn, and at both at once, under traffic, with the epoch
       flags watched and nothing lost, duplicated or reordered
   * - ``registers``
     - every register at its reset value at both ends, RETRAIN during training ignored, the width
       of every timer register, CTRL holding AUTO_REPAIR alone, LANE_EXCLUDE holding ``LANES``
       bits, writes to read-only registers and accesses to unmapped offsets refused with
       ``pslverr`` and no effect, and counters that count and clear
   * - ``apb_unaligned``
     - accesses with ``paddr[1:0]`` not zero at both ends, refused with ``pslverr``, reading 0
       and changing nothing (no retrain, counter clear, write-1-to-clear, timer or exclusion
       write)
   * - ``reg_meet``
     - a CNT_CTRL clear swept cycle by cycle around one flit's FLITS_TX event, ERR_INFO holding
       the first LANE_EXCESS group until ERR_STATUS is cleared, and a write-1-to-clear of
       LANE_EXCESS swept around the error
   * - ``latency``, ``throughput``, ``throughput_err``, ``recovery``, ``retrain_time``
     - the measurements below
   * - ``gate_mix``
     - traffic both ways, one corrupted frame replayed and one retrain that maps out a degrading
       lane, short enough for a netlist run. ``make gate-d2d`` runs it on the synthesized netlist.

The back-off after ``TRAIN_ATTEMPTS`` failed attempts is checked in ``train_timeout``,
``train_map_crc`` and ``train_spare_fail``, and with the far end in reset in ``fail_cut``,
``attempts_written`` and ``timeout_written``, the last two with TRAIN_ATTEMPTS and TRAIN_TIMEOUT
written below a running count. All-zero and all-one flits run in ``random_err``, and the full RSP VC
of the surviving router is part of ``reset_a`` and ``reset_b``. RETRAIN written during training is
checked in ``registers``, ``link_retrain`` and, in steps PRBS and MAP, the ``d2d_ctl`` unit
testbench, which also writes it in the guard, where it retrains. RETRAIN in FAILED is checked in
``train_timeout``, in DOWN in ``reset_a`` and ``reset_b``, and LANE_EXCLUDE written while ACTIVE in
``lane_excess_exclude`` and ``reg_meet``. No test writes LANE_EXCLUDE during training or lets a
repair counter reach its threshold during a retrain.

A row that ends with a link model setting names the counterexample that the test reproduces (see
Protocol models). In the README's results, 59 of 59 standalone runs, 9 of 9 link runs and the 6
unit testbenches pass.

Measurements
------------

The figures are measured with two adapters joined through the standalone testbench's bond model at
the default size.

.. list-table::
   :header-rows: 1

   * - figure
     - how it is measured
     - target
     - measured
     - make target
   * - zero-load latency, flit in to flit out
     - 32 single flits, one at a time and alternating between the directions, credits returned at
       once, worst case
     - at most 4 cycles
     - 4
     - ``make test`` (``d2d/latency``)
   * - zero-load latency, credit in to credit out
     - the credits of the same flits, worst case
     - at most 4 cycles
     - 4
     - ``make test`` (``d2d/latency``)
   * - throughput per direction, credits returned at once
     - single flits spread over the VCs in both directions, over 4,000 cycles
     - one flit per cycle
     - 1.000 each way
     - ``make test`` (``d2d/throughput``)
   * - throughput at one corrupted frame in 1,000
     - the same load with errors in both directions, over 20,000 cycles
     - at least 0.95 flits per cycle
     - 0.988 and 0.987
     - ``make test`` (``d2d/throughput_err``)
   * - recovery after one corrupted frame
     - 20 single corrupted data frames under full load, cycles from the arrival of each to the
       delivery of its flit
     - in-order delivery within 16 cycles of its arrival
     - 10 cycles
     - ``make test`` (``d2d/recovery``)
   * - traffic after a retrain trigger
     - four RETRAIN writes at alternating ends under full load, cycles from the write to the first
       delivery in both directions
     - within 1,000 cycles, nothing lost, duplicated or reordered
     - 594 cycles, every flit once and in order
     - ``make test`` (``d2d/retrain_time``)

Coverage
--------

``make coverage`` builds ``tb_d2d`` under Verilator with line, branch and cover point counting
beside the NoC's and the home node's testbenches, runs every run of ``dv/d2d/tests/d2d_tests.txt``
and merges the data with that of the unit testbenches. The adapter is reported apart from the NoC
and the home node, and its part holds the points of ``rtl/d2d`` and of its cover module
``dv/coverage/bn_d2d_cov.sv``. The run fails if a run fails, if the line or branch total of the
adapter is below 90%, or if any cover point of ``bn_d2d_cov`` or of the adapter's bound checkers is
unreached. The bound checkers count no lines or branches (``dv/coverage/coverage.vlt``), and
nothing in ``rtl/d2d`` is excluded beyond the functions that run only at elaboration. The README
gives the measured totals.

Every task of ``tb_d2d`` and its tests carries ``/*verilator no_inline_task*/``. Without it
Verilator inlines every test into one coroutine too large for the C++ compiler to build in usable
time and memory.

The cover points of ``bn_d2d_cov`` are bound into ``bn_d2d``. The lane points are written out for
each of the four default groups, because points on one line of a generate loop merge into one
count and would hide a group that misses them.

.. list-table::
   :header-rows: 1

   * - group
     - cover points
   * - receiver table
     - each row (deliver, duplicate, ahead, idle, bad), idle and bad frames counted only after the
       guard
   * - link states
     - each state, and the transitions RESET to TRAIN, TRAIN to ACTIVE, FAILED and DOWN, ACTIVE to
       TRAIN, and FAILED to TRAIN at the end of the back-off and on a TREQ
   * - training
     - each step ending in the next, a failed attempt retried, a restart on a TREQ in MAP or READY,
       and a TREQ in ACK or PRBS before and after the far TACK
   * - training failures
     - TRAIN_TIMEOUT in each step, MAP_CRC, SPARE_FAIL and FAR_DOWN
   * - retrain triggers
     - RETRAIN in ACTIVE, REWIND_LIMIT, an auto-repair trigger, arming, and a join from ACTIVE on a
       TREQ
   * - replay
     - a NAK in the holdoff, a timer rewind, a timer expiry meeting a NAK, a rewind during a rewind
       by NAK and by the timer, a NAK and an ACK in one frame, and an ACK that empties the window
       with a NAK
   * - window
     - the window at its limit with a frame offered, and the sequence numbers wrapping at the
       sender with frames in the window and at the receiver
   * - TX queue
     - the queue at the credit bound (36 flits), a bypassed flit, and a credit offered in its own
       cycle
   * - repair
     - the window clearing a counter below its threshold, a counter reaching the threshold, a lane
       joining REPAIRED, and LANE_EXCESS by LANE_EXCLUDE and by a counter
   * - DOWN
     - DOWN with FAR_RESET after a join from ACTIVE, flits held dropped on entry, a flit arriving in
       DOWN, and a credit returned in DOWN
   * - first cycle
     - a flit and an APB setup phase in the first cycle after the release
   * - lanes
     - RX and TX maps with zero, one and two failed lanes in each group, and each of the three
       select positions used at the sender and at the receiver in each group
   * - bound checkers
     - the window full, a rewind during a rewind, a NAK ignored in the holdoff, a timer rewind, a
       retrain request and a drop at the sender, a bypass on arrival, a full queue, a RAM stream and
       a credit returned in DOWN on each VC in the TX queue, a map load and two failed lanes in the
       lane repair, and ``pslverr``, a write-1-to-clear meeting a new error and a counter clear
       meeting an event in the registers

Proofs and mutants
------------------

SymbiYosys proves at the small size (8-bit flits, a 4-entry replay buffer, an 8-entry TX queue and
56 lanes in two groups) what simulation reaches least easily. The jobs run assemblies of the sender,
receiver and TX queue, with a free driver of the link controller's outputs held to the controller's
contract, and channels that may corrupt any frame. Unbounded proofs hold for exactly-once in-order
delivery across the corrupting channels, the acknowledgment window and the one-port replay buffer,
the TX queue's order, bound and credit counts, and the frame CRC against up to three flipped bits.
Credit conservation across the pair and DOWN after a one-end reset are proved to 16 cycles, and
delivery within 21 cycles once errors stop to 38 cycles. ``make formal-d2d`` runs the longer jobs
outside CI, with CRC bursts of up to 16 bits and the bounds at 20 and 44 cycles. The reach job fails
where it must and every cover state is reached. The link controller, the lane repair, the registers
and the repair counters are in no proof. ``formal/README.rst`` lists the jobs with their depths, the
environment and the concurrent twins in the bound checkers, and names the rules whose proved form
has no counterpart in simulation (the CRC's detection patterns and the delivery bound).

Thirty one-line faults (M63 to M98 of ``dv/mutants/mutants.tsv``) are drawn across the adapter's
units with ``dv/mutants/draw.sh`` and run by ``make mutants``, each applied to a copy of the tree
and run against the test in its row, the unit testbench of its unit or the standalone
``registers`` run. M67 and M68 left the table because they stop elaboration, and M88 because it
turns a loop into one that synthesis cannot end. M71 and M72 left with their lines when the
sender's frame fields in F1 became data registers without reset, and M85 when a restart that the
reset already covers was removed. M93 to M98 were drawn in their place.

.. list-table::
   :header-rows: 1

   * - outcome
     - mutants
   * - caught by the test in its row
     - 27
   * - proved equivalent
     - M74 (``dv/mutants/eqy/M74.eqy``), whose extra group of the lane generate loop names only
       lanes beyond the vectors, and M89 (``dv/mutants/eqy/M89.eqy``), whose changed condition
       picks the same branch at every legal size, because the credit sum is never exactly a byte
       wide
   * - waived
     - M76, because it changes only the ``fo_*`` link fields while ``fo_valid`` is low, which the
       specification leaves unspecified, and cannot be proved equivalent since those fields are
       outputs of the unit (``dv/mutants/waived.txt``)

Protocol models
---------------

``make model`` runs two Murphi models of the adapter, outside CI, and ``model/README.rst`` gives
what they leave out and their results. The link message model (``model/d2d_link.m``) has two ends
with their routers, TX queues, senders, receivers and link controllers, a channel per direction
that may corrupt any message, NAK, holdoff, the replay timer, training as messages, retraining at
any time and a reset of either end alone. It checks exactly-once in-order delivery of flits and
credits, credit conservation at both routers, that a reset end never trains with a far end that
has been ACTIVE since before the reset, that no message arrives where its state does not expect it,
and progress from every state. It runs in four configurations: as committed with training, with two
flits each way, with two frames in flight, and with resets of either end.

The pipeline model (``model/d2d_pipe.m``) follows the sender's and receiver's pointers cycle by
cycle, with the one-port replay buffer and its read latency, a NAK or ACK in any cycle, the holdoff
and the replay timer, a rewind during a rewind and entry into training. It checks that the replay
RAM is never read and written in one cycle, that every frame is delivered once and in order, that a
NAK for a frame sent since the last rewind is never ignored while one for an older frame starts no
rewind, that the timer never expires before the first error, and progress. It runs at a window of 8,
at a window of 16 and with a source that pauses.

Each counterexample of the link model's training variants became a directed test.

.. list-table::
   :header-rows: 1

   * - model setting
     - trace
     - test
   * - ``FRESH_MUST_MATCH=false``, with resets
     - any two TREQs end step REQ, so a survivor that joined on the last TREQ before a far reset
       trains with the reset end on a mixed pair
     - ``fresh_mixed``
   * - ``TREQ_RESTARTS=0``
     - a late TREQ of a slow far end restarts an end in ACK, and the ends restart one another for
       ever
     - ``treq_late``
   * - ``TREQ_RESTARTS=1``, with resets
     - a TREQ after the far TACK restarts training, and the same loop follows a reset
     - ``treq_in_pattern``
   * - ``TACK_IN_REQ=true``
     - one lost TREQ lets an end pass PRBS on the previous attempt's pattern
     - ``tack_in_req``
   * - ``BEEN_ACTIVE_AT=0``
     - one lost READY word at bring-up takes the link DOWN for good (liveness fails)
     - ``ready_lost``
   * - ``BEEN_ACTIVE_AT=1``, with resets
     - A delivers a flit in its guard, B is reset, and A's ACK of the old flit reaches the new B
     - ``guard_frame``

The ``FRESH_FLUSHES`` and ``BAD_FRAME_ACK`` variants of the link model, and the pipeline model's
variants with a holdoff of 6 or 8 cycles and a window limit of 9, also fail as they must, and became
no directed test of their own. A replay timeout of 7 fails only the check that the timer never
expires before the first error, and with that check off the model finds delivery correct.
