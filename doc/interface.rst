Bornite-NoC interface
=====================

Bornite-NoC connects the tiles of a four-tier processor stack. Each of the 64 tiles has a network
interface (NI) whose agent ports carry three message classes (REQ, SNP and RSP), and one AMBA APB
slave gives firmware the configuration registers. The block has one clock and one reset. This
document specifies everything that can be seen at those ports. It is the reference for the
testbench and the reference model.

Geometry
--------

The default instance is a 4x4x4 mesh (``MESH_X = MESH_Y = MESH_Z = 4``). A 2x2x2 instance is
built by parameter. Every size is a power of two, 2 or 4 in each dimension.

A node has the coordinates ``x``, ``y`` and ``tier``. Its ID is
``n = MESH_X*MESH_Y*tier + MESH_X*y + x`` and its column is ``c = MESH_X*y + x``. At 4x4x4 this
gives ``x = n[1:0]``, ``y = n[3:2]`` and ``tier = n[5:4]``. A node ID is always 6 bits and a
destination mask always 64 bits, whatever the size. Bit ``d`` of a mask names node ``d``.

Top-level ports
---------------

Agent ports are flat vectors with node ``n`` in lane ``n`` (for a field of width ``W``, bits
``[n*W +: W]``). ``N`` is the number of nodes. Every output changes no earlier than 1% of the clock
period after the rising edge of ``clk`` at the block's registers (27.8 ps at 2.777 ns), and every
input must hold its value for at least that long after the edge.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - the only clock (360 MHz target)
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB control
   * - ``paddr``
     - in
     - 12
     - APB byte address
   * - ``pwdata`` / ``prdata``
     - in / out
     - 32
     - APB write and read data
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB completion and error
   * - ``req_tx_valid`` / ``req_tx_ready``
     - in / out
     - N
     - REQ send handshake
   * - ``req_tx_dst``, ``req_tx_tag``, ``req_tx_addr``
     - in
     - 6, 8, 40 per node
     - REQ destination, tag and line address
   * - ``req_rx_valid`` / ``req_rx_ready``
     - out / in
     - N
     - REQ receive handshake
   * - ``req_rx_src``, ``req_rx_tag``, ``req_rx_addr``
     - out
     - 6, 8, 40 per node
     - REQ source, tag and line address
   * - ``snp_tx_valid`` / ``snp_tx_ready``
     - in / out
     - N
     - SNP send handshake
   * - ``snp_tx_mask``, ``snp_tx_tag``, ``snp_tx_addr``
     - in
     - 64, 8, 40 per node
     - SNP destination mask, tag and line address
   * - ``snp_rx_valid`` / ``snp_rx_ready``
     - out / in
     - N
     - SNP receive handshake
   * - ``snp_rx_src``, ``snp_rx_tag``, ``snp_rx_addr``
     - out
     - 6, 8, 40 per node
     - SNP source, tag and line address
   * - ``rsp_tx_valid`` / ``rsp_tx_ready``
     - in / out
     - N
     - RSP send handshake
   * - ``rsp_tx_dst``, ``rsp_tx_tag``, ``rsp_tx_addr``, ``rsp_tx_line``, ``rsp_tx_data``
     - in
     - 6, 8, 40, 1, 512 per node
     - RSP destination, tag, address, line flag and line data
   * - ``rsp_rx_valid`` / ``rsp_rx_ready``
     - out / in
     - N
     - RSP receive handshake
   * - ``rsp_rx_src``, ``rsp_rx_tag``, ``rsp_rx_addr``, ``rsp_rx_line``, ``rsp_rx_data``
     - out
     - 6, 8, 40, 1, 512 per node
     - RSP source, tag, address, line flag and line data

Agent handshake
---------------

Every agent port is a valid/ready pair. A transfer takes place at a rising edge of ``clk`` at which
valid and ready are both high. The rules are the usual ones:

* Once a sender raises valid it keeps valid high and its fields unchanged until the transfer. This
  holds for the agent on the send ports and for the NI on the receive ports.
* Ready may depend on valid. Valid never depends on ready.
* ``snp_tx_ready`` depends on no field of the snoop: not on its mask, tag or address. A snoop whose
  mask is empty or lies outside the mesh waits for ready like any other snoop.
* An agent accepts received messages without waiting for any of its own sends to be accepted. It may
  hold a receive ready low for any time, but traffic that needs that port (and an epoch change) waits
  for it.
* Send readies are low during reset and during an epoch change (see below).
* No bound is given on how long a send waits for ready while the network is saturated. With an
  elevator map that serves a partition through few columns, a send can wait more than a thousand
  cycles.

