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

## Layout

| folder | contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, file lists (`bn_noc.f`, `checkers.f`), includes, bound checkers, lint waivers |
| `dv/` | reference model, top-level testbench and tests, unit testbenches, gate-level wrapper, mutants, coverage |
| `model/` | Murphi model of the drain protocol (`make model`, outside CI) |
| `formal/` | SymbiYosys jobs and their wrapper modules |
| `syn/` | synthesis and layout constraints, the layout configuration for the stock OpenROAD flow and the check of its reports |
| `tools/` | everything specific to the simulator, synthesis, layout and equivalence tools, see `tools/README.rst` |
| `sw/` | register header |

## Running

The test command is `make lint test elab mutants formal coverage`, which `.ci/run` runs after
checking the tools it needs. It runs lint, elab and formal one after another beside test, mutants
and coverage, with one job slot per core and at most one per 5 GB of memory (`JOBS` overrides it),
and prints each target's log, exit status and run time.

| target | what it does | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file lists | yes |
| `make test` | every unit testbench and every run of `dv/tests/top_tests.txt` on the simulator | yes |
| `make elab` | synthesis lint of the whole design at both sizes (no latch, loop, undriven or multiply driven net) | yes |
| `make mutants` | the deliberate one-line test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the tree and run against its test | yes |
| `make formal` | SymbiYosys proofs of the allocator and one router | yes |
| `make coverage` | line and branch coverage of `rtl/` and the plan's cover points under Verilator, failing below 90% | yes |
| `make synth-router` | synthesis of the interior router (node 21) at 2.777 ns against the ASAP7 slow corner | no |
| `make synth` | synthesis of the 4x4x4 mesh, each of the 64 tiles alone and then the top with the tiles as black boxes | no |
| `make pnr` | layout of the interior router and of the whole 2x2x2 mesh under the stock OpenROAD flow, checked by `syn/check_layout.py` | no |
| `make eq`, `make eq-routed` | equivalence of the synthesized, or the routed, router and 2x2x2 mesh with their RTL | no |
| `make gate` | `gate_mix` on the synthesized 2x2x2 netlist, four-state from X, with the check that control outputs are known after reset | no |
| `make formal-mesh` | SymbiYosys proofs on the 2x2x2 mesh | no |
| `make model` | the drain protocol model | no |

`make synth` works tile by tile because a flat run would hold over 7M cells. Links and sideband
paths are split at the tile boundary, 30% of the period for the sender's clock-to-output delay and
wire and 70% for the receiver, in `syn/bn_tile.sdc` and `syn/bn_noc.sdc`, and each run times its
own side. `make pnr` lays out both designs whole, because the 2x2x2 mesh is the reduced size of the
block. Its port delays count from the clock's arrival at a register of the block, since the
neighbours and agents sit on the same clock tree (`syn/bn_layout.sdc`).

## Measured results

All figures below were measured on the current RTL unless the row says otherwise.

| target | requirement | measured | make target |
|---|---|---|---|
| zero-load unicast latency | exactly 4H + 4, every pair | exactly 4H + 4 for all 4,096 pairs, for REQ and for single-flit RSP; line RSPs 4H + 8 | `make test` (`latency_pairs`) |
| accepted throughput, uniform random single-flit unicast | at least 0.30 flits/node/cycle | 0.671 | `make test` (`throughput`) |
| 64-destination tree broadcast at zero load | within 48 cycles | 40 cycles from every source (reset map), 40 with column 6 riding column 7; a map with every column on column 0 takes 64, reported | `make test` (`broadcast`, `retire_column`) |
| resume after GO at 0.10 flits/node/cycle, 10% multicast | within 600 cycles | 88 cycles worst over 13 changes | `make test` (`mode_changes`) |
| unit and top-level tests | all pass | 7 unit testbenches and 40 top-level runs pass | `make test` |
| deliberate one-line test bugs | every one caught, proved equivalent or waived (at most two) | 30 rows: 27 caught, 3 proved equivalent, none waived (M22 by the snoop delivery checker) | `make mutants` |
| proofs on one router | pass | allocator and router flow unbounded, router banks at depth 9, branch marks at depth 8 | `make formal` |
| proofs on the 2x2x2 mesh | pass | multicast delivery passes at depth 24 (501 s); with up to four receive stalls it passed at depth 28 before the registered buffer front, and the reach jobs failed where they must; the deep drain job is undecided (see known issues) | `make formal-mesh` |
| line and branch coverage of `rtl/` | at least 90% | 98.9% of line points (3,087 of 3,122) and 99.9% of branch points (4,249 of 4,252), each parameter set counted, at 2x2x2; 51 of 51 cover points | `make coverage` |
| CI run | an aim of 30 minutes | 2,570 s with 3 job slots and 1,847 s with 4, each on a machine that was also running synthesis, layout or proofs (see known issues) | `.ci/run` |
| interior router at 2.777 ns, ASAP7 slow corner | no negative slack | +433.1 ps, 119,663 cells, 17,735 µm² | `make synth-router` |
| 4x4x4 mesh at 2.777 ns, slow corner | no negative slack | -75.0 ps in the NI of tile 55 (see known issues); every router +166.8 ps or more, controller +1,112.6 ps, top +473.0 ps; 7,130,228 cells, 1,044,578 µm²; 51 minutes | `make synth` |
| layout of the interior router (node 21) | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | passes: 129,700 cells, 52.8% utilization, WC setup +1,067.2 ps and hold +75.6 ps, BC setup +1,525.8 ps and hold +34.4 ps, 0 DRC violations, 0 unrouted nets, 466 s | `make pnr` |
| layout of the 2x2x2 mesh | as above | passes: 658,956 cells, 52.6% utilization, WC setup +387.8 ps and hold +37.0 ps, BC setup +749.0 ps and hold +22.0 ps, 0 DRC violations, 0 unrouted nets, 1,351 s | `make pnr` |
| equivalence of the interior router with its RTL | proved | synthesized netlist proved equal (127 s), routed netlist proved equal (80 s) | `make eq-router`, `make eq-routed` |
| equivalence of the 2x2x2 mesh with its RTL | proved | undecided: no answer within the 3,600 s budget on the synthesized netlist (see known issues) | `make eq-noc` (before the registered buffer front) |
| synthesized 2x2x2 netlist from X | passes one top-level test, control outputs known after reset | passes `gate_mix` (443 sends, 793 of 793 copies delivered, a GO under traffic, link counters against the model) four-state from X, and every send ready, receive valid, `pready` and `pslverr` is known from the cycle after reset release; 4.8 minutes with synthesis | `make gate` |
| drain protocol model | no error | no error and liveness holds in 132,314 states | `make model` |

