# Corrie-LLC

Corrie-LLC is one slice of a shared last-level cache: 2 MiB, 16 ways, 64-byte lines, in hand-written
SystemVerilog. Sixteen slices sit on the mesh of a 16-core analytics processor, one per core tile, in
front of four DDR5 channels. The slice is physically addressed and memory-side, below the home-node
directories, and sees demand and prefetch reads, full and partial writes, stash writes and maintenance
operations. It has an AXI4 slave upstream, an AXI4 master downstream and APB4 registers,
all on one clock at a target of 425 MHz in ASAP7.

```
        AXI4 slave (AR, AW, W)                                    APB4
               |                                                    |
         +-----v------+  issue   +--------------+  config    +------v------+
         |  ingress   |--------->|     tag      |<-----------|  registers  |
         | table, WRR |<-result--|   pipeline   |--stats---->| maintenance |
         +-----+------+          |  T0 .. T3    |<--ops------|   engine    |
               | B, trackers     | predictor    |            +-------------+
               |                 +--+---+---+---+--events--> prefetch feedback --> throttle
         +-----v------+  data       |   |   |
         | responses  |<------------+   |   +------------+
         |  (R)       |<--+       +-----v-----+    +-----v-----+
         +------------+   |       |   MSHR    |    |    WBB    |--> AXI4 master AW, W, B
                          +-------|  file and |    +-----^-----+
                          |       | fill slots|          | victims, write-backs
                    +-----+-----+ +-----+-----+          |
                    |   data    |<------+ fill   --------+
                    |   banks   |                AXI4 master AR, R
                    +-----------+
```

## Release 1.0

This is release 1.0 of the slice. Every feature below is in the RTL and tested at the top level, and
the VERSION register reads 0x0001_0000. Since the release, the slice carries the partition of every
downstream request on ARUSER and AWUSER for the memory-bandwidth regulator and holds RVALID,
the downstream AWVALID and WVALID, the throttle strobe and the interrupt low from the first cycle of
reset. Its timing work, the split of the WBB and the register file, and the figures below are newer
than the release.
The streaming-miss rate, setup timing at 425 MHz and the CI run time miss their targets. These misses, the
verification gaps and the known design weaknesses are listed in the Known issues document.

## Features

- 2,048 sets of 16 ways, 31-bit tags, SRRIP replacement with 2-bit RRPV, four data banks.
- AXI4 slave with 48-bit addresses, 512-bit data and 8-bit IDs; one request accepted per cycle, reads of
  one ID returned in order, hits passing misses across IDs, posted writes with B in acceptance order.
- Registered ARREADY, AWREADY and WREADY with a one-entry skid register on each address channel, so no
  upstream input reaches an output in the same cycle.
- 32-entry request table in 16 per-partition queues with same-line ordering, weighted round-robin issue
  and replay without a replay queue.
- 48 MSHRs with up to four merged targets, write strobes merged into fills, at most 12 prefetch misses,
  prefetches dropped rather than replayed, promotion of a prefetch miss on a demand merge.
- 16-entry write-back buffer with read hits, partial merges and full-line overtakes, one write per line
  in flight downstream, and at most 12 entries per partition.
- Downstream ARUSER and AWUSER with the partition of every request: a miss carries its MSHR's
  partition, a write-back the partition that owned the line, and a no-allocate write its
  requester's.
- Error handling: SLVERR for bursts, error fills with their write bytes sent on to memory, sticky error
  registers with the failing address and an interrupt.
- Partitions: 16 partition IDs, each with a way mask, minimum and maximum occupancy, an MSHR
  reservation and an issue weight; stash writes allocate in a chosen partition and update another
  partition's line in place.
- APB4 registers: identification, release, build, per-partition configuration, counters and occupancy,
  sticky errors, maintenance control and status.
- Join partition, insertion predictor (16K counters trained by reuse) and prefetch feedback with a
  per-core throttle level.
- Maintenance operations: clean, invalidate and flush of one line, one partition or the whole slice,
  with traffic running. A walk records the in-scope ways of each set at its first visit and claims the
  next free WBB entry when it is refused one, so it finishes within a stated number of visits per set.
