Home node microarchitecture
===========================

The home node (``bn_home``) is built from ten units around one transaction table (TT). Requests
enter an intake queue, take a TT entry in arrival order and are looked up in a five-stage directory
pipeline, which writes the snoop filter with the line's final state and leaves the entry with a set
of jobs: a snoop, a memory read, a memory write, a response. The snoop sender, memory interface and
response sender each pick jobs from the TT, and the response intake returns acknowledgments and data
to it. An entry completes when every job is done and the cache has answered its grant or
write-back.

The port-level behavior is specified in ``doc/home_interface.rst``. This document describes how the
RTL implements it and is the reference for the unit interfaces.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - prefix
     - job
   * - intake queue
     - ``bn_home_intake``
     - ``iq_``
     - REQ receive, opcode and slice checks, FIFO of ``64 * MAX_OUT`` entries in a 1R1W RAM
   * - transaction table
     - ``bn_home_tt``
     - ``tt_``
     - ``TT_ENTRIES`` entries, age order, wait records and wake-up, job flags, ack counters,
       completion
   * - directory pipeline
     - ``bn_home_dir``
     - ``dr_``
     - D0 to D4, victim choice, action table, init walk
   * - snoop filter arrays
     - ``bn_home_sf``
     - ``sf_``
     - one ``SETS`` x 128 one-port RAM per way
   * - snoop sender
     - ``bn_home_snoop``
     - ``sn_``
     - snoop queue, popcount stage, SNP send
   * - response intake
     - ``bn_home_rsp_in``
     - ``ri_``
     - RSP receive, index, address and opcode checks, TT events, line buffer writes
   * - response sender
     - ``bn_home_rsp_out``
     - ``ro_``
     - ready responses, single-flit ones first, line buffer read, RSP send
   * - line buffer
     - ``bn_home_lbuf``
     - ``lb_``
     - one 512-bit line per TT entry in a 1R1W RAM, write and read arbitration
   * - memory interface
     - ``bn_home_mem``
     - ``mi_``
     - memory read and write requests with the TT index as ID, responses in any order
   * - registers
     - ``bn_home_regs``
     - ``rg_``
     - APB slave, slice configuration, status, error log, counters

The RAMs sit behind the project's wrappers ``bn_ram_1p`` and ``bn_ram_1r1w`` (``rtl/common``).
An array of 4,096 bits or less is built from flops inside the wrapper. A larger one is mapped onto
the platform's macros: ``fakeram_256x128`` for a 256-word one-port RAM of up to 128 bits, and the
1R1W register files ``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64``
banked over the width for 32, 64 and 128 words. Their simulation models are in ``dv/ram``.

The line buffer has ``TT_ENTRIES`` lines, kept in flops for 8 entries or fewer. A table of 16
entries uses the 32-line register file, because its 16 lines are too large for flops and no register
file is 16 words deep.

Both wrappers read in one cycle: the address presented with the enable in one cycle gives the data
in the next, and the data holds until the next read. A read of an address that is written in the
same cycle returns undefined data, and the units never issue one.

Transaction table
-----------------

An entry is in one of these states.

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - FREE
     - unused
   * - NEW
     - taken from the intake queue, not yet looked up
   * - WAIT
     - waiting on the release named by its wait record
   * - READY
     - its wait has ended, to be looked up again
   * - PIPE
     - in D1 to D4
   * - ACTIVE
     - looked up, with the jobs that D4 gave it, or a back-invalidation
   * - ERROR
     - a request answered ERR, not looked up or refused at D4

Request entries take a FREE entry while fewer than ``TT_ENTRIES - TT_BINV_KEEP`` request entries
(24 by default) are in use. A back-invalidation takes any FREE entry, so ``TT_BINV_KEEP`` entries
are always left for them. A request that fails the intake checks takes an entry in the ERROR state
and never enters the pipeline.

Age is kept in a ``TT_ENTRIES`` x ``TT_ENTRIES`` matrix. An entry is older than every entry
allocated after it, so a back-invalidation, allocated at D4, is younger than every request waiting
for its lookup.

The D0 candidate is the oldest READY entry, else the oldest NEW entry. Its line check is computed
from registered state: the candidate is blocked when an ACTIVE entry on its line exists, of any
age, or an older WAIT or READY entry on its line. When the pipeline sends the candidate to wait, the
TT records the lowest-index blocking entry. A WAIT entry returns to READY in the cycle after its
record is released. A release is the freeing of the recorded entry (WAIT_LINE and WAIT_WAY), or of
any entry (WAIT_ENTRY). A wait decided in the cycle of its release, or on an entry that is already
free, goes to READY at once, so no wake-up is lost.

An ACTIVE entry carries these job flags.