The data of a line RSP is ``rsp_tx_data[511:0]`` with the line flag high. With the flag low the RSP
carries no data and ``rsp_tx_data`` is ignored, and ``rsp_rx_data`` of such a message is
unspecified.

Messages and delivery
---------------------

.. list-table::
   :header-rows: 1

   * - send
     - delivered to
     - flits
   * - REQ to ``dst``
     - node ``dst``, on its REQ receive port
     - 1
   * - RSP to ``dst``, line flag low
     - node ``dst``, on its RSP receive port
     - 1
   * - RSP to ``dst``, line flag high
     - node ``dst``, on its RSP receive port, with the 512-bit line
     - 5
   * - SNP with mask ``M``
     - every node ``d`` with ``M[d]`` set, once each, on its SNP receive port
     - 1 per copy

A receiver sees the source node, tag and address of the send, and for RSP the line flag and data.
A node may send to itself, and a snoop whose mask contains its source is delivered to the source
too. Every masked node receives exactly one copy of a snoop and no other node receives any.

Malformed sends are accepted and logged in ERR_STATUS, never delivered in part:

* A SNP whose mask is empty is dropped (EMPTY_MASK).
* At sizes below 64 nodes, mask bits at or above ``N`` are ignored (OUT_OF_MESH). If no bit is left
  the snoop is dropped and EMPTY_MASK is logged as well.
* A REQ or RSP whose destination is at or above ``N`` is dropped (OUT_OF_MESH).

Ordering
--------

REQ messages from one source to one destination are delivered in the order they were sent, and
so are RSP messages, in every multicast mode and across epoch changes. SNP messages from one source
to one destination are delivered in order while the multicast mode is TREE, and in any order in the
other modes. Messages of different classes, or from different sources, may arrive in any order.

Routing and latency
-------------------

Routing is deterministic within a configuration. A message from node ``s`` to node ``d`` takes the
following route, where ``ELEV`` is the active elevator map and ``e = ELEV[column of d]``:

1. If ``d`` is on the tier of ``s``, go along X to the column's ``x``, then along Y.
2. Otherwise go along X, then Y, to column ``e``. In column ``e`` go Up or Down to the tier of ``d``,
   then along X, then Y, to ``d``.

``H`` is the number of router-to-router links on this route:
``H = |xs-xe| + |ys-ye| + |ts-td| + |xe-xd| + |ye-yd|`` for different tiers and
``|xs-xd| + |ys-yd|`` on one tier. Under the reset map (``ELEV[c] = c``) ``H`` is the Manhattan
distance.

Latency is counted from the edge at which the send's valid and ready are both high to the first
edge at which the destination's receive valid is high. At zero load (no other traffic and every
receive ready high) it is exactly:

.. list-table::
   :header-rows: 1

   * - message
     - latency in cycles
   * - REQ, single-flit RSP, tree-mode SNP copy (see below)
     - ``4*H + 4``
   * - line RSP
     - ``4*H + 8``

This holds for every pair, including ``s = d`` (``H = 0``). A tree-mode snoop copy reaches its
destination at ``4*H + 4`` with its own ``H`` when no two copies of the snoop need one output port in
the same cycle, as under the reset map, so a broadcast is then complete after ``4*max(H) + 4``
cycles. Otherwise a copy arrives later by the cycles it waits for such a port, and the broadcast
completes later by as much.

Multicast modes
---------------

The active mode decides how a snoop travels. Delivery is the same in every mode. What differs is
the order promise, the latency and the links the copies use.

TREE
    One flit carries the whole mask. A copy that reaches a router with mask ``M`` leaves it once on
    every output port through which the route of some destination in ``M`` continues, carrying the
    part of ``M`` that routes through that port (its branch mask). The branch on the Local port is
    delivered. Under the reset map the copies form the union of the routes. Under other maps two
    branches that parted at one router can meet again at a later one, and they then travel as
    separate flits.

SERIAL
    The source sends one single-destination copy per mask bit, lowest node ID first, each routed as a
    REQ would be. Copies use the SNP class.