- Build parameters: `SETS` and `MSHRS` (2,048 and 48; 256 and 16 for layout), and `PREDICTOR_EN`,
  `JOIN_EN`, `FEEDBACK_EN`. Two builds ship: the default build and the lean build, which clears all
  three options.

## Measured results

| target | requirement | measured | make target |
|---|---|---|---|
| requests accepted per cycle, all hits at random addresses, no backpressure | at least 0.85 | 1.0 | `make test` |
| unloaded read-hit latency, AR handshake to RVALID | at most 10 cycles | 9 cycles | `make test` |
| streaming misses with a 102-cycle memory | 0.4706 lines per cycle (12.8 GB/s) | 0.4528 lines per cycle, each MSHR used again after 105 or 109 cycles, 106 on average (missed) | `make test` |
| victim hit-rate drop under a streaming aggressor (256-set build) | at most 2 points | 0.0 points | `make isolation` |
| victim's wait for an MSHR, 99th percentile, bounded from above by its miss time from upstream to downstream AR less the unloaded time (256-set build) | at most 8 cycles | at most 8 cycles (AR to AR 8 cycles above unloaded) | `make isolation` |
| prefetch level of a low-accuracy core | minimum within two intervals | minimum 1.41 intervals after the accuracy fell | `make test` |
| worst setup slack at 425 MHz, full size, slow corner | 0 ps or better | -72 ps, total -911 ps over 48 endpoints (missed) | `make synth` |
| worst setup slack at 425 MHz, layout size, slow corner | 0 ps or better | -57 ps, total -270 ps over 11 endpoints (missed) | `make synth-small` |
| layout at the layout size: routed, no DRC fault, setup and hold met at both corners | all met | met: 0 router DRC violations, 0 unrouted nets, setup +416 ps (WC), hold +25 ps (WC) and +17 ps (BC); 29 min 0 s on 4 threads beside other runs | `make pnr` |
| routed netlist of the layout size equal to the RTL | proved | equivalent, 6 min 16 s | `make equivalence` |
| routed netlist from unknown values: outputs known after reset, traffic test | pass | pass, 14 min 56 s | `make gate` |
| synthesized netlist of the layout size equal to the RTL | proved | equivalent, 4 min 24 s | `make equivalence` with `EQUIV_NETLIST` set to the `make synth-small` netlist |
| synthesized netlist from unknown values: outputs known after reset, traffic test | pass | pass, 14 min 44 s | `make gate-synth` |
| line and branch coverage | at least 90% | 99.6% of lines, 99.1% of branch arms, every cover-point bin hit or excluded | `make coverage` |
| mutants killed or proved equivalent, at most two waived | all | 39 live rows: 37 killed, 2 proved equivalent, none waived | `make mutants-ci` |
| CI run on a clean clone, both blocks | about half an hour | 49 min 30 s (2,970 s) on 8 cores, nothing else running (missed) | `.ci/run` |

The layout runs the whole slice at the reduced size of 256 sets and 16 MSHRs with every feature in
(about 340,000 cells after synthesis), from the same RTL, file lists and SDC as `make synth`,
with the port delays counted from the earliest flop's clock once the clock tree is built. The
layout, synthesis, equivalence, gate-level and isolation figures are from the current RTL.

The misses are explained in the Known issues document, with every other open point.

## Memory-bandwidth regulator

The regulator (`crl_mbr`) is a companion block of its own, usable without the slice. It sits
between the memory network and one DDR5 controller port, and decides in each cycle which held
request goes next to the controller, so that each of 16 partitions gets its guaranteed bandwidth
while it has demand, never takes more than its limit, and uses idle bandwidth beyond its limit only
where software allows it. The slice marks every downstream request with its partition on AxUSER
for it. Its RTL is in `rtl/mbr/` (file list `rtl/mbr/crl_mbr.f`), its tests in `dv/mbr/`, its
documents in `doc/mbr/` and its C header in `include/crl_mbr_regs.h`. It shares the slice's RAM
wrapper.