.. list-table::
   :header-rows: 1

   * - flag
     - set by
     - cleared by
   * - snoop pending
     - D4 with a snoop
     - the ack count from the snoop sender
   * - ack count (7 bits)
     - the snoop sender, the popcount of the mask
     - one per SNP_ACK
   * - owner snooped
     - D4, snoop of an exclusive holder, whose ack may carry data
     - completion
   * - read after a clean ack
     - D4 for a read of a line in X, whose owner may have the data
     - an ack with data, or the read being set
   * - memory read needed
     - D4, or the owner's ack without data
     - the memory interface taking the job
   * - memory read outstanding
     - the memory interface taking the job
     - the read data written into the line buffer
   * - line held
     - read data or snoop data written into the line buffer
     - completion
   * - memory write needed
     - snoop data, or kept write-back data, written into the line buffer
     - the memory interface taking the job
   * - memory write outstanding
     - the memory interface taking the job
     - the write response
   * - response pending
     - D4 with a response, or ERROR
     - the response sender taking it
   * - response sent
     - the RSP send handshake
     - completion
   * - COMP_ACK expected
     - a grant sent
     - COMP_ACK
   * - WB_DATA expected
     - WB_GO sent
     - WB_DATA

A response is ready when it is pending, no snoop is pending, the ack count is zero and, for DATA_S
and DATA_E, the line is held. An entry completes, and is freed, when no job flag is left: no snoop
pending, no ack, no memory read or write needed or outstanding, the response (if any) sent, and no
COMP_ACK or WB_DATA expected. A grant's entry therefore holds its line until COMP_ACK, and a
write's entry until the memory write response.

Directory pipeline
------------------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - D0
     - Takes the TT candidate. The candidate is held while a lookup of its set is in D1 to D4.
       Otherwise a blocked candidate goes to wait on its line and an unblocked one enters D1.
       Nothing enters D1 in a cycle whose RAM slot belongs to a D4 write, or before the init walk
       ends.
   * - D1
     - Reads every way of the set.
   * - D2
     - Registers the RAM outputs.
   * - D3
     - Compares tags. Finds the busy ways of the set from the TT (set and way of every entry that
       holds a way) and chooses the victim: the lowest invalid way, else the first valid way at or
       after the rotating pointer that no entry holds.
   * - D4
     - Decides the action, writes the changed way, and gives the TT the entry's jobs, a resource
       wait, or ERROR. Allocates the back-invalidation entry and pushes the snoop.

The set check of D0 is made for every entry at once. The directory compares the set of each entry
with the sets of the valid lookups in D1 to D4 and returns one bit per entry (``dr_set_busy``). The
TT selects the candidate's bit with the same one-hot pick that selects the candidate's fields. Both
sides of the compare are flops, so the path from the oldest-entry pick to the D0 decision holds
only an AND-OR over the entries, and the candidate's address reaches nothing but the D1 registers.

A RAM write takes the slot of a read, so lookups of different sets enter D1 at most every second
cycle while they write. The rotating pointer advances past each victim.

The RAM word of a way holds ``{valid, exclusive, tag, holder vector}``: the vector in bits 63:0,
the tag (``40 - log2(SETS)`` bits) from bit 64, exclusive in bit 126 and valid in bit 127. After
reset the walk writes zero into every set of every way, one set per cycle, and then sets
``dr_init_done``.

Unit interfaces
---------------

Every signal named ``*_valid`` between units, other than the request and offer valids of the TT,
is a one-cycle event, applied by its receiver at the next rising edge. Vectors that the TT exports
are decoded from its flops, and no event input reaches them in the same cycle. Entry indices are
5 bits wide at every table size, and vectors over the entries are ``TT_ENTRIES`` bits wide.

Intake to TT. ``iq_valid`` with the head's source, opcode, address and ``iq_bad`` (the request
failed the intake checks) is taken at an edge where ``tt_alloc_ready`` is high. ``tt_alloc_ready``
is low in a cycle in which D4 allocates a back-invalidation.

TT to D0. ``tt_cand_valid`` offers the candidate with ``tt_cand_blocked`` and
``tt_cand_set_busy``. ``tt_set_all`` gives the set of every entry, and ``dr_set_busy`` marks the
entries whose set is in a valid stage from D1 to D4. It is decoded from the directory's stage
registers and ``tt_set_all``, so no event reaches it in the same cycle. ``tt_cand_set_busy`` is the
candidate's bit of ``dr_set_busy``. The bits of FREE entries follow stale sets and are never
selected. ``dr_d0_go`` moves the candidate to PIPE, ``dr_d0_wait`` to WAIT (line) with the TT's
choice of blocking entry. Neither is given while ``tt_cand_set_busy`` is high, and neither leaves
the candidate offered.

