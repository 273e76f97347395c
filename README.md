# Kolwezi-RTR

Kolwezi-RTR is a seven-port, fault-tolerant adaptive router for a 3D-torus
chip-to-chip fabric of up to 4,096 nodes (16-ary 3-cube), written in
SystemVerilog. It moves 128-bit flits over an adaptive and an escape virtual
channel per port plus a one-slot control lane, recovers from deadlock over
up*/down* escape routes, and keeps two table banks so that firmware can load a
new table epoch while the old one is in use.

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

The table below lists what this release contains. Features of the specification
that are not built yet are in the known-issues list.

| Feature | State |
|---|---|
| Seven ports, 128-bit flits, adaptive (16), escape (10) and control (1) lanes with per-lane credits | built |
| Minimal fully adaptive routing with programmable radix per dimension | built |
| Detour table inside fault regions, up*/down* escape tables, two banks with epochs | built |
| Deadlock recovery onto the escape lane by blocked-head threshold and hop budget | built |
| Dead-node bitmap with discard at lookup and at ingress | built |
| Link hold and settle timing for link_up skew, per-port ready output | built |
| Link faults: poisoned tail on a receive-side drop, drain latched per packet on a transmit-side drop, rerouting of heads that have not left, lost escape paths ejected | built |
| Retire with resident and event counters per bank for the drain check, escape timeout during an epoch change, escape heads bound to their bank at arrival | built |
| Control messages with a mailbox per node, hop-by-hop hardware relay (optional), fault reports to a firmware node | built |
| AXI4-Stream ingress (cut-through, first-beat framing, throttling during an epoch change, reinjection) and egress (store-and-forward per lane, reinjection tag and cause) | built |
| APB4 registers, bank commands, table and bitmap ports, counters by cause, event FIFO, interrupt | built |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, file list `rtl/kz_router.f` |
| `dv/` | unit testbenches (`dv/unit`), network testbench (`dv/tb`), gate-level tests (`dv/gate`), mutants, test inputs |
| `doc/` | interface specification, microarchitecture, design review, epoch protocol |
| `model/` | Murphi models of the table-epoch protocol |
| `syn/` | timing constraints, layout settings for ASAP7 (`syn/asap7`) and the layout report reader |
| `sw/include/` | C register header |
| `tools/` | everything that names the team's tools; see `tools/README.rst` |

## Running

The test command is `make ci`, which runs lint, the synthesis lint (`elab`),
the unit and network tests and the mutants of the units that have joined.
`make synth` synthesizes and times the full router (`make synth SYNTH_SEED=n`
with another synthesis seed), `make perf` runs the network measurements,
`make test-net-long` the longer network runs, and `make model` the Murphi
models. `make pnr`, outside CI, lays out the whole router flat on ASAP7 and
checks it: layout to GDS with both corners timed, equivalence of the routed
netlist to the RTL, and two gate-level runs of the synthesized netlist
(`tools/README.rst` lists the steps).

## Measured results

