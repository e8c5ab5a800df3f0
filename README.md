# Hokitika-HN

Hokitika-HN is a directory home node slice for a coherent mesh of 32 or 64
caching agents. Memory is interleaved by line over 16 such slices. Each slice
keeps an inclusive snoop filter of 2,048 sets by 12 ways with SECDED, orders
every request to its lines in 64 transaction trackers with per-line wait lists,
snoops and forwards between agents (three-hop transfers), and reads and writes
memory through a 256-bit AXI4 master. The specification is
[doc/interface.rst](doc/interface.rst).

## Block diagram

```
              inbound link (REQ, RSP, DAT)                outbound link (RSP, SNP, DAT)
                        |                                              ^
                        v                                              |
                  +-----------+   requests    +-----------+      +-----------+
                  | hk_ingress|-------------->| hk_tracker|      | hk_egress |<----------+
                  +-----------+               | hk_retry  |      +-----------+           |
                    |       | responses       +-----------+        ^   ^   ^             |
                    |       v                   |  lookups         |   |   |             |
                    |  +---------+  decisions +-------------+      |   |   |  snoops     |
                    |  | hk_race |<---------->| hk_dir_pipe |      |   |  +----------+   |
                    |  +---------+            | filter RAMs |      |   +--| hk_snoop |   |
                    |   |   |   |             +-------------+      |      +----------+   |
                    |   |   |   +--------------------------------- + responses, CompData |
            data    v   |   v                                                            |
                  +---------+     +-----------+                                          |
                  | hk_dbuf |<--->| hk_atomic |------------ AtomicResult ----------------+
                  +---------+     +-----------+
                       ^
                       v
                  +---------+
                  | hk_mem  |<====> AXI4 memory master (256-bit)
                  +---------+
```

## Features

| Feature | State in this release |
| --- | --- |
| FM32 variant, full-map sharer vector | Built |
| Requests ReadShared, ReadUnique, CleanUnique, WriteBack, Evict, Atomic | Built |
| Three-hop forwarding, victim recall, Retry with age-ordered credit grants | Built |
| SECDED filter entries, poison on every data path | Built |
| LP64 variant (four pointers, coarse vector) | Not built |
| I/O-coherent AXI4 slave | Not built: the ports are present, every ready is low |
| APB maintenance registers, error log, scrub, sweep | Not built: every access ends with PSLVERR |

## Build and test

The test command, which continuous integration runs through `.ci/run`, is:

```
make lint elab test
```

`make model` runs the protocol models (outside continuous integration) and
`make synth` synthesizes the full design. The tools behind each step are listed
in [tools/README.rst](tools/README.rst).

## Measured results

Measured figures and the known-issues list are in
[doc/results.rst](doc/results.rst).
