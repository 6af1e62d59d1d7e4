# Nessebar-LLC

Nessebar-LLC is one slice of a shared last-level cache. A chip instantiates
it eight times behind an address hash. Each slice holds 2 MiB in 16 ways,
tracks what the sixteen private L2 caches hold in a 49,152-entry snoop filter,
keeps 48 read misses and 32 write-backs in flight, and talks to the L2s over a
coherent valid/ready protocol, to memory over AXI4, to I/O masters over an
AXI4 slave port, and to software over APB. Everything runs on one clock of
333 MHz in ASAP7.

```
            L2s (16 cores)                               APB
   REQ WB SNPRSP ACK |  ^ SNP RSP DAT credit verdict      |
                     v  |                                 v
   +--------------------+---------------------------------------+
   |  ingress --> P0 arbiter --> tag pipeline P1..P5 --> regs   |
   |     |                         |  LLC tags, SF rows (SECDED) |
   |     v                         v                             |
   |  line buffers <--> trackers (48 MSHR, 32 WBB, hazard CAM)   |
   |     ^   ^              |  snoop engine                      |
   |     |   +-- data array (4 banks, SECDED, poison)            |
   |     |                  |                                    |
   |  memory port (AXI4 master, write-pending table)   egress    |
   +---------------------------|---------------------------------+
                               v
                        memory controller
```

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | ports, messages, flows, ordering, registers: the contract |
| doc/microarchitecture.rst | units, pipeline, signals between units |
| doc/protocol_models.rst | the Murphi models and what they decided |
| doc/design_review.rst | review findings and the tests that cover them |
| sw/include/nb_llc_regs.h | register offsets and fields for software |

## Build and test

The test command is:

```
make lint test elab
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the slice at both sizes |
| `make test` | every unit testbench and the top-level tests, ending with `N passed, N failed` |
| `make elab` | Yosys (read_slang) elaboration: no latch, loop, undriven or multiply driven net |
| `make model` | the Murphi models with rumur (apt package `rumur`), outside CI |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv`, each on a copy of the tree against its unit test, outside CI for now |
| `make synth` | OpenROAD flow synthesis of the full-size slice, timed at the slow corner before placement (see doc/physical.rst) |

The slice takes one parameter, `LLC_SETS`: 2048 for the full 2 MiB slice,
256 for the 256 KiB build used by layout and by the tests. The snoop filter
always has twice as many sets.

## Status

The coherent main path is built end to end with plain SRRIP: REQ, WB, SNPRSP
and ACK intake with credits, the P0 arbiter, the tag pipeline (LLC tags and
SF rows read in parallel, SECDED on both, SRRIP and SF victim choice, busy-way
masks, the decision table for reads, upgrades, write-backs, notices,
back-invalidations, cleanup and data passes), the 48 MSHRs and 32 WBBs with
the hazard CAM, wait chains and read-after-write forwarding, the snoop engine,
the four data banks with SECDED and poison, the line buffers, the AXI4 memory
port with its write-pending table, the DAT and RSP egress, and the APB
registers for identification, status, errors and caps.

Replacement and learning follow the hierarchy-aware policy: dead hints and
the allocate, send-to-memory or drop decision for write-backs and notices,
sample sets that run plain SRRIP, per-core class counters that halve every
128 sample evictions, the dynamic or static power-of-two threshold, the
64-bit verdict sideband, and the per-class statistics and per-core counters
on APB.

Partitions and maintenance are built as well: 16 partitions with way masks,
occupancy limits and live occupancy counts that act on victim choice, reclaim
walks after a mask or limit is narrowed, range clean and clean-invalidate
(coherent, through the SF), set/way clean and clean-invalidate, the full flush
under traffic with its flush rule for dirty write-backs, the damaged-mark
clear, the patrol scrubber, and the maintenance, partition and scrubber
registers.

Atomics and the AXI4 I/O slave are built on one shared flow: the first pass
invalidates every L2 holder and gathers the old line into the MSHR buffer, a
pipelined modify step applies the atomic (add, swap, compare-and-swap, signed
and unsigned min and max, 32 and 64 bits) or merges the strobed I/O bytes,
and a data pass updates the LLC copy, allocates (atomics, and I/O writes with
the stash hint as C4 at RRPV 0) or writes memory. The I/O slave splits INCR
bursts into line operations under `IO_CAP`, keeps writes of one AWID visible
in order, serves coherent read-once reads, and answers WRAP, FIXED and
oversized bursts with SLVERR.

`make synth` has not yet finished a run of the current RTL, and no layout has
been made.

### Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Unloaded hit latency, REQ to first DAT | at most 12 cycles | 11 cycles in every bank | `make test` (top_hit_latency) |
| Random hits over all banks | at least 90% of a line every two cycles | 100% | `make test` (top_hit_bandwidth) |
| AXI R busy against a 60-cycle memory, read misses | at least 85% | 99.9% | `make test` (top_r11_mem_bandwidth) |
| AXI R busy, store misses with dirty evictions | at least 85% | 99.7% | `make test` (top_r11_mem_bandwidth) |

