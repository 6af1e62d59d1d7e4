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

## Features

- REQ, WB, SNPRSP and ACK intake with credits and per-core fairness, and
  DAT, RSP and SNP egress.
- A five-stage tag pipeline that reads the LLC tags and the SF rows in
  parallel, with SECDED on both, SRRIP and SF victim choice and one decision
  table for every message.
- 48 MSHRs and 32 WBBs with a same-line hazard CAM, wait chains and
  read-after-write forwarding, under the ordering rules that the protocol
  models settled (doc/protocol_models.rst).
- A snoop filter of 4,096 sets by 12 ways of 16-bit presence vectors, with
  back-invalidations and snoop collection.
- Four data banks of SRAM macros with SECDED per 64 bits, poison and a
  patrol scrubber.
- Hierarchy-aware replacement and bypass: dead hints, sample sets on plain
  SRRIP, per-core class counters that halve every 128 sample evictions, a
  dynamic or static power-of-two threshold and the 64-bit verdict sideband.
- 16 partitions with way masks and occupancy limits that can change in
  operation, with reclaim walks.
- Range and set/way clean and clean-invalidate, a full flush under traffic,
  the error log and per-class counters.
- Atomics (add, swap, compare-and-swap, signed and unsigned min and max, on
  32 and 64 bits) and coherent I/O writes with the stash hint, on one shared
  flow. The I/O slave splits INCR bursts into line operations under
  `IO_CAP` and serves coherent reads.
- An AXI4 256-bit memory master with a write-pending table, and APB
  registers, with `sw/include/nb_llc_regs.h` for software.

The slice takes one parameter, `LLC_SETS`: 2048 for the full 2 MiB slice and
256 for the 256 KiB build that the tests and the layouts use. The snoop
filter always has twice as many sets.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | ports, messages, flows, ordering, registers: the contract |
| doc/microarchitecture.rst | units, pipeline, signals between units |
| doc/protocol_models.rst | the Murphi models and what they decided |
| doc/verification.rst | testbench, test plan, SF inclusion check, seed sweep, coverage, cover points and mutants |
| doc/formal.rst | the SymbiYosys proofs, their harnesses and assumptions |
| doc/physical.rst | synthesis, constraints, unit layouts and the gate-level checks |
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
| `make test` | every unit testbench and the top-level tests, with Verilator's line, branch and cover-point counters, ending with `N passed, N failed` |
| `make elab` | Yosys (read_slang) elaboration: no latch, loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage of `rtl/` and the cover points, from the data of `make test` (doc/verification.rst) |
| `make mutants` | the 34 deliberate one-line faults of `dv/mutants/table.tsv`, each on a copy of the tree against its test |
| `make formal` | the SymbiYosys proofs of doc/formal.rst. `FORMAL_KNOWN=skip` leaves out the proofs of `formal/known_issues.txt` and names them. `make formal-faults` runs each proof against its planted fault |
| `make sf-faults` | the scoreboard's SF inclusion check against its two deliberate faults in the SF update (`dv/mutants/sf_check/`), one tb_top build each, outside CI |
| `make model` | the Murphi models with rumur (apt package `rumur`), outside CI |
| `make synth` | synthesis of the full-size slice, timed at the slow corner before placement. `make -C syn synth SYNTH_SETS=256` does the same at 256 KiB |
| `make pnr` | layout of every line of `syn/units.txt`, one unit at a time, with one release line per unit (doc/physical.rst) |
| `make -C syn remainder` | cells, flops, macros, depth and register paths of the tag pipeline and the tracker file beside their laid-out parts, in Yosys and OpenSTA (doc/physical.rst) |
| `make gate` | the routed `nb_learn_regs` beside its RTL in Icarus, from X, after `make pnr` |
| `make gate-slice` | the synthesized 256 KiB slice from X through reset in Icarus, after `make -C syn synth SYNTH_SETS=256` (`NETLIST` names another netlist). `SIM=verilator` compares three random initial states instead |
| `make gate-slice-test` | one top-level test (`TEST`, top_smoke unless set) on the synthesized 256 KiB slice in Verilator |

CI (`.ci/run`) runs `make lint` first. It then starts `make elab`,
`make formal FORMAL_KNOWN=skip` and `make mutants` beside `make test`, and
runs `make coverage` once `make test` is done. Every step prints its time
and exit status, a step that runs beside `make test` prints its whole log
when it ends, and CI fails when any step fails. The mutants' unit rows start
at once, and their tb_top rows wait until `make test` has built tb_top,
because they reuse its objects. `make test` starts the top-level tests
longest first, by the run times in `dv/tests/cases/test_times.txt`. A test
missing from that file starts first.

The slice as a whole is far past the size that routes here, so `make pnr`
lays it out unit by unit. The tag pipeline and the tracker file are laid out
by their submodules. The tracker table, the memory port and the modify step
are laid out with 8 MSHRs and 8 WBBs (`+NB_LAYOUT_TRACKERS`), and the egress
with one line in each bank's hit FIFO (`HIT_LINES=1`), because at their
slice sizes they do not route here in a few hours. doc/physical.rst gives
the reasons and what has no layout.

