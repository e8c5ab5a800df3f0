# Hokitika-HN

Hokitika-HN is a directory home node slice for a coherent mesh of 32 or 64
caching agents. Memory is interleaved by line over 16 such slices. Each slice
keeps an inclusive snoop filter of 2,048 sets by 12 ways with SECDED, orders
every request to its lines in 64 transaction trackers with per-line wait lists,
snoops and forwards between agents (three-hop transfers), and reads and writes
memory through a 256-bit AXI4 master. An I/O write can stash its line in a
named agent's cache, and the general trackers are partitioned among four QoS
classes. The ports and registers are specified in
[Hokitika-HN Interface Specification](doc/interface.rst).

## Block diagram

```
        inbound link (REQ, RSP, DAT)                    outbound link (RSP, SNP, DAT)
                  |                                                  ^
                  v                                                  |
            +-----------+   requests    +-----------+          +-----------+
            | hk_ingress|-------------->| hk_tracker|          | hk_egress |<------------+
            +-----------+               | hk_retry  |          +-----------+             |
              |       | responses       +-----------+            ^   ^   ^               |
              |       v                   |  lookups  ^          |   |   |               |
              |  +---------+  decisions +-------------+  walks   |   |   |  snoops       |
              |  | hk_race |<---------->| hk_dir_pipe |<------+  |   |  +----------+     |
              |  +---------+            | filter RAMs |       |  |   +--| hk_snoop |     |
              |   |   |   |             +-------------+       |  |      +----------+     |
              |   |   |   +-------------------------------------+  responses, CompData  |
      data    v   |   v                                       |                          |
            +---------+     +-----------+                     |                          |
            | hk_dbuf |<--->| hk_atomic |---------------------|---- AtomicResult --------+
            +---------+     +-----------+                     |
             ^   ^   ^                                        |
             |   |   v                                  +-----------+
             |   | +---------+                          | hk_maint  |<====> APB registers, irq
             |   | | hk_mem  |<====> AXI4 memory master | error log |
             |   | +---------+       (256-bit)          +-----------+
             |   v
            +---------+
            | hk_io   |<====> AXI4 I/O slave (256-bit), operations through hk_tracker
            +---------+
```

## Features

The table below gives the state of each feature. The I/O stash and the QoS
partition are the first two features added after release 1.0.

| Feature | State |
| --- | --- |
| FM32 variant, full-map sharer vector | Built |
| LP64 variant, four pointers overflowing to a coarse vector of eight groups | Built |
| Requests ReadShared, ReadUnique, CleanUnique, WriteBack, Evict, Atomic | Built |
| Three-hop forwarding, victim recall, Retry with age-ordered credit grants | Built |
| Recall trackers given in age order through a recall queue, one bound for victims, claims and walks | Built |
| Reset registered at the block edge, a reset register per unit, port outputs gated from the first reset cycle | Built |
| Every port output driven from registers, with no path from an input port | Built |
| SECDED filter entries, poison on every data path | Built |
| Sender checks on responses and data, with protocol error reports | Built |
| I/O-coherent AXI4 slave | Built |
| APB maintenance registers, error log, interrupt, range clean, sweep, scrub | Built |
| I/O stash: a write names a target agent in AWUSER and its line is placed in that agent's cache in E, with enable and outcome counts | Built |
| QoS partition: a 4-bit QoS value on every request and I/O operation mapped to four classes, a reserve and a limit of general trackers per class, one grant queue per class in Retry order, class on Retry and CreditGrant, AxQOS on the memory port | Built |

## Build and test

The test command, which continuous integration runs through `.ci/run`, is:

```
make lint elab test coverage formal mutants
```

