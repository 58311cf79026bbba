Bornite-NoC verification plan
=============================

The block is verified at the top level against a transaction-level reference model, and the
hardest units have testbenches of their own. The model (``dv/model/bn_ref_pkg.sv``) and the
top-level tests are written from doc/interface.rst without reference to the RTL. Bound checkers in
``rtl/checkers`` hold the invariants and run in every simulation.

Testbench
---------

``tb_top`` instantiates ``bn_noc`` with one agent bus-functional model per node and an APB master.
Each agent sends every class with random gaps and holds its receive readies by one of three modes
(always ready, random with a given probability, held low). A scoreboard built on the model checks
that every masked node gets exactly one copy and no other node any, the payload of every message,
REQ and RSP order per source and destination, and SNP order per source and destination for sends
made in TREE mode. A cycle watchdog ends every test. Tests are selected with ``+TEST`` and seeded
with ``+SEED``, and ``dv/tests/top_tests.txt`` lists the runs of ``make test``.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - unit
     - testbench
     - what it checks
   * - allocator
     - ``dv/unit/alloc``
     - legality of every grant against an independent model, exact grants where the round-robin
       state is known, fan-out, blocked branches, RSP output VC holding, fairness bounds
   * - multicast planner
     - ``dv/unit/planner``
     - contacts and shares against an independent implementation, every tie rule, all geometries
       at 4x4x4 and 2x2x2, one multicast per cycle
   * - input unit
     - ``dv/unit/input_unit``
     - FIFO order per VC, residual clearing and pop, body flits following their head, credits
   * - router
     - ``dv/unit/router``
     - four-cycle hop, branch masks and lookahead sets, line RSP bodies, blocked branches, retired
       vertical links fed with random values
   * - controller
     - ``dv/unit/reconf``
     - register map, error responses, GO check, change sequence, same-cycle outcomes
   * - reference model
     - ``dv/unit/model``
     - hand-computed routes, contacts, counts and scoreboard errors

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``smoke``
     - a few messages of each class, at 4x4x4 and 2x2x2
   * - ``latency_pairs``
     - every source and destination pair, self included, for REQ and single-flit RSP at zero load:
       exactly ``4H + 4``; line RSPs ``4H + 8`` with their payload
   * - ``broadcast``
     - a 64-destination tree broadcast from every source at zero load: within 48 cycles
   * - ``throughput``
     - uniform random single-flit unicast, REQ and RSP in equal shares, agents always ready:
       at least 0.30 accepted flits per node per cycle
   * - ``random_mixed``
     - all classes, multicasts of 1 to 64 destinations, line RSPs, random gaps and backpressure,
       several seeds
   * - ``self_mask``, ``stalled_bcast``
     - source in its own mask; a broadcast meeting one receive port held low for 1,000 cycles
   * - ``blocked_branch``, ``rsp_queue``, ``line_multihop``
     - multicasts queued behind a blocked branch; two line RSPs queued in one VC; line payloads on
       the longest routes
   * - ``idle_credit``
     - a second traffic burst after idle reaches the same rate, so every credit came back
   * - ``reset_first_cycle``, ``reset_mid``
     - a send and an APB access in the first cycle after reset; reset in mid-traffic, then new
       traffic
   * - ``apb_errors``
     - reset values and every error response of the register map
   * - ``mode_changes``
     - every mode and partition change under 0.10 flits/node/cycle with 10% multicasts of 8 to 16
       destinations: sends accepted again within 600 cycles of each GO
   * - ``retire_column``
     - column 6 moved onto column 7 while line RSPs use its vertical links, counters afterwards,
       broadcasts under that map and under a distant map
   * - ``go_errors``, ``go_stalled``, ``reset_in_change``
     - shadow writes and GOs during a change, invalid maps, a change held by a stalled receive
       port, polls after back-to-back GOs, reset in the middle of a change
   * - ``counters``, ``err_same_cycle``
     - link counters against the model in every mode, counter clear, two nodes logging in one cycle
   * - ``worked_example``
     - source 45 to {2, 3, 5, 9, 12, 22, 23, 32, 51, 63} in every mode and geometry, deliveries and
       every link counter against the model
   * - ``cp_cases``, ``cp_busy_contact``, ``cp_go_recycle``, ``cp_random``
     - column-partition corner cases, a busy contact with a full recycle queue, a GO while phase-1
       copies wait in a recycle queue, random traffic at both sizes
   * - ``drain_ejection``
     - old-epoch snoops held in an ejection buffer keep the change in DRAIN and arrive before a
       new-epoch snoop
   * - ``go_in_change``
     - a GO and a shadow write at every delay from an accepted GO to past DONE, in quiet changes,
       with sends pending and under traffic (at 4x4x4 only next to each state change): the error
       response, the running and shadow configuration, CFG_ERR, a normal end of the change, and
       the counters against the model
   * - ``gate_mix``
     - a REQ, a line RSP and a tree broadcast at zero load, then one GO to COLUMN_PARTITION under
       traffic and a broadcast counted port by port, through the ports and APB alone, so that it
       also runs on a netlist