```
   AXI4 slave from the memory network (AR, AW, W)                 APB4
          |                |         ^ R, B                         |
    +-----v-----+    +-----v-----+   |                        +-----v-----+
    |   read    |    |   write   |   |  credits               | registers |
    |  queues   |    |  queues   |   |  per partition         | counters  |
    |  16 x 4   |    |  16 x 4 + |   |                        +-----+-----+
    |  same-ID  |    | beat RAM  |   |                              | rates, bursts, limits
    +-----+-----+    +-----+-----+   |                        +-----v-----+
          | heads by partition       |       classes          |  budgets  |
    +-----v----------------v-----+   |  <---------------------| 2 buckets |
    |  read and write arbiters   |---+-- charges ------------>| per part. |
    +-----+----------------+-----+   |                        | and port  |
          |                |         |                        +-----------+
    +-----v----------------v---------+---+
    | output queues, W order, R and B    |
    | slices, outstanding counts, error  |
    | slots                              |
    +-----+------------------------------+
          v AXI4 master to the controller
```

### Release 1.0

This is release 1.0 of the regulator, and its VERSION register reads 0x0001_0000. Every feature
below is in the RTL and tested at the top level. The open points of the regulator are listed in
its own Known issues document (`doc/mbr/known_issues.rst`).

### Features

- AXI4 slave and master with 48-bit addresses, 512-bit data, 10-bit IDs and the partition on
  AxUSER. Every transfer is one beat, and each request costs one beat of budget.
- A read queue and a write queue of four entries per partition, with registered ARREADY, AWREADY
  and WREADY and a one-entry skid register on each address channel.
- A credit pulse per partition and channel for every freed entry, so a master that keeps to its
  credits never blocks the port. A master that ignores them is still served.
- W beats taken with their AW or one beat ahead of it, in a 64 x 576-bit beat RAM.
- Same-ID order across partitions by links to the youngest held request of the ID. Different IDs,
  and reads against writes, are not ordered.
- A minimum and a maximum token bucket per partition and a port bucket, in beats with 12 fraction
  bits, each with its three next levels worked out ahead of the grants.
- Classes NONE (hard limit reached), 0 (within the minimum), 1 (within the maximum) and 2 (beyond
  it, when allowed), round-robin within the class on each channel, classes 1 and 2 held by the
  port bucket and while the other channel holds or waits with a class 0 request.
- Bursts answered with SLVERR from a one-entry error slot per channel that waits only for
  requests of the burst's ID hash, with a sticky error record, a counter and an interrupt.
- APB4 registers: identification, release, control, port rate, queue depths, per-partition rates,
  burst, hard limit, beat and throttle counters and bucket levels.

### Measured results

| target | requirement | measured | make target |
|---|---|---|---|
| requests issued per cycle on each of AR and AW, 16 partitions under budget, controller always ready | at least 0.95 | 0.995 on AR, 0.995 on AW | `make test` |
| the same with one partition alone and a credit loop of two cycles | at least 0.95 | 1.0 on AR, 1.0 on AW | `make test` |
| AR handshake to downstream ARVALID, idle regulator | 2 cycles | 2 cycles | `make test` |
| later of AW and W handshake to downstream AWVALID, idle regulator | 3 cycles | 2 cycles, W with, before or after its AW | `make test` |
| beats of a hard-limited partition in any window of T cycles | at most MAX_RATE x T + BURST + 2 | 2 beats under the bound in the worst window (`test_mbr_perf`), 0.25 under it over 100,000 cycles with MIN_RATE above MAX_RATE (`test_mbr_review`) | `make test` |
| a partition with MIN_RATE 0.5 and demand, aggressors flooding both channels, controller taking 0.94 beats per cycle mixed, PORT_RATE 0.94 | at least 0.5 x 0.99 beats per cycle over 20,000 cycles | 0.5007 beats per cycle | `make test` |
| requests of other ID hashes delayed by an error burst | none | none of 48 | `make test` |
| reads of a partition at MIN_RATE 0.5 beside a partition writing at full demand, controller alternating between reads and writes at 0.94 beats per cycle | at least 0.5 x 0.99 beats per cycle | 0.4999 beats per cycle | `make test` |
| worst setup slack at 425 MHz, slow corner | 0 ps or better | +59 ps, no failing endpoint | `make synth-mbr` |
| layout: routed, no DRC fault, setup and hold met at both corners | all met | met: 0 router DRC violations, 0 unrouted nets, setup +507 ps (WC), hold +29 ps (BC) and +39 ps (WC); 445 s on 4 threads beside other runs | `make pnr-mbr` |
| routed netlist equal to the RTL | proved | equivalent, 73 s | `make equivalence-mbr` |
| synthesized netlist equal to the RTL | proved | equivalent, 45 s | `make equivalence-mbr` with `MBR_EQUIV_NETLIST` set to the `make synth-mbr` netlist |
| routed netlist from unknown values: outputs known after reset, traffic test | pass | pass | `make gate-mbr` |
| synthesized netlist from unknown values | pass | pass | `make gate-mbr-synth` |
| line and branch coverage | at least 90% | 100.0% of lines, 99.5% of branch arms, every cover-point bin hit | `make coverage` |
| mutants killed or proved equivalent | all | 15 live rows: 14 killed, 1 proved equivalent, none waived | `make mutants-ci` |

