Bornite-NoC microarchitecture
=============================

Every tile holds a seven-port router, a network interface (NI) and a route configuration unit with
two banks. The tiles form a 3D mesh joined by 128-bit links with credit flow control. A
reconfiguration controller behind the APB slave drives a pipelined broadcast tree into every tile
and reads back a pipelined reduction tree. The block runs from one clock (target 360 MHz, 2.777 ns
at the ASAP7 slow corner) and one active-low asynchronous reset, released through the reset
synchronizer wrapper ``bn_reset_sync``.

.. code-block:: text

      APB --> bn_reconf --> bn_cfg_bcast ------------------------------+
                 ^                                                     | bc_*
                 |  dr_flag, dr_rq_sum                                 v
             bn_drain_tree <-- tl_flag, tl_rq_count --  bn_tile x N (bn_route_cfg,
                 ^                                       bn_router, bn_ni, drain flag)
                 |  tl_err, tl_trav (pulse pipelines)         |  links in X, Y, Z
                 +--------------------------------------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - function
   * - ``bn_noc``
     - top: reset synchronizer, tile grid, controller, broadcast and reduction trees
   * - ``bn_tile``
     - router, NI, route configuration and the tile's drain flag
   * - ``bn_router``
     - seven input units, allocator, seven output units
   * - ``bn_input_unit``
     - input register, VC buffers, residual port sets, switch-traversal register, credit return
   * - ``bn_alloc``
     - separable VC and switch allocation with residual-mask replication
   * - ``bn_output_unit``
     - crossbar select, branch mask, next lookahead, output register, credit counters
   * - ``bn_route_cfg``
     - two configuration banks and their direction tables
   * - ``bn_route_set``, ``bn_route_la``
     - destination sets per port, lookahead port set of one router
   * - ``bn_ni`` and its submodules
     - agent ports, injection, serializer, multicast planner, ejection buffers, sinks, recycle queue
   * - ``bn_reconf`` and its submodules
     - APB registers, change state machine, error log, link-traversal counters
   * - ``bn_cfg_bcast``, ``bn_drain_tree``
     - sideband broadcast and reduction trees with fixed latency
   * - ``bn_fifo``, ``bn_rr_arb``, ``bn_reset_sync``
     - common cells

Virtual channels
----------------

A VC number is ``{set, class}``. Class 0 is REQ, 1 SNP phase 1, 2 SNP phase 2 and 3 RSP. Set 0 is
pre-vertical and set 1 post-vertical. A flit moves to set 1 on its first Z hop and keeps it. Each VC
holds 4 flits, or 6 for RSP. Buffers are built only for the VCs a port can receive: the horizontal
inputs hold all eight, Up and Down the four post-vertical VCs, and the Local input the four
pre-vertical VCs.

Router pipeline
---------------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - S1
     - The input register is written into its VC buffer. Each entry keeps the flit, head, tail, epoch
       and lookahead port set. A body flit takes its packet's port set at write. A valid flag and
       the head, tail, epoch and port set of the oldest entry are also held in front flops beside
       the buffer, loaded from the input register when the buffer is empty and from the next entry
       when the front leaves, so allocation starts from registers.
   * - S2
     - Each input picks one VC among those whose front has a residual port with a credit and a free
       or own output VC. Each output picks one input. At the end of the cycle the input unit loads
       its switch-traversal register, clears the granted ports from the residual and pops the flit
       once the residual is empty. The output unit takes the grant and spends a credit.
   * - S3
     - Each output selects the switch-traversal register of its granted input, computes the branch
       mask and the lookahead set of the next router, and loads its output register.
   * - link
     - The output register drives the next router's input register.

A hop takes four cycles at zero load. The NI drives the Local input register directly from the
agent port and presents the Local output register to the agent in the cycle it is loaded, so the
zero-load latency is ``4*H + 4`` with no bypass inside the router. Round-robin arbiters serve both
allocation levels. Both arbiters and the credit check are the critical path of S2, and the 7:1
select with the AND-OR branch logic is the critical path of S3.

Residual replication
~~~~~~~~~~~~~~~~~~~~

The residual port set of a VC is the lookahead set of its front entry, with bits cleared by grants.
Because the set is kept per entry, a multicast that waits for one output does not disturb the flits
queued behind it, and a blocked branch does not hold back the other branches. The flit leaves its
buffer, and its credit returns, when the set is empty. Multi-flit RSP packets hold their output VC
from the head's grant to the tail's grant, and single-flit packets take and release it in the same
grant.

Routing and branch masks
~~~~~~~~~~~~~~~~~~~~~~~~

The route from router ``m`` toward destination ``d`` is Local when ``d = m``, X then Y when ``d`` is
on ``m``'s tier, and otherwise X then Y toward the elevator column ``e = ELEV[column of d]`` followed
by Up or Down in column ``e``. Each bank keeps, per column, a registered direction table that names
the port toward ``e`` (or Z when the column is ``e`` itself) for this router's column and its four
horizontal neighbours. The tables load with the bank and reset to the values of the reset
configuration, so the first cycle after reset routes correctly.

