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
registers for identification, status, errors and caps. The trackers follow
the ordering rules that the protocol models settled (doc/protocol_models.rst):
victim and back-invalidation buffers are placed behind the chain members that
have passed, memory requests leave only from a chain's head, a re-pass that no
longer heads its chain is squashed, and forwarding is limited to reads.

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
under traffic, during which dirty write-backs, atomic results and I/O writes
go to memory, the damaged-mark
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

Every top-level test but six (see the known issues) ends with a full flush
through the registers, after which memory alone must hold the scoreboard's
value of every line.

`make synth` has not finished a run of the current RTL, and no layout has been
made.

### Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Unloaded hit latency, REQ to first DAT | at most 12 cycles | 11 cycles in every bank | `make test` (top_hit_latency) |
| Random hits over all banks | at least 90% of a line every two cycles | 100% | `make test` (top_hit_bandwidth) |
| AXI R busy against a 60-cycle memory, read misses | at least 85% | 99.9% | `make test` (top_r11_mem_bandwidth) |
| AXI R busy, store misses with dirty evictions | at least 85% | 99.7% | `make test` (top_r11_mem_bandwidth) |
| Total hits under sixteen-core traffic against the model replayed in handshake order | within 2% | 1825 against 1804 (1.2%) | `make test` (top_policy_hits) |
| Protocol models, three cores and two lines | no error | nb_msg 213,406 states in 56 s, nb_pipe 1,024,720 states in 52 s, no error | `make model` |

All simulation figures are at `LLC_SETS=256` in Verilator. No timing, area
or layout figure of the current RTL exists: `make synth` of the full-size
slice did not finish within the time it was given (it was still in
technology mapping), and `make pnr` was not run. doc/physical.rst gives the
state of both and the figures of older diagnostic runs.

The 20 rows of `dv/mutants/table.tsv` ran with `dv/mutants/run.py`. Sixteen
were killed by their unit tests (M16 to M18 by hand on binaries built after
the runner's time-out, which is fixed since), two are waived in
`dv/mutants/waivers.tsv` because no legal stimulus can tell them from the
design (M10 and M15), M19 (`>` to `>=` in a cap clamp of nb_mem_port) gives
the same value for every input but its eqy proof (`dv/mutants/equiv.py`) was
not run, and M20 has not been run.

### Known issues

Tests that fail today stay in `make test` and are listed, with their reasons,
in `dv/tests/cases/known_issues.txt`; the runner reports them as KNOWN-FAIL.

| Issue | Reason |
|---|---|
| top_mem_write_chain_order, top_fwd_stale_wbb | the two protocol-model counterexamples cannot be built at the ports of this design: a read that forwards from a draining WBB keeps its SF way until the WBB retires, so no back-invalidation can take the line meanwhile. The tests fail with "window not reached" and stay in |
| top_r12_tag_ue_occupancy | the order of the recount and the reclaim decisions within one walk is not settled in the specification; the test and the RTL read it differently (see the known-issues file) |
| End-of-test flush | six tests skip the final flush comparison (`+no_final_flush` in `top_tests.txt`): top_r8_poison_wb, top_tag_sf_ue_poison, top_scrub_smoke, top_scrub_errors and top_uc5_error_injection inject errors into clean lines, whose poisoned LLC copy a flush drops while memory keeps the good data, and the scoreboard does not model that drop; top_policy_exact checks every snoop against its one-request model, which has no flush |
| Timing | no `make synth` run of the current RTL has finished, so no path is known to pass or fail 3.0 ns. The last diagnostic run (memory limit raised, older RTL) failed only in the data banks at full size (WNS -2,553.8 ps), which the staged data RAM addresses; whether it does is not measured |
| Cells at 256 KiB | the last diagnostic run counted about 408,000 cells at 256 sets against 60,000 to 80,000 in the plan. Out-of-context runs of older RTL put about 230,000 of them in the trackers, 90,000 in the tag pipeline, 63,000 in the data array, 45,000 in the egress and 44,000 in the memory port (doc/physical.rst). No reduction has been made |
| Layout | `make pnr` has not been run. The slice is past 40,000 cells, so layout may go unit by unit, but no unit layout was run with the current RTL and constraints |
| Mutants | 20 of the 30 rows are drawn, from the data array, RAM wrappers, ECC, line buffer, memory port, egress, SRRIP and SF victim; the trackers, tag pipeline, learning, partitions, maintenance, I/O and atomics have no rows yet. M19 survives without its eqy proof and M20 has not run. `make mutants` is not in CI |
| Formal, coverage | not started. SymbiYosys proofs of the three tracker properties and the coverage target are not built |
| Learning halving in random tests | the random tests never reach a core's 128th sample eviction at the 256-set size; only the policy tests and the unit testbenches exercise halving |
| Reclaim and flush walks | a way found busy makes a walk repeat rather than revisit that way, so a walk under heavy traffic can repeat several times; an idle full-size flush takes about 150,000 cycles |
| I/O issue rate | the I/O slave issues one line operation at a time and waits until it has taken effect, about one line every five to six cycles. No I/O throughput is specified |
| CI time | `.ci/run` on a clean clone took about 650 s on eight cores (lint 12 s, test 619 s, elab 15 s), above the ten minutes aimed at |
| Top-level test windows | top_repass_after_insert and top_victim_ahead_of_waiter hit their windows in a few rounds of many; a timing change can move the windows and make them fail as "window not reached" |