All figures are at `LLC_SETS=256` in Verilator. No timing, area or layout
figure of the current RTL exists yet: the full-size `make synth` run was still
in technology mapping when these figures were taken, and `make pnr` was not
run. doc/physical.rst gives the state of both.

The 20 rows of `dv/mutants/table.tsv` ran with `dv/mutants/run.py` on the
shared machine. Thirteen were killed by their unit tests and two survived
(M10 and M15), both waived in `dv/mutants/waivers.tsv` because no legal
stimulus can tell them from the design. The builds of M16 to M20 ran past the
runner's time-out, which it then wrongly reported as build failures (fixed
since). Run by hand on the binaries that finished later, M16, M17 and M18 were
killed and M19 survived. M19 (`>` to `>=` in a cap clamp of nb_mem_port) gives
the same value for every input, and `dv/mutants/equiv.py` is there to prove
that with eqy, but the proof was not run. M20 has not been run.

### Known issues

Tests that fail today stay in `make test` and are listed, with their reasons,
in `dv/tests/cases/known_issues.txt`; the runner reports them as KNOWN-FAIL.

| Issue | Reason |
|---|---|
| top_random_16core, top_reset_under_traffic | after the L2s write everything back, the scoreboard's backdoor decode of a few dirty LLC copies flags beat 1 as poisoned, while core reads of every word before and after the write-back see no poison; either that decode or the stored check bits are wrong, and the fault is not located yet |
| top_tag_sf_ue_poison | counts and poisoned reads pass; the test then clears the damaged marks, and that clear is not built |
| top_r1_mem_write_order | the snoop and I/O parts pass; the atomic part relies on zero way masks to force the result to memory, and partitions are not built |
| top_r3_llc_victim_busy | the atomic part passes; the scoreboard is not told of I/O writes by the I/O master model, and the set/way part needs maintenance |
| `IO_CAP`, I/O error count | the register block does not export `NB_MSHR_CAPS.IO_CAP` yet, so the I/O slave uses its reset value 8; I/O and reserved-atomic error events share the ingress's event input and are sent in cycles it leaves free |
| I/O issue rate | the I/O slave offers one line operation at a time and waits until it has taken effect, about one line every six cycles |
| top_r8_poison_wb | needs the full flush, which is not built |
| Full flush under traffic, R7 and R9 tests | maintenance and partitions are not built, so top_r7_final_flush, top_flush_under_traffic and top_r9_partition_change are not written |
| End-of-test memory check | without the full flush, tests compare memory with the dirty LLC copies laid over it through the backdoor, not memory alone after a flush as the requirements ask |
| Data error first address | the data array reports the set and way of a data error but not the tag, so `NB_ERR_FIRST_ADDR` holds only the index bits for data errors |
| `NB_DAMAGE_CTRL.CLEAR` | has no effect; clearing the damaged marks needs a walk of every row that is not built |
| CI time | `make lint test elab` takes longer than the ten minutes aimed at, mostly building the top-level testbench |
| Unit test build time | unit testbench builds take 30 to 100 s each on a loaded machine, above the 30 s aimed at |
| Timing | no `make synth` run of the current RTL has finished, so no path is known to pass or fail 3.0 ns. The last diagnostic run (memory limit raised, older RTL) failed only in the data banks at full size (WNS -2,553.8 ps), which the staged data RAM addresses; whether it does is not yet measured |
| Cells at 256 KiB | the last diagnostic run counted about 408,000 cells at 256 sets against 60,000 to 80,000 in the plan. Out-of-context runs of older RTL put about 230,000 of them in the trackers, 90,000 in the tag pipeline, 63,000 in the data array, 45,000 in the egress and 44,000 in the memory port (doc/physical.rst). No reduction has been made |
| Layout | no unit and no slice has been laid out; the slice is past 40,000 cells, so layout may go unit by unit, but no unit layout was run with the current RTL and constraints |
| Mutants | 20 of the 30 rows are drawn (from the data array, RAM wrappers, ECC, line buffer, memory port, egress, SRRIP and SF victim); the units in flux have no rows yet. M19 survives without its eqy proof and M20 has not run. `make mutants` is not in CI, because its run time on eight cores could not be measured on the shared machine (builds there took up to an hour each) and M19 and M20 are undecided |
| Protocol model findings | the models found four faults in the plan (a victim queued behind a waiting tracker, same-line writes leaving before their AW order is fixed, a re-pass issued just before an insertion, forwarding from a stale WBB); the rules are in doc/protocol_models.rst, the RTL does not follow them yet and their directed tests are not written |
| Formal, coverage | not started; they join CI once every unit runs at the top level |