## Release status

No release is named, and `NB_VERSION` keeps its pre-release value, because
several release criteria do not hold.

The final RTL is the `rtl/` of `d61ac01`, whose logic is that of
`1793327`. Against the RTL of `43eca02` it holds an I/O write line operation
only until the line before it in its burst, and every line of an older burst
with its AWID, has taken effect, no longer until it has retired
(doc/microarchitecture.rst). Full-line write bursts that snoop no core and
merge with no memory read issue one line every six cycles again, where they
took 26 to 31. The I/O port checker asserts the new rule and now also the
same-AWID order. The RTL of `43eca02` differs from that of `ed4c812` in the
error lines of the tracker file and the memory port (design review rows E1
and E2) and in the beat order of I/O bursts (row P2).

These criteria hold:

- Every feature of the requirements is built and runs at the top level.
- No hang or data fault is known. The faults of design review rows MR1 to
  MR4, A2, P1, P2, E1 and E2 and the atomic old-value redirect are fixed,
  and each has a top-level or unit test that fails on the RTL before its fix
  and passes on it (doc/design_review.rst). top_io_write_burst_rate fails
  on the RTL of `43eca02` (26 to 31 cycles a line) and passes on the final
  RTL (6 cycles in every case).
- Seeds 1 to 20 of every random top-level test ran on the RTL of `43eca02`
  (`dv/seed_sweep.sh`, 560 runs, 537 passed). Every failure has its cause
  found and is listed: top_policy_hits_shared on every seed (the hit target
  below), seeds 13 and 20 of top_io_random (a scoreboard fault, now lines of
  `make test`) and seed 2 of top_snprsp_accept_bound, whose window the
  changed test now reaches on seeds 1 to 20 (doc/verification.rst). On the
  final RTL the six random tests that drive the I/O port (top_io_random,
  top_random_mix, top_uc4_partitions_stash, top_io_cap, top_axi_errors and
  top_io_ar_backpressure) passed seeds 1 to 5 (`dv/seed_sweep.sh`, 31 runs,
  all passed; the sweep was stopped there for the CI run).
- Synthesis of the final RTL at both sizes has no failing setup endpoint at
  WC (+319.3 ps at full size, +306.0 ps at 256 KiB). The synthesized 256 KiB
  netlist passes `make gate-slice`, and `make gate-slice-test` with
  top_smoke, and top_hit_latency on the same build (11 cycles).
- The protocol models find no error (`make model`, not run again on the
  final RTL, which does not change the protocol).