## Known issues

| issue | reason |
|---|---|
| The NI's snoop send path misses the clock in one tile of the full mesh | In tile 55 the path from `snp_tx_mask` through the empty-mask test and the injection arbitration into `snp_tx_ready` is 75.0 ps late (`make synth`), so `make synth` exits 1. The agent port gets 30% of the period on each side and the path between them is combinational. The same path sets the layout estimate in most tiles and was the worst path of an earlier 2x2x2 layout. The ports must change so that the send readies no longer depend on the mask, without adding latency from acceptance. |
| Equivalence of the 2x2x2 mesh is undecided | Two runs on the synthesized netlist (598k cells) ended without an answer: one without a named reset after 2,609 s, one with the reset named at its 3,600 s budget. The routed 2x2x2 netlist was not checked. The router alone is proved equal in both forms. |
| Most mesh proofs predate the registered buffer front | Of `make formal-mesh`, only `noc_mcast` was rerun after each VC buffer's front fields moved into flops. The other mesh jobs were last run before that change. The router proofs of `make formal` were rerun after it. |
| The deep drain proof is undecided | `noc_drain_deep` (bound 72, with RSP lines) finished cycles 0 to 40 in 40 s, but cycle 41, the first in which a switch is possible, did not finish in 11 minutes, so `make formal-mesh` fails on it. `noc_drain` at depth 44 passed with the earlier wrapper and was not rerun after the wrapper's changes, which keep the logic. |
| Mesh proofs stay outside CI | Reading the 2x2x2 mesh takes 6 to 10 minutes per job before any proof starts. |
| The epoch-table rule is proved at the router only | The mesh multicast jobs issue no GO, so "no flit is routed by another epoch's table" rests on `router_bank` and on `bn_router_chk.a_own_bank` and `a_own_port` in every router in simulation. |
| Some proved properties have no concurrent twin | `fv_other_classes_quiet` of the multicast job and `fv_own_column`, an environment rule of the router jobs. `fv_switch_delivered` has a partial twin (`bn_mcast_chk.a_mcast_done_at_switch`). |
| The snoop delivery checker follows one snoop at a time | `bn_mcast_chk` follows one accepted snoop at a time, in turn over the sources, and stops following one whose source sends the same tag and address again. |
| Verilator cannot build or lint the whole 4x4x4 mesh | It runs out of memory (above 9 GB), so `make lint` lints the 2x2x2 mesh, one interior and one corner tile, the controller and both trees at 4x4x4 and the router, and slang lints both whole meshes. `make lint-mesh` runs the whole-mesh lint outside CI. |
| Coverage runs at 2x2x2 only | Verilator cannot build the whole 4x4x4 testbench in usable time and memory. `worked_example`, `cp_cases` and `retire_column` need 4x4x4 node IDs and are left out, so the credit reset of a retired vertical link in `bn_output_unit.v` is not covered. |
| `go_in_change` sweeps fewer delays at 4x4x4 | At 4x4x4 it lands writes only next to each state change (`+SWEEP=short`) to stay within the test time-out. The full sweep runs at 2x2x2. |
| The CI time was not measured on an idle machine | Both full runs of `.ci/run` shared the machine with synthesis, layout or proofs: 1,847 s with 4 job slots and 2,570 s with 3. |
| A 4x4x4 simulation takes 3 to 4 GB | `.ci/run` sizes its job slots by memory. On a machine that is also running synthesis or layout, a test can run out of memory or past its 600 s time-out. |
| Synthesis joins the broadcast tree's per-tile registers | Each output of the broadcast tree drives all 64 tiles from one register (+674.1 ps at synthesis). A layout of the full mesh may need them kept apart. |
| The router is larger than the plan's estimate | 119,663 cells against about 75,000 in the plan, because each buffered bit takes about 3.6 cells (doc/microarchitecture.rst). |
| The router testbench prints errors before reset | `dv/unit/router` prints 40 "credit beyond the buffer depth" lines at cycle 0, before reset ends, and still passes. |
| Equivalence is proved from reset | The equivalence jobs start both designs from one reset cycle. |
| Not built yet | Layout of the full 4x4x4 mesh, and a gate-level run of a routed netlist. |
