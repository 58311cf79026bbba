Bornite-NoC home node interface
===============================

The directory home node (``bn_home``) keeps coherence for one slice of the line-address space. It
connects to the agent ports of one Bornite-NoC node, to a memory through a read port and a write
port, and to firmware through an APB slave. Its snoop filter records, for each line of the slice
that caches may hold, which caches hold it and whether one of them holds it exclusively. The caches
use MESI, and the home serves their requests with an invalidation protocol. A snoop to many caches
is one SNP send with a destination mask, which the network delivers to every holder, and the home
counts one acknowledgment per holder. The block has one clock (360 MHz target) and one reset.

A system places a home at each of up to eight nodes and gives each home a slice of the line
addresses. A node that carries a home carries no cache, so a snoop mask never names a home's node.
The home uses four agent ports of its node: REQ receive, SNP send, RSP send and RSP receive. It never
sends REQ and never receives SNP, and the node's ``req_tx_valid`` is tied low and its
``snp_rx_ready`` tied high.

This document specifies what can be seen at the home's ports and registers. It is the reference for
the testbench and the reference model. The network side of the agent ports is specified in the
Bornite-NoC interface.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - legal values
     - meaning
   * - ``SETS``
     - 256
     - power of two, 2 to 32768
     - sets of the snoop filter
   * - ``WAYS``
     - 8
     - power of two, 2 to 128
     - ways per set
   * - ``MAX_OUT``
     - 2
     - 1 to 3
     - requests that one cache may have outstanding at the home
   * - ``TT_ENTRIES``
     - 32
     - power of two, 2 to 32
     - transaction entries
   * - ``TT_BINV_KEEP``
     - 8
     - 1 to ``TT_ENTRIES - 1``
     - transaction entries kept for back-invalidations

The filter tracks up to ``SETS * WAYS`` lines (2,048 by default). Requests enter an intake queue of
``64 * MAX_OUT`` entries (128 by default). The upper limits of ``SETS``, ``WAYS`` and ``MAX_OUT``
follow from the widths of the HOME_INFO and STATUS fields, and that of ``TT_ENTRIES`` from the
index field of the tags.

Every transaction in progress holds one of ``TT_ENTRIES`` transaction entries. The entry's index
(0 to ``TT_ENTRIES - 1``) is the index field in the tags of the transaction's messages and the ID
of its memory requests. ``TT_BINV_KEEP`` entries are kept for back-invalidations, so at most
``TT_ENTRIES - TT_BINV_KEEP`` requests (24 by default) are in progress at once and later ones wait
in the intake queue. A back-invalidation may take any free entry.

Ports
-----