Cover points
------------

The tests must reach each of these, and the coverage run reports them:

* every class sent and received at every node, line RSPs on every output direction,
* every multicast mode and every partition geometry, each with traffic in flight during a change,
* a planner tier tie broken by distance and by the lower tier, and a contact distance tie,
* a VC buffer full, a recycle queue full, an ejection buffer full,
* a multicast granted to several outputs in one cycle, and a residual cleared over several cycles,
* a GO in every change state (rejected), a shadow write during a change, a rejected GO check,
* reset asserted with traffic in every router stage.

Invariants
----------

The bound checkers assert that the branch masks of a flit partition its routing mask, that a
phase-2 mask lies inside its contact's partition, that serial copies are one-hot, that every head
flit is routed by the bank of its own epoch, that nothing arrives on a VC without a buffer or on a
retired vertical link, that credit counters stay within their depth, that the switch is never
broadcast while any tile holds a flit, and the FIFO and handshake rules.

Beside these, ``bn_link_chk`` balances the credits of every mesh link and of the injection and
ejection links of every node: for each VC, the sender's credits, the flit granted to the link, the
flit on it, the receiver's input register and buffer and the credits on their way back add up to
the buffer depth. ``bn_mcast_chk`` follows one accepted snoop at a time, taken in turn from every
source and matched by source, tag and address, and asserts that no node outside its mask gets a
copy, that no node gets two, that every masked node has its copy once the network is idle, and that
no followed snoop is outstanding when the tables switch. ``bn_deliver_chk`` counts, per class, the
copies accepted at the send ports (one per node of a snoop's mask inside the mesh, none for a
dropped send) and the copies taken at the receive ports, and asserts that no receive port shows
more messages than are on their way and that every accepted copy waits at or has passed its
receive port when the tables switch. ``bn_noc_chk`` also asserts that every link into a tile is
empty at the switch.

Proofs
------

