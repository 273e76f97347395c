# Kolwezi-RTR

Release 1.1 (git tags `1.1` and `1.0.1`, on one commit): the router with its
changes after release 1.0, and its link layer `kz_link`. The tree after that
release holds mends of both blocks (egress after a disable, a registered egress
output, reset-gated credits and ingress TREADY, four link-layer transmitter and
controller faults) and new port budgets, laid out again; they are not yet part
of a release. The all-reduce engine `kz_ar` is in the repository but not yet
part of a release.

Kolwezi-RTR is a seven-port, fault-tolerant adaptive router for a 3D-torus
chip-to-chip fabric of up to 4,096 nodes (16-ary 3-cube), written in
SystemVerilog. It moves 128-bit flits over an adaptive and an escape virtual
channel per port plus a one-slot control lane, recovers from deadlock over
up*/down* escape routes, and keeps two table banks so that firmware can load a
new table epoch while the old one is in use.

The repository also holds the router's companion block, the flit-mode link
layer `kz_link`, which sits at each end of a cable and faces one router network
port. It is described under [Link layer](#link-layer) below. The third block is
the in-network all-reduce engine `kz_ar`, which sits at every node between the
accelerator and the router's local port, described under
[All-reduce engine](#all-reduce-engine).

```
                +----------------------------------------------------------------+
   APB4 ------->| kz_regs ----- kz_reconfig_ctrl ---- kz_route_table             |
   irq_o <------| (counters,    (banks, epochs,      (2 x 4,096 x 18 SRAM,      |
                |  event FIFO)   resident counts)     dead-node bitmap)          |
                |    |                                       |                   |
                | kz_mailbox                          kz_route_lookup            |
                | (control messages,                         |                   |
                |  fault reports)                            |                   |
   X+ X- Y+ --->| kz_input_port x7 ------+---------- kz_allocator --------+      |
   Y- Z+ Z-     |  (16 adaptive, 10      |          (VC + switch, drain, |      |
                |   escape, 1 control,   |           deadlock detector)  |      |
   AXI-Stream ->|   kz_route_minimal)    +--------> kz_crossbar -> kz_output_port x7 --> X+ .. Z-
   ingress      |  kz_local_if ingress (throttle, reinjection)          |      |
                |  kz_local_if egress <----------------------------- port 0    --> egress
                +----------------------------------------------------------------+     AXI-Stream
```

## Features

The table below lists what the router of this release contains. Every feature
of the specification is built.

| Feature | State |
|---|---|
| Seven ports, 128-bit flits, adaptive (16), escape (10) and control (1) lanes with per-lane credits | built |
| Minimal fully adaptive routing with programmable radix per dimension | built |
| Detour table inside fault regions, up*/down* escape tables, two banks with epochs | built |
| Deadlock recovery onto the escape lane by blocked-head threshold and hop budget | built |
| Dead-node bitmap with discard at lookup and at ingress | built |
| Link hold and settle timing for link_up skew, per-port ready output | built |
| Link faults: poisoned tail on a receive-side drop, drain latched per packet on a transmit-side drop, rerouting of heads that have not left and of waiting heads whose last live output drops, lost escape paths ejected | built |
| Retire with resident and event counters per bank for the drain check, escape timeout during an epoch change, escape heads bound to their bank at arrival | built |
| Control messages with a mailbox per node, hop-by-hop hardware relay (optional), fault reports to a firmware node | built |
| AXI4-Stream ingress (cut-through, first-beat framing, throttling during an epoch change, reinjection) and egress (store-and-forward per lane, reinjection tag and cause) | built |
| APB4 registers, bank commands, table and bitmap ports, counters by cause, event FIFO, interrupt | built |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, file lists `rtl/kz_router.f` (router), `rtl/kz_link.f` (link layer, in `rtl/linklayer`) and `rtl/kz_ar.f` (all-reduce engine, in `rtl/allreduce`) |
| `dv/` | unit testbenches (`dv/unit`), network testbench (`dv/tb`), link layer testbench (`dv/link`), all-reduce engine testbench and reference model (`dv/ar`), gate-level tests (`dv/gate`), coverage (`dv/cov`), mutants, test inputs |
| `doc/` | interface specification, microarchitecture, design review, epoch protocol, test plan, the link layer's interface specification, microarchitecture, replay model and test plan (`doc/link_*.rst`), and the all-reduce engine's (`doc/ar_*.rst`) |
| `model/` | Murphi models of the table-epoch protocol and of the link replay protocol |
| `formal/` | SymbiYosys proofs and their harnesses, and the equivalence proofs of mutants (`formal/equiv`) |
| `syn/` | timing constraints, layout settings for ASAP7 (`syn/asap7`) and the layout report reader |
| `sw/include/` | C register headers of the router, the link layer and the all-reduce engine |
| `tools/` | everything that names the team's tools; see `tools/README.rst` |

## Running

The test command is `make ci`. It runs lint (Verilator and slang on the three
router builds, the link layer and the all-reduce engine), the synthesis lint
(`elab`), the unit, network, link layer and all-reduce engine tests in the
simulator, the mutants, the formal proofs (`make formal`) and coverage (`make
coverage`, which also runs every router network test of `make test-net` in
Verilator), and ends with one summary. `make synth` synthesizes and times the full router
(`make synth SYNTH_SEED=n` with another synthesis seed), `make perf` runs the
network measurements, `make test-net-long` the longer network runs, and `make
model` the Murphi models. `make test-link` runs the link layer's tests alone,
`make perf-link` its measurements and `make synth-link` synthesizes and times
it. `make pnr`, outside CI, lays out the whole router
flat on ASAP7 and checks it: layout to GDS with both corners timed, equivalence
of the routed netlist to the RTL, and two gate-level runs of the synthesized
netlist (`tools/README.rst` lists the steps and the tool that runs each).
`make pnr-link` does the same for the link layer. `make test-ar` runs the
all-reduce engine's own tests, `make perf-ar` its measurements and `make
synth-ar` synthesizes and times it; its tests on the router network are part of
`make test-net` and `make test-net-long`.

The three builds are the full router, the build without the detour table
(`KZ_DETOUR_TABLE=0`) and the build without the hardware control relay
(`KZ_CONTROL_RELAY=0`).

## Measured results

Each figure below names the make target that measured it. After release 1.0
the router gained three changes: a parked route for heads whose route has no
live port, routed again after a link rise or a commit (design review E2), a
fairness bound for adaptive packets that hold an output lane, and a registered
bank-state compare at the input ports. After release 1.1 it gained three more:
egress closes and drops a packet cut when port 0 stops, egress drives its
stream from an output register (one more cycle of egress latency), and the
credits and ingress TREADY are gated with the reset at the pins. The layout,
equivalence, gate-level, synthesis, coverage, formal and mutant rows were
measured on the current tree, and so were the rows of `make test-net`, read
from the logs of the final CI run (the same figures as in release 1.1 except
the fault sequence and the engine's network runs, whose cycle counts move with
the extra egress cycle). `make perf` and `make test-net-long` were not run on
the current tree and did not run to their end on release 1.1 (see the known
issues), so their rows come from release 1.1's runs. Simulation figures are from the team
simulator with fixed seeds, on 4x4x1 (z links absent) or 4x4x4 as stated.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Zero-load head latency per hop, outside a fault region | 4 cycles | 4 cycles on all 62 hops of 4x4x1 and all 99 of 4x4x4 | `make test-net` (`latency`), `make test-net-long` (`latency_3d`) |
| Zero-load head latency per hop, inside a fault region | 5 cycles | 5 cycles on all 7 table hops, 4 on the 66 minimal hops (4x4x1, one failed link) | `make test-net` (`latency_region`) |
| Accepted throughput, 4x4x4 uniform random, 1 to 9 flits, no fault | at least 0.5 flits/node/cycle | 0.506 at 0.5 offered | `make perf` (`throughput_target`) |
| Accepted throughput, 4x4x4, one failed link at fault distance 1 | at least 0.4 | 0.506 at 0.5 offered | `make perf` (`throughput_fault_target`) |
| Accepted throughput, 4x4x4, one link at fault distance 1 failed at run time | at least 0.4 | 0.506 at 0.5 offered | `make perf` (`throughput_runtime_fault`) |
| Target run, 4x4x4, 0.3 flits/node/cycle, one link failing at a random cycle | no loss beyond truncated and dead-node packets, no duplicate, drained within 20,000 cycles | link failed at cycle 2,782, firmware learned it from the router's fault report, last commit 4,773 cycles and retire 5,419 cycles after the failure, 28,494 packets delivered, 120 ejected for reinjection and reinjected, one packet drained at the failure, nothing else lost. The run printed these figures and TEST PASSED, and the simulator then started it again after an internal fault, so the make rule has no verdict | `make test-net-long` (`fault_target_3d`) |
| Same run with a node dying at a random cycle | as above | node died at cycle 2,822, last commit 5,170 cycles and retire 5,804 cycles later, 30,018 packets delivered, 425 ejected for reinjection, one packet truncated, 355 packets to the dead node discarded, nothing else lost | `make test-net-long` (`dead_node_runtime_3d`) |
| Faults one after another under 0.3 load, full firmware loop, 4x4x1 | as above, epoch number wrapped | 5 faults (three links down, one node death, one link back up) and 12 changes without a fault, 17 changes in all with one wrap of the epoch number, 6,835 packets delivered, nothing lost beyond cut packets and packets to the dead node, no failed drain check | `make test-net` (`fault_sequence`) |
| Same on 4x4x4 | as above | 6 faults (four links down, one node death, one link back up) and 14 changes without a fault, 20 changes with one wrap, 105,807 packets delivered, no failed drain check | `make test-net-long` (`fault_sequence_3d`) |
| Epoch switch without a fault, under traffic (4x4x1) | no loss, no port stalled over 64 cycles | nothing lost, longest ingress stall 0 cycles, longest head wait at a hop 12 cycles, change done in 178 cycles | `make test-net` (`epoch_switch`) |
| Back-to-back one-flit packets on one lane | 1 flit/cycle | 1 flit/cycle on 4-cycle links, 0.90 on 6-cycle links (credit loop 2L + 6 = 18 cycles for 16 slots) | `make test-net` (`back_to_back`) |
| One adaptive lane, 9-flit packets, one hop | 16 flits per credit loop | 1.000 flits/cycle on 4-cycle links, 0.900 on 6-cycle links | `make test-net` (`lane_rate_adaptive_l4`, `lane_rate_adaptive_l6`) |
| One escape lane, 5-flit packets, one hop to the far end as their destination (no table lookup there), 6-cycle links | 10 flits per credit loop (design review R12) | 0.556 flits/cycle | `make test-net` (`lane_rate_escape_l6`) |
| Waiting adaptive head whose only live output drops while another minimal link is up | leaves by the live link, well before the threshold | left on Y+ 6 cycles after X+ dropped (threshold 1,000) | `make test-net` (`reroute_waiting_head`) |
| Region head whose detour set lost its last live port, recovery off (threshold 0) | leaves when a port of its set comes back or new tables give it one | left 57 cycles after Y+ came back (bound 59: hold, settle, credit return); left 7 cycles after the commit of new tables while Y+ stayed down (bound 10) | `make test-net` (`region_head_link_back`, `region_head_commit`) |
| Adaptive packet holding an output lane under saturating escape traffic through its input | finishes, wait bounded | longest gap between its flits 3 cycles (bound 18) | `make test-net` (`adaptive_under_escape`) |
| Control lane on a 6-cycle link | one flit per credit round trip | 0.0588 flits/cycle with the relay, 0.0714 without | `make perf` (`control_lane`, `control_lane_norelay`) |
| One-flit packets, every router of 4x4x1 inside a fault region | documented limit | 0.404 accepted at 0.4 offered, 0.434 at 0.45, 0.446 at 0.5 | `make perf` (`region_one_flit`) |
| Injection gap during an epoch change, THROTTLE_GAP 20 | 20 cycles | 20 cycles between new packets, 1 cycle between reinjected ones | `make test-net` (`epoch_throttle`) |
| Layout, ASAP7, 533 MHz (1.876 ns), whole router flat, after extraction | no negative setup or hold slack at the slow (WC) and fast (BC) corners, every net routed, no router DRC violation | setup +58.2 ps (WC) and +248.2 ps (BC), hold +48.6 ps (WC) and +10.4 ps (BC), no failing endpoint, 0 unrouted nets, 0 DRC violations | `make pnr` |
| Boundary paths of the layout, worst slack at WC / BC | no negative slack | input to register: setup +145.9 / +525.2 ps, hold +70.0 / +53.2 ps; register to output: setup +233.6 / +753.9 ps, hold +319.6 / +136.9 ps; input to output: setup +68.4 / +248.2 ps, hold +291.6 / +136.6 ps; reset to output: setup +58.2 / +520.4 ps, hold +536.9 / +220.4 ps | `make pnr` |
| Layout size | | 242,538 cells without fill and tap cells (47,683 registers, 2 SRAM macros), 40,841 um2, 44% utilization, layout 388 s on six cores | `make pnr` |
| Equivalence of the routed netlist to the RTL, table macros compared at their pins | proved, exit 0 | equivalent (exit 0), macros compared at their pins, about 5 minutes | `make pnr` |
| Gate-level tests of the synthesized netlist | one network test with a netlist node, every control output known from the first clock in reset | `gate_network` (uniform load with a failed link on 4x4x1, node 14 as netlist, 1,940 packets delivered, nothing lost) and `gate_reset` pass | `make pnr` |
| Synthesis, ASAP7 slow corner, 1.876 ns, ideal clocks | no negative slack (150 ps was the project's margin goal for layout) | worst setup slack -17.0 ps (seed 0, one endpoint, see the known issues), +68.8 ps (seed 1), +44.3 ps (seed 2) | `make synth`, `make synth SYNTH_SEED=1`, `SYNTH_SEED=2` |
| Cells and area after synthesis | | 205,690 cells (47,683 registers, 2 SRAM macros), 37,298 um2 (seed 0) | `make synth` |
| Line and branch coverage of `rtl/`, full build | at least 90% each | lines 99.3% (1,893 of 1,906), branches 97.3% (649 of 667), over the unit testbenches of seven units and every network test of `make test-net` in Verilator, with the exclusions of `dv/cov/exclusions.txt` | `make coverage` |
| Cover points of the test plan | each hit or listed with a reason | 155 of 170 bins hit, the other 15 listed in `dv/cov/points/known.txt` with their reasons (8 cannot occur, 7 are reachable but not hit, see the known issues) | `make coverage` |
| Formal proofs | proved, or bounded with the depth stated | 17 jobs pass: 13 proofs (input lane credits, order at depth 2 and what it shows, output port credit bounds, allocator exclusive ownership, switch allocator fairness (a firm adaptive request that keeps its output is granted within 22 cycles), reconfiguration controller bank rules and drain check, escape lookup by its own bank, mailbox receive FIFO, event FIFO) and 4 bounded checks (input lane order at depth 4 to 15 cycles, held heads to 14, switch order to 7, progress to 12) | `make formal` |
| Mutants | each killed, or proved equivalent, at most two waived | 82 rows, 50 in the router, 17 in the link layer and 15 in the all-reduce engine, every row run: 77 killed, four proved equivalent (M33, M56 and M73 with eqy, M78 with a SymbiYosys miter), one waived with a reason (M53). Ten rows whose lines were rewritten came back on the lines that now do their jobs (M06, M09, M12, M14, M15, M21, M23, M28, M51, M64); M10 stays out, see `doc/verification.rst` | `make mutants` |

The layout is timed after extraction of the routed wires, with propagated
clocks. The reset is timed from clock tree synthesis on, once placement has
buffered it: its release for recovery and removal at every flop, and its
assertion through the flops' clear-to-output arcs to the outputs. Port budgets
are in `syn/kz_router.sdc`: 400 ps on each side of a register-to-register
crossing, the local port's round trips with the all-reduce engine split between
the two blocks (ingress TUSER at 900 ps, TREADY at 1,300 ps, TDATA at 1,300 ps;
egress TREADY at 900 ps), the credits at 1,300 ps, and minimum delays of 100 ps
on ports between the project's blocks and 40 ps on APB. The layout figures
replace the synthesis margin as the timing sign-off: the 150 ps synthesis
margin was a goal for layout headroom, and the layout closes with +58.2 ps at
the slow corner, on the reset's assertion into APB read data; the worst
register-to-register path has +199.0 ps. The hold margin at the fast corner is
thin (+10.4 ps, into a table macro's write data). `make pnr` synthesizes again
with the settings of `make synth`, except that every register stores the value
of its source and never its complement, as the equivalence check needs
(207,024 cells, +41.8 ps with ideal clocks). The equivalence proof counts an
unknown value of the RTL as a don't-care, because reads past the end of the
ten-entry FIFOs are unknown in the RTL, so the proof says nothing of those
reads.

Synthesis figures use ideal clocks and wires by fan-out. At seed 0 one path
fails by 17.0 ps: from input port 0's bank binding through the lookup
arbitration into input port 2's lookup candidate register (class R7, 21 cells).
Neither unit changed after release 1.1, whose seed 0 had +0.6 ps on another
path (an output port's credit count through the allocation), and seeds 1 and 2
meet with +68.8 and +44.3 ps, so the loss is taken as seed variation, which has
not been shown. The layout closes the same logic with +199.0 ps between
registers at the slow corner.

### Changes of the fault sequence

The fault sequence runs the whole firmware loop for each change: the router's
fault report reaches the firmware node as a control message, the firmware reads
it from the mailbox, computes the tables, writes only the entries that differ
from the free bank's own last contents, arms, commits, runs the two-pass drain
check and retires the old bank. Cycles count from the fault (or from the start
of a change without a fault). The table gives the 4x4x1 run of `make test-net`
(`fault_sequence`). The first change waits while the firmware node reads the
routers' bring-up reports, and the node death includes the 512 cycles the
firmware waits before it takes a router in reset as dead. A change without a
fault writes the entries in which the free bank differs from the current
tables, which is none once both banks hold the same tree.

| Change | Epoch | Cause | Start cycle | To last commit | To retire | Table entries written |
|---|---|---|---|---|---|---|
| 1 | 1 to 2 | link down | 590 | 971 | 1,137 | 256 |
| 2 | 2 to 3 | no fault | 1,871 | 106 | 269 | 34 |
| 3 | 3 to 4 | no fault | 2,204 | 7 | 170 | 0 |
| 4 | 4 to 5 | no fault | 2,438 | 7 | 170 | 0 |
| 5 | 5 to 6 | link down | 2,674 | 231 | 398 | 150 |
| 6 | 6 to 7 | no fault | 3,216 | 106 | 270 | 150 |
| 7 | 7 to 8 | no fault | 3,566 | 7 | 170 | 0 |
| 8 | 8 to 9 | node death | 3,798 | 799 | 962 | 51 |
| 9 | 9 to 10 | no fault | 4,920 | 128 | 284 | 51 |
| 10 | 10 to 11 | no fault | 5,268 | 9 | 166 | 0 |
| 11 | 11 to 12 | no fault | 5,514 | 7 | 161 | 0 |
| 12 | 12 to 13 | link down | 5,739 | 280 | 436 | 31 |
| 13 | 13 to 14 | no fault | 6,319 | 102 | 257 | 31 |
| 14 | 14 to 15 | no fault | 6,656 | 10 | 164 | 0 |
| 15 | 15 to 0 | link back up | 6,887 | 257 | 412 | 23 |
| 16 | 0 to 1 | no fault | 7,459 | 68 | 221 | 23 |
| 17 | 1 to 2 | no fault | 7,760 | 10 | 169 | 0 |

The 4x4x4 run (`make test-net-long`, `fault_sequence_3d`) made 20 changes with
one wrap of the epoch number: four links down, one node death and one link
back up, each with a later change without a fault. The first change took 6,442
cycles to its last commit and 7,085 to its retire, because of the bring-up
reports. Later link changes took 625 to 650 cycles to the last commit and
1,261 to 1,297 to the retire, and the node death 1,309 and 1,945.

CI (`.ci/run`, which calls `make ci`) runs lint and the synthesis lint on the
three router builds, the link layer and the all-reduce engine, the unit
testbenches, every test of `make test-net` (the router's, the link-layer
builds' and the engine builds' on 4x4x1), the 70 link tests of `make
test-link` and the 70 engine tests of `make test-ar` in the simulator, the
router's network tests, the link tests and the unit testbenches in Verilator
for coverage, the formal jobs and the mutants. On a clean clone of the tree
before this paragraph was last changed, it took 28 minutes 59 seconds
(1,739 s) on eight cores with nothing else running, within the half hour
aimed at. The longest step is the proof of mutant M56, which took 27 minutes
22 seconds and starts first. Its summary counted 395 results passed and none failed, and the mutant
runs printed 82 rows, 77 killed, 4 proved equivalent, none survived and 1
waived.

## Known issues

Every feature of the specification is built, and no known defect corrupts data
or hangs the router in its specified configuration. The items below are missed
figures, limits and weaknesses.

Tests that fail:

- None in CI: every test of `make test-net`, `make test-link` and `make
  test-ar` passes in the simulator, and every network and link test that
  coverage runs passes in Verilator. The link-layer network tests also pass in
  Verilator (`make test-net-verilator`).
- `reinject_load_3d` (`make test-net-long`, 4x4x4 at 0.4 flits/node/cycle)
  passed in the run of the previous landing, with 93 packets dropped by the
  user model's full reinjection store, all of them lost-path ejections from the
  old tables (2,069 lost-path ejections and 55 timeouts). Every such ejection
  was checked against the table entries the router was loaded with and its link
  pins. Details are in "Kolwezi-RTR verification", section "Reinjection under
  load". It was not run again on this release (below).

Missed targets and checks not run in full:

- `make test-net-long` did not run to its end on this release, because the
  4x4x4 runs take 3 to 4.5 GB each and ran at a few simulated cycles per second
  on a shared machine. Passed: `uniform_3d_long` (102,524 packets delivered,
  none lost), `uniform_3d_fault`, `recovery_3d`, `latency_3d`,
  `reset_traffic_3d`, `reset_one_3d`, `fault_drop_3d`, `fault_drop_escape_3d`,
  `link_skew_3d`, `dead_node_runtime_3d`, `fault_sequence_3d`,
  `link_direction_death`, `link_reset` and `link_lane_x1`. `fault_target_3d`
  printed its figures and TEST PASSED, and the simulator then started the run
  again after an internal fault and had not ended after 69 minutes, so it has
  no verdict. `link_lane_death_3d` and `link_bit_errors_3d` were stopped
  unfinished. Not started: `link_cable_death_3d`, `epoch_switch_3d`,
  `epoch_second_fault_3d`, `epoch_root_fault_3d`, `control_messages_3d`,
  `reinject_load_3d`, `two_epoch_ring_3d`, `epoch_throttle_3d`,
  `stale_arm_after_reset_3d`, `reinject_load_heavy`,
  `norelay_control_messages_long` and the engine's 4x4x4 tests.
- `make perf` did not run to its end. Its target rows above (`throughput_target`,
  `throughput_fault_target`, `throughput_runtime_fault`), latency, the epoch
  switch, the control lane, the lane rates, the one-flit region sweep,
  `fault_sequence`, `link_uniform` and `link_latency_2d` ran. The two
  throughput sweeps from 0.1 to 1.2 offered were stopped after 0.3 and 0.1
  (about 3,100 cycles a point), so no saturation point was measured;
  `link_latency_3d` was stopped, and `node_death`, `fault_target` and the
  simulation-speed entries were not run.
- `make synth` misses by 17.0 ps at seed 0 (one endpoint, a lookup
  arbitration path of RTL unchanged since release 1.1) and meets at seeds 1 and
  2. The path was not changed in the RTL; the layout, which is the timing
  sign-off, closes it.
- The router's layout closes with +10.4 ps of hold slack at the fast corner
  (+26.8 ps in release 1.0, +6.2 ps in release 1.1), and +58.2 ps of setup
  slack at the slow corner on the reset's assertion into APB read data (+140.4
  ps in release 1.1, when the assertion was not timed and the local port had
  400 ps on each side).
- `make test-net-long` and `make perf` were not run on the tree after release
  1.1. Its changes touch port 0's egress (one more cycle of latency to the
  user, no change to its rate) and the pins in reset, so the rows of those two
  targets come from release 1.1 as stated above.
- The first layout with the reset's assertion timed missed setup at the slow
  corner by 154 ps (credits and ingress TREADY behind a reset tree of about
  670 ps) and by 63 ps on inputs behind long hold-repair chains. The credits
  and ingress TREADY are now gated with the reset at the pins, with the paths
  through the flops behind them left out of timing (`syn/kz_router_reset.sdc`),
  and the ports between the project's blocks assume 100 ps of hold instead of
  40 ps. The reset tree itself is still about 670 ps deep, so any new output
  that comes through logic behind reset flops will need the same gate.
- The escape-lane case of a packet cut in egress by a disable is covered by the
  local interface's unit testbench (`unit_local_if`); the network tests
  `egress_disable` and `egress_disable_hang` cut it on the adaptive lane only,
  because the network testbench cannot hold a packet on the escape lane at
  port 0 without forced recovery.
- Coverage runs the unit testbenches of seven units and every network test of
  `make test-net` on 4x4x1, and `uniform_3d` on 4x4x4. The unit testbenches of
  the allocator, the input port and the registers are left out, because
  Verilator takes many minutes to build them (their tasks are copied into every
  caller). The network tests run all three units. The reduced builds have no
  lines of their own in Verilator's data, so their check is met trivially; their
  own runs give 95.2% of lines and 88.7% of branches (no detour table) and
  97.1% and 90.9% (no relay).
- Several formal properties are bounded rather than proved at the sizes used:
  input lane order at depth 4 (15 cycles), the output port's held-head count
  (14 cycles), the allocator's switch order (7 cycles) and its progress bound
  (a head with a live output and a credit is granted within 8 cycles, checked
  to 12 cycles, only when no packet is open and no other head wants its output
  lane). Progress has no bound in general: an escape packet that holds an
  output lane can lose its port's pick to control traffic for as long as that
  traffic lasts.

Defects and weaknesses:

- No finite worst-case reinjection storage follows from the router alone,
  because ejection does not wait for the user. The specification states the
  rule the user must follow instead (accept egress regardless of ingress, size
  the store for the longest time reinjection can be blocked, drop and count
  when it is full). In the network test `reinject_load` the store of one node
  reached 52 packets.
- Routers send a fault report for every link that comes up at bring-up, so on
  4x4x4 the firmware node reads about 380 reports before it handles the first
  fault, and the first change takes over 4,700 cycles to its last commit
  (later changes about 650).
- A fault report sent before a router's first commit is ejected there and
  forwarded, so it can arrive after a later report of the same port. The
  testbench's firmware reads `LINK_STATUS` at the reporter instead of trusting
  the report's kind, and real firmware must do the same.
- The network testbench decides that a router is dead when it stays in reset
  for 512 cycles, as a stand-in for registers that never answer, so such a
  router never rejoins in that test.
- A multi-flit packet on port 0's control lane would never be shown, because
  port 0 waits for the tail and the lane has one slot. Control messages are one
  flit and only the mailbox writes that lane, so this cannot occur at the pins.
- The interface specification's figure that a fault-region router carrying only
  one-flit packets saturates near 0.25 flits/node/cycle (design review R8) is
  conservative: the sweep measures 0.404 accepted at 0.4 offered and 0.446 at
  0.5.

## Link layer

`kz_link` is the flit-mode link layer that each router network port faces. Two
instances, one at each end of a cable, carry the router's flits in 192-bit link
flits protected by a CRC-24 over four 48-bit PHY lanes, repair a corrupted flit
by selective replay, and keep the link up at x2 or x1 when lanes fail. Toward
the router each instance shows the router's network port mirrored (flit, one
credit wire per lane, `link_up`, the router's `ready`), and the router does not
change for it. Its interface specification is `doc/link_interface.rst`.

```
                  +---------------------------------------------------------+
   router flit -->| kz_ll_tx ------------------> kz_ll_lane_tx --------------|--> 4 PHY lanes
   credits    --->| (sequence numbers, 32-entry   (steering x4/x2/x1,       |    (valid + 48 bits)
                  |  replay buffer, NAK and timer   training, down and       |
                  |  replays, credit counts, CRC)   spare sets)              |
                  |        ^ ack, NAK                                        |
                  |        |                                                 |
   router flit <--| kz_ll_rx <------------------- kz_ll_lane_rx <------------|--- 4 PHY lanes
   credits    <---| (CRC check, order, 32-entry   (reassembly, set check,   |    + lane_ok
   link_up    <---|  hold buffer, NAKs, credits)   per-lane test)           |
                  |                                                         |
   APB4 --------->| kz_ll_regs <----------------> kz_ll_ctrl                 |
   irq_o <--------| (settings, counters, irq)      (states, training,       |
                  |                                 retrain, down, link_up)  |
                  +---------------------------------------------------------+
```

### Features

| Feature | State |
|---|---|
| 192-bit link flit with CRC-24 (polynomial 0x864CFB, Hamming distance 4 over the flit, checked exhaustively by `unit_ll_crc`), data and idle flits carrying acknowledgment, NAK and credit running counts | built |
| Transmitter: 6-bit sequence numbers, 32-entry replay buffer (1R1W, three `fakeregfile_32x46` each in layout), bypass at x4, replay of NAKed flits oldest first, replay timer and its limit | built |
| Receiver: CRC check and order decision in one stage, 32-entry hold buffer, NAK of missing ranges and its repeat, duplicates dropped after their fields are used, credit differences paid as pulses | built |
| Lanes: x4, x2 on the two lowest good lanes, x1, each direction at its own width; training sets with their own check, down and spare sets | built |
| Training in two phases with the flag rule (design review L2), lane test windows opened by the partner's first good set (L3), retrain on lane loss, error rate, replay limit, firmware and the partner, L4 rule, every down cause with back-off | built |
| Sequence and credit restart at each link-up after a drop or reset (L1), `link_up` skew within the router's 8 cycles, held low while either router is not ready | built |
| APB4 registers: control, status, causes, every programmable time and limit, 19 saturating counters, interrupt; C header `sw/include/kz_link_regs.h` | built |
| Murphi models of the replay protocol and the configuration handshake (`make model`) | built |

### Measured results

The figures below come from the link layer's testbench (two `kz_link` through a
PHY model with P cycles per lane, router-side models with 16, 10 and 1 credits)
in the team simulator, and from synthesis and layout on ASAP7.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Rate at x4 | one router flit per cycle each way | 1.000 flits/cycle | `make perf-link` (`rate_x4`) |
| Rate at x2 and x1 | one flit per 2 and per 4 cycles | 0.500 and 0.250 flits/cycle | `make perf-link` (`rate_x2`, `rate_x1`) |
| Latency at x4, router pin to router pin | 3 + P cycles | 4 cycles at P = 1, 6 at P = 3 | `make perf-link` (`latency_p1`, `latency_p3`) |
| Extra delay of one corrupted data flit | at most 2(3 + P) + 4 | 11 cycles at P = 1 (bound 12), 15 at P = 3 (bound 16) | `make perf-link` (`crc_one_p1`, `crc_one_p3`) |
| One flit in 1,000 corrupted, saturated adaptive stream | at least 0.95 of the clean rate | 0.993 | `make perf-link` (`error_rate`) |
| Lane death under traffic | `link_up` high, nothing lost, resume within TestTime + 128 = 192 cycles | nothing lost, `link_up` high, traffic at x2 111 cycles after the death | `make perf-link` (`lane_death`) |
| Cable death | `link_up` low at both ends within 64 cycles, skew at most 8 | 5 cycles at each end, skew 0 | `make perf-link` (`cable_death`) |
| Both ends enabled to `link_up` | within TestTime + 128 = 192 cycles, skew at most 8 | 91 to 95 cycles, skew 0 | `make perf-link` (`enable`) |
| Synthesis, ASAP7 slow corner, 1.876 ns, ideal clocks | no negative slack | +31.7 ps (transmit lanes' phase into the transmitter's pick); 14,304 cells, 2,419 registers, 6 register-file macros, 2,633 um2 | `make synth-link` |
| Formal proofs of the link layer | proved, or bounded with the depth stated | 5 jobs pass: 3 proofs (credit counts of the transmitter, credit pulses of the receiver, CRC Hamming distance of at least 4) and 2 bounded checks (transmitter replay and window bound to 20 cycles, receiver order to 20) | `make formal` |
| Line and branch coverage of `rtl/linklayer` | at least 90% each | lines 99.1% (956 of 965), branches 98.2% (374 of 381), over the 70 link tests and the unit testbenches `unit_ll_crc` and `unit_ll_rx` in Verilator, with the exclusions of `dv/cov/exclusions.txt`; `kz_ll_ctrl.sv` alone has 94.4% of its branches (118 of 125) | `make coverage` (`coverage_link`) |
| Cover points of the link test plan | each hit or listed with a reason | 74 of 75 bins hit, the other listed in `dv/cov/points/link_known.txt` (cannot occur) | `make coverage` (`coverage_link`) |
| Layout, ASAP7, 533 MHz (1.876 ns), flat, after extraction | no negative setup or hold slack at the slow (WC) and fast (BC) corners, every net routed, no router DRC violation | setup +330.6 ps (WC) and +529.1 ps (BC), hold +31.1 ps (WC) and +20.8 ps (BC), no failing endpoint, 0 unrouted nets, 0 DRC violations | `make pnr-link` |
| Boundary paths of the layout, worst slack at WC / BC | no negative slack | input to register: setup +334.1 / +529.1 ps, hold +31.1 / +20.8 ps; register to output: setup +900.5 / +1,185.2 ps, hold +176.5 / +50.8 ps; input to output (APB read): setup +395.4 / +741.6 ps, hold +84.4 / +39.5 ps; reset to output: setup +330.6 / +713.0 ps, hold +377.1 / +152.6 ps | `make pnr-link` |
| Layout size | | 17,809 cells without fill and tap cells (2,419 registers, 6 register-file macros), 3,065 um2, 45% utilization, layout 192 s on four cores | `make pnr-link` |
| Equivalence of the routed netlist to the RTL, buffer macros compared at their pins | proved, exit 0 | equivalent (exit 0), 6 macros compared at their pins, no unknown value taken as a don't-care | `make pnr-link` |
| Gate-level tests of the synthesized netlist | one link test with end A as the netlist, every control output known from the first clock in reset | `gate_link` (`link_smoke`, 1,596 flits A to B and 1,617 B to A, nothing lost) and `gate_reset` pass | `make pnr-link` |

The layout is timed as the router's, after extraction with propagated clocks
and with the reset timed from clock tree synthesis on (`syn/kz_link_reset.sdc`),
its assertion included: the paths from `rst_ni` through the flops'
clear-to-output arcs to the outputs are checked at both corners. The worst
setup path at the slow corner is the reset's assertion into APB read data
(+330.6 ps); `router_credit_i`, which the router's grant logic drives, arrives
1,300 ps after the edge (`syn/kz_link.sdc`). The worst hold path at the fast
corner runs from `phy_rx_i` into a receive hold macro (+20.8 ps). Router-side
outputs are held to change no sooner than 100 ps after the edge and the
router-side inputs assume as much, as the router's do; PHY and APB ports keep
40 ps. `make pnr-link`
synthesizes with every register storing the value of its source, as the
equivalence check needs (14,465 cells, +10.8 ps with ideal clocks before any
repair), and the layout closes it with the margins above.

### The router network on link layers

The network testbench has builds (`link2d`, `link3d`) in which every link is a
pair of `kz_link` blocks with PHY models of 1 to 3 cycles per lane, set up by
the firmware class over each link layer's APB port.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Accepted throughput, 4x4x4 uniform random, no fault | at least 0.5 flits/node/cycle | 0.502 at 0.5 offered, no link-layer error and no retrain | `make perf` (`link_uniform`) |
| Zero-load head latency per hop | router 4 cycles, link layer 3 + P | 4 + 3 + P on every hop, 9.17 cycles per hop on average on 4x4x1 and 9.15 on 4x4x4 (mean P 2.17 and 2.15) | `make perf` (`link_latency_2d`, `link_latency_3d`) |
| A lane and then a second lane dying on a busy link, 0.3 load | no packet lost, no fault report, `link_up` high | nothing lost, no report, `link_up` high; traffic at x2 109 cycles after the first death and again 109 after the second (4x4x1); x2 to x1 in 115 cycles. On 4x4x4 both deaths resumed after 108 cycles, and the run was stopped before its end | `make test-net` (`link_lane_death`), `make test-net-long` (`link_lane_x1`, `link_lane_death_3d`) |
| A lane dying silently (garbage with valid and `lane_ok` high), 0.3 load | no packet lost, no fault report, `link_up` high, the width change in the link's registers | nothing lost, no report beyond bring-up, `link_up` never fell; lane 0 died at cycle 893 and traffic ran at x2 132 cycles later (limit 192), one width change at each end, 19 CRC errors (4x4x1) | `make test-net` (`link_lane_silent`) |
| One flit in 1,000 corrupted on every link, each link's PHY with its own random stream, 0.3 load | nothing lost or corrupted | nothing lost; 114 flits corrupted, 114 CRC errors, 13 replays by NAK, none by the timer (4x4x1). The 4x4x4 run (`link_bit_errors_3d`) was stopped unfinished | `make test-net` (`link_bit_errors`) |
| A cable dying at a random cycle, 0.3 load | routers see `link_up` drop, the firmware loop runs, the cable's return is taken back | both ends down 4 cycles after the fault, two changes each retired, `link_up` back 124 cycles after the lanes returned; 2 packets lost (4x4x1). The 4x4x4 run (`link_cable_death_3d`) was not run | `make test-net` (`link_cable_death`) |
| Packets lost per dead cable | a few | 0.75 on average and 2 at most over 16 seeds on 4x4x1 at 0.3 load, in Verilator | `link_cable_death` with seeds 1 to 16, run by hand |
| One direction dying; one link layer reset alone | as a dead cable | 0 and 2 packets lost; `link_up` low after 10 and 4 cycles, back 186 and 138 cycles after the return | `make test-net-long` (`link_direction_death`, `link_reset`) |
| The network tests on link layers in Verilator | pass | `link_lane_death`, `link_bit_errors`, `link_cable_death` and `link_lane_silent` pass | `make test-net-verilator` (`net_vl_link_*`) |

Known issues of this build: the scoreboard predicts arrivals at 3 + P cycles,
which is exact only at x4, so after a width change only the latency figures and
the epoch timing checks are looser; traffic at the new width is measured as the
longest gap in arrivals after the death; `link_uniform` fails when accepted
traffic is below offered, so another seed can fail on sampling alone.

### Known issues of the link layer

Every feature of the link layer's specification is built and passes its own
testbench. The items below are checks not yet run, limits and weaknesses.

- Two of the five link proofs are bounded, not full: the transmitter's replay
  properties and the receiver's order to 20 cycles each (`make formal`,
  `formal/linklayer`). Neither converged as a full proof with the buffers at
  their 32 slots, and neither depth reaches the wrap of the 64 sequence
  numbers, which simulation covers (`link_seq_wrap`, the random tests).
- `kz_ll_ctrl.sv` misses 7 of its 125 branches. Verilator counts no hit on the
  arms of its lane and width functions that only return (lines 87 and 97 to
  100), although every entry to Active runs them. A good configuration set with
  an empty good mask (line 442) and a resume number outside the sent range (line
  460) are protocol errors that no partner following the protocol makes, and
  the PHY model cannot inject a crafted training set to reach them.
- The link tests `link_partner_restart_a` and `_b` do not check the 8-cycle
  `link_up` skew: the restarting partner's drop reaches the other end only
  through its test sets, about 40 cycles later, because the direction that would
  carry its down sets is the garbled one.
- One link mutant, M53 in the receiver, is waived with a written reason
  (`dv/mutants/waived.tsv`): it clears a present bit that is already clear
  whenever only the mutant clears it. The reason is argued, not proved. It
  rests on a partner that keeps to the replay window, and eqy runs on the
  receiver alone (one merged partition by PDR for up to 85 minutes,
  k-induction to depth 36) were stopped undecided. M56, waived before, is
  now proved equivalent.
- The replay model checks drops and resets of one end only at the smaller size
  (two credits). At three credits with a drop, and with two flits in flight in
  both directions, the runs did not finish within their time and were stopped.
  The configuration model leaves out the test-phase rules, the retrain bit,
  router ready and the training timer (`doc/link_replay_model.rst`).
- The link testbench gives every lane of one direction the same PHY latency,
  because deskew is the PHY's job, and decodes flits for its targeted
  corruption and replay counts at x4 only.
- A timer replay and a NAK that name the same flit can send it twice, when the
  NAK arrives after the timer's replay was loaded for sending. The receiver
  drops the second copy. `link_nak_timer_race` accepts one or two sends at
  each offset it tries and checks the counters, not the exact cycle at which
  one send turns into two.
- The NAK repeat takes its range from a search one cycle old, so it can name a
  flit that arrived in the cycle before, which is then sent again and dropped as
  a duplicate.

## All-reduce engine

`kz_ar` is the in-network all-reduce engine, the repository's third block. One
instance sits on every node between the accelerator and the router's local port.
It reduces one vector from every node of a communicator (sum, maximum or minimum
of int32, fp32 or bf16 elements) with a reduce-scatter along X, Y and Z and an
all-gather along Z, Y and X over rings of ring neighbours, and leaves the same
bits in every node's memory. Host traffic passes through it. The router and the
link layer do not change for it. Its interface specification is
`doc/ar_interface.rst`, its microarchitecture `doc/ar_microarchitecture.rst` and
its test plan `doc/ar_verification.rst`. It is not yet part of a release.

```
                 +-----------------------------------------------------------+
   host in ----->| kz_ar_port (host and reinjection queues,                  |---> router ingress
   host out <----|  packet turns, egress classification) <-------------------|<--- router egress
                 |     |  engine packets            ^ data and control pkts  |
                 |     v                            |                        |
                 | kz_ar_rx ---- replies, forward --> kz_ar_tx               |
                 | (classify, 32-packet buffer,      (send walker, window,   |
                 |  acks, probes; kz_ar_combine:      resend table, timer,   |
                 |  operands, kz_ar_reduce, writes)   forward queue, reads)  |
                 |     |                            |                        |
                 |     +----------> kz_ar_mem <-----+   (AXI4, 32 reads and  |---> AXI4 master
                 |                                       16 writes in flight)|
   APB4 -------->| kz_ar_regs <--> kz_ar_sched (descriptor queue, phases,     |
   irq_o <-------|                  chunks, completion, errors, abort flood)  |
                 +-----------------------------------------------------------+
```

### Features

| Feature | State |
|---|---|
| Port: host store-and-forward buffers of two packets each way, reinjected host packets in their own queue ahead at every boundary with no new first beat while one waits (design review A5), host and engine packets in turns with the engine's control packets first, egress classification by the collective bit, ejected engine packets dropped and counted (A1), the collective bit cleared on new host packets and counted | built |
| Scheduler: descriptor queue of four and its checks, 16-bit collective numbers from a firmware start value, phases from the ring sizes with the first reduce-scatter reading the source and the copy when every ring is of one (A4), regions and chunks with a sequential divider, phase and collective completion, completion FIFO | built |
| Errors: retry limit, probe limit, memory errors, descriptor checks, firmware abort, abort packets; abort flood to every ring neighbour with one relay per collective number, queue flush, halt until cleared, first-error record (A3) | built |
| Transmitter: window of 16, acks with a 32-bit bitmap, waits, retransmission timer with the retry limit counting expiries without any reply (A2), forward queue of eight pieces straight from the reduction, read-back from memory otherwise, one-flit ack, wait, probe, answer and abort packets | built |
| Receiver: classification by collective number and phase (open, early, finished, wait, other), receive buffer of 32 packets with open and early maps, combining and writing in sequence order, duplicates, early packets kept with room beyond one window, whole-phase acks, ack at phase open, receive timeout with probes, abort answers of a halted or disabled engine | built |
| Reduction unit: 128 bits per cycle, four int32 or fp32 lanes or eight bf16 lanes, sum, max, min and pass, round to nearest even, subnormals kept, canonical quiet NaN, five cycles | built |
| Memory master: AXI4 with 48-bit addresses and 256-bit data, one ID, one burst per piece, at least 32 reads (A6) and 16 writes outstanding, write-before-read per piece, strobes on the piece's bytes, error responses, copy job | built |
| Registers: enable, abort, halt clear, communicator and neighbours, collective number start, descriptor staging and doorbell, completion FIFO, times and limits, status and first error, 18 counters, interrupt; C header `sw/include/kz_ar_regs.h` | built |
| Buffers behind the RAM wrapper, on `fakeregfile_32x46`, `fakeregfile_64x64` and `fakeregfile_128x64` tiles in synthesis | built |

### Measured results

The engine's figures come from its own testbench (up to 16 engines on a network
model with 10 to 30 cycles of delay, memory models with a mean latency of 100
cycles), from the router's network testbench with an engine and a memory model
at every node, and from synthesis on ASAP7. The rows of `make perf-ar`, of the
`ar_latency` run of `make perf` and of `make synth-ar` were measured on the
current tree. Of `make perf` only `ar_latency` was run. The rows of `make
test-net` and `make test-ar` come from the final CI run.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reduction rate | 128 bits per cycle in each type | one flit per cycle, back to back, in every type and operation (3,000,000 flits checked against the reference arithmetic) | `make test-unit` (`unit_ar_reduce`) |
| Engine tests | all pass | 70 of 70: every type and operation with special values, rings of 1, 2, 3 and 16, shapes 4x4x1, 1x4x4 and 4x1x4, copy, in place and apart, uneven and empty chunks, back to back, a scattered 7 x 2 x 1 grid, buffers across every address boundary from 2^12 to 2^47 and up to the top of the space, drops, reordering, late and held-back packets, late doorbell, partner behind, stale and ejected packets, every error cause, abort flood and halt, reset of one engine, APB in the first cycle after reset, random mixes, and the directed cases of a queued collective after a communicator change, retry counting over replies, sends after a failure, an abort at a halt clear, repeated acks, a ninth beat without TLAST, ready in reset, packets lost past the window's slot wrap, every event counter against the packets the network saw, aborts on rings of one, an abort while a forwarded packet stands half sent at a held ingress, and a late doorbell on chunks of a few pieces | `make test-ar` |
| Bus bandwidth, 1 MiB fp32 sum, 16 engines in 4x4, memory latency 100 | at least 11 bytes/cycle/node (set for 4x4x4 routers) | 11.12 bytes/cycle/node on the network model | `make perf-ar` (`ar_perf_bandwidth`) |
| 256-byte fp32 all-reduce, memory latency 100 | at most 3,000 cycles on 4x4x4 routers | 2,780 cycles on 4x4x4 routers on link models, no probe and no retransmission; 1,763 to 1,927 cycles on 16 engines in 4x4 on the network model | `make perf` (`ar_latency`), `make perf-ar` (`ar_perf_latency`) |
| All-reduce of every type and operation on 4x4x1 routers, 1 to 513 elements, in place and apart, three at a time from the queue | every node's bits equal to the reference | 9 collectives exact at all 16 nodes, host traffic intact | `make test-net` (`ar_types`) |
| A link failing at a random cycle during an all-reduce, full firmware loop, 4x4x1 | completes without error with the reference's bits | exact at every node; 74 packets sent again with the fault 800 cycles in, 0 with it later | `make test-net` (`ar_link_fault_early`, `ar_link_fault`, `ar_link_layer_fault` on link layers) |
| A node dying in mid-collective, 4x4x1 | every survivor halts with the collective's number within the receive timeout plus twice the retry limit times the retransmit time plus 2,000 cycles; the next collective on the live nodes completes | the last survivor halted 8,402 cycles after the death (bound 22,480), every survivor's first-error record names the same collective, and the next collective on a 5 x 3 grid of the 15 live nodes was exact | `make test-net` (`ar_node_death`) |
| Epoch change with THROTTLE_GAP 20 under a collective and host traffic, ejections forced, 4x4x1 | engine packets ejected are dropped and recovered, a reinjected host packet waits at most one gap and one packet, results exact | 6 engine packets ejected, each counted by the engine and recovered, 157 host packets reinjected, longest wait 20 cycles (bound 31), results exact | `make test-net` (`ar_epoch`) |
| Host traffic at 0.2 flits/node/cycle during collectives, 4x4x1 | no host packet lost or changed, collectives correct | 9,727 host packets delivered intact, 3 collectives exact | `make test-net` (`ar_host_load`) |
| Synthesis, ASAP7 slow corner, 1.876 ns, ideal clocks | no negative slack | worst setup slack +52.5 ps at seed 0, +6.2 ps at seed 1 and +32.0 ps at seed 2. Over seeds 0 to 38, 23 meet and 16 miss: median +11.3 ps, mean +6.6 ps, best +73.6 ps, worst -151.1 ps (seed 4) | `make synth-ar`, `SYNTH_SEED=n` for n from 1 to 38 |
| Cells and area after synthesis | | 107,275 cells (26,563 registers, 26 register-file macros), 19,668 um2 (seed 0) | `make synth-ar` |
| Mutants of the engine | each killed, or proved equivalent | 15 rows, all run in CI: 13 killed (M76, M77, M79 and M82 by the tests written for them, `ar_abort_held_packet`, `ar_counters`, `ar_late_small_chunks` and `ar_flood_ring_one`), M73 proved equivalent with eqy and M78 with a SymbiYosys miter, none waived | `make mutants` |

### Known issues of the all-reduce engine

The engine is built complete and passes its tests, but it is not yet closed:
coverage, formal proofs and layout are still to do.

- Synthesis meets 533 MHz with ideal clocks at seeds 0, 1 and 2 but misses at
  16 of the seeds 0 to 38 (`make synth-ar SYNTH_SEED=n`, run by hand, worst
  -151.1 ps). The failing paths move from seed to seed, because synthesis
  builds ripple-carry adders wherever its estimate shows spare time and
  buffers wide fan-outs differently each run. Grouped by the register they
  start from, the paths that fail are these.

  | Path | Seeds | Worst (ps) |
  |---|---|---|
  | combine path's operand pop pointer into the receiver's run count, and at one seed into itself | 5 | -45.1 |
  | forward queue's head slot, through the new-packet take, into the receive sequence, the walker's piece and step, and the window's next sequence | 4 | -29.5 |
  | scheduler's descriptor into its range ends | 3 | -34.4 |
  | receiver's abort register into the scheduler's failure decision and the registers it loads | 1 | -151.1 |
  | memory master's held request into its write order and table | 1 | -35.6 |
  | scheduler's collective number into the abort flood's job queue | 1 | -28.9 |
  | receiver's consumed count into its advertised lead | 1 | -20.8 |
  | window's acked count into its done flag | 1 | -12.5 |

  The event counters, the combine walker, the planner, the packet buffers,
  the read and write addresses and the window's resend pick fail at no seed.
  No layout has been run.
- While the ack count is capped below a stored packet, the sender sees that
  packet as missing, because the ack's bitmap starts above the count, and
  sends it again at each expiry. This costs link time while a member combines
  slowly (`ar_counters`, the stages with slow memory).
- `ar_counters` sees the stale-packet counter rise with no stale packet
  injected, in the stage with a member 4,000 cycles late and at some seeds
  also in the stage with slow memory. It passes at its own seed in the
  simulator, which CI runs, but fails there at 9 of the seeds 1 to 24 and in
  Verilator at its own seed (`make test-ar-verilator`). The tree before the
  last timing mends fails at 9 of the same 24 seeds too, at other seeds. The
  cause is not yet found, so whether the receiver or the test is at fault is
  open.
- CI runs the engine's tests in the simulator only, and the engine's lines
  are not in any coverage figure yet. `make test-ar-verilator` builds and
  runs them in Verilator in about 8 minutes on eight cores, by hand.
- The 1 MiB figures on 4x4x4 routers (bus bandwidth with and without a failed
  link, a link failing in a 1 MiB all-reduce over several seeds) and the
  engine's 4x4x4 tests of `make test-net-long` were not run: 64 nodes ran at
  about 15 simulated cycles per second. A 64 KiB sum on 4x4x4 gave 7.98
  bytes/cycle/node before the forwarding fix.
- Step 0 of every phase after the first reads its pieces from memory, about
  110 to 150 cycles a phase at latency 100, although they were usually just
  produced. The specification allows them to come from the forward queue.
- The engine testbench builds at most 16 engines, so the 7 x 9 x 1 grid runs as
  7 x 2 x 1 on scattered node numbers.
- An abort packet that reaches the scheduler in the same cycle as a halt clear
  is relayed and remembered but does not halt the engine.
- A probe expiry in the same cycle as an answer or new data from the
  predecessor still counts toward the probe limit, while the transmitter counts
  an ack or wait in its expiry's own cycle as a reply. The specification's
  table of coinciding events names only the transmitter's case. This was found
  by reading the receiver, not by a test.
- `ar_fail_no_send` catches the engine from before its mend of sends after the
  retry limit only through the engine's own assertion
  (`a_no_sends_while_failed`, on 7 of 41 seeds, seed 6 among them), not through
  the testbench's port check: what the old engine sent late either never
  reached the router or looked like the one packet the specification allows
  from the output stage.
- The engine has not been laid out, so its reset-to-output paths and the local
  port budgets it shares with the router are checked in synthesis only, with
  an ideal reset net. Router ingress TUSER comes through the source choice
  (+190 ps from the reset in synthesis); the router's own reset tree took
  about 670 ps in layout, so the engine will likely need the router's reset
  gate or a registered output there.
- The receiver drops a one-shot answer (whole-phase ack, wait, probe answer or
  abort answer) when its control register is still full. Senders recover by
  their timers, so this costs time, not correctness.
- A relay that finds fewer than two free entries in the abort queue is skipped,
  and the engine remembers the last four aborted collective numbers only. A
  flood therefore relies on more than one path to each member.