Each figure names the make target that measured it. Simulation figures are from
the team simulator with fixed seeds.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Zero-load head latency per hop, outside a fault region | 4 cycles | 4 cycles on all 61 hops of 4x4x1 and all 83 of 4x4x4 | `make perf` (`latency_2d`, `latency_3d`) |
| Zero-load head latency per hop, inside a fault region | 5 cycles | 5 cycles on all 7 table hops (4x4x1, one failed link) | `make perf` (`latency_region`) |
| Accepted throughput, 4x4x4 uniform random, 1 to 9 flits, no fault | at least 0.5 flits/node/cycle | 0.506 at 0.5 offered, saturating near 0.69 | `make perf` (`throughput`) |
| Accepted throughput, 4x4x4, one failed link at fault distance 1 | at least 0.4 | 0.497 at 0.5 offered, saturating near 0.68 | `make perf` (`throughput_fault`) |
| Accepted throughput, 4x4x4, one link at fault distance 1 failed at run time | at least 0.4 | 0.506 at 0.5 offered | `make perf` (`throughput_runtime_fault`) |
| Target run, 4x4x4, 0.3 flits/node/cycle, one link failing at a random cycle | no loss beyond truncated and dead-node packets, no duplicate, drained within 20,000 cycles | link failed at cycle 2,273 of the run, firmware committed a new epoch at every router in 503 cycles, 19,721 packets delivered, 8 ejected for reinjection, no packet lost, drained 1,728 cycles after injection stopped | `make test-net-long` (`fault_target_3d`), the same run as `make perf` (`fault_target`) |
| Epoch switch without a fault, under traffic | no loss, no port stalled over 64 cycles | nothing lost, longest ingress stall 0 cycles, longest head wait at a hop 12 cycles, change done in 178 cycles (4x4x1) | `make perf` (`epoch_switch_stall`) |
| Same run with a node dying at a random cycle | as above | passes the same checks | `make test-net-long` (`dead_node_runtime_3d`), the same run as `make perf` (`node_death`) |
| Back-to-back one-flit packets on one lane | 1 flit/cycle | 1 flit/cycle | `make test-net` (`back_to_back`) |
| One-flit packets, every router of 4x4x1 inside a fault region | documented limit | 0.400 accepted at 0.4 offered, 0.444 at 0.5 | `make perf` (`region_one_flit`) |
| Control lane on a 6-cycle link | one flit per credit round trip | 0.0556 flits/cycle with the relay, 0.0588 without | `make test-net` (`control_messages`, `norelay_control_messages`) |
| Injection gap during an epoch change, THROTTLE_GAP 20 | 20 cycles | 20 cycles between new packets, 1 cycle between reinjected ones | `make test-net` (`epoch_throttle`) |
| Synthesis, ASAP7 slow corner, 1.876 ns | at least 150 ps of setup slack with three seeds | worst setup slack +91.6 ps (seed 0), +103.1 ps (seed 1), +106.6 ps (seed 2), no failing path | `make synth`, `make synth SYNTH_SEED=1`, `SYNTH_SEED=2` |
| Cells and area | | 204,614 cells (47,347 registers, 2 SRAM macros), 37,132 um2 | `make synth` |
| Layout, ASAP7, 1.876 ns, whole router flat, after extraction | no negative setup or hold slack at the slow (WC) and fast (BC) corners, every net routed, no router DRC violation | setup +106.6 ps (WC) and +629.2 ps (BC), hold +41.8 ps (WC) and +10.3 ps (BC), no failing endpoint, 0 unrouted nets, 0 DRC violations | `make pnr` (`pnr-layout`, `pnr-report`) |
| Layout size | | 248,649 cells without fill and tap cells (47,347 registers, 2 SRAM macros), 41,296 um2, 44% utilization, layout 20 minutes on six cores (36 in an earlier run with the same result), `make pnr JOBS=2` 31 minutes in all | `make pnr` (`pnr-layout`, `pnr-report`) |
| Gate-level tests of the synthesized netlist | one network test with a netlist node, every control output known from the first clock in reset | `gate_network` (uniform load with a failed link on 4x4x1, node 14 as netlist, 1,936 packets delivered) and `gate_reset` pass | `make pnr` (`pnr-gate`) |
| Equivalence of the routed netlist to the RTL, table macros compared at their pins | proved, exit 0 | equivalent (exit 0): 999 outputs and the 106 input pins of the two macros compared, 7 minutes on two threads (9 in an earlier run), 6.7 GB | `make pnr` (`pnr-eqcheck`) |

