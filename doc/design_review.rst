Design review
=============

The plan was reviewed before design work by reviewers who saw only the requirements and the plan,
and a second set of cases was worked later against the plan. Each row gives a failing case that held
for the plan, its fix and the test or check that covers it. Test names are those of
``dv/tests/top_tests.txt`` and of the unit testbenches under ``dv/unit``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Route and residual kept per VC are overwritten by the next head. A tree snoop waiting for East
       is duplicated to some nodes and lost to others when a second snoop arrives behind it, and a
       line RSP's body loses its route.
     - serious
     - Each buffer entry keeps its lookahead set and epoch, the residual is the front entry's set,
       and a VC keeps its packet's port for body flits.
     - ``blocked_branch``, ``rsp_queue``, router unit test, checker on empty residuals
   * - 2
     - Phase-1 and phase-2 copies keep the whole source mask, so the worked example under QUAD gives
       40 deliveries instead of 10. Serial copies have the same gap.
     - serious
     - The planner cuts the mask per partition, and serial copies carry one-hot masks.
     - ``worked_example`` in every mode and geometry, planner unit test, NI checker on phase-2
       and serial masks
   * - 3
     - The recycle queue has two writers (the planner's own copy and phase-1 ejection) and one
       credit loop, so both can take the last slot.
     - serious
     - The own-partition copy goes through the router Local to Local, and the SNP phase-1 ejection
       buffer has its own credits.
     - ``cp_busy_contact``, ``cp_go_recycle``, NI checker on queue overflow
   * - 4
     - Credits return at most one per cycle while the NI frees slots independently, so credits are
       dropped and a class starves.
     - serious
     - One credit pulse wire per VC.
     - ``idle_credit``, input unit checker (one pulse per pop)
   * - 5
     - Route tables reset to zero, so a send in the first cycle after reset goes to Local.
     - serious
     - The tables reset to the reset configuration's values.
     - ``reset_first_cycle``
   * - 6
     - At 2x2x2 the fixed coordinate fields disagree with the node ID, both partition geometries
       collapse to one partition, and an elevator outside the mesh passes the GO check.
     - serious
     - Coordinate fields follow the mesh parameters, partitions split at X/2 and Y/2, and an
       elevator outside the mesh answers PSLVERR.
     - 2x2x2 ``smoke``, ``go_errors`` at 2x2x2, ``cp_random`` at 2x2x2 under HALF and QUAD,
       controller and planner unit tests at 2x2x2
   * - 7
     - The 48-cycle broadcast fails under legal maps with distant elevators (64 cycles with every
       column riding column 15 under ONE).
     - serious
     - The target applies to the reset map and to maps whose elevators are next to their columns.
       Other maps report their figure.
     - ``broadcast`` (reset map), ``retire_column`` (column 6 on column 7, and a distant map
       whose figure is printed)
   * - 8
     - No area budget. A flat synthesis of the full mesh (about 3.2M cells) is likely to fail.
     - serious
     - Synthesis works one tile at a time, then the top with the tiles as black boxes. The mesh
       came out at about 7.1M cells, because each buffered bit takes about 3.6 cells.
     - ``make synth-router``, ``make synth``
   * - 9
     - A line RSP can be presented only when its tail arrives, so ``4H + 4`` cannot hold for it.
     - minor
     - The target covers single-flit messages. A line RSP takes ``4H + 8``.
     - ``latency_pairs``
   * - 10
     - The branch AND would zero data bits of RSP body flits.
     - minor
     - Branch masks and lookahead sets apply to head flits only.
     - ``line_multihop``
   * - 11
     - The drain invariant counts messages sitting in receive sinks, which are delivered.
     - minor
     - Superseded by row 14. The flag covers the routers, the injection paths and every ejection
       buffer.
     - top-level drain checker
   * - 12
     - A stalled receive port holds an epoch change forever, and a stale DONE can satisfy a
       firmware poll.
     - minor
     - DONE clears when GO is accepted. EPOCH_STATUS shows the drain state and firmware applies
       its own time-out.
     - ``go_stalled``, controller unit test (poll after back-to-back GOs)
   * - 13
     - Same-cycle meetings on one register have no stated outcome.
     - minor
     - doc/interface.rst states each outcome.
     - ``err_same_cycle``, ``go_in_change`` (a GO or shadow write landed in every change state
       and next to DONE), controller unit test
   * - 14
     - In column-partition mode node 22 holds its SNP receive ready low while snoops A and B sit in
       its phase-2 ejection buffer. TREE and GO follow. A flag that covers only the phase-1 ejection
       buffer gives two clean sweeps, a new-epoch snoop C overtakes A or B, and the drain invariant
       is broken while old-epoch messages exist.
     - serious
     - Every ejection buffer counts in the drain flag and in the drain checker, and the
       specification says that a stalled receive port holds the change in DRAIN.
     - ``drain_ejection``, top-level drain checker, drain model (a flag without the ejection
       buffers gives a counterexample)
   * - 15
     - A retired vertical link keeps feeding the routers of its column. A glitch with RSP, head and no
       tail takes an output VC forever, and a false snoop delivers a bogus invalidation.
     - serious
     - While a map retires a column, its routers ignore valid and credits on the Up and Down ports
       and hold those credit counters full.
     - router unit test (a flit and credits on retired links), ``retire_column``, top-level
       checker

Directory home node
-------------------

The home node's plan was reviewed once before design work, by a reviewer who saw only the
requirements and the plan. Test names are those of ``dv/home/tests/home_tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - H1
     - Line V, in M at cache 12, is the victim of request M's lookup in a full set. A request for V
       that waited in D0 for the set then checks only older entries, misses the younger
       back-invalidation entry, misses in the filter and gets DATA_E from stale memory while cache
       12 holds M. A WRITE_BACK of V slipping past the same way has its data dropped.
     - serious
     - D0's line check matches every active entry on the line, whatever its age, and every older
       waiting entry.
     - ``victim_line`` (a request for the victim and its owner's WRITE_BACK around the evicting
       lookup, data checked), pipeline model (an older-only line check gives a counterexample),
       checker on one active entry per line
   * - H2
     - Entry E1 on line L completes in the cycle in which E2's line check still sees it. E2 starts
       waiting after the wake-up and hangs, and every later request for L hangs behind it. A
       resource wait has the same window.
     - serious
     - A waiting entry records what it waits for, and a release in the cycle of the decision
       counts.
     - ``wake`` (a completion swept over the decision cycle of a line, way and entry wait),
       transaction table unit test, pipeline model (a lost release gives a counterexample)
   * - H3
     - Streaming misses fill the 2,048-entry filter after about 2,000 lines, and then every miss
       back-invalidates through two reserved entries. With caches evicting, each grant also costs
       an EVICT_ACK flit, so 0.18 grants per cycle is out of reach at one flit per cycle.
     - serious
     - 0.18 holds while the filter has free ways, 0.15 with caches evicting, and a full filter gives
       a reported figure. Eight entries are kept for back-invalidations and may take any free
       entry.
     - ``stream`` in its three conditions (results in the README)
   * - H4
     - A home reset in mid-traffic loses queued requests and the directory. A later RD_UNIQUE gets
       stale memory while a cache still holds M, and acks from before the reset land on reused
       indices.
     - serious
     - A home is reset only with the caches of its slice and with no message to or from it in the
       network. The receive ports are not ready in reset, and a message for an idle index after
       release is dropped and logged.
     - ``reset_mid`` (home, caches and network reset in mid-traffic, a request in the first cycle
       after release), ``reset_stale``

Die-to-die adapter
------------------

The adapter's plan was reviewed once before design work, by a reviewer who saw only the
requirements and the plan. The budgets were recomputed and found met. Test names are those of
doc/d2d_verification.rst.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - An ACTIVE end takes a simple majority of its lanes as the training channel. Data flits of all
       ones or all zeros in the right order spell TREQ about every 2\ :sup:`16` cycles, so the end
       retrains for nothing, and a forged FRESH drops flits and breaks the credits.
     - serious
     - A training bit counts only when at most ``VOTE_DISSENT`` (8) lanes dissent, training words
       carry a CRC of their own, an ACTIVE end looks for TREQ only after ``TRAIN_ARM`` bad frames
       in a row, FRESH counts only when both TREQs carry it, and the frame CRC's seed and inversion
       make all-zero and all-one frames fail.
     - ``d1_treq`` (data spelling TREQ on most lanes, no retrain), ``payload_extremes``
   * - D2
     - Repair counters never clear. At one bad frame in 1,000 every healthy lane reaches the
       threshold in about 0.13 s, auto-repair excludes lanes one after another, and a group with
       three excluded lanes fails every training, so the link stays in FAILED with flits and
       credits held.
     - serious
     - The counters clear every ``REPAIR_WINDOW`` frames. Auto-repair triggers only while the
       lane's group has a free spare. Exclusions by counter or by LANE_EXCLUDE beyond the spares are
       dropped at training and reported as LANE_EXCESS, and only pattern failures beyond the spares
       fail a training.
     - ``d2_long`` (no retrain at the budgeted rate), ``repair_counter``,
       ``lane_excess_counter``, ``lane_excess_exclude``
   * - D3
     - FRESH flushes any end. At a normal bring-up a flit sent in the first cycle after reset waits
       through training and is dropped because the far end is FRESH. After a reset of one end in
       mid-traffic the flush cuts wormhole packets, so body flits without a head reach the fresh
       router and a packet from the reset die stays open in the surviving router.
     - serious
     - Only an end that has been ACTIVE since its own reset reacts to FRESH. A reset of one end
       alone is a contained link failure. The surviving end enters DOWN, drops and credits what it
       holds and what its router sends, delivers nothing, keeps the reset end out of ACTIVE with
       DOWN words and logs FAR_RESET, and it leaves DOWN only through its own reset with its die's
       routers. A full recovery was not taken, because the flit format has no poison bit to close a
       cut packet.
     - ``first_cycle``, ``reset_a``, ``reset_b`` (DOWN, no partial packet delivered, no
       credit overrun, counters, traffic after the surviving end's reset), message model
   * - D4
     - After a reset of one end, the far router's counters restart full while the surviving router's
       input buffer still holds flits from before, so a new packet overruns it.
     - serious
     - Covered by D3, because the surviving end never returns to ACTIVE without its own reset.
     - ``reset_rsp_full`` (the surviving router's RSP VC full), message model (a one-end reset never
       leads to an overrun)
   * - D5
     - The mesh's drain detector cannot see flits held in an adapter. A flit of the old epoch waits
       through a retrain while two clean sweeps pass, the tables switch, and the flit is routed by
       the new epoch's table.
     - serious
     - The adapter exports one flag per epoch for the flits that it holds (``st_epoch_held``), and
       the specification states that a mesh with adapters in its links must count both ends' flags
       in its drain detection. ``bn_noc`` as released has no adapters in its links and no input for
       the flags, and the gap stays a known issue until a mesh with adapters is built.
     - ``epoch_held``, and the README's known issue on the drain detection of adapters