``bn_route_set`` decodes one port's destination set from a table. The branch mask on output ``p`` is
the flit's mask ANDed with that set, so the branch masks of one flit partition its mask. The next
router's lookahead set is the OR-reduction of the branch mask against each of that router's port
sets. A column-partition phase-1 copy is routed by its contact ID and keeps its mask. Routers know
the mode of each epoch from their bank, which is how they tell it from a tree-mode snoop. Body flits
pass through unchanged.

Deadlock freedom
~~~~~~~~~~~~~~~~

Within one class the channel order pre-vertical XY, then Z, then post-vertical XY is acyclic, and
classes never share a VC. A phase-1 copy waits only for its contact's recycle queue, the recycle
queue drains into the phase-2 VCs, and phase-2 VCs drain only into ejection. Re-injected copies have
their own VCs, which is the lesson of "Cost-effective algorithms for multicast connection in ATM
switches based on self-routing multistage networks" (section 3.4, Deadlock avoidance). Agents accept
ejected messages without waiting for their own sends, so ejection always drains.

Retired vertical links
~~~~~~~~~~~~~~~~~~~~~~

A column whose elevator entry names another column carries no vertical traffic under that map.
While such a map runs, the routers of the column ignore valid on their Up and Down inputs and
credit pulses for their Up and Down outputs, and hold those outputs' credit counters full. A
degrading link can therefore inject neither a false flit nor a false credit, and the counters are
correct when the column returns to service.

Network interface
-----------------

The injection arbiter serves REQ, SNP, recycle and RSP requesters in round-robin order, subject to
the credits of the router's Local input, and never reorders within a class. A line RSP leaves as a
head and four body flits, ``line[127:0]`` first. Snoops leave by the running mode: as one flit in
TREE, as one single-destination copy per mask bit (lowest ID first) in SERIAL, and through the
multicast planner in COLUMN_PARTITION.

The snoop send ready is taken from the running mode's path (the planner's first stage, the
serializer, or the arbiter's SNP grant in TREE) and never from the mask, so the path from the agent's
mask ends at registers. A snoop with no destination in the mesh is taken in its turn: in TREE its
grant is spent without a flit or a credit, in COLUMN_PARTITION it never enters the planner, and in
SERIAL the serializer takes it and leaves no copy. The NI logs EMPTY_MASK in the next cycle either way. The serializer keeps two flops
beside the mask it splits, one set while a copy is left and one while the next copy is the last,
so that its ready reads neither a reduction of the mask nor the pick of the lowest destination.

The planner runs three pipeline stages and takes one multicast per cycle:

1. Count destinations per partition and tier.
2. Choose each partition's tier. The source's partition uses the source's tier, and any other
   partition the tier with the most destinations, ties to the tier nearest the source, then the
   lower tier.
3. Choose the contact and cut the mask. The source is the contact of its own partition. Elsewhere
   the contact is the destination on the chosen tier with the least horizontal distance from the
   source, ties to the lowest ID. The distances are constants per NI, so this is a priority pick.

This is steps 1 to 5 of the column-partition algorithm of "A Multicast Routing Algorithm for 3D
Network-on-Chip in Chip Multi-Processors" (section II.B), with XY-Z-XY routing in place of the
paper's routing and the source itself as the contact of its own partition.

Each phase-1 copy carries its partition's share of the mask, including the source's own copy, which
goes through the router from Local to Local. The SNP phase-1 ejection buffer has its own credits and
feeds either the SNP sink (TREE and SERIAL epochs) or the recycle queue (COLUMN_PARTITION epochs), so
the recycle queue has one writer. The recycle queue re-injects its entries on SNP phase 2 with the
phase bit set.

Ejection has four credited buffers (REQ 4, SNP phase 1 4, SNP phase 2 4 and RSP 6 flits), so two RSP
packets never interleave. A line RSP frees five slots at once and returns their credits one per cycle.

Reconfiguration
---------------

The controller runs a change as STOP, LOAD, DRAIN and SWITCH. The broadcast tree carries the stop
level, the load, switch and sweep pulses and the shadow configuration with ``BC_STAGES`` register
stages. Each tile sets its drain flag in every cycle in which its router, NI injection path, planner,
serializer, ejection buffers or recycle queue hold anything. During a change every such item belongs
to the old epoch, because STOP holds new sends. A sweep clears the flags, waits ``SWEEP_WINDOW``
cycles and samples the OR of the flags and the sum of the recycle-queue occupancies through the
reduction tree (``RD_STAGES`` stages). Two consecutive clean sweeps end the drain.