The layout figures are timed after extraction of the routed wires, with
propagated clocks. `make pnr` synthesizes again with the settings of `make
synth`, except that every register stores the value of its source and never its
complement, as the equivalence check needs (205,810 cells on this release). The
worst setup paths at the slow corner are an input port into an input lane
(`net_flit_i[132]` into `g_in[1].u_in.g_lane[0].u_lane.pending_q[1]`, +106.6
ps) and, between registers, the allocator into an output port
(`u_alloc.u_vc_alloc.busy_q[19]` into `g_out[5].u_out.count_q[0]`, +136.9 ps).
The worst hold path at the fast corner runs from the local ingress into the
registers (`u_local.u_ingress.reinject_q` into `u_regs.local_events_q[0]`,
+10.3 ps). The reset is timed for recovery and removal from clock tree
synthesis on, once placement has buffered it. The run times were measured while
the machine was shared. The equivalence proof counts an unknown value of the
RTL as a don't-care, because reads past the end of the ten-entry FIFOs are
unknown in the RTL, so the proof says nothing of those reads. Its first run
was stopped by the machine running out of memory, which is why the check now
has a memory budget of its own.

The synthesis figures use ideal clocks and wires by fan-out. The worst paths are
the allocation loop of the design review's R6 (credits and link state, output
pick, arbiters, grant, into an input lane's front or route register, +99.0,
+103.1 and +169.6 ps for the three seeds), the lookup answer into the input
lane (R7, +216.2, +202.7 and +106.6 ps) and, for seed 0, a 32-bit event
counter of the registers (+91.6 ps). Against the previous release (182,946
cells, 44,218 registers, 34,122 um2) the router grew by 3,129 registers:
the mailbox (645, mostly its four-flit RX FIFO), the registers (+1,032 for the
new counters, the event FIFO and the mailbox TX data), the input ports (+949
for binding, rerouting and the poisoned tails), the output ports (+277 for the
held-head queues) and the allocator (+261 for blocked counters on all 21 input
lanes and the drain flags). The egress lost its control lane (-128).

CI (`.ci/run`) takes about ten minutes on eight cores. It runs lint and the
synthesis lint on the three builds, 10 unit testbenches, the 57 network tests
of `make test-net` on 4x4x1 and 4x4x4 and the three builds, and the 30 mutants
of the mutant table (29 killed, one waived with its reason). The network tests
were not run in Verilator on this release (see the known issues).

## Known issues

Features of the specification that are not built yet:

- The coverage target and the formal target. The network
  testbench builds in Verilator (`make test-net-verilator`), but that target
  was not run on this release, and its builds took 7 minutes for 4x4x1 and 21
  to 44 minutes for 4x4x4 on the previous one, which is too long for CI.

Missed targets:

- Synthesis margin: the target is at least 150 ps of setup slack with the
  default run and two other seeds. The best figures are +91.6 ps (seed 0, a
  32-bit event counter), +103.1 ps (seed 1, the allocation loop R6) and
  +106.6 ps (seed 2, the lookup answer into the input lane, R7), all from
  `make synth` on this release, with no failing path. Two restructurings of
  the allocation loop (a log-depth round-robin arbiter, and the grant as the
  last select into the front register) gave worse figures and were dropped.
  Registering both prepared front states and selecting with the registered
  grant is the next step, at about 1,200 registers.

Defects and weaknesses:

- No finite worst-case reinjection storage follows from the router alone,
  because ejection does not wait for the user. The specification states the
  rule the user must follow instead (accept egress regardless of ingress, size
  the store for the longest time reinjection can be blocked, drop and count
  when it is full). In the network test `reinject_load` the store of one node
  reached 41 packets.
- An adaptive head whose live candidates all die while it waits is not handed
  back to route compute, so it waits for the blocked-head threshold even when
  another minimal link is up.
- The credit loop measures 19 cycles on a 6-cycle link against the plan's
  2L + 6 = 18, so the adaptive lane reaches about 0.86 flits per cycle there
  instead of full rate. The back-to-back test uses 4-cycle links.
- The escape lane rate of the design review's R12 is documented but not
  measured.
- The 24-bit event counter of a bank is not simulated through its wrap.
- A multi-flit packet on port 0's control lane would never be shown, because
  port 0 waits for the tail and the lane has one slot. Control messages are one
  flit and only the mailbox writes that lane, so this cannot occur at the pins.
