# Kolwezi-RTR

Kolwezi-RTR is a seven-port, fault-tolerant adaptive router for a 3D-torus
chip-to-chip fabric of up to 4,096 nodes (16-ary 3-cube), written in
SystemVerilog. It moves 128-bit flits over an adaptive and an escape virtual
channel per port plus a one-slot control lane, recovers from deadlock over
up*/down* escape routes, and keeps two table banks so that firmware can load a
new table epoch while the old one is in use.

```
                +---------------------------------------------------------------+
   APB4 ------->| kz_regs ---- kz_reconfig_ctrl ---- kz_route_table            |
                |                                   (2 x 4,096 x 18 SRAM,     |
                |                                    dead-node bitmap)        |
                |                                          |                  |
                |                                   kz_route_lookup           |
                |                                          |                  |
   X+ X- Y+ --->| kz_input_port x7 ------+---------- kz_allocator -------+    |
   Y- Z+ Z-     |  (16 adaptive, 10      |          (VC + switch, dead- |    |
                |   escape, 1 control,   |           lock detector)    |    |
   AXI-Stream ->|   kz_route_minimal)    +--------> kz_crossbar -> kz_output_port x7 --> X+ .. Z-
   ingress      |  kz_local_if ingress                                       |     --> egress
                |  kz_local_if egress <------------------------------------ port 0   AXI-Stream
                +---------------------------------------------------------------+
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
| `dv/` | unit testbenches (`dv/unit`), network testbench (`dv/tb`), mutants, test inputs |
| `doc/` | interface specification, microarchitecture, design review, epoch protocol |
| `model/` | Murphi models of the table-epoch protocol |
| `syn/` | timing constraints |
| `sw/include/` | C register header |
| `tools/` | everything that names the team's tools; see `tools/README.rst` |

## Running

The test command is `make ci`, which runs lint, the synthesis lint (`elab`),
the unit and network tests and the mutants of the units that have joined.
`make synth` synthesizes and times the full router (`make synth SYNTH_SEED=n`
with another synthesis seed), `make perf` runs the network measurements,
`make test-net-long` the longer network runs, and `make model` the Murphi
models.

## Measured results

Each figure names the make target that measured it. Simulation figures are from
the team simulator with fixed seeds.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Zero-load head latency per hop, outside a fault region | 4 cycles | 4 cycles on all 61 hops of 4x4x1 | `make perf` (`latency_2d`) |
| Zero-load head latency per hop, inside a fault region | 5 cycles | 5 cycles on all 7 table hops (4x4x1, one failed link) | `make perf` (`latency_region`) |
| Accepted throughput, 4x4x4 uniform random, 1 to 9 flits, no fault | at least 0.5 flits/node/cycle | 0.506 at 0.5 offered, saturating near 0.69 | `make perf` (`throughput`) |
| Accepted throughput, 4x4x4, one failed link at fault distance 1 | at least 0.4 | 0.497 at 0.5 offered, saturating near 0.68 | `make perf` (`throughput_fault`) |
| Accepted throughput, 4x4x4, one link at fault distance 1 failed at run time | at least 0.4 | 0.506 at 0.5 offered | `make perf` (`throughput_runtime_fault`) |
| Target run, 4x4x4, 0.3 flits/node/cycle, one link failing at a random cycle | no loss beyond truncated and dead-node packets, no duplicate, drained within 20,000 cycles | TARGET3D | `make test-net-long` (`fault_target_3d`) |
| Epoch switch without a fault, under traffic | no loss, no port stalled over 64 cycles | EPOCHSTALL | `make perf` (`epoch_switch_stall`) |
| Back-to-back one-flit packets on one lane | 1 flit/cycle | 1 flit/cycle | `make test-net` (`back_to_back`) |
| Synthesis, ASAP7 slow corner, 1.876 ns | at least 150 ps of setup slack with three seeds | worst setup slack +91.6 ps (seed 0), +103.1 ps (seed 1), +106.6 ps (seed 2), no failing path | `make synth`, `make synth SYNTH_SEED=1`, `SYNTH_SEED=2` |
| Cells and area | | 204,614 cells (47,347 registers, 2 SRAM macros), 37,132 um2 | `make synth` |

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

CI (`.ci/run`) runs lint and the synthesis lint on the three builds, the unit
testbenches, the network tests of `make test-net` on 4x4x1 and 4x4x4 and the
three builds, and the mutants of the mutant table. CITIME

## Known issues

Features of the specification that are not built yet:

- Link-fault handling inside the router: the poisoned tail synthesized when a
  link drops in mid-packet, the drain of an output whose link dropped, and the
  re-routing of a head allocated to an output whose link dropped. Until it
  exists, an escape or control head holding an output lane on a dropped link
  waits for the link to return, and a flit switched in the cycle a link drops is
  lost with its credit.
- Retire, the resident and event counters for the drain check, and the escape
  timeout during an epoch change. Retire is refused with PSLVERR, so a second
  epoch change cannot be completed.
- Control messages with the mailbox and the hardware relay. Control-lane flits
  are routed like escape flits and delivered on egress with the control bit.
- Injection throttling during an epoch change, the reinjection storage rule and
  the exemption of reinjected packets from throttling.
- The event FIFO and the interrupt; `irq_o` is held low.
- `make pnr`, the coverage target and the formal target.
- The rules the epoch models fixed for the RTL (see the table-epoch document):
  arm and commit refused while the router is disabled, an escape head bound to
  the bank of its epoch when it is written and ejected when there is none,
  and retire refused when a head of its bank arrives in the same cycle. The
  current RTL arms and commits while disabled and looks up the bank by epoch at
  route compute. The eight directed cases in
  `dv/tests/cases/epoch_counterexamples.txt` are not coded in the network
  testbench yet, because they need retire, the drain counters and the escape
  timeout.

Defects and weaknesses:

- Clearing `CTRL.enable` while the local node has part of a packet in the local
  input buffer leaves that lane's packet open, and the next local packet is
  joined to it. This is fixed by the poisoned tail on link drop above.
- The allocation loop (R6) meets the clock with the default synthesis run but
  missed it by 40.5 ps with one other synthesis seed. It has no margin for
  layout yet.
- A write that clears a counter can lose an event counted in the same cycles.
- The credit loop measures 19 cycles on a 6-cycle link against the plan's
  2L + 6 = 18, so the adaptive lane reaches about 0.86 flits per cycle there
  instead of full rate. The back-to-back test uses 4-cycle links.
- A reset of one router alone under traffic is not tested, because its
  neighbours need the link-fault handling above. The network test
  `reset_traffic` resets every router together.
- The one-flit saturation figure inside a fault region and the escape and
  control lane rates are documented in the design review but not measured yet.