The controller keeps one 32-bit saturating counter per existing router output port (352 at 4x4x4).
Routers send one pulse per flit per port through a registered pulse pipeline with equal latency for
every node, and tiles send their error pulses the same way, which lets the lowest node ID win the
first-offender field.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - target
     - how the design meets it
   * - unicast latency ``4*H + 4`` for every pair
     - three router stages plus one link cycle per hop, and no NI cycle at either end
   * - 0.30 flits/node/cycle, uniform random unicast
     - one VC of depth 4 with a credit loop of about 6 cycles carries about 0.67 flits per cycle, and
       REQ and RSP use separate VCs
   * - 64-destination tree broadcast within 48 cycles
     - the farthest node under the reset map is 9 hops away (40 cycles), and every router fans out
       to all its outputs in one grant
   * - injection resumes within 600 cycles of GO
     - stop and load about 10 cycles, drain about 150, three sweeps about 60, switch about 5
   * - 360 MHz at the slow corner
     - S2 and S3 are the long stages, the APB read path and the sideband trees are pipelined

Synthesis
---------

Router area
~~~~~~~~~~~

The interior router (node 21) synthesizes to 120,215 cells at 2.777 ns against the ASAP7 slow
corner (``make synth-router``). The table splits a second synthesis of the same router in which
every unit is kept as a module (run ``router_units`` of ``make synth``). Kept borders stop
optimization across units, so that run comes out at 124,323 cells.

.. list-table::
   :header-rows: 1

   * - part
     - modules
     - cells
     - share
   * - VC buffers (44 buffers, 27,324 bits) with their front flops
     - ``bn_fifo``
     - 99,471
     - 80.0%
   * - input registers, residual port sets, traversal registers and credit return
     - ``bn_input_unit`` without its buffers
     - 11,019
     - 8.9%
   * - crossbar and output
     - ``bn_output_unit`` without its route sets
     - 9,265
     - 7.5%
   * - route sets
     - ``bn_route_set``
     - 2,624
     - 2.1%
   * - allocation
     - ``bn_alloc``, ``bn_rr_arb``
     - 1,903
     - 1.5%
   * - router top level and the rest
     - ``bn_router``
     - 41
     - 0.0%
   * - total
     - 
     - 124,323
     - 100%

The route configuration (``bn_route_cfg``) sits beside the router in the tile and takes 1,815
cells in tile 21 (``make synth``).

The plan estimated about 75,000 cells for a router with the same 27 kbit of buffers. Each stored bit
takes about 3.6 cells instead, because the library's small flip-flops (``DFFHQNx1``) have no enable
and only an inverted output. Every bit needs a flip-flop, an inverter and about 1.5 multiplexer cells
for the hold path and the read select, so the buffers alone come to 99,471 cells.

Full mesh
~~~~~~~~~

The 4x4x4 mesh is synthesized tile by tile (``make synth``), because a flat run would hold over
7M cells. Every one of the 64 tiles is its own parameter set and is synthesized alone. ``bn_noc`` is
then synthesized with the tiles as black boxes, which leaves the controller, both sideband trees, the
reset synchronizer and the top-level wiring.

Links and sideband paths run from a register on one side of a tile boundary to a register on the
other, so each is split at the boundary. The sender's clock-to-output delay and the wire take at most
30% of the period, and the receiver's logic up to its register the remaining 70%. The tile
constraints (``syn/bn_tile.sdc``) and the top constraints (``syn/bn_noc.sdc``) state this split,
and each run times its own side. Synthesis does not time hold, so the minimum delays in both files
serve layout.

.. list-table::
   :header-rows: 1

   * - group
     - runs
     - cells
     - area (µm²)
     - worst setup slack (ps)
   * - router
     - 64
     - 5,849,767
     - 863,416
     - 6.3
   * - NI
     - 64
     - 1,110,615
     - 156,553
     - 35.8
   * - route configuration
     - 64
     - 78,266
     - 12,803
     - 322.4
   * - tile level (drain flag, constants on missing ports)
     - 64
     - 16,160
     - 1,215
     - 435.7
   * - controller (``bn_reconf``)
     - 1
     - 70,985
     - 10,375
     - 1,112.6
   * - sideband trees and reset synchronizer
     - 1
     - 739
     - 139
     - 473.0
   * - top-level wiring
     - 1
     - 2
     - 0.1
     - no timed path
   * - total
     - 65
     - 7,126,534
     - 1,044,500
     - 6.3

Tiles on tiers 1 and 2 have both vertical ports and are alike in size, and so are the tiles on tiers
0 and 3, which have one. A router takes 64,491 cells in a corner of tier 3 and up to 120,338 in the
middle of tier 2. Every tile meets its side of the links with at least 715.1 ps at its outputs and
1,379.4 ps at its inputs, and its side of the sideband paths with at least 35.8 ps. The top meets
its side with at least 473.0 ps. The whole run takes 2,673 s.

The worst router path (6.3 ps, tile 26) runs from an output's credit counter through allocation to
the front flops of an input's VC buffer. The worst NI path (35.8 ps, tile 46) runs from ``run``,
a sideband input, through the send gate into ``snp_tx_ready``. Both margins are thin, and they move
by up to 200 ps between runs on the same router RTL, because each tile is optimized as a whole.

Synthesis joins the per-tile registers of the broadcast tree, which always hold equal values, so each
of its outputs drives all 64 tiles from one register.
