Home node verification plan
===========================

The home node is verified at its own ports against a transaction-level reference model, and in a
system test on the 4x4x4 mesh. The model (``dv/home/model/bn_home_ref_pkg.sv``) and every test
are written from doc/home_interface.rst without reference to the RTL. The transaction table and the
directory pipeline have testbenches of their own. Bound checkers in ``rtl/home/checkers`` hold the
unit invariants and run in every simulation. The protocol and the directory pipeline are also
model-checked (``model/README.rst``).

Standalone testbench
--------------------

``tb_home`` drives ``bn_home`` through a network model that stands for the mesh. The home sits on
node 45 and a cache bus-functional model on each of the 63 other nodes. The network delivers REQ and
RSP in order per source and destination after a random delay, splits every SNP send into one copy
per mask bit and delivers the copies in any order, and stalls every port at random. A memory model
answers reads and writes after a random latency and in any order. An APB master reaches the
registers.

The caches follow the cache rules of the specification. In M a cache stores a new value into its
line, and every value is unique, so the model knows the last write of every line. The model checks:

* every DATA_S and DATA_E against the line's last written value,
* a single writer at every cycle, counting a line in a write-back buffer as held,
* that every snoop mask covers every cache that holds the line, except the requester,
* the response of every request, and that legal requests never get ERR,
* ERR_STATUS, ERR_INFO and ERR_ADDR after every error,
* the counters against the transfers seen at the ports, exactly where the specification fixes
  them and within bounds elsewhere,
* one SNP send per transaction,
* the memory image, and a probe of the directory by one RD_UNIQUE per line, at the end of a test.

The design starts from a random two-state value. Tests are selected with ``+TEST`` and seeded with
``+SEED``, a cycle watchdog ends every test, and ``dv/home/tests/home_tests.txt`` lists the runs of
``make test``.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - unit
     - testbench
     - what it checks
   * - transaction table
     - ``dv/unit/home_tt``
     - allocation and the request limit, candidate order, line checks, each kind of wait and its
       release in the decision cycle, every job flag under same-cycle events, the response offer,
       completion, against its own reference of the table rules
   * - directory pipeline
     - ``dv/unit/home_dir``
     - every row of the action table, victim choice and the pointer, waits, the set check, the
       lookup rate, and the snoop filter against a sequential directory, at 256x8 and 2x2

Standalone tests
----------------

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``smoke``
     - each request type on idle lines, one transaction at a time, and one wait on a busy line
   * - ``random``
     - many caches on a few lines, random delays and stalls everywhere, caches loaded to
       ``MAX_OUT``, one set or a few so that back-invalidations are frequent
   * - ``actions``
     - one case per row of the action table, with the owner answering with and without data
   * - ``races``
     - every case of the requests-that-meet table, forced by holding messages in the network or in
       the caches
   * - ``all_sharers``
     - a line held by 62 caches and invalidated with one SNP send when the 63rd writes it
   * - ``back_inval``
     - clean and dirty victims, and the victim order from reset
   * - ``ways_held``
     - every way of a set held by an open transaction: a further miss sends nothing and proceeds
       when any holder completes
   * - ``owner_victim``
     - an owner's read of its own line refused with REQ_OWNER while RSP send is stalled, and a miss
       in its set: the miss passes the refused line's way, waits while every other way is held too,
       and back-invalidates the refused line only after the ERR is sent
   * - ``binv_entries``
     - back-invalidations with slow owners use up the reserved entries, and a miss waits for one
   * - ``table_full``, ``intake_full``
     - 24 requests in progress with more arriving, and every cache at ``MAX_OUT`` while the home's
       sends are stalled: REQ receive stays ready and every request completes
   * - ``victim_line``
     - a request for the victim line, its owner's WRITE_BACK, or a sharer's CLEAN_UNIQUE, around
       the evicting lookup
   * - ``wake``
     - a completion swept over the cycles around the decision of a waiting request, for a line wait,
       a way wait and an entry wait
   * - ``errors``
     - one error of each kind, the log read back and cleared
   * - ``err_meet``
     - a REQ error and an RSP error released around each other, and an ERR_STATUS clear around a
       new error of the same kind; the log is read back only where the order is not free
   * - ``registers``
     - every register and every ``pslverr`` case
   * - ``reset_mid``, ``reset_stale``
     - reset of the home, its caches and the network in mid-traffic with a request in the first
       cycle after release, and a stale index after reset
   * - ``cex_comp_ack``, ``cex_wb_data``
     - the counterexamples of the message model's variants: a grant in flight must keep its line
       from being back-invalidated, and kept write-back data must reach memory first
   * - ``latency``, ``lookup_rate``, ``stream``, ``snoops``
     - the zero-load latencies, the lookup rate, the streaming figures in the three conditions of
       the specification, and one SNP send per transaction

Mesh system test
----------------

``tb_home_mesh`` places homes on nodes 10, 29, 45 and 54 of the 4x4x4 mesh, interleaved on the
slice bits (SLICE.MASK 3, SLICE.ID 0 to 3), each with its own memory model and reference model, and
cache models on the other 60 nodes. A scoreboard on the mesh checks that every send reaches its
receivers exactly once, with REQ and RSP in order per source and destination. Every check of the
standalone bench applies. Both benches place the homes, their memory models and monitors, and the
cache models through one module, ``bn_home_agents``.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``mesh_worked_example``
     - the home at node 45 invalidates a line held by nodes 2, 3, 5, 9, 12, 22, 23, 32, 51 and 63
       with one SNP send when another cache writes it, in TREE, COLUMN_PARTITION (QUAD, HALF, ONE)
       and SERIAL
   * - ``mesh_modes``
     - random coherence traffic in each multicast mode, and a line shared by 59 caches written
   * - ``mesh_epochs``
     - eight GOs under coherence traffic through every mode, three of them with column 6 retired