The regulator is laid out whole at its shipped size, from `syn/mbr_config.mk` and
`syn/crl_mbr.sdc`. Since the release its credit pulses and interrupt are held low from the first
cycle of reset and its APB read mux picks each register's partition before the register, and the
figures are from this RTL.

## Using the repository

The test command is `make ci`, which runs lint, the unit and top-level tests, the synthesis lint, the
proofs, the mutants and the coverage measurement.
CI runs `.ci/run`, which installs the Python packages into a virtual environment under `build/` and then
calls `make ci`. The steps run side by side with one job a core (`make ci JOBS=4` takes four), and the
log ends with each step's result, wall time and CPU time.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and lean builds and the regulator |
| `make test` | unit testbenches and the cocotb top-level suite on both builds and the small build, and the regulator's suite |
| `make elab` | synthesis lint of both blocks: no latch, loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage of each block's suite under Verilator, and the test plans' cover points |
| `make formal` | unbounded proofs of MSHR merging and read ordering at 4 MSHRs and 4 ways, the regulator's proofs at two partitions, and the same properties in simulation |
| `make mutants` | the planted one-line faults of `dv/mutants/mutants.tsv` against their tests (`make mutants-ci` runs the rows of the units listed for CI) |
| `make soak` | the mixed random soak, `SEEDS` seeds (10 by default) on each build (`make test` runs four a build) |
| `make isolation` | the partition isolation target on the 256-set build |
| `make model` | the slice's two Murphi protocol models and the regulator's order model (needs Debian's `rumur`; not run in CI) |
| `make synth` | full-size synthesis with ASAP7 SRAM macros at 425 MHz (not run in CI) |
| `make synth-small` | the same at the layout size, 256 sets and 16 MSHRs (not run in CI) |
| `make pnr` | layout of the layout-size netlist in the OpenROAD flow, and its results table (not run in CI) |
| `make equivalence` | equivalence of the routed netlist with the RTL (not run in CI) |
| `make gate`, `make gate-synth` | gate-level run of the routed or the synthesized netlist from unknown values (not run in CI) |
| `make synth-mbr`, `make pnr-mbr`, `make equivalence-mbr` | synthesis, layout and equivalence of the regulator (not run in CI) |
| `make gate-mbr`, `make gate-mbr-synth` | gate-level runs of the regulator's routed or synthesized netlist (not run in CI) |

The tools behind each step, and their versions, are listed in `tools/README.rst`. The documents are in
`doc/`: the interface specification, the microarchitecture and unit pages, the register map, the
design review, synthesis, verification and the known issues.

| folder | contents |
|---|---|
| `rtl/` | the RTL, one module per file, and the file lists of the two builds; the regulator in `rtl/mbr/` |
| `dv/` | reference models, cocotb top-level tests, unit testbenches, protocol models, mutants; the regulator's in `dv/mbr/` |
| `doc/` | specification and design documents (reStructuredText); the regulator's in `doc/mbr/` |
| `include/` | C register headers of both blocks |
| `syn/` | timing constraints, library settings and the layout configuration |
| `tools/` | everything that names the team's synthesis, layout, simulation and equivalence tools |
