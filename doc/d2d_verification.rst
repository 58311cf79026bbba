Die-to-die adapter verification plan
====================================

The adapter is verified at its ports against a transaction-level reference model, in a standalone
testbench that joins two adapters through a model of the bond, and in a link test that places a
pair of adapters between two routers. The model and every test are written from
``doc/d2d_interface.rst`` without reference to the RTL. Bound checkers in ``rtl/d2d/checkers`` hold
the unit invariants and run in every simulation. The replay and training rules are also
model-checked (see Protocol models).

This document is the plan. None of the tests, measurements or coverage runs below has been run
yet, and their results will be recorded as they land.

Reference model
---------------

The model (``dv/d2d/model/bn_d2d_ref_pkg.sv``) is an SV package that follows one link: both ends,
both directions and the bond's faults. It is driven by the events at the ports and by the bond
model's fault list, and it gives:

* for each direction, the flits that must come out at flit out, in the order of acceptance, with
  every flit accepted before a DOWN entry either delivered once or counted in DROPPED,
* the credits per VC that each end must return at ``co_credit``, and the ``acc`` and ``dlv`` counts,
* the lane map that each training must choose from the lanes that fail the pattern, LANE_EXCLUDE,
  the repair counters and the auto-repair latch, with REPAIRED, SPARE_FAIL and LANE_EXCESS,
* the link state sequence of each end, the training outcome of each attempt, FRESH, DOWN and
  FAILED with its back-off,
* the repair counter of each lane from the single-bit errors that the bond model injected, with the
  window clears,
* ERR_STATUS and ERR_INFO after each error, and the twelve counters.

Counters are compared exactly where the specification fixes them (FLITS_TX, FLITS_RX, RETRAINS,
TRAIN_FAILS, DROPPED, and REWINDS, TIMEOUTS and NAK counts in directed tests with one injected fault
at a time) and within bounds elsewhere. CRC_ERR and FRAMES_RX are bounded around each training,
because the ends enter the guard a few cycles apart. Repair counters are compared when the errors of
the last three frames of a window cannot fall into the next window, and otherwise either value is
accepted.

Standalone testbench
--------------------

``tb_d2d`` joins two adapters, end A and end B, through a bond model in each direction. Each end has
a router-port bus-functional model and an APB bus-functional model.

The bond model connects ``tx_lane`` of one end to ``rx_lane`` of the other and can apply, per lane
and from any cycle:

* single-bit errors at a set rate per frame, and bursts over a set number of neighbouring lanes or
  consecutive cycles,
* stuck-at-0 and stuck-at-1 lanes, and open lanes that read a random value each cycle,
* shorted neighbours, which both read the AND or the OR of the two driven values,
* lanes that degrade in service, whose error rate steps up from a set cycle,
* all lanes held at 0, as seen from an end in reset.

The router-port model stands for one ``bn_router`` port. Its send side keeps one credit counter per
VC at the depths of ``bn_router`` (4, and 6 for the two RSP VCs), sends only with a credit, and
mixes single-flit messages with five-flit line RSPs, with head, tail, epoch and a lookahead set per
flit and a unique tag in every flit's data. Its receive side keeps the input buffer per VC, takes
each flit at flit out, fails on an overrun or a body flit without its head, consumes with a random
delay, and returns each freed slot as a pulse on ``ci_credit``. A consumption stall can be held per
VC.

The checks are:

* exactly-once in-order delivery per direction, against the model,
* no input-buffer overrun at either router model, and credit conservation per VC and end (the
  router model's counter plus ``acc`` equals the far buffer's depth), with CREDITS read back,
* every router model's counters full and CREDITS zero at the end of a test,
* RX_MAP, TX_MAP and REPAIRED after each training against the model, and TX_MAP of one end equal to
  RX_MAP of the other,
* every error log entry and every counter against the model,
* the frame and training-word format on the bond. A monitor on each ``tx_lane`` decodes frames with
  the maps in use and checks the CRC, the reserved bits, idle frames, the sequence of new and
  replayed frames, the window limit and each ACK against the far receiver's ``E``, and it parses
  training words and the lane pattern.

