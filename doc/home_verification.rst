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
   * - ``binv_entries``
     - back-invalidations with slow owners use up the reserved entries, and a miss waits for one
   * - ``table_full``, ``intake_full``
     - 24 requests in progress with more arriving, and every cache at ``MAX_OUT`` while the home's
       sends are stalled: REQ receive stays ready and every request completes
   * - ``victim_line``
     - a request for the victim line, or its owner's WRITE_BACK, around the evicting lookup
   * - ``wake``
     - a completion swept over the cycles around the decision of a waiting request, for a line wait,
       a way wait and an entry wait
   * - ``errors``
     - one error of each kind, the log read back and cleared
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
standalone bench applies.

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

Mutants
-------

Thirty one-line faults (M32 to M61 of ``dv/mutants/mutants.tsv``) were drawn across the home's units
with ``dv/mutants/draw.sh``, half of them in control logic, and are run by ``make mutants`` against
the test in their row. They are deliberate test bugs, each applied to a copy of the tree.