COLUMN_PARTITION
    The columns are grouped into partitions by PART (ONE: the whole tier; HALF: ``x < MESH_X/2`` is
    partition 0 and the rest partition 1; QUAD: partition ``2*(y >= MESH_Y/2) + (x >= MESH_X/2)``).
    Partitions span all tiers. For every partition that holds destinations the source picks one
    contact node and sends it a phase-1 copy whose mask is the partition's share (the snoop's mask
    restricted to the partition's columns). The phase-1 copy is routed as a unicast to the contact.
    It is never delivered there as a message. The contact re-injects it as a phase-2 copy, which
    travels like a TREE snoop with the share as its mask and the contact as its root.

    Contact choice. In the source's own partition the contact is the source itself. In every other
    partition, the tier is the one with the most destinations in the share; ties go to the tier
    nearest the source's tier, then to the lower tier. On that tier the contact is the destination
    with the least horizontal distance ``|x - xs| + |y - ys|`` from the source, ties to the lowest
    node ID.

    Example (4x4x4, QUAD, source 45, destinations {2, 3, 5, 9, 12, 22, 23, 32, 51, 63}): partition 0
    holds {5, 32} (tiers 0 and 2 tie, tier 2 is nearer) and its contact is 32; partition 1 holds
    {2, 3, 22, 23, 51} (tiers 0 and 1 tie, tier 1 is nearer) and its contact is 22; partition 2 is
    the source's, so 45 is the contact of {9, 12}; partition 3 holds {63}, the contact.

Link-traversal counters (below) count one per flit per router output port used, so the modes can be
told apart at the counters. A phase-1 copy counts on the Local output of its contact, including the
copy that a source sends to itself, and a phase-2 copy counts on the Local output of each
destination in its share.

Configuration registers
-----------------------

The APB slave follows AMBA APB3 with 32-bit data. An access completes at the edge at which
``psel``, ``penable`` and ``pready`` are high, and ``pslverr`` is valid then. ``pready`` is low for
at most three cycles of an access (three wait states).
Addresses are byte addresses, and an address with ``paddr[1:0]`` not zero is unmapped.

.. list-table::
   :header-rows: 1

   * - address
     - register
     - access
     - reset
     - content
   * - 0x000
     - MC_MODE_SHADOW
     - RW
     - 0
     - [1:0] mode of the next configuration: 0 TREE, 1 COLUMN_PARTITION, 2 SERIAL
   * - 0x004
     - MC_MODE_ACTIVE
     - RO
     - 0
     - [1:0] running mode
   * - 0x008
     - PART_SHADOW
     - RW
     - 2
     - [1:0] partitions of the next configuration: 0 ONE, 1 HALF, 2 QUAD
   * - 0x00C
     - PART_ACTIVE
     - RO
     - 2
     - [1:0] running partitions
   * - 0x010
     - EPOCH_CMD
     - WO
     - \-
     - write 1 (GO) to start a change
   * - 0x014
     - EPOCH_STATUS
     - RO
     - 0x10
     - [2:0] STATE, [4] DONE, [5] CFG_ERR, [8] EPOCH, [31:16] COUNT
   * - 0x018
     - ERR_STATUS
     - RW1C
     - 0
     - [0] EMPTY_MASK, [1] OUT_OF_MESH, [13:8] NODE
   * - 0x01C
     - CNT_CTRL
     - WO
     - \-
     - write 1 to clear every link-traversal counter
   * - 0x020
     - MESH_INFO
     - RO
     - size
     - [3:0] MESH_X, [7:4] MESH_Y, [11:8] MESH_Z
   * - 0x040 + 4c
     - ELEV_SHADOW[c]
     - RW
     - c
     - [3:0] elevator column of column ``c`` in the next configuration
   * - 0x080 + 4c
     - ELEV_ACTIVE[c]
     - RO
     - c
     - [3:0] running elevator column of column ``c``
   * - 0x800 + 4(8n + p)
     - LINK_CNT[n][p]
     - RO
     - 0
     - [31:0] flits that left output port ``p`` of node ``n``'s router

Bits not listed read as zero. ELEV registers exist for ``c`` below the number of columns. LINK_CNT
exists for ``n`` below ``N`` and for each port ``p`` that the router has: 0 Local, 1 East (x+1),
2 West (x-1), 3 North (y+1), 4 South (y-1), 5 Up (tier+1), 6 Down (tier-1). Ports that would face
the edge of the mesh do not exist. At 4x4x4 there are 352 counters.

The counters are 32 bits wide and saturate at 0xFFFFFFFF. Every flit that leaves a port counts once,
body flits included. A counter read reflects every flit that left its port at least 8 cycles before
the access started.

EPOCH_STATUS.STATE reads 0 IDLE, 1 STOP, 2 LOAD, 3 DRAIN or 4 SWITCH. DONE is set at reset and at
the end of every change, and cleared by an accepted GO. CFG_ERR is set by a GO that fails the check
below and cleared by an accepted GO. A GO refused because a change is running leaves it unchanged.
EPOCH is the running epoch bit and COUNT the number of completed changes,
modulo 2^16.