Directions are seen from the home. The agent ports have the names of the node's ports that they
connect to (``req_rx_*`` to the node's ``req_rx_*`` lane, and so on). Every output changes no
earlier than 1% of the clock period after the rising edge of ``clk`` at the home's registers
(27.8 ps at 2.777 ns), and every input must hold its value for at least that long after the edge.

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
     - asynchronous reset, active low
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
   * - ``req_rx_valid``
     - in
     - 1
     - REQ receive valid
   * - ``req_rx_ready``
     - out
     - 1
     - REQ receive ready
   * - ``req_rx_src``
     - in
     - 6
     - requesting node
   * - ``req_rx_tag``
     - in
     - 8
     - request tag
   * - ``req_rx_addr``
     - in
     - 40
     - line address
   * - ``snp_tx_valid``
     - out
     - 1
     - SNP send valid
   * - ``snp_tx_ready``
     - in
     - 1
     - SNP send ready
   * - ``snp_tx_mask``
     - out
     - 64
     - target nodes, bit ``d`` for node ``d``
   * - ``snp_tx_tag``
     - out
     - 8
     - snoop tag
   * - ``snp_tx_addr``
     - out
     - 40
     - line address
   * - ``rsp_tx_valid``
     - out
     - 1
     - RSP send valid
   * - ``rsp_tx_ready``
     - in
     - 1
     - RSP send ready
   * - ``rsp_tx_dst``
     - out
     - 6
     - destination node (the requester)
   * - ``rsp_tx_tag``
     - out
     - 8
     - response tag
   * - ``rsp_tx_addr``
     - out
     - 40
     - line address of the request
   * - ``rsp_tx_line``
     - out
     - 1
     - line flag, high when the response carries a line
   * - ``rsp_tx_data``
     - out
     - 512
     - line data
   * - ``rsp_rx_valid``
     - in
     - 1
     - RSP receive valid
   * - ``rsp_rx_ready``
     - out
     - 1
     - RSP receive ready
   * - ``rsp_rx_src``
     - in
     - 6
     - node that sent the RSP
   * - ``rsp_rx_tag``
     - in
     - 8
     - RSP tag
   * - ``rsp_rx_addr``
     - in
     - 40
     - line address
   * - ``rsp_rx_line``
     - in
     - 1
     - line flag
   * - ``rsp_rx_data``
     - in
     - 512
     - line data
   * - ``mem_rd_req_valid``
     - out
     - 1
     - memory read request valid
   * - ``mem_rd_req_ready``
     - in
     - 1
     - memory read request ready
   * - ``mem_rd_req_addr``
     - out
     - 40
     - line address to read
   * - ``mem_rd_req_id``
     - out
     - 5
     - request ID (transaction index)
   * - ``mem_rd_rsp_valid``
     - in
     - 1
     - memory read response valid
   * - ``mem_rd_rsp_ready``
     - out
     - 1
     - memory read response ready
   * - ``mem_rd_rsp_id``
     - in
     - 5
     - ID of the request answered
   * - ``mem_rd_rsp_data``
     - in
     - 512
     - line read
   * - ``mem_wr_req_valid``
     - out
     - 1
     - memory write request valid
   * - ``mem_wr_req_ready``
     - in
     - 1
     - memory write request ready
   * - ``mem_wr_req_addr``
     - out
     - 40
     - line address to write
   * - ``mem_wr_req_id``
     - out
     - 5
     - request ID (transaction index)
   * - ``mem_wr_req_data``
     - out
     - 512
     - line to write
   * - ``mem_wr_rsp_valid``
     - in
     - 1
     - memory write response valid
   * - ``mem_wr_rsp_ready``
     - out
     - 1
     - memory write response ready
   * - ``mem_wr_rsp_id``
     - in
     - 5
     - ID of the request answered

Handshakes
----------

Every port group is a valid/ready pair with the rules of the NoC's agent handshake. A transfer takes
place at a rising edge of ``clk`` at which valid and ready are both high.

* Once a sender raises valid it keeps valid high and its fields unchanged until the transfer. The
  home obeys this on SNP send, RSP send and both memory request ports. The environment must obey it
  on REQ receive, RSP receive and both memory response ports.
* A valid never depends on the ready of its port in the same cycle. The environment's readies may
  depend on valid. None of the home's readies depends on a valid.
* The environment may hold ``snp_tx_ready``, ``rsp_tx_ready``, ``mem_rd_req_ready`` and
  ``mem_wr_req_ready`` low for any time. This delays only the transactions that need the port.

The home's readies are low during reset (see Reset). After reset they behave as follows.

.. list-table::
   :header-rows: 1

   * - ready
     - low after reset
   * - ``req_rx_ready``
     - only in a cycle in which the intake queue holds ``64 * MAX_OUT`` requests. Caches that keep
       the cache rules never fill it.
   * - ``rsp_rx_ready``
     - never
   * - ``mem_rd_rsp_ready``
     - exactly in each cycle that follows an edge at which an RSP with ``rsp_rx_line`` high was
       accepted, whatever its opcode and whether or not it is dropped as an error. That line takes
       the write port of the home's line buffer in that cycle. High in every other cycle.
   * - ``mem_wr_rsp_ready``
     - never

With ``rsp_tx_line`` low, ``rsp_tx_data`` is unspecified. With ``rsp_rx_line`` low,
``rsp_rx_data`` is ignored.

Memory
~~~~~~

A read request carries a line address and an ID, and its response the ID and the 512-bit line. A
write request carries a line address, an ID and the line, and its response the ID. The ID is the
transaction index. The memory must give exactly one response per request, with the request's ID, and
a read returns the data of the last write to its line. Responses may come in any order and after any
delay, on either port independently.

The home never has two requests with one ID outstanding, on one port or across both, because a
transaction makes at most one memory request. It never has two requests for one line outstanding,
and it issues a read of a line only after the write response of every earlier write of that line,
so the memory need not order requests. A response whose ID has no outstanding request on its port
is a fault of the environment and its effect is undefined.

Line addresses
--------------

Every address at the ports is a 40-bit line address of a 64-byte line. With ``S = log2(SETS)``:

* the set index is ``addr[S-1:0]``,
* the tag is ``addr[39:S]``,
* the slice bits are ``addr[S+2:S]``.

With the default ``SETS = 256`` the set index is ``addr[7:0]`` and the slice bits ``addr[10:8]``.

A line belongs to the home when ``((slice bits ^ SLICE.ID) & SLICE.MASK) == 0``. At reset
``SLICE.MASK`` is 0, so every line belongs to the home. Eight homes, for example, take
``MASK = 7`` and the IDs 0 to 7, and two homes take ``MASK = 1`` and the IDs 0 and 1. The slice is
sampled when a REQ is accepted, and a SLICE write affects only requests accepted at later edges.
The directory is not changed by a SLICE write, so firmware changes SLICE only while no cache holds a
line that moves to another home.

Messages
--------

Every tag is ``{opcode[2:0], index[4:0]}``, with the opcode in bits 7:5 and the index in bits 4:0.
In the table, "line" is the value of the line flag and "transaction" is the index of the home's
transaction.

.. list-table::
   :header-rows: 1

   * - class, direction
     - opcode
     - value
     - line
     - index
     - meaning
   * - REQ, cache to home
     - RD_SHARED
     - 0
     - \-
     - ignored
     - read a line to hold it shared
   * - REQ, cache to home
     - RD_UNIQUE
     - 1
     - \-
     - ignored
     - read a line to hold it exclusive
   * - REQ, cache to home
     - CLEAN_UNIQUE
     - 2
     - \-
     - ignored
     - upgrade a shared copy to exclusive
   * - REQ, cache to home
     - WRITE_BACK
     - 3
     - \-
     - ignored
     - give up a line held in E or M, with its data
   * - REQ, cache to home
     - EVICT
     - 4
     - \-
     - ignored
     - give up a line held in S or E, without data
   * - REQ, cache to home
     - reserved
     - 5 to 7
     - \-
     - ignored
     - answered ERR (REQ_OPCODE)
   * - SNP, home to caches
     - SNP_INV
     - 0
     - \-
     - transaction
     - invalidate, the cache goes to I
   * - SNP, home to caches
     - SNP_SHARE
     - 1
     - \-
     - transaction
     - downgrade, the cache goes to S (from M or E)
   * - RSP, home to cache
     - DATA_S
     - 0
     - 1
     - transaction
     - grant with the line, to hold in S
   * - RSP, home to cache
     - DATA_E
     - 1
     - 1
     - transaction
     - grant with the line, to hold in E
   * - RSP, home to cache
     - GRANT_E
     - 2
     - 0
     - transaction
     - grant without the line, the cache's S copy becomes E
   * - RSP, home to cache
     - WB_GO
     - 3
     - 0
     - transaction
     - the cache may send its write-back data
   * - RSP, home to cache
     - EVICT_ACK
     - 4
     - 0
     - transaction
     - the EVICT is done
   * - RSP, home to cache
     - ERR
     - 5
     - 0
     - ignored by the cache
     - the request was refused
   * - RSP, cache to home
     - SNP_ACK
     - 0
     - 1 with dirty data
     - of the snoop
     - answers one snoop copy
   * - RSP, cache to home
     - COMP_ACK
     - 1
     - 0
     - of the grant
     - answers a grant
   * - RSP, cache to home
     - WB_DATA
     - 2
     - 1 with the data
     - of the WB_GO
     - answers a WB_GO, line flag low when the cache no longer has the data
   * - RSP, cache to home
     - reserved
     - 3 to 7
     - \-
     - \-
     - dropped (RSP_OPCODE)

The home sends SNP opcodes 0 and 1 and RSP opcodes 0 to 5 only. The fields are used as follows.

* REQ receive: ``req_rx_src`` is the requester, ``req_rx_addr`` the line. A cache should send index
  0, and the home ignores it.
* SNP send: ``snp_tx_mask`` names the caches to snoop and is never empty. ``snp_tx_addr`` is the
  line and the tag index is the transaction's index.
* RSP send: ``rsp_tx_dst`` is the requester and ``rsp_tx_addr`` the request's line address. The tag
  index is the transaction's index.
* RSP receive: ``rsp_rx_src`` is the answering cache, ``rsp_rx_addr`` the line, and the tag index is
  the index of the SNP, grant or WB_GO answered.

A cache matches a grant to its request by line address, and answers with the index that the grant
carries, so the home finds the transaction without an address search.

Cache rules
-----------

The home relies on every cache keeping these rules. A cache BFM in the testbench obeys them, except
in tests of errors.

* A cache has at most one request outstanding per line and at most ``MAX_OUT`` requests outstanding
  at one home. A request is outstanding from its send until its grant, WB_GO, EVICT_ACK or ERR
  arrives.
* A cache answers every grant (DATA_S, DATA_E, GRANT_E) with exactly one COMP_ACK and every WB_GO
  with exactly one WB_DATA, each with the index and address of the message answered. ERR and
  EVICT_ACK get no answer.
* No line is dropped silently. A line in S leaves with EVICT, a line in M with WRITE_BACK, and a line
  in E with either EVICT or WRITE_BACK.
* A line given up with WRITE_BACK waits in a write-back buffer until WB_GO, and its WB_DATA then
  carries the data. A snoop that reaches it meanwhile is answered with the data (line flag high) and
  the line goes to I, so the later WB_DATA carries no data.
* A cache answers every snoop copy with exactly one SNP_ACK, whatever its state: from M with the data
  (line flag high), from E, S and I without. SNP_SHARE leaves the line in S if it was in M, E or S,
  and SNP_INV leaves it in I.
* A cache whose CLEAN_UNIQUE is outstanding and whose copy is invalidated goes to I and accepts
  DATA_E as the grant of its CLEAN_UNIQUE.
* A cache accepts SNP and RSP messages, and queues its answers, without waiting for any of its own
  sends to be accepted.

Because no line is dropped silently, the holders recorded in the filter cover the true holders
whenever no transaction is in progress on the line. The extra ones are caches whose EVICT or
WRITE_BACK is still on its way. While a transaction is in progress the filter already shows the new
state, so caches whose invalidation is still on its way, or whose WRITE_BACK waits for WB_GO, may be
missing from it. No snoop of the line is sent in that time, so every snoop mask covers the caches
that hold the line when it is sent, except the requester of its transaction. A cache that
sends requests faster than ``MAX_OUT`` allows can fill the intake queue, and REQ receive then
stalls. This is not logged as an error.

Network
-------

The home relies on the network for the following, which the Bornite-NoC interface gives in every
multicast mode and across epoch changes:

* REQ messages from one source to one destination are delivered in order, and so are RSP messages.
* Every masked node receives exactly one copy of each snoop, and no other node receives one.

The home needs no order between snoops, or between snoops and responses, because it counts
acknowledgments and keeps a line busy until its grant is acknowledged. It works in every multicast
mode, and its sends may wait through an epoch change.

Home actions
------------

In the action table ``r`` is the requester and ``D`` the state that the directory shows for the
line at the request's lookup. A line is in one of three states:

* I: the line is not in the filter, and no cache holds it.
* ``S{v}``: every cache in the holder vector ``v`` may hold the line in S.
* ``X{o}``: exactly one cache ``o`` may hold the line in E or M.

``v - r`` is ``v`` without ``r``. The new state is written at the lookup and does not depend on the
answers that follow.

.. list-table::
   :header-rows: 1

   * - request
     - ``D``
     - snoop
     - response and its data
     - memory
     - new ``D``
   * - RD_SHARED
     - I
     - none
     - DATA_E from memory
     - read at lookup
     - ``X{r}``
   * - RD_SHARED
     - ``S{v}``
     - none
     - DATA_S from memory
     - read at lookup
     - ``S{v + r}``
   * - RD_SHARED
     - ``X{o}``, ``o != r``
     - SNP_SHARE to ``o``
     - DATA_S with ``o``'s data if its ack carries data, else from memory
     - write of ``o``'s data, else read after the ack
     - ``S{o, r}``
   * - RD_UNIQUE
     - I
     - none
     - DATA_E from memory
     - read at lookup
     - ``X{r}``
   * - RD_UNIQUE
     - ``S{v}``
     - SNP_INV to ``v - r`` if not empty
     - DATA_E from memory, when the data and every ack are in
     - read at lookup
     - ``X{r}``
   * - RD_UNIQUE
     - ``X{o}``, ``o != r``
     - SNP_INV to ``o``
     - DATA_E with ``o``'s data if its ack carries data, else from memory
     - write of ``o``'s data, else read after the ack
     - ``X{r}``
   * - CLEAN_UNIQUE
     - ``S{v}``, ``r`` in ``v``
     - SNP_INV to ``v - r`` if not empty
     - GRANT_E after the last ack
     - none
     - ``X{r}``
   * - CLEAN_UNIQUE
     - I, ``S{v}`` with ``r`` not in ``v``, or ``X{o}`` with ``o != r``
     - as RD_UNIQUE
     - as RD_UNIQUE (DATA_E)
     - as RD_UNIQUE
     - ``X{r}``
   * - RD_SHARED, RD_UNIQUE, CLEAN_UNIQUE
     - ``X{r}``
     - none
     - ERR (REQ_OWNER)
     - none
     - unchanged
   * - WRITE_BACK
     - ``X{r}``
     - none
     - WB_GO
     - write of the WB_DATA's data if it carries data
     - I
   * - WRITE_BACK
     - I, ``S{v}``, or ``X{o}`` with ``o != r``
     - none
     - WB_GO (its WB_DATA carries no data)
     - none
     - ``r`` removed
   * - EVICT
     - any
     - none
     - EVICT_ACK
     - none
     - ``r`` removed

"``r`` removed" takes ``r`` out of the vector. ``X{r}`` becomes I, and ``S{v}`` becomes
``S{v - r}``, or I if no holder is left. A state that does not hold ``r`` stays as it is, and a
miss stays a miss. A read-type request (RD_SHARED, RD_UNIQUE or CLEAN_UNIQUE) that misses
allocates a way, and a WRITE_BACK or EVICT that misses never does.

Data and memory:

* A read "at lookup" is issued after the lookup without waiting for any ack. A read "after the ack"
  is issued only once the owner's SNP_ACK has been accepted without data.
* An owner's SNP_ACK with data supplies the line of the grant and is written to memory with one
  write request, and the grant carries exactly that data. A memory read's data is sent unchanged.
* The acks of a snoop of a shared line carry no data. Data in one of them is discarded (see Errors).

A response is offered on RSP send once the transaction's snoop has been sent, every ack is in and,
for DATA_S and DATA_E, the line is in. WB_GO, EVICT_ACK and ERR need nothing after the lookup. The grant does not
wait for the memory write response.

A transaction completes at the last of these events that applies to it:

.. list-table::
   :header-rows: 1

   * - transaction
     - completes at
   * - grant (DATA_S, DATA_E, GRANT_E)
     - the acceptance of its COMP_ACK, and of the memory write response if it wrote memory
   * - WRITE_BACK
     - the acceptance of its WB_DATA, and of the memory write response if it wrote memory
   * - EVICT
     - the RSP send of its EVICT_ACK
   * - ERR
     - the RSP send of its ERR
   * - back-invalidation
     - the acceptance of its last SNP_ACK, and of the memory write response if it wrote memory

Snoops
~~~~~~

A transaction makes at most one SNP send, whatever the number of holders (up to 63), and expects one
SNP_ACK per target: the number of bits set in the sent mask. The snoop of a request never names its
requester, while a back-invalidation snoops every holder of the victim. SNP_SHARE is sent only for
RD_SHARED of a line in X. The mask is never empty and never names the home's node.

Busy lines and order
--------------------

A line is busy from the lookup of a transaction on it until that transaction completes, and at most
one transaction is in progress on a line. Requests for one line are looked up in the order in which
they were accepted at REQ receive, each after the previous one has completed. For two requests A
and B for one line, accepted in that order, every message that the home sends for B (snoop, memory
request, response) follows the completion of A. Requests for different lines are served in any
order, and their grants may overtake one another.

Because a grant's transaction completes only when its COMP_ACK is accepted, a later snoop of the line
is sent only after the cache has received the grant, and never overtakes it in the network. A write
is complete at the memory before the line is free, so a later read of the line sees it.

A request that fails the REQ_OPCODE or REQ_SLICE check is not looked up. It takes no part in the
order of its line, and its ERR is sent in any order against other responses, possibly during the
init walk after reset. A request refused with REQ_OWNER is looked up in its line's order, and it
keeps the line busy and holds its way until its ERR is sent, so the line is not chosen as a victim
in that time.

Allocation and back-invalidation
--------------------------------

A read-type request that misses takes a way of its set at its lookup:

1. the lowest invalid way, or else
2. the first valid way at or after the victim pointer (in increasing way number, wrapping at
   ``WAYS``) that no transaction in progress holds.

A transaction holds the way of its line from its lookup until it completes, as long as its line is
valid in that way. A WRITE_BACK or EVICT that leaves the way invalid therefore frees it at its lookup.
There is one victim pointer per home, reset to way 0. When a valid way is chosen, the pointer moves
to the way after it, and choosing an invalid way leaves it unchanged.

A valid victim is back-invalidated. The requesting transaction takes the way and goes on without
waiting, and the back-invalidation is a transaction of its own on the victim's line, with an entry of
its own:

* It sends one SNP_INV to every holder in the victim's vector, with the victim's line address and
  its own index. No response is sent to anyone.
* If the victim was in X and its owner answers with data, the data is written to memory.
* The victim's line is busy until the last ack and the write response are in. A request for the
  victim's line that is looked up after the victim choice waits for this, and then misses.

A read-type miss waits, without any message being sent, when no invalid way exists and every valid
way of the set is held, or when it needs a back-invalidation and no entry is free. It is looked up
again once a transaction that holds a way of the set completes, or once an entry is freed. Every wait
counts once in RETRIES, and so does every wait of a request whose line is busy. No request waits
forever while the transactions it waits for complete.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - A snoop reaches a cache whose WRITE_BACK of the line is still waiting for its lookup.
     - The cache answers with the data and goes to I. The home treats the data as an owner's dirty
       data: it is written to memory and, for a read, sent in the grant. The WRITE_BACK is later
       looked up as a non-owner or a miss, gets WB_GO, and its WB_DATA carries no data. No data is
       lost.
   * - A snoop reaches a cache whose EVICT of the line is still waiting for its lookup.
     - The cache answers without data from I. The EVICT later removes the cache if it is still in the
       vector and gets EVICT_ACK.
   * - A CLEAN_UNIQUE loses its copy to the SNP_INV of an earlier transaction or of a
       back-invalidation.
     - The cache answers the snoop and goes to I. At the lookup it is no longer in the vector, so the
       request is served as RD_UNIQUE and the cache gets DATA_E instead of GRANT_E.
   * - A grant and a snoop of one line to one cache.
     - They never cross. A snoop sent before the grant's lookup belongs to an earlier transaction,
       which completed only after the cache's ack. A snoop sent later follows the COMP_ACK.
   * - A request for a line that is being back-invalidated (looked up after the victim choice).
     - It waits until the back-invalidation completes, then misses. A read-type request allocates a
       way and reads memory, which holds any data that the victim's owner returned.
   * - A WRITE_BACK of a line that becomes a victim before the WRITE_BACK is looked up.
     - The back-invalidation's SNP_INV reaches the owner while the line waits in its write-back
       buffer. The owner answers with the data, which is written to memory. The WRITE_BACK then
       misses, gets WB_GO, and its WB_DATA carries no data.
   * - A WRITE_BACK or EVICT looked up before its line could become a victim.
     - Its line is held until it completes and cannot be a victim meanwhile. A WRITE_BACK or EVICT
       that leaves the way invalid lets another line take the way at once.
   * - A snoop reaches a cache that is in the vector but no longer holds the line.
     - The cache answers without data from I, or with the data from its write-back buffer. Its
       EVICT or WRITE_BACK later removes it.
   * - Two requests from different caches for one line.
     - Served in the order of acceptance at REQ receive. The second is looked up after the first
       completes.
   * - Requests for different lines of one set while no way is invalid and every valid way is held.
     - Each waits until a transaction holding a way of the set completes and is looked up again.
       Which of them takes a freed way is free.
   * - A miss needs a back-invalidation while no entry is free.
     - It waits until an entry is freed, then is looked up again.
   * - Requests for different lines.
     - Order free, grants may overtake one another.

Errors
------

The home logs eight kinds of error. ``ERR_STATUS`` bit ``k`` is kind ``k``.

.. list-table::
   :header-rows: 1

   * - kind
     - name
     - condition
     - outcome
   * - 0
     - REQ_OPCODE
     - a REQ with opcode 5, 6 or 7
     - ERR to the requester
   * - 1
     - REQ_SLICE
     - a REQ for a line outside the home's slice
     - ERR to the requester
   * - 2
     - REQ_OWNER
     - RD_SHARED, RD_UNIQUE or CLEAN_UNIQUE while ``D = X{r}``
     - ERR to the requester
   * - 3
     - RSP_OPCODE
     - an RSP from a cache with opcode 3 to 7
     - RSP dropped
   * - 4
     - RSP_IDLE
     - an RSP whose index names an entry that holds no transaction, or is above ``TT_ENTRIES - 1``
     - RSP dropped
   * - 5
     - RSP_MISMATCH
     - an RSP whose address differs from the transaction's line, or a COMP_ACK or WB_DATA whose
       source is not the transaction's requester
     - RSP dropped
   * - 6
     - RSP_UNEXPECTED
     - a COMP_ACK or WB_DATA that the transaction does not expect now
     - RSP dropped
   * - 7
     - RSP_EXTRA_ACK
     - an SNP_ACK when the transaction expects no more acks
     - RSP dropped

A REQ is checked for REQ_OPCODE, then for REQ_SLICE, both at its acceptance, and a request that
passes both is checked for REQ_OWNER at its lookup. An ERR carries the request's line address, line
flag 0 and an index that the cache ignores. The directory is unchanged by a refused request.

An RSP from a cache is checked in the order of the kinds 3 to 7, and only the first that applies is
logged. A dropped RSP changes nothing: no ack is counted and its data is not used. Further details
of the conditions:

* An entry holds a transaction from the moment a request is taken from the intake queue, or a
  back-invalidation is started, until the transaction completes.
* The transaction's line is the victim's line for a back-invalidation. A back-invalidation has no
  requester, so a COMP_ACK or WB_DATA naming it is RSP_MISMATCH whatever its source.
* A COMP_ACK is expected from the RSP send of the grant until it is accepted, and a WB_DATA from the
  send of WB_GO until it is accepted.
* An SNP_ACK accepted before or at the edge of its transaction's SNP send is RSP_EXTRA_ACK, and so is
  one for a transaction without a snoop.
* The source of an SNP_ACK is not checked.

Data where none is expected is logged as RSP_UNEXPECTED, and the message is not dropped: it counts as
usual (an ack, a COMP_ACK, or the WB_DATA that ends a write-back), and its data is discarded. This
applies to an SNP_ACK with data answering a snoop of a line that was in S, a WB_DATA with data of a
write-back whose requester was not the owner, and a COMP_ACK with the line flag high.

The log holds a sticky bit per kind in ERR_STATUS, and ERR_INFO, ERR_ADDR_LO and ERR_ADDR_HI hold the
kind, source node, opcode and line address of the first error logged while ERR_STATUS was zero. They
read zero while ERR_STATUS is zero, and keep the first error while any bit is set, even after that
error's own bit is cleared. The source is ``req_rx_src`` or ``rsp_rx_src``, and the opcode is that of
the REQ or RSP.

An error of any kind other than REQ_OWNER is logged within 8 cycles of the acceptance of the message
that caused it. A REQ_OWNER error is logged within 8 cycles of the first cycle in which its ERR is
offered on RSP send. Errors logged in one cycle all set their bits, and the lowest kind among them is
the one recorded. Errors whose causes are accepted more than 8 cycles apart are recorded in that
order.

Registers
---------

The APB slave follows AMBA APB3 with 32-bit data and the NoC's APB timing. An access completes at the
edge at which ``psel``, ``penable`` and ``pready`` are high, and ``pslverr`` is valid then.
``pready`` is low for at most three cycles of an access (three wait states). Addresses are byte
addresses, and an address with ``paddr[1:0]`` not zero is unmapped.

.. list-table::
   :header-rows: 1

   * - address
     - register
     - access
     - reset
     - content
   * - 0x000
     - HOME_INFO
     - RO
     - parameters
     - [15:0] SETS, [23:16] WAYS, [31:24] TT_ENTRIES. The default instance reads 0x20080100.
   * - 0x004
     - SLICE
     - RW
     - 0
     - [2:0] MASK, [6:4] ID
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, [13:8] entries in use, [21:16] back-invalidation entries in use, [31:24]
       intake queue occupancy
   * - 0x00C
     - ERR_STATUS
     - RW1C
     - 0
     - [7:0] one sticky bit per error kind
   * - 0x010
     - ERR_INFO
     - RO
     - 0
     - [2:0] KIND, [13:8] SRC, [18:16] OPCODE of the first error
   * - 0x014
     - ERR_ADDR_LO
     - RO
     - 0
     - [31:0] line address bits 31:0 of the first error
   * - 0x018
     - ERR_ADDR_HI
     - RO
     - 0
     - [7:0] line address bits 39:32 of the first error
   * - 0x01C
     - CNT_CTRL
     - WO
     - \-
     - write 1 to clear every counter
   * - 0x040 + 4k
     - CNT[k]
     - RO
     - 0
     - [31:0] event counter ``k``, for ``k`` = 0 to 10

Bits not listed read as zero. STATUS counts entries in use including back-invalidations, and the
intake queue occupancy is the number of requests accepted and not yet taken into an entry. A
request that waits on a busy line, a fully held set or a back-invalidation entry keeps its
transaction entry, so it counts in the entries in use and not in the intake queue occupancy. A
STATUS read shows the state of a cycle no more than 8 cycles before the access started. Writing 1
to a bit of ERR_STATUS clears it, and writes to bits above 7 are ignored.

The following accesses answer ``pslverr`` and change nothing:

* an unmapped address, which is any address other than the registers above (0x020 to 0x03C and
  0x06C upward included),
* a write to a read-only register or a read of CNT_CTRL,
* a write to SLICE with any bit set outside MASK and ID (bit 3 or bits 31:7),
* a write to CNT_CTRL of any value other than 1.

The data of a read answered with ``pslverr`` is unspecified.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - k
     - counter
     - adds
   * - 0
     - RD_SHARED
     - 1 per RD_SHARED accepted at REQ receive, refused ones included
   * - 1
     - RD_UNIQUE
     - 1 per RD_UNIQUE accepted, refused ones included
   * - 2
     - CLEAN_UNIQUE
     - 1 per CLEAN_UNIQUE accepted, refused ones included
   * - 3
     - WRITE_BACK
     - 1 per WRITE_BACK accepted, refused ones included
   * - 4
     - EVICT
     - 1 per EVICT accepted, refused ones included
   * - 5
     - SNOOPS
     - 1 per SNP send
   * - 6
     - SNOOP_TARGETS
     - the number of bits set in the mask, per SNP send
   * - 7
     - BACK_INVALS
     - 1 per back-invalidation started
   * - 8
     - RETRIES
     - 1 per wait of a request on a busy line, on a set whose ways are all held, or on a free
       entry for its back-invalidation. Requests that wait in the intake queue for a request entry
       are not counted.
   * - 9
     - MEM_READS
     - 1 per memory read request transfer
   * - 10
     - MEM_WRITES
     - 1 per memory write request transfer

A REQ with a reserved opcode counts in none of them. The counters are 32 bits wide and saturate at
0xFFFFFFFF. A counter read reflects every event at least 8 cycles before the access started. A CNT_CTRL
clear applies at the completion of its write, and a clear and an increment in one cycle give 0, so an
event in the 8 cycles before a clear may or may not be counted.

Reset
-----

``rst_n`` resets the whole block. It loses the directory, every transaction and every request in
the intake queue, and SLICE, the counters and the error log return to their reset values. There is
one clock domain, so this is the only reset.

Because the directory is lost, a home is reset only together with the caches of its slice, and only
while no message to or from the home is in the network (a system reset, or a slice that firmware has
quiesced). The memory is reset with the home, so that no response to a request issued before the
reset arrives after it.

``rst_n`` is asserted asynchronously and its release is synchronized. Let E1 and E2 be the first two
rising edges of ``clk`` at which ``rst_n`` is high. ``req_rx_ready``, ``rsp_rx_ready``,
``mem_rd_rsp_ready``, ``mem_wr_rsp_ready``, ``snp_tx_valid``, ``rsp_tx_valid``,
``mem_rd_req_valid``, ``mem_wr_req_valid`` and ``pready`` are low from the falling edge of
``rst_n`` (at power-on, from the first rising edge of ``clk`` with ``rst_n`` low) until E2. From the
cycle after E2 the block runs, so a REQ or RSP offered in that cycle is accepted at the next edge,
and an APB setup phase in that cycle is served.

After the release the home writes every set of the filter invalid, one set per cycle, for ``SETS``
cycles. REQ receive stays ready meanwhile, and requests collect in the intake queue, to be looked up
after the walk. STATUS.INIT_DONE is set at the end, and reads 1 from ``SETS + 8`` cycles after E2
onward. An RSP received after the release whose index names no transaction is dropped and logged as
RSP_IDLE.

Deadlock freedom
----------------

The receive ports never wait on the home's sends. REQ receive depends only on space in the intake
queue, which caches that keep the cache rules never fill. RSP receive and memory write responses are
always ready, and a memory read response waits only for the cycle after a line RSP. The home's sends
(SNP, RSP and memory requests) may stall for any time, an epoch change of the network included, and
a stall delays only the transactions that need that send. Back-invalidations use entries kept for
them and need no REQ.

Every accepted request is answered, and every transaction completes, once the caches answer, the
memory responds and every send is accepted.

Performance
-----------

Latency is counted from the edge that accepted the cause to the first edge at which the effect's
valid is sampled high. The figures hold at zero load: INIT_DONE is set, no other transaction is in
progress, the intake queue is empty, and every ready of the environment is high.

.. list-table::
   :header-rows: 1

   * - case
     - from
     - to
     - cycles
   * - RD_SHARED of a line in I
     - REQ accepted
     - ``mem_rd_req_valid``
     - at most 8
   * - RD_SHARED of a line in I
     - memory read data accepted
     - ``rsp_tx_valid`` (DATA_E)
     - at most 4
   * - RD_UNIQUE of a line in S with another holder
     - REQ accepted
     - ``snp_tx_valid``
     - at most 8
   * - RD_UNIQUE of a line in S with another holder, memory data accepted before the last ack
     - last SNP_ACK accepted
     - ``rsp_tx_valid`` (DATA_E)
     - at most 4

The directory sustains one lookup every two cycles for requests to different sets. The streaming
figures below hold with a memory that answers after 40 cycles and is always ready, and a send side
that takes one flit per cycle for SNP and RSP together (a line RSP is five flits, any other RSP or
SNP one). The traffic is RD_SHARED misses to distinct lines from 30 caches, each keeping two
requests outstanding. Line grants are DATA_S and DATA_E transfers at RSP send.

.. list-table::
   :header-rows: 1

   * - condition
     - line grants per cycle
   * - the filter has free ways
     - at least 0.18
   * - the caches give up lines with EVICT as they fill
     - at least 0.15
   * - the filter is full and every miss back-invalidates
     - reported

Meeting events
--------------

.. list-table::
   :header-rows: 1

   * - events in one cycle or on one resource
     - outcome
   * - requests for one line
     - looked up in the order of acceptance, each after the previous one has completed
   * - requests for different lines
     - order free
   * - an RSP with the line flag and a memory read response, wanting the line buffer in one cycle
     - the RSP wins, ``mem_rd_rsp_ready`` is low and the memory response waits
   * - SNP send and RSP send
     - independent, order free, except that a transaction's grant follows all its acks
   * - COMP_ACK or WB_DATA and the memory write response of one transaction
     - either order, the transaction completes at the later
   * - a full intake queue and a REQ
     - ``req_rx_ready`` low, the REQ waits
   * - a SLICE write and a REQ accepted at the edge at which the write completes
     - the REQ is checked against the old SLICE
   * - CNT_CTRL clear and an increment of a counter
     - the clear wins, the counter reads 0
   * - ERR_STATUS write-1-to-clear and a new error of that bit
     - the new error wins, the bit stays set, and ERR_INFO and ERR_ADDR record the new error if the
       clear would have left ERR_STATUS zero
   * - errors logged in one cycle
     - every bit is set, and the lowest kind is recorded