The variant is chosen by defining `HK_LP64` for the whole build (LP64), or
not (FM32). Lint, elaboration and synthesis run on both variants, and
`make test` runs the top-level tests on both, as the testbenches `top` (32
agents) and `top64` (64 agents). `make test` also records the line, branch
and cover-point coverage of every Verilator run, which `make coverage` merges
and checks against 90% of lines and branches on each build. `make model` runs
the protocol models (outside continuous integration) and `make synth`
synthesizes both variants of the full design. Outside continuous integration,
`make pnr` places and routes each variant whole (not unit by unit) with the
stock OpenROAD-flow-scripts from `syn/config.mk` and `syn/hk_top.sdc`, one
build after the other (run `make pnr-fm32` and `make pnr-lp64` as two calls
to lay both out at once, because under `make -j` the flow stops after its
first step), `make
equiv` proves each routed netlist equal to its RTL, and `make gl` simulates
the synthesized and the routed netlists. `make formal` runs the SymbiYosys proofs
of tracker allocation, grant order, wait-list order, the head and issue
bounds, the recall queue's order and promptness, the class partition's counts,
limits, grants, order, credits, waits and I/O admission, exclusive ownership,
the waiting read drop and the saturating counts of the maintenance unit, each
for every depth. The grant bound (task grant_wait) is a bounded check to depth
32, which the design fails at step 27, and is listed as a known issue, and
part_cover is a cover task. The tracker, queue, partition and drop proofs run
on a reduced-size build selected by `HK_FORMAL_SMALL`, with two classes. The
results' formal table says what each task checks. The tools behind each step
are listed in [Hokitika-HN Tools](tools/README.rst).

## Measured results

The table below gives the figures of both variants. The full tables, the
known-issues list and what was not run are in
[Measured Results and Issues](doc/results.rst).

| Figure | Target | FM32 | LP64 | Make target |
| --- | --- | --- | --- | --- |
| Header accepted to memory read issued | 7 cycles | 3 | 3 | `make test` (latency) |
| Header accepted to first snoop at the port | 7 cycles | 7 | 7 | `make test` (latency) |
| Completions waited behind after the first Retry | 32 | 30 | 62 (missed) | `make test` (fairness) |
| AXI read data busy, streaming cold misses | 90% | 100% | 100% | `make test` (stream) |
| I/O write data busy, full-line writes, every one stashing | none | 50% | 50% | `make test` (io_throughput) |
| Worst wait from Retry to CreditGrant of a reserved class against a flooding class, and the specification's bound | none | 318 of 1,580 cycles | 864 of 5,306 cycles | `make test` (qos_flood) |
| Line and branch coverage of the design | 90% | 99.7% lines, 98.8% branches | 99.4% lines, 97.9% branches | `make coverage` |
| Clock at the slow corner, layout estimate | 425 MHz | met, 6 ps to spare | met, 46 ps to spare | `make synth` |
| Timed paths from an input port to an output port | none | none | none | `make synth` |
| Ports and endpoints without constraints | none | none | none | `make synth`, `make pnr` |
| Whole continuous integration run, 8 cores | 45 min | 64 min 40 s for the QoS partition, both builds, 3,050 s of it in the mutant stage (missed); not measured whole for this release | | `.ci/run` |

Both builds were placed and routed whole and meet sign-off at both corners:
every signal net routed, no DRC violation from the router, every port but the
clock with minimum and maximum delays and every endpoint timed, and setup and
hold slack of zero or more at WC and BC, timed on the parasitics extracted
from the routed wires. `make equiv` proved each routed netlist equal to its RTL, and
`make gl` ran the reset-from-X check and the smoke test on the synthesized and
the routed netlists.

| Layout figure | FM32 | LP64 | Make target |
| --- | --- | --- | --- |
| Worst setup slack, WC / BC | +168.1 / +766.6 ps | +173.4 / +740.8 ps | `make pnr` |
| Worst hold slack, WC / BC | +64.6 / +14.6 ps | +82.4 / +9.0 ps | `make pnr` |
| Clock skew, WC / BC | 143.2 / 88.9 ps | 136.3 / 79.9 ps | `make pnr` |
| Standard cells | 573,476 | 584,648 | `make pnr` |
| Core area, utilization | 351,938 um2, 45.4% | 357,212 um2, 45.5% | `make pnr` |
| Routed netlist equal to RTL | proved | proved | `make equiv` |

## Repository

| Folder | Content |
| --- | --- |
| `rtl/` | The design, with `hk.f`, `sim.f` (RAM models) and `chk.f` (bound checkers) |
| `dv/` | Unit and top-level testbenches, the C reference model, the test list and the mutants |
| `model/` | The Murphi protocol models |
| `doc/` | Specification, protocol models, design review and results |
| `sw/` | The C register header of the maintenance port |
| `syn/` | Timing constraints |
| `tools/` | Tool commands and versions |