D3 and D4. ``tt_way_hold`` and ``tt_way_all``, with ``tt_set_all``, give the ways that entries hold.
``tt_free_valid`` and ``tt_free_idx`` name the FREE entry that a back-invalidation would take.
``dr_d4_valid`` ends the lookup of ``dr_d4_idx`` with one of: ``dr_d4_wait`` (kind
``WAIT_WAY`` with the holding entry, or ``WAIT_ENTRY``), ``dr_d4_err`` (ERR to the requester), or
the action flags: ``dr_d4_hold_way`` with ``dr_d4_way``, ``dr_d4_snp`` (a snoop is pushed in the
same cycle), ``dr_d4_snp_data``, ``dr_d4_rd``, ``dr_d4_rd_clean``, ``dr_d4_rsp`` with
``dr_d4_rsp_op``, ``dr_d4_wb`` (a write-back whose WB_DATA follows WB_GO) and ``dr_d4_wb_keep``
(its data is written to memory). ``dr_binv_valid`` in the same cycle allocates entry
``dr_binv_idx`` as a back-invalidation of ``dr_binv_addr``, with the snoop pushed for it and
``dr_binv_data`` when the victim was exclusive.

Snoop sender. ``dr_snp_valid`` pushes a snoop (index, opcode, mask, address). At most one snoop per
entry is queued, so the queue of ``TT_ENTRIES`` entries never overflows and has no ready. The
popcount of the mask is registered ahead of the send register, and ``sn_cnt_valid`` loads the
entry's ack count in the cycle after the SNP send handshake, so an ack that arrives before its snoop
was sent finds no ack expected. ``sn_sent`` and ``sn_targets`` report the handshake and the number
of targets.

Response intake. The received RSP is registered, with its index also decoded one-hot over the
entries, so an index above ``TT_ENTRIES - 1`` selects nothing and is dropped as RSP_IDLE. In the
next cycle (R1) the index selects the entry's address, source and expectations from the TT
(``tt_live``, ``tt_exp_ack``, ``tt_exp_data``, ``tt_exp_cack``, ``tt_exp_wbd``, ``tt_wbd_keep``),
the checks run, and one event (``ri_ev_valid``: ack, COMP_ACK or WB_DATA, with ``ri_ev_data`` when
the line is written) and the line buffer write (``ri_lb_we``) go out together. ``ri_lb_claim`` is a flop that is high whenever
R1 holds an RSP with the line flag, and it takes the line buffer's write port from the memory
interface for that cycle.

Response sender. ``tt_rsp_valid`` offers the oldest ready single-flit response, or else the oldest
ready line grant (index, opcode, destination, address). Single-flit responses go first because
they free their entries at once, while a grant holds its entry until COMP_ACK, so the table turns
over faster while the send side is full. ``ro_take`` takes it, and the TT stops offering it from the next cycle. For DATA_S and
DATA_E the sender reads the line buffer. ``ro_sent_valid`` reports the RSP send handshake.

Line buffer. The response intake writes first: ``lb_mi_wready`` is ``~ri_lb_claim``, and the
memory interface accepts read data only while it is high. The response sender reads first:
``lb_ro_gnt`` follows ``ro_lb_re`` and ``lb_mi_rgnt`` is given to the memory interface when the
sender does not read. ``lb_rdata`` holds the line in the cycle after a grant.

Memory interface. ``tt_need_rd`` and ``tt_need_wr`` are picked round-robin. ``mi_rd_take_valid``
and ``mi_wr_take_valid`` take a job: a read when its request is loaded into the output register, a write
when its line buffer read starts, two cycles before its request is loaded.
``mi_rd_done_valid`` marks the read data written into the line buffer at that edge, and
``mi_wr_done_valid`` the write response. ``mi_rd_issued`` and ``mi_wr_issued`` report request
handshakes to the counters.

Registers. Error events come from the intake (``iq_err_*``), D4 (``dr_err_*``, always
REQ_OWNER) and the response intake (``ri_err_*``). Counter events come from the intake
(``iq_acc_*``, every accepted REQ), the snoop sender, D4 (``dr_binv_valid``, ``dr_retry_line``,
``dr_retry_res``) and the memory interface.

Zero-load budget
----------------

.. list-table::
   :header-rows: 1

   * - edge
     - RD_SHARED of a line in I
   * - 0
     - REQ accepted into the intake register, which bypasses the RAM while the queue is empty
   * - 1
     - TT entry allocated (NEW)
   * - 2
     - D0 sends it to D1
   * - 3 to 5
     - D1 RAM read, D2 register, D3 compare
   * - 6
     - D4 sets memory read needed
   * - 7
     - memory interface loads the request, ``mem_rd_req_valid`` is seen at edge 8