``make formal`` runs SymbiYosys on the allocator (grant legality, one input per output, ownership,
unbounded by PDR) and on router 0 of the 2x2x2 mesh with the flit payload cut to the fields that
routing reads (credit range and VC legality unbounded by k-induction, bank selection at depth 9,
branch masks that partition the routing mask at depth 8). ``make formal-mesh`` runs the 2x2x2 mesh
jobs outside CI, because reading the mesh alone takes 6 to 10 minutes per job. The multicast jobs
check exactly-once delivery of one snoop from a free source with a free mask, at depth 24 without
receive stalls and at depth 28 with up to four, each bound being the last cycle in which the
zero-load delivery deadline (plus one cycle per stall) is checked. The drain jobs check that no
switch happens while a flit exists. With REQ and SNP traffic this is proved to depth 44, the first
four cycles in which traffic allows a switch (from cycle 41), and to depth 68, two 13-cycle sweeps
further. The job that adds RSP traffic and follows one message to its receiver is undecided. ``formal/README.rst`` gives each job's bound and the reason for
it, its partner job that shows the bound is long enough, what each job cuts, and the concurrent
assertion that carries each property in simulation.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line faults in the RTL, drawn with ``shuf`` by
``dv/mutants/draw.sh`` from every unit, half of them in control logic, each with an operator from a
fixed list. ``make mutants`` applies each one to a copy of the tree and runs the test named in its
row. A fault counts as caught only when the testbench's own checks, a bound assertion or the cycle
watchdog fail it. A build error or a time-out is not a catch. Faults that no test can see are proved
equivalent with eqy (``dv/mutants/eqy``), and at most two may be waived with their reason in
``dv/mutants/waived.txt``, which is absent while no fault is waived. M22, which drops the serial
queue from the NI's busy term, is caught by ``bn_mcast_chk`` in ``worked_example``: in SERIAL mode
the mesh reads idle while copies of a snoop are still to be sent.

Coverage
--------

``make coverage`` builds the unit testbenches and the top-level testbench at 2x2x2 under Verilator
with line, branch and cover-point counting, runs ``dv/coverage/top_tests_2x2x2.txt`` and merges the
data with ``verilator_coverage``. The run fails if a run fails, or if the line or branch total of
its summary is below 90% or missing. Verilator counts the points of every parameter set of a module
separately, so a line of the router counts once for each node. Only ``rtl/`` is counted, because
``dv/coverage/coverage.vlt`` turns line and branch counting off for the testbench and the bound
checkers. Code that cannot run once the design is elaborated is excluded in the RTL itself by
``coverage_off`` pragmas, each with its reason beside it. They surround functions that only set
localparams, pipeline stages that are not built at the shipped depth, and two default arms that no
legal state reaches.

The cover points of this plan are bound from ``dv/coverage`` or written in the checkers. The report
lists each one as reached or unreached from the annotated sources, and a cover point with no data
fails the run. An unreached cover point of the NoC does not fail it and is listed in the README's
known issues, while one of the home node does (``home_verification.rst``).

Netlist checks
--------------

``make eq`` checks the synthesized netlists of the interior router and of the 2x2x2 mesh against
their RTL with the equivalence checker, and ``make eq-routed`` does the same for the netlists that
``make pnr`` writes. Only a proof passes. The router is proved in both forms, and the 2x2x2 mesh has
not been decided. Both designs start from one reset cycle. ``make gate`` runs ``gate_mix`` on the
synthesized 2x2x2 netlist with the cell models of the kit, four-state and from unknown values, under
the same scoreboard as the RTL runs. A bound check (``dv/gate/bn_gate_known_chk.sv``) asserts that
every send ready, receive valid and ``pready`` is low from reset until the second rising edge after
its release, and that these and ``pslverr`` are known in every cycle after it. These runs stay
outside CI, and the README gives their results.

Sign-off
--------

For version 1.0, ``.ci/run``, ``make synth``, ``make synth-router``, ``make pnr``,
``make formal-mesh``, ``make model``, ``make gate``, ``make eq-router`` and ``make eq-routed`` were
run on clean clones of its RTL. Every unit and top-level test, mutant, router proof and coverage
figure of CI passed. The 4x4x4 mesh was synthesized and timed tile by tile with the top, and meets
the clock. The interior router and the whole 2x2x2 mesh were laid out and pass at both corners. The
router is proved equal to its RTL in synthesized and routed form, and the synthesized 2x2x2
netlist passes ``gate_mix`` from unknown values. The mesh proofs decide multicast delivery and the
drain to the depths given under Proofs.

Not run or not decided: a layout of the 4x4x4 mesh, a gate-level run of a routed netlist, the
equivalence of the 2x2x2 mesh with its RTL, ``noc_drain_deep``, and Verilator lint and coverage of
the whole 4x4x4 mesh. The README lists each with its reason and
best figure.
