# Bornite-NoC

Bornite-NoC is a 64-node, four-tier 3D mesh network on chip for a server processor. Each tile has a
seven-port virtual-channel router and a network interface with valid/ready agent ports for three
message classes (REQ, SNP and RSP). Links are 128 bits wide with credit flow control. Snoops are
multicast in hardware in one of three modes, and the multicast mode, the column partitions and the
vertical-link (elevator) assignments can be changed under live traffic through an APB register
interface.

```
          APB
           |
     +-----v------+  stop, load, switch, sweep, shadow config   +---------------------------+
     | bn_reconf  |------------ bn_cfg_bcast ------------------>|  bn_tile x 64 (4x4x4)     |
     | registers  |                                             |  +---------+  +---------+ |
     | change FSM |<----------- bn_drain_tree -------------------|  | bn_ni   |--| router  | |
     | counters   |<----------- traversal and error pulses ------|  +---------+  +---------+ |
     +------------+                                             |   agent ports   X/Y/Z links|
                                                                +---------------------------+
```

## Features

- 4x4x4 mesh by default and 2x2x2 by parameter (`MESH_X`, `MESH_Y`, `MESH_Z`), one clock, one
  active-low asynchronous reset with a synchronized release.
- Seven-port routers with eight VCs per port (REQ, SNP phase 1, SNP phase 2 and RSP, each pre- and
  post-vertical), 4-flit buffers and 6 for RSP, a three-stage pipeline plus one link cycle, and
  residual-mask replication for multicast.
- XY, then Z in the elevator column of the destination, then XY on the post-vertical set.
- Tree, column-partition and serial multicast. The column-partition planner picks one contact per
  partition (ONE, HALF or QUAD) in a three-stage pipeline, and contacts re-inject phase-2 copies from
  a recycle queue on their own VCs.
- Line RSPs of five flits carry 64-byte lines.
- Epoch changes (STOP, LOAD, DRAIN with a sideband reduction tree and two clean sweeps, SWITCH) under
  traffic, a GO check on the shadow map, and retired vertical links that are ignored by their routers.
- 352 saturating link-traversal counters, sticky error status with the first offending node.

The specification is in `doc/`: `interface.rst` (ports, messages, timing, registers), 
`microarchitecture.rst`, `verification.rst` and `design_review.rst`. The C register header is
`sw/include/bn_noc_regs.h`.

## Directory home node

`bn_home` is the first companion block, usable alone. A home owns a slice of the line addresses,
keeps a snoop filter of the lines that caches hold, and serves the caches' MESI requests with an
invalidation protocol. It sits on one node's agent ports, issues each snoop as one SNP send with a
destination mask, so the mesh's multicast reaches up to 63 sharers at once, and counts one
acknowledgment per target. It has a memory read and write port and an APB slave.

```
  REQ rx ──> intake queue ──> transaction table (32) <──> directory pipeline D0..D4 <──> snoop filter
  (1R1W RAM, 128)             age, waits, job flags        victim choice, actions         8 ways x 256 sets
                                 │      │      │                  │
                      RSP tx <── response   memory  <──> line buffer        snoop sender ──> SNP tx
                                 sender     interface     (1R1W RAM)        (popcount = acks)
  RSP rx ──> response intake ──> acks, COMP_ACK, WB_DATA, data           APB ──> registers, error log, counters
```

- Snoop filter of `SETS` x `WAYS` entries (256 x 8 by default), each with a valid, an exclusive and
  a 64-bit holder vector, in one one-port RAM per way; lines interleaved over up to eight homes by
  the SLICE register.
- One SNP send per transaction whatever the number of holders, and the grant only after the last
  acknowledgment; a line stays busy until its grant's COMP_ACK and its memory write are in, so no
  SNP or RSP order is needed from the mesh, in every multicast mode and across epoch changes.
- 32 transaction entries, eight of them kept for back-invalidations of victims in full sets; waits
  on a busy line, a fully held set or a free entry end on the release that they wait for, with a
  release in the decision cycle counted.
- An intake queue of 64 x `MAX_OUT` requests, so REQ receive never waits on the home's own sends;
  RSP receive never waits.