The design starts from a random two-state value (``SIM_DUT``). Tests are selected with ``+TEST``
and seeded with ``+SEED``, a cycle watchdog ends every test, and a list file gives the runs of
``make test``. Tests run at the default size unless their row says otherwise, and a subset also runs
at the small size of the specification.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - unit
     - testbench
     - what it checks
   * - TX queue
     - ``dv/unit/d2d_txq``
     - order through the bypass, the front stage and the RAM, one pop per cycle, the credit round
       robin with same-cycle pulses, ``acc`` and ``dlv``, the epoch flags, and the drop and credit
       return in DOWN
   * - sender and replay buffer
     - ``dv/unit/d2d_replay``
     - the frame choice, window limit, rewinds from every trigger in any cycle, the holdoff, the
       replay timer, the rewind count, and no read and write of the replay RAM in one cycle, against
       a model of the far receiver
   * - lane repair
     - ``dv/unit/d2d_lanes``
     - every map of up to ``GROUP_SPARES`` lanes per group at the small size and a sample at the
       default size, TX and RX selects, lanes that drive 0, and a frame through both multiplexers
   * - receiver
     - ``dv/unit/d2d_rx``
     - every row of the receiver table, the single-bit syndrome of every frame bit, the lane that
       each counts against under each shift, the repair window and the threshold
   * - link controller
     - ``dv/unit/d2d_ctl``
     - the training steps and every failure against a bond model, the vote at the dissent limit,
       word parsing and CRCs, the lane pattern and its compared cycles, the map rules, arming,
       FRESH and DOWN

Link test
---------