Invariants
----------

The bound checkers assert, among others: no line has two active transactions, request entries
never exceed 24, an ack count never passes zero and a transaction completes only with every ack in,
the intake queue never takes a request while full, one lookup per set in D1 to D4 and no RAM read in
a cycle with a write, every handshake holds its fields until the transfer, and every taken response
and snoop is sent once in order.

Coverage
--------

``make coverage`` builds ``tb_home`` under Verilator with line, branch and cover point counting
beside the NoC's testbenches, runs ``dv/coverage/home_tests.txt`` (the runs of ``make test`` without
``gate_mix``) and merges the data with that of the ``home_tt`` and ``home_dir`` unit testbenches.
The home node is reported apart from the NoC, and its part holds the points of ``rtl/home`` and of
its cover module ``dv/coverage/bn_home_cov.sv``. The run fails if a run fails, if the line or branch
total of either part is below 90%, or if any cover point of the home is unreached. The bound
checkers count no lines or branches (``dv/coverage/coverage.vlt``), and ``rtl/home`` has no
``coverage_off`` exclusion.

Every task of ``tb_home`` and its tests carries ``/*verilator no_inline_task*/``. Without it
Verilator inlines all tests into one coroutine, whose C++ took 24 minutes to compile at -O0.

The cover points of ``bn_home_cov`` are bound into ``bn_home``, and those of the bound checkers in
``rtl/home/checkers`` count toward the home as well.

.. list-table::
   :header-rows: 1

   * - group
     - cover points
   * - action table
     - every row at the lookup in D4, each request type against I, ``S{v}`` and ``X{o}``, a snoop
       with and without other holders, ``X{r}`` for each read type, and each case of WRITE_BACK
       and EVICT (24 points)
   * - requests that meet
     - a snoop that names a cache whose WRITE_BACK, EVICT or CLEAN_UNIQUE of the line waits for
       its lookup, the same from a back-invalidation for WRITE_BACK and CLEAN_UNIQUE, a line wait
       behind a back-invalidation, and a snoop or back-invalidation of a line that reaches its
       last grantee
   * - errors
     - each of the eight kinds, two errors logged in one cycle, and an ERR_STATUS clear that meets
       a new error of its bit
   * - back-invalidation
     - clean and dirty victims, and an owner's ack with and without data
   * - capacity
     - a set with every way held, all reserved back-invalidation entries in use, no free entry,
       32 entries in use, the request limit of 24 entries, the intake queue full and REQ receive
       refused
   * - waits
     - a line wait, a way wait and an entry wait, each with and without its release in the
       decision cycle
   * - other
     - a memory read response refused for the line buffer, a snoop of 62 targets, a counter clear,
       ``pslverr``

Two cases are driven for coverage. ``err_meet`` releases a REQ error and an RSP error
around each other, and an ERR_STATUS clear around a new error of its bit. Because an error may be
logged up to 8 cycles after its cause, it reads the log back only when the two events are further
apart than that. ``victim_line`` also sends a sharer's CLEAN_UNIQUE around the miss that chooses its
line as victim.

.. list-table::
   :header-rows: 1

   * - part
     - lines
     - branches
     - cover points
   * - home node
     - 99.6% (237 of 238)
     - 99.8% (401 of 402)
     - 66 of 66
   * - NoC
     - 98.9% (3098 of 3133)
     - 99.9% (4273 of 4276)
     - 51 of 51

Two points stay unreached. A counter saturates only after 2\ :sup:`32` events, and the implicit
else of ``if (run)`` in ``bn_home_regs`` cannot be taken because ``run`` comes from a twin of the
flop that releases the reset.

Mutants
-------

Thirty one-line faults (M32 to M62 of ``dv/mutants/mutants.tsv``) were drawn across the home's units
with ``dv/mutants/draw.sh``, half of them in control logic, and are run by ``make mutants`` against
the test in their row. They are deliberate test bugs, each applied to a copy of the tree. M47 left
the table when its line, the way hold of D4, was rewritten so that a request refused with REQ_OWNER
holds its way, and M62 was drawn in the directory pipeline in its place.

Proofs
------

SymbiYosys proves at 2 sets of 2 ways, 4 transaction entries and one request per cache what
simulation finds hardest to reach: no line with two active entries, an ack count that never passes
zero and a transaction that completes only with every ack in, an intake queue that never overflows
while every cache keeps its limit, one lookup per set in D1 to D4, and a waiting entry that leaves
WAIT in the cycle after its release. ``make formal`` runs the jobs that fit in CI, and
``make formal-home`` the deeper ones. Each bounded job states its depth and has a reach job that
must fail within it. Every property has a concurrent twin in the bound checkers, listed with the
jobs, their sizes, environment and run times in ``formal/README.rst``. A bound in cycles on the
wait of a READY entry for its lookup is not proved.

Sign-off
--------

``make synth-home`` synthesizes the home node at 2.777 ns against the slow corner with its RAMs as
macros. ``make pnr`` lays it out whole under the stock flow, and ``make pnr-home_units`` lays it out
once more with its units kept as modules. ``make eq-routed-home-units`` proves each routed unit
equal to its RTL and the top's wiring with the units as boxes, the macros compared at their pins.
The whole synthesized and flat routed netlists (``make eq-home``, ``make eq-routed-home``) have not
been decided. ``make gate-home`` runs ``gate_mix`` (each request type, one back-invalidation and one
error) on the synthesized netlist, four-state from unknown values, with a bound check
(``dv/gate/bn_gate_home_known_chk.sv``) that every control output is known after reset. These runs
stay outside CI, and the README gives their results.