- `.ci/run` on a clean clone of `b1a92bf` (the final RTL and its tests,
  before the testbench's `nb_io_order_chk` and the documents) with an empty
  HOME passed in 62 minutes beside test runs and a simulation build: lint
  15 s, test 3,685 s (141 passed, 4 known failures), coverage 11 s (lines
  99.0%, branches 98.8%, 137 of 137 cover points), and beside the tests elab
  83 s, formal 1,745 s and mutants 3,056 s (34 rows: 31 killed, 1 equivalent,
  2 waived). The later commits add `nb_io_order_chk` and change documents;
  the 32 top-level lines that issue I/O writes or reset under traffic ran
  with the checker by hand (1,359 write binds, 316 of them behind a live
  earlier line, no violation; 30 passed and the two listed failures failed
  as listed). Every other top-level line of `make test` then ran on the same
  build (95 passed, top_fwd_stale_wbb and top_r9_partition_change failed as
  listed). `.ci/run` did not run on these commits here.

These criteria do not hold:

- `make pnr` does not pass. Under the present crossing times (constraints
  of `25b9d08`, flow settings of `bee39c0`, and for nb_io_port flat
  synthesis from `ea771b9`) nb_decide, nb_trk_cam, nb_trk_errors, nb_maint,
  nb_scrub, nb_part, nb_trk_alloc, nb_regs and nb_io_port pass, each on the
  final RTL. nb_trk_table, nb_snoop_engine,
  nb_trk_complete, nb_issue_arb, nb_data_bank and nb_ingress have no
  layout under them. Two P4 paths do not fit one cycle when the parts'
  figures are added, and 118 port pairs between units keep the 900 ps port
  model. nb_line_buf and nb_issue_arb have no finished layout, and what is
  left of the tag pipeline and the tracker file beside their parts has no
  layout.
- On lines shared by every core the slice has 2% to 6.2% more hits than the
  model replayed in port handshake order, against the 2% of use case 2.
- top_r9_partition_change no longer reaches the window it aims at: partition
  0 allocates nothing while the reclaim walk runs. It is listed, and its
  stimulus needs traffic whose fills arrive during the walk.
- The whole-lifetime completion bound (`trk_bound`) is undecided as one
  proof. It is proved in parts: stage bounds, step rules and the retirement
  hold, their sum along every flow of `trk_sum`, and, since `trk_life` now
  closes by k-induction, that every life enters only the stages of one of
  those flows. That nothing outside the priced stages makes a tracker wait
  is read off the RTL.
- top_fwd_stale_wbb fails, because its window cannot be built at the slice's
  ports.
- CI takes longer than the half hour the requirements aim at.

Each figure below names the RTL it was measured on.

## Measured results

The final RTL is the `rtl/` of `d61ac01` (the release status above says how
it differs from earlier RTL). Figures of earlier RTL name it. The RTL of `55edead` lacks the fixes of design review rows MR1 to MR4, A2
and P1, the exact old-value redirect and the CAM's head pick in the tracker
file, and that of `b265dbf` also those of rows M1, A1 and Q1. All simulation
figures are at `LLC_SETS=256` in Verilator.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Unloaded hit latency, REQ to first DAT | at most 12 cycles | 11 cycles in every bank | `make test` (top_hit_latency) |
| Random hits over all banks | at least 90% of a line every two cycles | 100% | `make test` (top_hit_bandwidth) |
| AXI R busy against a 60-cycle memory, read misses | at least 85% | 99.9% | `make test` (top_r11_mem_bandwidth) |
| AXI R busy, store misses with dirty evictions | at least 85% | 99.7% | `make test` (top_r11_mem_bandwidth) |
| Total hits under sixteen-core traffic against the model replayed in handshake order, private lines | within 2% | 0.50% to 0.84% over seeds 1 to 4 (1792 against 1778 on seed 1) | `make test` (top_policy_hits) |
| The same, lines shared by every core, with I/O bursts | within 2% | missed: 2% to 6.2% more hits. 2.76% to 6.16% over seeds 1 to 40 (worst 2790 against 2628 on seed 26), 2.30% to 6.14% over seeds 1 to 60 of the same traffic with four I/O IDs, and within 2.1% replayed in the order of the answers | `dv/seed_sweep.sh` on a `make test` build (top_policy_hits_shared; doc/verification.rst) |
| Longest SNPRSP acceptance wait | at most 8 cycles (doc/interface.rst) | 4 cycles over every top-level test of the CI run on `89314dc` (in top_amo_random, top_flush_traffic, top_flush_under_traffic and top_policy_hits). 1 cycle in top_snprsp_accept_bound, whose WB stream carried 768 flits in 812 cycles beside 218 snoop answers with data | `make test` (nb_accept_chk, top_snprsp_accept_bound) |
| Idle full flush at 256 sets | none stated | 16,408 cycles, with or without 512 dirty lines | `make test` (top_walk_idle_flush) |
| Full flush under sixteen-core traffic | none stated | 34,349 cycles (46,625 when a busy way made the walk repeat) | `make test` (top_flush_under_traffic) |
| I/O write burst line rate, full lines that snoop no core, 256 KiB, memory B 20 cycles after the last W beat | one line every five to six cycles (the I/O issue rate of the known issues; no I/O throughput is specified) | 6.00 cycles per extra line in every case: 79 and 127 cycles from queueing to B for 8 and 16 lines to memory, 74 and 122 with the stash hint and on LLC hits, and 127 cycles for two 8-line bursts of one AWID back to back. 26 to 31 cycles a line on the RTL of `43eca02` | `make test` (top_io_write_burst_rate) |
| Seeds 1 to 5 of the random top-level tests that drive the I/O port, final RTL | all pass | 31 runs of top_io_random, top_random_mix, top_uc4_partitions_stash, top_io_cap, top_axi_errors and top_io_ar_backpressure (seed 6 of top_io_random too), all passed. Seeds 23 and 35 of top_io_random, run by hand, fail on the listed scoreboard fault | `dv/seed_sweep.sh` on a `make test` build |
| Seeds 1 to 20 of every random top-level test, RTL of `43eca02` | all pass | 560 runs of 28 tests, 537 passed. top_policy_hits_shared failed every seed on the hit target, top_io_random seeds 13 and 20 on a scoreboard fault, top_snprsp_accept_bound seed 2 with its window not reached (before the test changed). Each is listed with its cause. The longest run took 2,451 s on a loaded machine | `dv/seed_sweep.sh` on a `make test` build at `-O1` without the coverage counters (doc/verification.rst) |
| Seeds 1 to 20 of every random top-level test, RTL of `b265dbf` | all pass | all 27 tests passed seeds 1 to 20, none failed (seed 1 in `make test`, the others in two sweeps of 88 and 432 runs, the longest run 884 s) | `dv/seed_sweep.sh` on a `make test` build (doc/verification.rst) |
| Protocol models, three cores and two lines | no error | nb_msg 213,406 states, nb_pipe 1,024,720 states, no error. 48 s and 47 s in the run of doc/protocol_models.rst, 56 s and 52 s in a later run | `make model` |
| `.ci/run` on a clean clone, eight cores | ten minutes for `make lint test elab`, half an hour in all | on `b1a92bf` (final RTL): passed in 62 min beside test runs and a simulation build (lint 15 s, test 3,685 s, coverage 11 s, and beside the tests elab 83 s, formal 1,745 s, mutants 3,056 s). The previous landing, `63dfdba`, passed in 2,737 s. The last run on a free machine, with every step after the one before, took 2,713 s | `.ci/run` |
| RTL line and branch coverage | 90% | lines 99.0%, branches 98.8% (CI run on `b1a92bf`) | `make coverage` |
| Cover points of the test plan | every point hit | 137 of 137 (the same run) | `make coverage` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 34 rows: 31 killed, 1 proved equivalent (M19), 2 waived (M10, M15), 3,056 s in the CI run on `b1a92bf` | `make mutants` |
| SymbiYosys at four trackers | one live tracker per line, completion within a stated bound, no holder dropped by the SF | SF holder rule proved (k-induction). Line rule, retirement hold and chain invariants proved without a bound by `trk_line_pdr` (610 s) and to 18 steps, both in CI. Completion bound proved as stage bounds and step rules, their sum along every flow checked by `trk_sum` (149 cycles against `LIFE_MAX` = 160), and `trk_flow` to 30 steps in CI (298 s). That each life enters only the stages of one of the 24 flows of `trk_sum`, on the right side of its later pass, is proved without a bound by k-induction (`trk_life`, 79 s, in CI) and to 20 steps (`trk_life_bmc`, 62 s), which catches a planted fault that the induction depth of 2 does not reach. The whole-lifetime bound as one proof (`trk_bound`) is undecided. Line-buffer write rule and wait bounds proved without a bound (`lb_wait_slice`, `lb_wait_unit`, 29 s and 32 s) | `make formal` |
| Setup at WC before placement, full size, final RTL | no negative slack | +319.3 ps, no failing endpoint (port path `l2_slice_snprsp_msg` to `slice_l2_snprsp_ready`), worst register path +488.7 ps (the P1 CAM line to the tracker table's successor flags). Hold before CTS +0.6 ps at WC and -23.1 ps at BC. 25.9 min, 4.3 GB, on the tree of `1793327` beside a layout and simulations | `make synth` |
| Cells and macros, full size, final RTL | none stated | 772,732 cells (trackers 175,323, I/O port 20,927), 91,593 flops, 736 macros | `make synth` |
| Setup at WC before placement, 256 KiB, final RTL | no negative slack | +306.0 ps, no failing endpoint (the same port path), worst register path +463.2 ps (the P1 CAM line to the I/O write side's `entry_ops_q`). Hold before CTS +0.6 ps at WC and -23.1 ps at BC. 22.3 min, 3.2 GB, beside a layout | `make -C syn synth SYNTH_SETS=256` |
| Cells of the 256 KiB slice, final RTL | none stated (past 40,000 cells a block may be laid out unit by unit) | 574,244 cells, 74,915 flops, 168 macros | `make -C syn synth SYNTH_SETS=256` |
| Setup at WC before placement, full size, RTL of `ed4c812` | no negative slack | +279.4 ps, no failing endpoint (port path `l2_slice_snprsp_msg` to `slice_l2_snprsp_ready`), worst register path +497.4 ps (the partition unit's `shadow_event_q` to the tracker table's successor flags). Hold before CTS +0.6 ps at WC and -23.0 ps at BC. 38.5 min | `make synth` |
| Setup at WC before placement, 256 KiB, RTL of `ed4c812` | no negative slack | +279.4 ps, no failing endpoint (port path `l2_slice_snprsp_msg` to `slice_l2_snprsp_ready`), worst register path +445.2 ps (P1 CAM line to the tracker table's successor flags). Hold before CTS -0.6 ps at WC and -26.2 ps at BC. 64 min on a loaded machine | `make -C syn synth SYNTH_SETS=256` |
| Unit and part layouts at 3.0 ns, present crossings (constraints of `25b9d08`, crossings on every unregistered port between parts) | every net routed, no DRC, no negative setup or hold at WC and BC | On the final RTL, setup at WC / hold at BC: nb_decide +21.8 / +17.4 ps, nb_trk_cam +17.9 / +46.3 ps (second try with 25 ps of setup margin in its repair; the first missed setup by 3.1 ps), nb_trk_errors +192.3 / +22.3 ps, nb_maint +161.8 / +17.7 ps (second try with 20 ps of hold margin; the first missed hold at BC by 0.3 ps), nb_scrub +959.2 / +4.8 ps, nb_part +52.3 / +20.9 ps, nb_trk_alloc +113.2 / +17.5 ps, nb_regs +81.4 / +8.1 ps, nb_io_port +33.5 / +12.6 ps (second try, synthesized flat; the first, with its modules mapped apart, missed setup at WC by 32.0 ps after global routing on `trk_io_retire` into `entry_ops_q`, and its router was killed for memory), every net routed and no DRC. Joined slack from the routed layouts: `alloc_valid` to CAM `p4_valid` +406.2 ps, `alloc_rec` to `p4_line` +212.8 ps. nb_trk_table, nb_snoop_engine, nb_trk_complete, nb_issue_arb, nb_data_bank and nb_ingress have no layout under them | `make pnr` step for each unit (doc/physical.rst) |
| Unit and part layouts at 3.0 ns, earlier constraints | every net routed, no DRC, no negative setup or hold at WC and BC | 22 of 24 lines passed. On the RTL of `ed4c812`: nb_trk_cam (+9.0 ps setup at WC, +49.9 ps hold at BC), nb_ram_sp_staged (+1,404.9 ps, +3.2 ps), nb_io_port (+323.5 ps, +11.0 ps), nb_maint (+861.9 ps, +0.7 ps) and nb_regs (+137.9 ps, +7.3 ps). On earlier RTL whose files of the unit had not changed by `ed4c812` (apart from two constants added to `nb_pkg.sv`): nb_scrub, nb_learn_regs, nb_data_bank, nb_learn, nb_trk_errors, nb_trk_alloc, nb_trk_req_store, nb_tag_lookup, nb_part, nb_decide, nb_snoop_engine, nb_trk_complete and nb_trk_table. On RTL that has changed since: nb_egress, nb_amo_modify, nb_ingress and nb_mem_port. nb_trk_errors, nb_regs, nb_mem_port and nb_io_port changed again in the final RTL. Their thinnest margins are +2.1 ps of setup (nb_snoop_engine) and +0.7 ps of hold at BC (nb_maint). nb_line_buf and nb_issue_arb have no finished layout | `make pnr` (one unit at a time) |
| Routed netlist from X against its RTL | every output known after reset and equal to the RTL | nb_learn_regs, seeds 1 to 3, no unknown output and no mismatch in 2,000 cycles | `make gate` |
| Synthesized 256 KiB slice from X in Icarus, 200 cycles after reset, final RTL | every control output known | passed on the netlist synthesized at `1793327`: no control output unknown in any cycle, REQ ready 130 cycles after reset, no error, compile 538 s, 6.4 GB | `make gate-slice` |
| Synthesized 256 KiB slice from X in Icarus, 200 cycles after reset, RTL of `ed4c812` | every control output known | passed on the netlist of that RTL (synthesized at `d2ec3ad`): no control output unknown in any cycle, REQ ready 130 cycles after reset, no error. Compile 124 s, 303 s in all | `make gate-slice` |
| Synthesized 256 KiB slice from X in Icarus, 200 cycles after reset | every control output known | RTL of `b265dbf`: passed, all 26 control outputs known in every cycle, REQ ready after 130 cycles | `make gate-slice` |
| The same in Verilator, seeds 1 to 3 compared cycle by cycle | every control output equal | RTL of `b265dbf`: passed on all 26 outputs in all 200 cycles | `make gate-slice SIM=verilator` |
| top_smoke on the synthesized 256 KiB slice, final RTL | passes | passed in 16,920 cycles on the netlist synthesized at `1793327`, run 72 s. The build was stopped for memory in its C++ compile beside a layout and finished by hand on one job: Verilator 1,704 s, compile 1,052 s, 9.4 GB for one compile unit | `make gate-slice-test` |
| top_hit_latency on the same netlist, final RTL | at most 12 cycles to the first beat | passed, 11 cycles in every bank, 17,667 cycles, run 85 s, on the `Vtb_top` of the top_smoke build run by hand with the script's plusargs | `make gate-slice-test` build (doc/physical.rst) |
| top_smoke on the synthesized 256 KiB slice, RTL of `ed4c812` | passes | passed in 16,920 cycles on the netlist synthesized at `d2ec3ad`, build 1,770 s at two jobs, run 69 s | `make gate-slice-test` |
| top_hit_latency on the same netlist, RTL of `ed4c812` | at most 12 cycles to the first beat | passed, 11 cycles in every bank, 17,667 cycles, run 61 s, on the `Vtb_top` of the top_smoke build run by hand with the script's plusargs | `make gate-slice-test` build (doc/physical.rst) |
| top_smoke on the synthesized 256 KiB slice | passes | RTL of `b265dbf` (netlist synthesized at `126da54`, the same figures as `c198a8c`): passed in 16,920 cycles, build 2,325 s at two jobs (peak 11.6 GB over all its processes), run 70 s. Also passed on the netlist of `ecef5ba` | `make gate-slice-test` |
| top_hit_latency on the same netlist | at most 12 cycles to the first beat | passed, 11 cycles in every bank, 17,667 cycles, run 86 s, on the `Vtb_top` of the top_smoke build run by hand with the script's plusargs, because the script rebuilds for every test | `make gate-slice-test` build (doc/physical.rst) |
| Tag pipeline out of context, 256 KiB, WC before placement | no register path under 3.0 ns | worst register path +886.3 ps, worst path +378.7 ps (port to port), 85,211 cells (84,302 before the split of nb_decide) | `make -C syn unit UNIT=nb_tag_pipe` |
| Trackers out of context, WC before placement | no register path under 3.0 ns | worst register path +907.4 ps, worst path +52.9 ps (input `pipe_trk_cam_line_p1` to the `succ` flops of the table), 187,509 cells, 17,319 flops. Before the payload store -40.9 ps, 268,751 cells and 24,535 flops | `make -C syn unit UNIT=nb_trackers` |
| P0 arbiter out of context, WC before placement | no path under 3.0 ns with the 900 ps port budgets | worst path +100.7 ps (port to port), worst register endpoint +911.2 ps, 12,286 cells. Before the reservation test and the port flags were moved off its path -225.5 ps on 247 outputs, 15,887 cells | `make -C syn unit UNIT=nb_issue_arb` |

doc/physical.rst gives the synthesis runs of earlier RTL, every layout with
its slack, and the gate-level runs of earlier netlists. doc/verification.rst
gives the seed sweeps of earlier RTL and the outcome of every mutant.

## Known issues

Tests that fail stay in `make test` and are listed, with their reasons, in
`dv/tests/cases/known_issues.txt`. The runner reports one as KNOWN-FAIL
only on its listed seed and with its listed failure message.

| Issue | Reason |
|---|---|
| top_fwd_stale_wbb | The counterexample of rule 4 of the protocol models cannot be built at the slice's ports. The read that forwards from the second victim buffer keeps B's SF way until that buffer retires, which needs the held B response, so no back-invalidation can take the line meanwhile. The test fails with "window not reached" and stays in. tb_trackers checks the tail-forward rule at the tracker file's own ports (doc/verification.rst) |
| Hit target on shared lines | Use case 2 asks for total hits within 2% of the model replayed in port handshake order. With lines shared by every core (top_policy_hits_shared) the slice has 2% to 6.2% more hits (Measured results), and seed 1 fails in `make test` as a listed known issue. Replayed in the order of the answers the same records agree within 2.1%, so the gap comes from operations that take effect in another order than their handshakes: write-backs come ahead of core requests in P0, so a request waiting in ingress can hit on a line that a later WriteBack brought in. Private lines meet the target (top_policy_hits, 0.50% to 0.84%). In the shared traffic most Upgrade, store and eviction turns find no line to act on, so the mix that ran is not the stated 6:3:2:1:4:5 (doc/verification.rst) |
| I/O scoreboard | top_io_random fails on seed 20 of the final RTL, and failed on seeds 13, 20, 23, 24 and 35 of the RTL of `43eca02`, with a fill whose data differs from the scoreboard's. On the final RTL seeds 23 and 35 fail the same way and seeds 13 and 24 pass. Seed 20 is a line of `make test`, listed in `known_issues.txt`. The slice is right and the scoreboard is wrong. A partial I/O write merged with memory reaches memory before its B, and a line operation may be seen before its burst's B (doc/interface.rst). When the scoreboard first meets the line at a core fill in that time, it takes the line from memory, which already holds the I/O write, and then applies the write a second time at its B, over the cores' later stores. On the RTL of `43eca02` every expected word of seeds 13 and 20 equaled the I/O payload, and on the final RTL seed 20 fails on the same line and words. Seeds 23 and 35 of the final RTL fail in the same way at a fill of an I/O line and were not traced further. Not fixed |
| Stress settings | Memory latency, AXI and L2 backpressure and snoop answer delays are fixed inside each test and vary only with its seed, and no test delays CompAcks by a setting. Runs of the random tests at seeds 21 to 55 with longer traffic, request noise, `+mem_aw_waits_w` and `IO_CAP` at 1 and 3 (about 175 runs on the final RTL) found no fault of the slice, but extreme latencies, caps at 1 and hot sets of one or two lines have not run |
| I/O order checks | The read half of the beat-order rule (design review row P2) changes no outcome seen at the ports, because a later read of a burst keeps its MSHR until the earlier line is read out, so top_io_read_burst_order reaches its window only on the RTL with the rule and `nb_io_port_chk` is the check that tells the two apart. `nb_io_port_chk` states the write rule from the same plan fields that the write side uses, so it catches a fault in the port's bookkeeping but not a wrong rule. The testbench's `nb_io_order_chk` checks each write bind against the tracker file's own snoop, memory read and modify state, but it cannot see the data pass, so it does not catch a line released between its modify step and its data pass. No test makes the data pass of a held write line wait for a victim and pass again, so a fault that released the next line at that retry survived the tests that were tried with `nb_io_port_chk` bound (top_io_stash_at_limit, top_io_burst_alloc_order and top_uc4_partitions_stash). top_r5_io_same_id_order does not fail when the same-AWID hold is removed, because its consumer's own copy is invalidated on the same slow path; top_io_same_id_snoop_order and `nb_io_port_chk` do. top_io_burst_alloc_order checks the outcome only, because the rule closes the window it once counted |
| Error line checks | `nb_trackers_chk` checks the CompAck and snoop-answer error lines against the tracker file's own record of the answers it expects, so a wrong record would not be caught there. A line raised with no error is checked but has not been shown to fail under a planted fault |
| End-of-test flush | top_policy_exact skips the final flush comparison (`+no_final_flush`), because it checks every snoop against its one-request model, which has no flush |
| Timing | The slice-level figures are before placement only. Hold before CTS is negative at BC on many endpoints (-23.1 ps at both sizes, final RTL), and nets are unbuffered until placement |
| Cells | The 256 KiB slice has 574,244 cells (final RTL), far above the 60,000 to 80,000 cells that design review row R16 expected. The atomic old-value store (3,120 bits, 16,778 cells), the egress hit FIFOs and the 6,304 bits of ingress request entries stay in flops, each for the reason in doc/physical.rst. The old-value store would be far cheaper in a register-file macro, which the wrappers' 4,096-bit rule does not allow |
| Crossings between parts | syn/constraint.sdc now gives a crossing time on both sides of every unregistered port between two parts of the tag pipeline and the tracker file and between a part and its slice neighbours (270 of 455 port pairs that are not a flop on both sides), from arrivals and needs of the parts synthesized alone, read by hand (doc/physical.rst). Two P4 paths do not fit one cycle when the parts' figures and the glue of nb_trackers are added before wires: the CAM's `p4_match` through the chain picks of nb_trackers into the table's `succ_p4` and chain inputs (-210 ps), and `fwd_release` through the unpin decode (-116 ps). `make synth` times them whole and finds no failing endpoint (RTL of `ed4c812`), so the sum of the parts' worst figures is pessimistic there, but the split constraints cannot give both parts their need. The other 118 pairs, between units that are not parts, keep the 900 ps port model. In 41 of them the driver arrives after 900 ps, all positive before wires in the sum, and crossings halfway between arrival and need made five units fail before placement, so those valid/ready chains need a budget per chain |
| Layout | Under the present crossing times 9 parts and units pass and 6 whose crossings changed have no layout: nb_trk_table (its one try under new crossings was stopped in detailed routing), nb_snoop_engine, nb_trk_complete, nb_issue_arb, nb_data_bank and nb_ingress, each of which passed or was tried under the earlier crossings, and whose routers need 7 to 14 GB. The slice as a whole is not laid out, and 3 of the 24 lines of `syn/units.txt` do not pass under the earlier crossings. nb_trk_cam, which missed setup at WC by 9.7 ps in two tries, passes with its head pick moved into the tracker file. nb_line_buf failed before detailed routing in two tries (59 global routing overflows at 40%, and at 30% a repair buffer that detailed placement could not legalize). Its third try, with the macros placed in rows by array and columns by bit range (`syn/macros_nb_line_buf.tcl`), left global routing with no overflow and its repairs legalized, but its detailed routing has no result yet. The second try of nb_issue_arb met setup after global routing and was killed for memory in detailed routing, and its RTL has changed since. The second try of nb_ram_sp_staged was stopped in detailed routing. Routers of the mid-size units need 7 to 14 GB, so these units need the machine's memory nearly alone. What is left of the tag pipeline and the tracker file beside their parts has no layout and is not wiring only (`make -C syn remainder`: 38,839 generic cells with 7,010 flops and 72 macros in the tag pipeline, 26,396 cells with 99 flops in the tracker file), and its paths between parts are timed only by `make synth`. The arbiter's outputs to the modify step, ingress, I/O port, maintenance and scrubber are timed whole only by `make synth`, because `arb_mod_args_p0` leaves the arbiter at 2,024 ps after CTS against the 900 ps port model. The port delays of a unit are counted from the clock at one of its own flops, so skew between that flop and the others is covered only by the clock uncertainty (doc/physical.rst) |
| Gate level | `make gate` checks one routed unit (nb_learn_regs). On the netlist of the RTL of `ed4c812` `make gate-slice-test` passed top_smoke, and top_hit_latency passed on the same build run by hand. Two tests that read the slice's internals (top_wbb_spare_deadlock, top_ingress_error_same_cycle) kept the netlist build from compiling until their reads were put under `NB_SLICE_BACKDOOR`, and now fail in it by design. No other top-level test has run on a netlist. The gate build of tb_top took 30 to 39 minutes at two jobs and peaked at 11.6 GB. In its gate build the reset port checker takes the end of the walk from the first REQ ready, the final flush does not count the arrays, and tests that read the slice's internals fail (doc/physical.rst) |
| CI time | `.ci/run` took 2,713 s on a free machine when every step ran after the one before, above the half hour the requirements aim at. Elaboration, the proofs and the mutants run beside `make test`. The run on `b1a92bf` took 62 minutes and that on `43eca02` 70 minutes, each on a machine shared with other work, and it has not been timed on a free machine. From the CPU time of its parts we expect 27 to 36 minutes on a free machine with eight cores, so the half hour may still be missed. The tail is the wide compile of M25 beside the last tests. Most of that CPU time is the top-level tests (about 5,400 s), which run a tb_top compiled at `-O0`. In 90 s of top_random_16core sampled with perf, on a build without the coverage counters, 83% of the time went to the design's evaluation functions and Verilator's small accessors, which `-O0` does not inline, and tb_data_array and tb_trackers run 7.5 and 10 times faster at `-O1` than at `-O0`. Compiling only the design's evaluation files (71 files, 70 of the 548 MB of C++ in the tb_top of `make test`) at `-O1` is the likely remedy and is not done. One of 5.4 MB, from a build without the coverage counters, took 18 s of CPU to compile at `-O0` and 38 s at `-O1`. Tests and mutant runs are stopped by CPU time, not wall time, because on a loaded machine a top-level test can take five to seven times its usual time |
| Mutants | A tb_top row recompiles only the C++ files its fault changes, so most rows spend their build in the Verilator pass, about 250 to 330 s of CPU with the coverage counters (M21, M22 and M24 recompiled one or two design files beside make test). M25 changes a header Verilator generates and recompiles all of tb_top, so its build now compiles on up to `JOBS` jobs, one per 1.5 GB of available memory. That wide compile was started on this tree but not timed to its end. In CI the tb_top rows share the machine with the tests of `make test`, up to four builds at once. A build killed for memory is started again, and mutant builds are the kernel's first choice when memory runs out, but three kills in a row fail the row |
| Formal | The whole-lifetime completion bound (`trk_bound`) and the unbounded `trk_flow` are undecided, and `trk_flow` runs to 30 steps in CI. The cover task of the tracker harness did not finish through sby. With each cover turned into an assertion, abc bmc3 reached five of its six events, but not a retirement candidate held three cycles in a row, which may not be reachable at four trackers. That nothing outside the priced stages makes a tracker wait is still read off the RTL. The snoop bound assumes plans with at most two target cores (doc/formal.rst) |
| Coverage | `cp_upgrade_grant_dirty` is reached only through a backdoor, and `cp_ack_backpressure_held` only from a CompAck presented during the initialization walk (doc/verification.rst) |
| Learning halving in random traffic | top_random_16core and top_random_hot never reach a core's 128th sample eviction. top_learn_halving_random does, but it takes the learning events from inside the slice, because under full traffic no model can tell which write-backs are stale, so it checks their classification only against counts at the ports |
| Reclaim and flush walks | A way that stays busy holds its walk until it frees, because nothing bounds the time spent on one way. tb_maint, the unit testbench of the walks and their queue, checks the deferral and revisit of ways and SF sets at 16 sets. An early revisit may give way to the next sweep slot before it issues, and a squashed revisit stays queued instead of being repeated at once (doc/microarchitecture.rst), so the testbench counts these instead of failing on them |
| I/O issue rate | The I/O slave issues one line operation at a time and waits for its first plan, one line every six cycles for full-line write bursts that snoop no core (top_io_write_burst_rate: 79 and 127 cycles from queueing to B for 8 and 16 lines to memory, 74 and 122 with the stash hint or on LLC hits, with a 20-cycle memory B). A write line that snoops, or merges with a memory read, holds the next line of its burst and the first line of a later burst of its AWID until its data pass, and a read that follows a snooping read of its burst waits for that read's data, so bursts with such lines run slower. While a write line waits, W beats of later bursts wait too, because the write side holds one line at a time. No I/O throughput is specified |
| I/O slot share | Write and read line operations share the `IO_CAP` slots, and when a slot comes free in a cycle in which the write side finishes a line, the write side takes it. A master that streams full-line writes without a gap can therefore hold every slot, and its reads wait until the stream pauses. Found by reading the RTL after the write order change, which lets a write burst keep more than one line in flight; no test builds it |
| Power-on reset checks | The testbench checks that the ports are quiet in reset from the second rising edge after power-on. In simulation the slice's internal reset net can start high from a random initial value and clear its flops only at the first edge, which a level-sensitive reset in silicon does at once |
| First-error record | Two error events of different kinds in one cycle record the lower kind code (doc/interface.rst). top_first_error_same_cycle brings two tag or SF errors of different kinds into one cycle. top_error_kinds_same_cycle brings a data single-bit, AXI read, AXI write or protocol error into one cycle with a protocol or I/O error, in eight pairs, but sees that cycle only through the inputs of `nb_regs_chk`, because the ports do not show it. Errors reach the register block a different number of cycles after the transfers that carry them (in that test an R beat with an error 3 cycles after its handshake, a FIXED AR 1 cycle after its own), so an AXI R error and a FIXED AR taken in one cycle would record the I/O error, and the specification does not say which cycle counts. No test pairs a data double-bit, tag or SF error with an AXI, protocol or I/O error. AXI read and write errors have lines of their own, and top_axi_error_lines_same_cycle brings them into one cycle there. `nb_regs_chk` asserts the rule in every top-level test |
| I/O reads and writes | A master that holds RREADY low until its own writes complete can stop its writes once reads hold every `IO_CAP` slot, so doc/interface.rst requires the I/O master to take R beats without waiting for its writes. No test builds that master |
| SF inclusion check | The four tests that inject SF double-bit errors skip it, top_amo_sf_mark_hit to mark the SF set that its atomic meets. Eleven tests carry `+sf_inclusion_empty`, chosen on seed 1, so a sweep seed on which one of them holds a line fails that test. Each of its three branches fails under a deliberate fault (`make sf-faults`, outside CI), but the missing-presence fault is caught by one test line only (top_victim_ahead_of_waiter), because in most tests a later unique request trips another check first. The state just before the final flush of top_flush_under_traffic and top_r7_final_flush is not checked (doc/verification.rst) |
| Line-buffer checks | `nb_line_buf_chk` does not see two fills granted to one array at once or a wrong row, which tb_line_buf and the proofs `lb_wait_slice` and `lb_wait_unit` cover. The CompAck bound of `nb_accept_chk` cannot fail on this RTL, because ACK ready and REQ ready both rise at the end of the initialization walk. |