``tb_d2d_link`` places two ``bn_router`` instances of one column of the 4x4x4 mesh, on tiers 1 and
2 (nodes 21 and 37), and joins the Up port of node 21 to the Down port of node 37 through a pair of
adapters and the bond model. The other ports of both routers are driven by link models that send
traffic routed through the Z link in both directions, and a scoreboard checks that every flit
reaches its output exactly once and in order per source and VC.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``link_smoke``
     - bring-up from reset and traffic of each class through the link in both directions
   * - ``link_errors``
     - random traffic with single-bit and burst errors at one corrupted frame in 1,000, and at a
       higher rate, with the routers' credits checked at the end
   * - ``link_repair``
     - a lane that degrades in service under traffic, auto-repair and a retrain, with delivery and
       the routers' credits checked
   * - ``link_retrain``
     - RETRAIN written at either end under traffic through the routers, nothing lost, duplicated or
       reordered

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``smoke``
     - bring-up from reset, traffic both ways without errors, maps empty, the counters
   * - ``random_err``
     - random traffic with single-bit and burst errors at a set rate, random consumption delays,
       several seeds and rates
   * - ``rx_duplicate``, ``rx_ahead``, ``rx_idle``, ``rx_bad_frame``
     - each row of the receiver table other than delivery, forced by the bond model: a duplicate
       after a rewind, an ahead frame after a dropped frame, an idle frame, a bad frame
   * - ``ack_nak``
     - an ACK and a NAK in one frame, including an ACK that empties the window
   * - ``lost_nak``
     - the frame that carries a NAK is corrupted, and the replay timer recovers
   * - ``nak_holdoff``
     - a second corruption whose NAK falls in the holdoff, recovered by the timer
   * - ``timer_nak``
     - a replay timer expiry in the cycle of a NAK, one rewind counted once
   * - ``rewind_in_rewind``
     - a rewind that starts during a long rewind, from the NAK after the holdoff and from the
       timer
   * - ``timer_in_rewind``
     - about 30 frames outstanding with every acknowledgment lost and ``REPLAY_TIMEOUT`` lowered
       to 8, so that each timer rewind restarts the one in progress; REWINDS equal to TIMEOUTS and
       to the replay runs on the lanes, nothing lost, duplicated or reordered
   * - ``rewind_limit``
     - ``RETRAIN_REWINDS`` rewinds without progress, REWIND_LIMIT and a retrain, at 0 no retrain
   * - ``window_wrap``
     - ACKs held off until the window is full, and a run long enough to wrap the sequence numbers
       several times
   * - ``txq_bound``
     - the link held in training while the router model sends until its credits run out (36 flits
       in the queue), then delivery of all of them
   * - ``train_timeout``
     - a far end that stops answering in each step, TRAIN_TIMEOUT per attempt
   * - ``train_ack_timeout``
     - ``TRAIN_TIMEOUT`` written below one TACK word once STATUS shows step ACK and restored
       before step REQ can time out: TRAIN_TIMEOUT and one failed attempt at that end, a PRBS
       timeout at the far end that never saw the TACK, the link up with the reset value
   * - ``train_map_crc``
     - a MAP word corrupted on more than ``VOTE_DISSENT`` lanes, MAP_CRC
   * - ``train_spare_fail``
     - three lanes of one group failing the pattern, SPARE_FAIL with the group
   * - ``train_backoff``
     - each training failure repeated ``TRAIN_ATTEMPTS`` times, LINK_FAILED, FAILED for
       ``BACKOFF_CYCLES``, then a good link after the fault is removed
   * - ``treq_late``
     - the far end restarts after its TACK (a TREQ in steps PRBS, MAP and READY), and the last REQ
       words of a slow far end in steps ACK and PRBS, which are ignored
   * - ``repair_bringup``
     - two failed lanes in every group at bring-up (stuck, open and shorted), maps and data checked
   * - ``lanes_walk``
     - zero, one and two failed lanes moved over every position of a group, each shift position
       carried by traffic
   * - ``repair_group3``
     - one failed lane of each kind at several positions of group 3, in each direction and in
       both, maps against the model
   * - ``repair_service``
     - two lanes of every group that degrade in service one after the other, each repaired by
       auto-repair while its group has a free spare, on a bond with no failed lane and on one with
       a failed lane per group at bring-up
   * - ``lane_excess_counter``
     - a degrading lane in a group whose spares are used, LANE_EXCESS at the next training with the
       link up
   * - ``lane_excess_exclude``
     - LANE_EXCLUDE of three lanes of one group, LANE_EXCESS with the link up and the lowest two
       in the map
   * - ``repair_counter``
     - a lane with errors below the threshold per window, its counter cleared by each window, no
       retrain, and one above it that triggers auto-repair
   * - ``d2_long``
     - a long random run at one corrupted frame in 1,000 with auto-repair on, ``REPAIR_WINDOW``
       4096 and ``REPAIR_THRESHOLD`` 4, and no retrain
   * - ``active_long``
     - more than 65,536 cycles ACTIVE under light traffic, full load around the 65,536th cycle,
       ``TRAIN_TIMEOUT`` at 65535 at one end, no retrain and no rewind
   * - ``d1_treq``
     - data frames whose flits spell the TREQ word on the majority of lanes, no retrain and no
       arming
   * - ``payload_extremes``
     - random traffic with all-zero and all-one flits
   * - ``first_cycle``
     - after a reset of both ends, a flit and an APB access in the first cycle after the release at
       each end, the flit delivered once training ends
   * - ``reset_a``, ``reset_b``
     - a reset of end A, or end B, alone in mid-traffic with line RSPs crossing. The surviving end
       enters DOWN with FAR_RESET and returns every credit, DROPPED matches the model, flits
       arriving in DOWN are dropped and credited, no partial packet is delivered, no buffer
       overruns, and the reset end fails with FAR_DOWN and backs off. An APB access falls in the
       first cycle after the one-end reset ends. Then the surviving end is reset with its router
       model, with an access in the first cycle after that reset, and traffic resumes.
   * - ``reset_rsp_full``
     - the one-end reset of ``reset_a`` with the surviving router model's RSP VC full, no
       overrun after the recovery
   * - ``epoch_held``
     - flits of one epoch held in the TX queue and the window through a retrain, ``st_epoch_held``
       checked against the model in every cycle, and the flags low once the flits are acknowledged
   * - ``retrain_mid``
     - RETRAIN written at each end in turn, and at both at once, under full traffic, nothing lost,
       duplicated or reordered
   * - ``retrain_meet``
     - RETRAIN written in each training step, in FAILED and in DOWN (ignored), LANE_EXCLUDE written
       while ACTIVE and during training, and a repair threshold reached during a retrain
   * - ``ready_lost``
     - the READY words of one end corrupted on more than ``VOTE_DISSENT`` lanes, so that the other
       end alone enters the guard, with the outcome of the specification checked
   * - ``fresh_mixed``
     - RETRAIN at B under traffic with ``TRAIN_ARM`` 0 at A, and B reset alone once its first TREQ,
       without FRESH, is on the lanes, so that A joins on it. It runs three times, with no FRESH
       TREQ of B corrupted and with the first or the second. A stays in REQ on the mixed pair and
       enters DOWN with FAR_RESET within one word of the second intact FRESH TREQ, never sends a
       TACK, delivers nothing more, returns every credit and drops what the model gives. B fails
       with FAR_DOWN and stays out of ACTIVE until A is reset, and the link is then clean. This is
       the link model's counterexample with ``FRESH_MUST_MATCH=false``.
   * - ``tack_in_req``
     - a retrain at B in which A's second TREQ is corrupted on every lane, so that B stays in REQ
       while A sends its TACK and pattern. B ignores that TACK, B's REQ step and A's PRBS step time
       out with one failed attempt each, B sends its only MAP word after A's second TACK, and the
       link comes up with nothing lost (link model, ``TACK_IN_REQ=true``)
   * - ``treq_in_pattern``
     - a retrain at A, which B joins and so leads by about one word. B starts again once while A
       checks B's pattern (its ``TRAIN_TIMEOUT`` lowered in PRBS) and once in its ACK, so that its
       first new TREQ reaches A in ACK. A restarts on neither and fails with SPARE_FAIL in group 0,
       or with TRAIN_TIMEOUT in PRBS. B fails once or twice by timeout, and the link comes up with
       nothing lost (the link model's livelock with ``TREQ_RESTARTS``)
   * - ``guard_frame``
     - B's first READY word corrupted, so that B enters ACTIVE one word before A and A receives
       good idle frames from its first guard cycle. RETRAIN takes A out of ACTIVE inside its guard
       and B is reset alone. A has been ACTIVE and enters DOWN with FAR_RESET, and B fails with
       FAR_DOWN until A is reset (link model, ``BEEN_ACTIVE_AT=1``)
   * - ``registers``
     - every register's reset value, access and fields, lane bits above ``LANES``, and every
       ``pslverr`` case
   * - ``apb_unaligned``
     - accesses with ``paddr[1:0]`` not zero at both ends, ``pslverr`` and no effect
   * - ``reg_meet``
     - a CNT_CTRL clear in the cycle of each counter's event, an ERR_STATUS clear in the cycle of a
       new error of the same bit, and two errors in one cycle
   * - ``latency``, ``throughput``, ``throughput_err``, ``recovery``, ``retrain_time``
     - the measurements below

Each counterexample of the protocol models becomes a directed test, and the row of that test names
the model setting that produced it.

Measurements
------------

.. list-table::
   :header-rows: 1

   * - test
     - figure
     - target
   * - ``latency``
     - flit in to flit out and ``ci_credit`` to ``co_credit`` at the far end, zero load, both ways
     - at most 4 cycles
   * - ``throughput``
     - flits per cycle in each direction, traffic spread over the VCs, credits returned at once
     - 1.0
   * - ``throughput_err``
     - flits per cycle in each direction at one corrupted frame in 1,000
     - at least 0.95
   * - ``recovery``
     - cycles from the arrival of one corrupted frame to the next in-order delivery
     - at most 16
   * - ``retrain_time``
     - cycles from each retrain trigger to the next delivery, at the reset values
     - at most 1,000
   * - ``repair_bringup``, ``repair_service``
     - failed lanes per group repaired at bring-up and in service
     - two

Protocol models
---------------

``make model`` runs the link-message model and the pointer model of the adapter. The message model
has two ends, frames that may be corrupted in either direction, NAK, holdoff, the replay timer,
retraining at any time and a reset of either end alone. It checks exactly-once in-order delivery of
flits and credits, credit conservation at both routers, that a one-end reset leads to DOWN and never
to a delivery or an overrun, and progress once corruption stops. The pointer model follows the
sender's and receiver's pointers cycle by cycle, with the one-port replay buffer and its read
latency, a NAK or ACK in any cycle, a rewind during a rewind and entry into training. Their writer
adds what they leave out and their results in ``model/README.rst``.

Coverage
--------

``make coverage`` will build ``tb_d2d`` under Verilator with line, branch and cover point counting,
run the tests of ``make test``, and report the adapter apart from the NoC and the home node. The
run fails on any failed run, on a line or branch total below 90%, or on an unreached cover point.
The cover points sit in a cover module bound into ``bn_d2d`` and in the bound checkers.

.. list-table::
   :header-rows: 1

   * - group
     - cover points
   * - receiver table
     - each row: deliver, duplicate, ahead, idle, bad
   * - link states
     - each state, and each transition of the specification's table
   * - training
     - each failure (TRAIN_TIMEOUT in each step, MAP_CRC, SPARE_FAIL, FAR_DOWN), LINK_FAILED and the
       end of a back-off, a restart on a TREQ after the far TACK, a TREQ ignored before it, a join
       from ACTIVE while armed
   * - replay
     - a NAK in the holdoff, a timer rewind, a rewind during a rewind, a NAK and an ACK in one
       frame, REWIND_LIMIT
   * - window
     - the replay buffer at its window limit, and the sequence numbers wrapping with frames in
       the window
   * - TX queue
     - the queue at the credit bound (36 flits), a bypassed flit, a credit offered in its own cycle
   * - lanes
     - zero, one and two failed lanes in each group, and each shift position (0, 1 and 2 of the 3:1
       multiplexers at both ends, and the code that drives 0)
   * - repair
     - LANE_EXCESS by a counter and by LANE_EXCLUDE, an auto-repair trigger, a lane joining
       REPAIRED, the repair window clearing a counter that is below its threshold
   * - DOWN
     - DOWN with FAR_RESET, a flit dropped in DOWN, a credit returned in DOWN
   * - registers
     - a counter clear meeting an event, an ERR_STATUS clear meeting a new error, ``pslverr``

Every task of the testbench and its tests carries ``/*verilator no_inline_task*/``, as in the home
node's testbench, to keep the Verilator build time down.

Proofs and mutants
------------------

SymbiYosys will prove at the small size what simulation reaches least easily: exactly-once in-order
delivery across a corrupting bond, the window limit, that the one-port replay buffer is never read
and written in one cycle, and the TX queue's order and bound. Each property also has a concurrent
twin in the bound checkers. The adapter's share of the mutants is drawn across its units once its
own tests pass, and each mutant runs against the test in its row.