An error is logged in ERR_STATUS within 8 cycles of the send's acceptance, with the same delay
for every node, so sends accepted in one cycle log in one cycle. ERR_STATUS.NODE holds the node
that logged the first error while both error bits were zero, and
reads zero while both bits are zero. Writing 1 to bit 0 or 1 clears it. Writes to other bits of
ERR_STATUS are ignored.

Error responses
---------------

The following accesses answer ``pslverr`` and change nothing:

* an unmapped address, including ELEV registers and LINK_CNT of nodes and ports that do not exist,
* a write to a read-only register or a read of a write-only register,
* a reserved encoding: MC_MODE 3, PART 3, an elevator column at or above the number of columns, any
  bit set above a field of a RW register, EPOCH_CMD other than 1, CNT_CTRL other than 1,
* a write to MC_MODE_SHADOW, PART_SHADOW, ELEV_SHADOW or EPOCH_CMD while a change is running (from
  the accepted GO until DONE). The write is judged in the cycle in which its access completes
  (``pready`` high), so it is refused exactly when a read of EPOCH_STATUS completing in that cycle
  would return DONE at 0,
* a GO whose shadow configuration fails the check below. It also sets CFG_ERR.

The check requires, for every column ``c``, that ``e = ELEV_SHADOW[c]`` serves itself
(``ELEV_SHADOW[e] = e``) and lies in the same partition as ``c`` under PART_SHADOW. Every partition
therefore keeps one column with all its vertical links.

Epoch changes
-------------

A configuration (mode, partitions and elevator map) is changed under traffic by writing the shadow
registers and then GO. An accepted GO runs these steps:

1. STOP. Every send ready is low from the fourth rising edge after the edge at which the GO
   completes until the change ends. A send accepted at an earlier edge belongs to the old
   configuration and is delivered under it, including the remaining copies of serial snoops, the
   phase-1 and phase-2 copies of column-partition snoops and the body of line RSPs.
2. LOAD. The shadow configuration is copied into every router and NI beside the running one.
3. DRAIN. The controller waits until the network holds no message of the old configuration,
   counting messages that wait in a receive port for their agent. A stalled receive port therefore
   holds the change in DRAIN, which EPOCH_STATUS shows. Firmware applies its own time-out.
4. SWITCH. The new configuration becomes active, the _ACTIVE registers show it, EPOCH toggles,
   COUNT increments and DONE sets. Send readies return within 4 cycles of DONE.

No message is lost, duplicated or reordered against the ordering rules by a change. No message is
ever routed by a configuration other than the one in force when it was accepted. At the rate of 0.10
flits per node per cycle with 10% multicasts of 8 to 16 destinations, sends are accepted again
within 600 cycles of the GO access.

An elevator column that a configuration no longer uses (``ELEV[c] != c``) carries no traffic
while that configuration runs, and the routers of that column ignore whatever arrives on its
vertical links.

Reset
-----

``rst_n`` resets the whole block: every message in flight or waiting in a receive port is
discarded, both configurations return to the reset values (TREE, QUAD, ``ELEV[c] = c``), and the
counters, ERR_STATUS and EPOCH_STATUS return to their reset values. There is one clock domain, so
this is the only reset.

``rst_n`` is asserted asynchronously and its release is synchronized. Let E1 and E2 be the first
two rising edges of ``clk`` at which ``rst_n`` is high. Every send ready, every receive valid and
``pready`` are low from the falling edge of ``rst_n`` (at power-on, from the first rising edge of
``clk`` with ``rst_n`` low) until E2. From the cycle after E2 the block runs, so a
send offered in that cycle is accepted at the next edge, and an APB setup phase in that cycle is
served.

Meeting events
--------------

.. list-table::
   :header-rows: 1

   * - events in one cycle or on one resource
     - outcome
   * - sends of one class at one node
     - taken in order, one per transfer
   * - sends of different classes at one node
     - injected in round-robin order, order between classes free
   * - messages from several sources to one receive port
     - order free
   * - phase-1 and phase-2 snoops, and snoops of different modes, at one receive port
     - order free
   * - CNT_CTRL clear and a traversal of the same port
     - a flit that leaves the port at or after the edge at which the clear completes is counted, one
       that left it 8 or more cycles before that edge is not, and one in between may or may not be
   * - ERR_STATUS write-1-to-clear and a new error of that bit
     - the new error wins, the bit stays set, and NODE names the new error's node if the clear
       would have left both bits zero
   * - errors logged by several nodes in one cycle
     - NODE holds the lowest node ID among them
   * - GO or shadow write during a change
     - ``pslverr``, no effect
   * - send and the start of an epoch change
     - a send accepted before readies drop belongs to the old configuration
