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
| `dv/` | reference model, top-level testbench and tests, unit testbenches, mutants, coverage |
| `model/` | Murphi model of the drain protocol (`make model`, outside CI) |
| `formal/` | SymbiYosys jobs and their wrapper modules |
| `syn/` | timing constraints |
| `tools/` | everything specific to the simulator and synthesis tools, see `tools/README.rst` |
| `sw/` | register header |

## Running

The test command is `make lint test elab mutants formal coverage`, which `.ci/run` calls after checking the tools it needs.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file lists |
| `make test` | every unit testbench and every run of `dv/tests/top_tests.txt` on the simulator |
| `make elab` | synthesis lint of the whole design at both sizes (no latch, loop, undriven or multiply driven net) |
| `make synth-router` | synthesis of the interior router (node 21) at 2.777 ns against the ASAP7 slow corner |
| `make mutants` | the deliberate one-line test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the tree and run against its test |
| `make formal` | SymbiYosys proofs of the allocator and one router |
| `make formal-mesh` | SymbiYosys proofs on the 2x2x2 mesh (outside CI) |
| `make coverage` | line and branch coverage of `rtl/` and the plan's cover points under Verilator, failing below 90% |
| `make model` | the drain protocol model (outside CI) |

## Measured results

| target | requirement | measured | make target |
|---|---|---|---|
| zero-load unicast latency | exactly 4H + 4, every pair | exactly 4H + 4 for all 4,096 pairs, REQ and single-flit RSP | `make test` (`latency_pairs`) |
| accepted throughput, uniform random single-flit unicast | at least 0.30 flits/node/cycle | 0.671 | `make test` (`throughput`) |
| 64-destination tree broadcast at zero load | within 48 cycles | 40 cycles from every source (reset map) | `make test` (`broadcast`) |
| resume after GO at 0.10 flits/node/cycle, 10% multicast | within 600 cycles | 88 cycles worst | `make test` (`mode_changes`) |
| interior router at 2.777 ns, ASAP7 slow corner | no negative slack | +152.9 ps, 117,748 cells | `make synth-router` |
| unit and top-level tests | all pass | 7 unit testbenches and 36 top-level runs pass | `make test` |
| deliberate one-line test bugs | every one caught, proved equivalent or waived (at most two) | 30 rows: 26 caught, 3 proved equivalent, 1 waived (M22, reason in `dv/mutants/waived.txt`) | `make mutants` |
| proofs on one router | pass | allocator and router flow unbounded, router banks at depth 9, branch marks at depth 8 | `make formal` |
| proofs on the 2x2x2 mesh | pass | drain at depth 44 passes, multicast delivery undecided (see known issues) | `make formal-mesh` |
| line and branch coverage of `rtl/` | at least 90% | 100% of lines and branches (682 of 682 line points, 346 of 346 branches) after the exclusions of `dv/coverage/exclusions.txt`, at 2x2x2; 49 of 51 cover points | `make coverage` |
| CI run (`make lint test elab mutants formal coverage`) | an aim of 30 minutes | 25 minutes on an idle machine (`make test` 12 minutes with three jobs) | `.ci/run` |
| drain protocol model | no error | no error and liveness holds in 132,314 states | `make model` |

## Known issues

| issue | reason |
|---|---|
| Verilator cannot build or lint the whole 4x4x4 mesh | It runs out of memory (above 9 GB), so `make lint` lints the 2x2x2 mesh, one interior and one corner tile at 4x4x4 and the router, and slang lints both whole meshes. `make lint-mesh` runs the whole-mesh lint outside CI. |
| The router is larger than the plan's estimate | 117,748 cells against about 75,000 in the plan, mostly VC buffers in flops. |
| The router's synthesis margin is small | The worst path runs from a VC read pointer through allocation into another input's traversal register, with 152.9 ps of slack before layout. |
| The 2x2x2 multicast proof is undecided | `noc_mcast` of `make formal-mesh` had reached step 21 of 24 with no failure when it was stopped after 20 minutes. The drain proof passes at depth 44, and a switch with traffic in flight first becomes reachable at frame 41, so its margin is small. |
| Some proved properties have no concurrent SVA twin | The credit balance of the router job and the mesh delivery properties are checked by the scoreboard in simulation but not yet as bound assertions. |
| The same-cycle drain argument for M22 rests on reasoning | The waived mutant weakens the NI's busy term. No port-level test distinguishes it and the mesh is too large for an equivalence proof. |
| Coverage runs at 2x2x2 only | Verilator cannot build the whole 4x4x4 testbench in usable time and memory (10.8 GB and over an hour), so `make coverage` runs the unit testbenches and the top-level tests at 2x2x2. `worked_example`, `cp_cases` and `retire_column` need 4x4x4 node IDs and are left out of it. |
| Two cover points are not reached | A GO during the LOAD and SWITCH states (`c_go_in_load`, `c_go_in_switch`), which last a few cycles each. |
| Not built yet | Full-mesh synthesis (`make synth`), layout (`make pnr`), equivalence and gate-level runs. |