- Errors answered with ERR or dropped and logged (eight kinds, first error's details), and eleven
  saturating event counters.

Its specification is `doc/home_interface.rst`, with `doc/home_microarchitecture.rst` and
`doc/home_verification.rst`; the register header is `sw/include/bn_home_regs.h`.

## Die-to-die adapter

`bn_d2d` is the second companion block, usable alone. A pair of adapters carries one link of the
mesh across a hybrid bond between two dies: each takes one router port's link on its own die and
drives and receives the bond's lanes. The logic-side ports carry the mesh's link format unchanged,
so a pair fits any Z link between two `bn_router` ports.

```
  flit in ──> TX queue ──> sender F0 ──> sender F1 ──> lane mux ──> TX lanes ══ bond ══> RX lanes
  credit in   (64, RAM)    frame, seq,   CRC           (3:1, map)                         │
  credit out <─┐           replay RAM                                      inverse mux <──┘
  flit out  <── receiver: CRC check, sequence check, ACK/NAK, syndrome ──> repair counters
                link controller: RESET, TRAIN, ACTIVE, FAILED, DOWN; voted channel, PRBS, maps
                APB ──> registers, error log, counters
```

- One 176-bit frame per cycle on 184 lanes in four groups with two spares each: the flit, one
  credit, a 6-bit sequence number, a cumulative ACK, a NAK bit and a CRC-16 whose seed and final
  inversion make all-zero and all-one frames fail.
- Go-back-N replay from a 32-entry replay buffer in a one-port RAM, a NAK holdoff, a replay timer
  and a retrain after repeated rewinds without progress; flits and credits are delivered exactly
  once and in order.
- Lane repair by a shift within each group, up to two failed lanes per group, chosen at training
  from a parallel PRBS check, firmware exclusions and per-lane repair counters fed by the CRC
  syndrome of single-bit errors; retraining under traffic without a reset.
- Training on a voted channel that counts a bit only when at most eight lanes dissent, with
  training words that carry their own CRC, FRESH handling and DOWN after a reset of the far end
  alone, which returns every credit to the local router. The reset is synchronized on both edges,
  so the lanes change only after clock edges even when a die is reset alone.
- Flit in to flit out and credit in to credit out in 4 cycles, and status flags of the epochs of
  the flits held, for a mesh that counts them in its drain detection.

Its specification is `doc/d2d_interface.rst`, with `doc/d2d_microarchitecture.rst` and
`doc/d2d_verification.rst`; the register header is `sw/include/bn_d2d_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, file lists (`bn_noc.f`, `checkers.f`), includes, bound checkers, lint waivers; the home node in `rtl/home` with its own file lists (`home.f`, `home_checkers.f`), and the adapter in `rtl/d2d` with `d2d.f` and `d2d_checkers.f` |
| `dv/` | reference model, top-level testbench and tests, unit testbenches, gate-level wrapper, mutants, coverage; the home node's reference model, testbench and mesh system test in `dv/home`, the adapter's reference model, standalone testbench and link test in `dv/d2d`, and the RAM macro models in `dv/ram` |
| `model/` | Murphi models of the drain protocol, of the home node's messages and directory pipeline, and of the adapter's link messages and replay pointers (`make model`, outside CI) |
| `formal/` | SymbiYosys jobs and their wrapper modules |
| `syn/` | synthesis and layout constraints, the layout configuration for the stock OpenROAD flow and the check of its reports |
| `tools/` | everything specific to the simulator, synthesis, layout and equivalence tools, see `tools/README.rst` |
| `sw/` | register header |

## Running

The test command is `make lint test elab mutants formal coverage`, which `.ci/run` runs after
checking the tools it needs. Test and mutants run one after the other with one job slot per core
and at most one per 5 GB of the memory that the 8 GB kept for coverage's builds leave (`JOBS`
overrides it). Beside them, lint, elab and formal run on
one core, followed by coverage on up to two of the cores that the slots leave. It prints each
target's log, exit status and run time.

| target | what it does | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file lists, the home node and the adapter at their default and a small size | yes |
| `make test` | every unit testbench and every run of `dv/tests/top_tests.txt`, `dv/home/tests/home_tests.txt`, `dv/home/tests/mesh_tests.txt`, `dv/d2d/tests/d2d_tests.txt` and `dv/d2d/link/link_tests.txt` on the simulator | yes |
| `make elab` | synthesis lint of the whole mesh at both sizes, of the home node and of the adapter at both sizes (no latch, loop, undriven or multiply driven net) | yes |
| `make mutants` | the deliberate one-line test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the tree and run against its test | yes |
| `make formal` | SymbiYosys proofs of the allocator, one router, the home node and the die-to-die adapter at a small size | yes |
| `make coverage` | line and branch coverage of `rtl/` and the plan's cover points under Verilator, the home node and the adapter reported apart from the NoC, failing below 90% or, for the home and the adapter, on an unreached cover point | yes |
| `make synth-router` | synthesis of the interior router (node 21) at 2.777 ns against the ASAP7 slow corner, failing on a negative or missing slack | no |
| `make synth-home` | synthesis of the home node at 2.777 ns against the slow corner, with its RAMs as macros, failing in the same way | no |
| `make synth-d2d` | synthesis of the adapter at 2.777 ns against the slow corner, with its RAMs as macros, failing in the same way | no |
| `make synth` | synthesis of the 4x4x4 mesh, each of the 64 tiles alone and then the top with the tiles as black boxes | no |
| `make pnr` | layout of the interior router, the whole 2x2x2 mesh and the whole home node under the stock OpenROAD flow, checked by `syn/check_layout.py` | no |
| `make pnr-noc2_hier`, `make pnr-home_units` | the same layouts of the 2x2x2 mesh and of the home node with the tiles, or the home's units, kept as modules | no |
| `make eq`, `make eq-routed` | equivalence of the synthesized, or the routed, router and 2x2x2 mesh with their RTL | no |
| `make eq-home`, `make eq-routed-home` | equivalence of the synthesized, or the routed, home node with its RTL, the RAM macros compared at their pins | no |
| `make eq-routed-noc2-tiles`, `make eq-routed-home-units` | equivalence of the hierarchical layouts with their RTL, tile by tile or unit by unit, and of the top's wiring with the tiles or units as boxes | no |
| `make gate` | `gate_mix` on the synthesized 2x2x2 netlist, four-state from X, with the check that control outputs are known after reset | no |
| `make gate-home` | the home node's `gate_mix` on its synthesized netlist in the same way | no |
| `make formal-mesh` | SymbiYosys proofs on the 2x2x2 mesh | no |
| `make formal-home` | the home node's proofs that take longer than CI allows | no |
| `make formal-d2d` | the die-to-die adapter's proofs that take longer than CI allows | no |
| `make model` | the drain protocol model, the home node's message and pipeline models and the adapter's link and pointer models | no |

`make synth` works tile by tile because a flat run would hold over 7M cells. Links and sideband
paths are split at the tile boundary, 30% of the period for the sender's clock-to-output delay and
wire and 70% for the receiver, in `syn/bn_tile.sdc` and `syn/bn_noc.sdc`, and each run times its
own side. `make pnr` lays out both designs whole, because the 2x2x2 mesh is the reduced size of the
block, and the home node whole with its RAM macros (`syn/config_home.mk`). Its port delays count
from the clock's arrival at a register of the block, since the neighbours and agents sit on the same
clock tree (`syn/bn_layout.sdc`, `syn/bn_home.sdc`). Every constraint file pairs its minimum port
delays: each output is held for 1% of the period (27.8 ps) after the clock edge, and each input
assumes no more, so the hold checks of two blocks that meet add up. The hierarchical layouts keep
each tile, or each unit of the home, as a module with its own ports, so that the equivalence
checker can prove the routed netlist piece by piece (`tools/README.rst`).

## Measured results

All figures below were measured on the release RTL unless the row says otherwise. The layout,
equivalence and gate-level rows were measured again on that RTL after the constraint files paired
their minimum port delays.

| target | requirement | measured | make target |
|---|---|---|---|
| zero-load unicast latency | exactly 4H + 4, every pair | exactly 4H + 4 for all 4,096 pairs, for REQ and for single-flit RSP; line RSPs 4H + 8 | `make test` (`latency_pairs`) |
| accepted throughput, uniform random single-flit unicast | at least 0.30 flits/node/cycle | 0.671 | `make test` (`throughput`) |
| 64-destination tree broadcast at zero load | within 48 cycles | 40 cycles from every source (reset map), 40 with column 6 riding column 7; a map with every column on column 0 takes 64, reported | `make test` (`broadcast`, `retire_column`) |
| resume after GO at 0.10 flits/node/cycle, 10% multicast | within 600 cycles | 88 cycles worst over 13 changes | `make test` (`mode_changes`) |
| unit and top-level tests | all pass | 7 unit testbenches and 40 top-level runs pass | `make test` |
| deliberate one-line test bugs | every one caught, proved equivalent or waived (at most two) | 30 rows: 27 caught, 3 proved equivalent, none waived (M22 by the snoop delivery checker) | `make mutants` |
| proofs on one router | pass | allocator and router flow unbounded, router banks at depth 9, branch marks at depth 8 | `make formal` |
| proofs on the 2x2x2 mesh | pass | multicast delivery passes at depth 24 (379 s) and with up to four receive stalls at depth 28 (523 s); the drain proof passes at depth 44, the first four cycles in which a switch can happen (439 s), and at depth 68, two sweeps further (338 s); the four reach jobs fail where they must; `noc_drain_deep` is undecided (see known issues) | `make formal-mesh` |
| line and branch coverage of `rtl/` outside `rtl/home` and `rtl/d2d` | at least 90% | 98.9% of line points (3,106 of 3,141) and 99.9% of branch points (4,293 of 4,296), each parameter set counted, at 2x2x2; 51 of 51 cover points. The shared RAM wrapper's 32-deep branch, which the adapter uses, adds 8 line points here (3,098 of 3,133 before) | `make coverage` |
| CI run | an aim of 30 minutes | 2,925 s with 3 job slots and 2 for coverage, on a clean clone of the current RTL with an empty HOME, on an otherwise idle machine of 8 cores and 24 GB, with 1.4 GB of build folders: over the aim in this run, in which every target took 1.6 to 1.9 times as long as in the run on the RTL before the last adapter change (1,713 s on the same kind of machine, with at least 4.9 GB of memory free throughout); 1,479 s for release 1.1 and 1,165 s for release 1.0 | `.ci/run` |
| interior router at 2.777 ns, ASAP7 slow corner | no negative slack | +341.7 ps, 120,215 cells, 17,770 µm², checked by the target | `make synth-router` |
| 4x4x4 mesh at 2.777 ns, slow corner | no negative slack | +6.3 ps worst (router of tile 26); every NI +35.8 ps or more, controller +1,112.6 ps, top +473.0 ps; 7,126,534 cells, 1,044,500 µm²; 1,096 s, the same figures as before the minimum port delays were paired | `make synth` |
| layout of the interior router (node 21) | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | passes: 131,718 cells, 52.9% utilization, WC setup +984.0 ps and hold +26.7 ps, BC setup +1,503.4 ps and hold +18.8 ps, 0 DRC violations, 0 unrouted nets, 142 s | `make pnr` |
| layout of the 2x2x2 mesh | as above | passes: 672,855 cells, 53.2% utilization, WC setup +397.6 ps and hold +16.3 ps, BC setup +763.8 ps and hold +12.8 ps, 0 DRC violations, 0 unrouted nets, 639 s | `make pnr` |
| equivalence of the interior router with its RTL | proved | synthesized netlist proved equal (36 s), routed netlist proved equal (62 s, the router half of `make eq-routed`) | `make eq-router`, `make eq-routed` |
| layout of the 2x2x2 mesh with the tiles kept as modules | as above | passes: 692,248 cells, 53.3% utilization, WC setup +395.7 ps and hold +26.9 ps, BC setup +763.6 ps and hold +9.8 ps, 0 DRC violations, 0 unrouted nets, 758 s | `make pnr-noc2_hier` |
| equivalence of the 2x2x2 mesh with its RTL | proved | proved on the layout that keeps the tiles as modules: each of the eight tiles (18 to 50 s) and the top's wiring with the tiles as boxes (11 s, control rule off); the flat netlists stay undecided (see known issues) | `make eq-routed-noc2-tiles` |
| synthesized 2x2x2 netlist from X | passes one top-level test, control outputs known after reset | passes `gate_mix` (443 sends, 793 of 793 copies delivered, a GO under traffic, link counters against the model) four-state from X, and every send ready, receive valid, `pready` and `pslverr` is known from the cycle after reset release; 154 s with synthesis | `make gate` |
| drain protocol model | no error | no error and liveness holds in 132,314 states (52 s) | `make model` |

### Home node

Measured on the release RTL of version 1.1. The layout, equivalence and gate-level rows were
measured again on that RTL after the constraint files paired their minimum port delays.

| target | requirement | measured | make target |
|---|---|---|---|
| zero-load latency, RD_SHARED of a line in I | REQ to memory read in at most 8 cycles, read data to RSP in at most 4 | 8 and 3 | `make test` (`home/latency`) |
| zero-load latency, RD_UNIQUE of a shared line | REQ to SNP in at most 8 cycles, last ack to RSP in at most 4 | 8 and 4 | `make test` (`home/latency`) |
| lookup rate over different sets | one lookup every two cycles | 0.523 lookups per cycle | `make test` (`home/lookup_rate`) |
| streaming RD_SHARED misses, filter with free ways | at least 0.18 line grants per cycle | 0.200 (the send side full) | `make test` (`home/stream.1`) |
| streaming with caches evicting as they fill | at least 0.15 | 0.168 (the send side full) | `make test` (`home/stream.2`) |
| streaming with a full filter | reported | 0.167, one back-invalidation per grant | `make test` (`home/stream.3`) |
| SNP sends per transaction | one | 1.000 over 1,110 snooping transactions | `make test` (`home/snoops`) |
| standalone and mesh system tests | all pass | 32 of 32 standalone runs, 4 of 4 mesh runs and 2 unit testbenches pass | `make test` |
| line and branch coverage of `rtl/home` | at least 90%, and every cover point of the home's plan | 99.6% of line points (237 of 238) and 99.8% of branch points (401 of 402), no exclusion; 66 of 66 cover points | `make coverage` |
| deliberate one-line test bugs M32 to M62 (M47 left the table with its line) | every one caught, proved equivalent or waived (at most two) | 28 caught, 2 waived (M40 and M41, reset values that no port can see, reasons in `dv/mutants/waived.txt`); all 30 run in CI | `make mutants` |
| home node at 2.777 ns, ASAP7 slow corner | no negative slack | +94.6 ps (+75 ps by the synthesis's layout estimate), 66,459 cells with 21 macros, 21,745 µm² | `make synth-home` |
| layout of the whole home node with its 21 RAM macros | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | passes: 77,779 cells, 52.1% utilization, WC setup +1,044.8 ps and hold +21.3 ps, BC setup +1,571.1 ps and hold +18.7 ps, 0 DRC violations, 0 unrouted nets, 208 s | `make pnr` (`pnr-home`) |
| layout of the home node with its units kept as modules | as above | passes: 77,939 cells, 52.1% utilization, WC setup +1,043.0 ps and hold +18.2 ps, BC setup +1,556.4 ps and hold +11.1 ps, 0 DRC violations, 0 unrouted nets, 217 s | `make pnr-home_units` |
| equivalence of the routed home node with its RTL, macros at their pins | proved | proved on the layout that keeps the units as modules: each of the 11 units (the transaction table in 202 s, every other unit within 4 s; the line buffer with the control rule off) and the top's wiring with the units as boxes; the whole synthesized and flat routed netlists are undecided (exit 2 after 2,316 s and 2,328 s, see known issues) | `make eq-routed-home-units`, `make eq-home`, `make eq-routed-home` |
| synthesized home netlist from X | passes one standalone test, control outputs known after reset | passes `gate_mix` (each request type, a back-invalidation, an error; 399 checks) four-state from X, and every control output is known from the cycle after reset release | `make gate-home` |
| proofs at 2 sets of 2 ways and 4 entries | pass, bounded proofs with their depth | unbounded: ack count floor, intake room, one lookup per set, wake-up in the cycle after a release, intake queue and snoop sender; bounded at 28 cycles: one active entry per line, acks in before completion; their reach jobs fail where they must and 10 cover states are reached (13 jobs) | `make formal` |
| longer proofs at the same size | as above | pass: one active entry per line at 32 cycles, with refused requests as well, acks at 32, memory IDs at 32, responses owed at 18; the bound on a READY entry's wait for its lookup is undecided in 1,800 s | `make formal-home` |
| protocol and pipeline models | no error | both pass: messages in 1,374,983 and 611,676 states, pipeline in 369,982, 109,948 and 202,634 states; the H1 and H2 variants fail as they must | `make model` |

### Die-to-die adapter

Measured on the current RTL of the adapter, with two adapters joined through the standalone
testbench's bond model at the default size (184 lanes in four groups of two spares, 128-bit flits).

| target | requirement | measured | make target |
|---|---|---|---|
| zero-load latency, flit in to flit out | at most 4 cycles | 4 | `make test` (`d2d/latency`) |
| zero-load latency, credit in to credit out | at most 4 cycles | 4 | `make test` (`d2d/latency`) |
| throughput per direction, credits returned at once | one flit per cycle | 1.000 each way | `make test` (`d2d/throughput`) |
| throughput at one corrupted frame in 1,000 | at least 0.95 flits per cycle | 0.988 and 0.987 | `make test` (`d2d/throughput_err`) |
| recovery after one corrupted frame | in-order delivery within 16 cycles of its arrival | 10 cycles | `make test` (`d2d/recovery`) |
| traffic after a retrain trigger | within 1,000 cycles, nothing lost, duplicated or reordered | 594 cycles, every flit once and in order | `make test` (`d2d/retrain_time`) |
| standalone, link and unit tests | all pass | 60 of 60 standalone runs, 9 of 9 link runs (two `bn_router` instances joined on their Z ports) and 6 unit testbenches pass | `make test` |
| deliberate one-line test bugs M63 to M98 (30 rows; M67, M68, M71, M72, M85 and M88 left the table, see below) | every one caught, proved equivalent or waived (at most two) | 27 caught, 2 proved equivalent (M74, M89), 1 waived (M76, reason in `dv/mutants/waived.txt`); all 30 run in CI | `make mutants` |
| adapter at 2.777 ns, ASAP7 slow corner | no negative slack | +174.5 ps (+45 ps by the synthesis's layout estimate), 38,587 cells with 7 macros, 6,691 µm² | `make synth-d2d` |
| layout of the whole adapter with its 7 RAM macros | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | passes: 40,672 cells, 52.7% utilization, WC setup +907.8 ps and hold +22.5 ps, BC setup +1,006.0 ps and hold +15.8 ps, 0 DRC violations, 0 unrouted nets, 108 s | `make pnr` (`pnr-d2d`) |
| layout of the adapter with its units kept as modules | as above | passes: 42,757 cells, 52.7% utilization, WC setup +864.2 ps and hold +47.0 ps, BC setup +988.7 ps and hold +17.1 ps, 0 DRC violations, 0 unrouted nets, 110 s | `make pnr-d2d_units` |
| equivalence of the routed adapter with its RTL, macros at their pins | proved | the whole synthesized and flat routed netlists proved equal (25 s and 30 s, control rule off), and the layout that keeps the units as modules proved unit by unit: each of the 7 units (within 4 s) and the top's wiring with the units as boxes (1 s) | `make eq-d2d`, `make eq-routed-d2d`, `make eq-routed-d2d-units` |
| proofs at the small size (8-bit flits, 4-entry replay buffer, 8-entry TX queue) | pass, bounded proofs with their depth | unbounded: exactly-once in-order delivery across corrupting channels, the acknowledgment window and one-port replay buffer, the TX queue's order, bound and credit counts, the frame CRC against up to three flipped bits; bounded: credit conservation across the pair and DOWN after a one-end reset at 16 cycles, delivery within 21 cycles once errors stop at 38; the reach job fails where it must and every cover state is reached (13 jobs, 235 s) | `make formal` |
| longer proofs at the same size | as above | pass: CRC bursts of up to 16 bits (96 s), the delivery bound at 44 cycles (492 s), the pair's credits with flits both ways and the one-end reset at 20 cycles (549 s and 266 s), two jobs side by side | `make formal-d2d` |
| line and branch coverage of `rtl/d2d` | at least 90%, and every cover point of the adapter's plan | 98.2% of line points (480 of 489) and 97.3% of branch points (734 of 754), no exclusion beyond the elaboration-only functions; 127 of 127 cover points of the plan and the bound checkers | `make coverage` |
| link message and replay pointer models | no error | both pass: link messages in 664,496, 421,760, 314,605 and 1,261,635 states (training, sequence wrap, two frames in flight, resets), pointers in 512,590, 313,097 and 1,482,116 states; the variants with the earlier training rules, a holdoff of 6 or 8 cycles or a replay timeout of 7 fail as they must, the last only on its check that the timer never expires before the first error (827,942 states without that check) | `make model` |
| synthesized adapter netlist from X | passes one standalone test, control outputs known after reset | passes `gate_mix` (traffic both ways, one corrupted frame replayed, one retrain that maps out a degrading lane; 111 checks) four-state from X, and every control output is known from the cycle after reset release | `make gate-d2d` |

M67, M68 and M88 left the mutant table because they do not build (two stop elaboration, and the
third turns a loop into one that synthesis cannot end). M71 and M72 left it with their lines, when
the sender's frame fields in F1 became data registers without reset, and M85 when a restart that
the reset already covers was removed. M93 to M98 were drawn in their place.

## Release 1.0

Version 1.0 is the 4x4x4 block with every feature listed above in RTL, wired into `bn_noc` and
exercised by the top-level tests, together with its specification, testbench, reference model,
unit testbenches, bound checkers, proofs, deliberate test bugs, drain protocol model and register
header. The 2x2x2 mesh is the same RTL with other parameters.

The figures of the results table were measured on clean clones of the release RTL with
`.ci/run`, `make synth`, `make synth-router`, `make pnr`, `make formal-mesh`, `make model`,
`make gate`, `make eq-router` and `make eq-routed`, except where a row names an earlier RTL.

| size | synthesized | laid out |
|---|---|---|
| interior router (node 21) | yes | yes, WC and BC |
| 2x2x2 mesh | yes | yes, WC and BC |
| 4x4x4 mesh | yes, tile by tile and the top with the tiles as boxes | no |

Not run or not decided for this release: a layout of the 4x4x4 mesh, a gate-level run of a routed
netlist, the equivalence of the 2x2x2 mesh with its RTL, the proof `noc_drain_deep`, and Verilator
lint and coverage of the whole 4x4x4 mesh. Each is listed under known issues.

## Release 1.1

Version 1.1 holds two blocks, each usable alone: the mesh of version 1.0, whose RTL is unchanged,
and the directory home node `bn_home` with its specification, reference model, standalone
testbench, mesh system test, unit testbenches, bound checkers, proofs, deliberate test bugs,
protocol and pipeline models and register header. The mesh system test runs four homes on the
4x4x4 mesh in every multicast mode and across epoch changes.

The home node's figures were measured on its release RTL with `.ci/run`, `make synth-home`,
`make pnr`, `make pnr-home_units`, `make eq-home`, `make eq-routed-home`,
`make eq-routed-home-units`, `make gate-home`, `make formal-home` and `make model`. The mesh's
figures are those of version 1.0, whose RTL this release keeps, together with the hierarchical
2x2x2 layout and its tile-by-tile check (`make pnr-noc2_hier`, `make eq-routed-noc2-tiles`), which
were run for this release.

| block | synthesized | laid out | proved equal to its RTL |
|---|---|---|---|
| interior router (node 21) | yes | yes, WC and BC | yes, synthesized and routed |
| 2x2x2 mesh | yes | yes, WC and BC, flat and with the tiles as modules | routed with the tiles as modules, tile by tile |
| 4x4x4 mesh | yes, tile by tile and the top with the tiles as boxes | no | no |
| home node (256 x 8 filter, 32 entries) | yes, with its RAM macros | yes, WC and BC, flat and with the units as modules | routed with the units as modules, unit by unit |

Not run or not decided for this release, besides those of version 1.0: the equivalence of the flat
home netlists, a bound on the wait of a READY entry proved for the home, and a gate-level run of a
routed home netlist. Each is listed under known issues.

## Known issues

| issue | reason |
|---|---|
| The flat 2x2x2 netlists are not proved equal to their RTL | Three runs on flat netlists ended without an answer, each on an earlier form of the NI, and none was run on the current layout: two on the synthesized netlist (598k cells), one without a named reset after 2,609 s and one with the reset at its 3,600 s budget, and one on the routed netlist with registers that no reset sets chosen after reset, at its 5,400 s budget. The layout that keeps the tiles as modules is proved tile by tile instead (`make eq-routed-noc2-tiles`). Its top is checked with the control rule off, because the checker finds no partner of its own for the reset synchronizer's `rs_sync_q`. That layout keeps about 3,670 cells whose outputs the other side of a tile port never reads, which the flat layout removes, and its hook replaces the flow's dead-logic removal, so a change in the stock flow could undo it. |
| The deep drain proof is undecided | `noc_drain_deep` (bound 72, with RSP lines and a followed message) clears cycles 0 to 41 in 11 minutes but not cycle 42 within its 30-minute limit, so `make formal-mesh` fails on it. After signal correspondence it cleared cycle 42 in 24 minutes and not cycle 43 within 50. Without RSP traffic the drain property holds to depth 68 (`noc_drain_long`), two sweeps past the first switch, and `bn_deliver_chk` and `bn_noc_chk` assert it with every class of traffic in simulation. |
| Mesh proofs stay outside CI | Reading the 2x2x2 mesh takes 6 to 10 minutes per job before any proof starts. |
| The epoch-table rule is proved at the router only | The mesh multicast jobs issue no GO, so "no flit is routed by another epoch's table" rests on `router_bank` and on `bn_router_chk.a_own_bank` and `a_own_port` in every router in simulation. |
| One proved rule has no concurrent twin | `fv_own_column`, an environment rule of the router jobs (node 0 keeps its vertical links in both banks), is not asserted in simulation. |
| The snoop delivery checker follows one snoop at a time | `bn_mcast_chk` follows one accepted snoop at a time, in turn over the sources, and stops following one whose source sends the same tag and address again. |
| Verilator cannot build or lint the whole 4x4x4 mesh | It runs out of memory (above 9 GB), so `make lint` lints the 2x2x2 mesh, one interior and one corner tile, the controller and both trees at 4x4x4 and the router, and slang lints both whole meshes. `make lint-mesh` runs the whole-mesh lint outside CI. |
| Coverage runs at 2x2x2 only | Verilator cannot build the whole 4x4x4 testbench in usable time and memory. `worked_example`, `cp_cases` and `retire_column` need 4x4x4 node IDs and are left out, so the credit reset of a retired vertical link in `bn_output_unit.v` is not covered. |
| `go_in_change` sweeps fewer delays at 4x4x4 | At 4x4x4 it lands writes only next to each state change (`+SWEEP=short`) to stay within the test time-out. The full sweep runs at 2x2x2. |
| A 4x4x4 simulation takes 3 to 4 GB | `.ci/run` sizes its job slots by memory. On a machine that is also running synthesis or layout, a test can run out of memory or past its 600 s time-out. |
| CI needs more than two cores | `.ci/run` limited to two cores (`taskset`) passed test in 2,401 s, mutants in 1,698 s and formal in 731 s, but coverage, on the one core that the job slots leave, had finished 14 of its 18 builds and 11 of its 140 runs after 65 minutes, so a two-core run would take over two hours. |
| The full-mesh synthesis margins are thin | `make synth` meets the clock by 6.3 ps in the router of tile 26 and by 35.8 ps in the NI of tile 46. Each tile is optimized as a whole, and the worst router slack of one tile moved by up to 200 ps between runs whose router RTL was the same. The layouts of the router and of the 2x2x2 mesh keep at least 390 ps of WC setup slack. |
| Synthesis joins the broadcast tree's per-tile registers | Each output of the broadcast tree drives all 64 tiles from one register (+674.1 ps at synthesis). A layout of the full mesh may need them kept apart. |
| The router is larger than the plan's estimate | 120,215 cells against about 75,000 in the plan, because each buffered bit takes about 3.6 cells (doc/microarchitecture.rst). |
| Equivalence is proved from reset | The equivalence jobs start both designs from one reset cycle. |
| Not built yet | Layout of the full 4x4x4 mesh, and a gate-level run of a routed netlist. |
| Two home mutants are waived | M40 and M41 change the reset value of a transaction entry's back-invalidation flag and source, which allocation overwrites before any reader looks at them, so no test can see them. They are waived, not proved equivalent: a proof would have to take the whole home node. |
| The mesh system test needs 6 to 8.5 GB | `dv/run_tests.sh` gives each run of `dv/home/tests/mesh_tests.txt` three job slots. Verilator cannot build it (above 12 GB), so it gives no coverage. |
| The flat home netlists are not proved equal to their RTL | `make eq-home` and `make eq-routed-home` end without an answer (exit 2) after 2,316 s and 2,328 s of a 3,600 s budget on the current netlists, because the checker finds no relation between the registers of the two designs. Earlier runs on the RTL before the last change stopped the same way after 1,663 s and 1,678 s of 2,400 s, and before that after 2,585 s and, with registers that no reset sets chosen after reset, 1,280 s. The layout with the units kept as modules is proved unit by unit. Its hook stops layout from rebuilding logic, because global placement rewrote cones of the transaction table into a form that differs from its RTL when the unit is checked alone with free inputs (19 cycles after reset). The flat layout goes through the same step, and its rebuilt logic is not proved. |
| The line buffer's unit check runs with the control rule off | The netlist builds the write data mux of the line buffer's macros from AND-OR gates, which the rule takes for a possible pulse on a macro pin. The pin is data, timed against the macro's clock at both corners. |
| The RAM macros have one timing model each | The platform's macros have no corner variants, so the WC and BC analyses of the home node read the same macro timing. |
| A READY entry's wait for its lookup has no proved bound | `home_core_wake_bound` is undecided within 1,800 s. In simulation `bn_home_tt_chk.a_offer_bound` bounds the candidates that pass an entry over, not the cycles. |
| The error log's order inside its logging window is not checked | An error may be logged up to 8 cycles after its cause, and within that window the specification leaves the order free, so `err_meet` reads the log back only where two errors, or an error and a clear, are further apart. |
| A mesh with adapters cannot count their flits in its drain detection | `bn_noc` has no adapters in its vertical links and no input for the adapters' `st_epoch_held` flags. A mesh that places `bn_d2d` pairs in its Z links must OR both ends' flags per epoch into its drain detector (doc/d2d_interface.rst, Status outputs), or a flit held through a retrain can be routed by the new epoch's table. |
| Some adapter proofs are bounded | Credit conservation across a pair and DOWN after a one-end reset are proved to 16 cycles in CI and 20 in `make formal-d2d`, and delivery after errors stop to 38 and 44 cycles. The link controller, lane repair, registers and repair counters are in no proof, and CRC detection is proved only for up to three flipped bits and bursts of up to 16. |
| The whole adapter's equivalence checks run with the control rule off | The rule finds no partner of its own for the reset synchronizer's `rs_sync_q`, which takes `rst_n` as data and has no reset, so `make eq-d2d` and `make eq-routed-d2d` turn it off, and glitches on the clears are not looked for there. The layout that keeps the units as modules is also proved unit by unit with the rule on. |
