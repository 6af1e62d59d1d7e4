#############
Design review
#############

Before any design work, the architecture was reviewed by engineers who had no
part in it and saw only the requirements and the architecture. They worked
concrete cases through it and reported only faults they could show. Rows R1
to R18 are that review. Rows S1 to S4 come from a second review of later
changes to the architecture, rows T1 to T5 from a review of the payload
store of the tracker file (see the microarchitecture), and rows L1 to L3 from
a review of the rotating write priority of the line buffers. Row P1 comes
from a reading of the RTL of the memory port and the I/O port, and row M1
from a reading of the RTL of the modify step and the egress. Row P2 is a
fault of the I/O port found after those readings. Rows A1 and A2
come from a reading of the RTL of the ingress and the P0 arbiter, rows Q1
and Q2 from a reading of the tag pipeline's plan logic, and rows MR1 to MR4
from a reading of the maintenance engine and the scrubber. Rows CF1 and CF2
come from bound checkers that failed on legal input, and rows E1 and E2 from
a reading of every error source of the register block. A reading of the line
buffers and the data array (``nb_line_buf``, ``nb_lb_copy``,
``nb_lb_fill_fifo``, ``nb_data_array``, ``nb_data_bank``, ``nb_fifo_2in``,
``nb_ram_sp_staged``) found no fault. Each row
gives the failing case, its severity, the fix now in the design, and the
test or run that covers it.

Tests are run by ``make test`` unless the row says otherwise, and the state
given is that of the last CI run (commit ``a7de39b``, see the README),
except in rows MR2 to MR4, CF1, CF2, E1 and E2, which give single runs of the
named tests on the fixed RTL. A
failing test stays in ``make test`` and is listed in
``dv/tests/cases/known_issues.txt``.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Core o holds a line in M. A ReadShared from c snoops it, forwards S
       data and queues the dirty data for memory. c's CompAck retires the
       tracker before the write leaves, and a ReadUnique from e then reads the
       old value from memory ahead of the write. Atomics and I/O writes that
       go to memory fail the same way.
     - Serious
     - A tracker retires only after its last W beat. The memory port keeps a
       write-pending table from AW to B, and any AR or AW for a pending line
       waits for that B.
     - ``top_r1_mem_write_order`` (passes, snoop, I/O and atomic parts, with
       the order of the atomics' memory writes checked against their old
       values).
       ``top_miss_on_dirty_wbb`` (passes) reads a line whose write waits
       for W and then for B. ``top_mem_write_chain_order`` (passes, two
       writes of B owed before either AW is taken).
   * - R2
     - A fill for line X is outstanding in a full SF set when a ReadShared of
       Y in the same set picks X's entry as victim. The back-invalidation
       reaches the core before its data, the core answers I, and then holds X
       with no SF entry. Two cores can later write X.
     - Serious
     - Every tracker records the LLC and SF ways it owns. Victim choice skips
       those ways, and retries when all are taken.
     - ``top_r2_sf_victim_busy`` (passes). ``top_cross_victim_retry`` and
       ``top_random_hot`` (pass, the latter with about 300 busy-way retries
       a seed). The SF holder rule is proved on the lookup and decision
       logic (``make formal``, see the formal proofs page).
   * - R3
     - An atomic hits way 5 and waits for the owner's data. A write-back of
       another line in the same set takes way 5 as victim, and the atomic's
       result then lands on the wrong line. Stash allocations and set/way,
       flush and scrub passes can hit the same way.
     - Serious
     - The owned-way masks of R2 cover LLC ways too. Set/way, flush and scrub
       passes skip owned ways and come back to them.
     - ``top_r3_llc_victim_busy`` (passes, atomic, stash and set/way parts).
       ``top_amo_reclaim`` (passes) aims a reclaim walk at an atomic's way.
   * - R4
     - A dead dirty write-back drains to memory from a WBB. A ReadShared
       takes the line from the WBB, writes it and retires. A later ReadShared
       snoops the new data and sends it to memory while the older write is
       still outstanding under another ID, so memory can end old.
     - Serious
     - The successor of a forwarded read is woken only after both the read
       and the WBB have retired, and the memory port orders writes of one
       line (R1).
     - ``top_r4_forward_wake`` (passes). ``top_fwd_stale_wbb`` (fails,
       window not reached, see the protocol models).
   * - R5
     - The I/O master writes a payload that core d holds in S, then a
       descriptor, with one AWID. The descriptor's stash lands and d reads it
       while the invalidation of d's payload copy is still queued, so d reads
       the old payload.
     - Serious
     - A write with the same AWID takes effect only after the previous one
       has every snoop answer and its data in place.
     - ``top_r5_io_same_id_order``, with ``top_io_same_line_ids`` for
       same-ID and different-ID writes to one line (both pass)
   * - R6
     - The sample-set rule looked at address bits [7:0]. Bits [5:0] are the
       line offset, so it could not pick 16 sets in 1024, and L2s would treat
       sample-set lines by the verdict.
     - Serious
     - A set is a sample set when set-index bits [7:2] repeat bits [1:0]
       three times. That gives four sets in every 256, one per bank, at both
       sizes.
     - Unit test ``tb_sample_set`` (passes)
   * - R7
     - During the final flush, a back-invalidation returns dirty data that
       allocates into a way the flush has already cleaned. The flush reports
       done with the line dirty only in the LLC, so memory differs from the
       model.
     - Serious
     - Back-invalidations started by maintenance never allocate, and while a
       flush runs no dirty data stays in the LLC. Done waits for the B of
       every write.
     - ``top_r7_final_flush``, which ends with L2s holding lines
       exclusively and compares memory alone after the flush (passes). Every
       other top-level test but ``top_policy_exact`` ends with the same flush
       and comparison
   * - R8
     - A double-bit error returns a line poisoned to a core, which later
       writes it back. The WB channel had no poison, so the LLC stored it
       with fresh ECC and a later reader got bad data unmarked.
     - Serious
     - Per-beat poison on WB and SNPRSP data, kept through the line buffers,
       the data array's poison pattern and WUSER.
     - ``top_r8_poison_wb`` (passes)
   * - R9
     - Partition 2's limit is lowered, or its mask moved to other ways.
       Every allocation replaces one of its own lines, so its occupancy never
       falls and its lines stay outside the mask.
     - Serious
     - Such a write starts a reclaim walk that cleans and invalidates the
       partition's lines outside its mask, and inside it while over the
       limit.
     - ``top_r9_partition_change``, ``top_uc4_partitions_stash`` and
       ``top_reclaim_mask_change``, with a monitor that checks every
       allocation and every cycle against the masks and limits in force
       (all three pass)
   * - R10
     - The first pipeline stage did arbitration, the address mux, an
       80-entry CAM and the chain link in one cycle, about 4.1 ns against a
       3.0 ns clock.
     - Serious
     - Arbitration uses registered readiness. The CAM, the set-conflict check
       and the link move to the next stage beside the SRAM read. A conflict
       squashes the slot.
     - ``make synth`` (full size) and ``make -C syn synth SYNTH_SETS=256``
       on the final RTL (``b265dbf``): no path fails 3.0 ns at WC before
       placement. The worst path is the port path from
       ``l2_slice_snprsp_msg`` to ``slice_l2_snprsp_ready`` (+254.5 ps at
       full size, +274.9 ps at 256 sets), and the worst register path ends
       at the tracker table (+331.0 ps and +334.2 ps). Out of
       context (``make -C syn unit``) the arbiter takes 1,039 ps and the tag
       pipeline 909 ps of the P0 path, and no register path of the trackers
       fails. ``top_hit_latency`` (passes, 11 cycles since the data RAM was
       staged).
   * - R11
     - On a store-miss stream each fill brings a dirty eviction. With WBBs
       held until B, about 30 WBBs were needed to drain, more than the 28
       that incoming write-backs may use, so the read channel fell to about
       80% busy.
     - Serious
     - The write-pending table of R1 lets a WBB free at its last W beat, so
       a WBB lives about a dozen cycles. The count of 32 stands.
     - ``top_r11_mem_bandwidth`` (passes, R channel 99.9% busy on read misses
       and 99.7% on store misses)
   * - R12
     - A tag double-bit error destroys the partition ID, so the occupancy
       count either leaks or is taken from the wrong partition.
     - Minor
     - No decrement on a tag double-bit error. A reclaim walk or a full
       flush recounts.
     - Unit testbench ``tb_part`` (passes), which checks every reclaim
       decision and the recount after lines are dropped uncounted.
       ``top_r12_tag_ue_occupancy`` (passes): a walk after the error keeps
       seven lines at limit 7 and exactly the first five in walk order at
       limit 5, and a full flush recounts every partition to zero.
   * - R13
     - The dynamic threshold was undefined when E4 is zero.
     - Minor
     - n = 8 when E4 is zero, so a class is dead only with evictions and no
       hits.
     - Unit tests ``tb_learn`` and ``tb_verdict`` (both pass)
   * - R14
     - A data double-bit error was logged again on every read and scrub of
       the line.
     - Minor
     - The beat is rewritten with the poison pattern, which is not logged.
       The one record that is kept holds the full line address, because
       every bank operation carries the tag of the line in its way.
     - Unit test ``tb_data_array`` (passes), which also compares the line
       address of every reported data error with the address it drove. At
       the top level,
       ``top_uc5_error_injection`` (repeated reads) and ``top_scrub_errors``
       (repeated scrub passes) count the error once (both pass)
   * - R15
     - A slice reset in mid-burst left the memory controller and the I/O
       master with half-done AXI transfers.
     - Minor
     - The memory controller and the I/O master share the slice's reset.
     - ``top_r15_reset_axi_busy`` (passes).
       ``top_reset_points`` (passes) resets with a memory burst half done,
       with the MSHRs nearly full and during the walk, under the reset port
       checker.
   * - R16
     - At the pnr size the slice keeps all its logic, 60,000 to 80,000
       cells, above the 40,000 cells that route as one block here.
     - Minor
     - ``make pnr`` falls back to unit by unit from the same config and SDC
       if the slice does not route. The README says which was run.
     - ``make pnr``, which lays out the units of ``syn/units.txt`` one at a
       time. It does not pass yet, and the README's known issues give the
       state of each unit.
   * - R17
     - One line-buffer RAM per tracker needs 320 macros, and one shared
       array lacks the write bandwidth.
     - Minor
     - Three 1R1W arrays (MSHRs, and the WBBs split in two), each four
       macros wide.
     - ``make -C syn synth SYNTH_SETS=256`` macro count: 16 in
       ``u_line_buf`` (four 128x64 register files for the MSHR array and six
       32x46 register files for each WBB array, as no 32-row 64-bit macro
       exists), and the same 16 at full size (``make synth``).
   * - R18
     - A plain interleave hash on address bits [8:6] would give each slice
       one bank and an eighth of its sets.
     - Minor
     - The hash outside the slice must keep bits [16:6] evenly spread. This
       is an integration requirement in the interface specification.
     - None, it is outside the slice
   * - S1
     - A read forwarded from a WBB copied its data after the WBB had
       retired and been reused by another write-back, so the read returned
       the wrong line.
     - Serious
     - The WBB is pinned until the copy has read both beats. It can neither
       retire nor be reused before.
     - ``top_fwd_pin_wbb`` (passes)
   * - S2
     - An UpgradeGrant needed no CompAck, so its tracker retired at once. A
       later snoop for the line could reach the L2 ahead of the grant and
       find it still in S.
     - Serious
     - UpgradeGrant carries the tracker ID and the tracker stays live until
       the L2's CompAck.
     - ``top_upgrade_grant_compack`` (passes)
   * - S3
     - A full flush under traffic reported done while dirty data that
       arrived during the flush was still only in the LLC, or still on its
       way to memory.
     - Serious
     - The LLC is walked before the SF. While a flush runs, every dirty
       result goes to memory and none allocates dirty. Done waits for every B.
     - ``top_flush_under_traffic`` and ``top_flush_traffic`` (both pass)
   * - S4
     - A double-bit error in an LLC tag way or an SF way invalidated the
       entry, and later reads of lines it covered got stale data from memory
       without poison.
     - Serious
     - The row gets a damaged mark. While it is set, reads in that set that
       miss the damaged array and get no owner data return poison. Software
       or a full flush clears the marks.
     - ``top_tag_sf_ue_poison`` (passes, SF part and mark clear included)
   * - T1
     - ``amo_reserved`` and ``amo_misaligned`` were defined without regard to
       the operation. A ReadShared whose undefined ``amo_op`` field holds 7,
       or whose address has low bits set, would get ``NB_RSP_ERROR`` and a
       logged protocol error.
     - Serious
     - Both flags are set only for atomics (and ``amo_reserved`` for a
       reserved REQ op), and are zero in reads, Upgrades, I/O and maintenance
       rows.
     - ``top_random_16core`` seed 9 with ``+req_noise`` (passes),
       ``tb_tag_pipe`` (passes, flags set at random on reads), assertion
       ``a_amo_flags_atomic``
   * - T2
     - The request store's write was tied to the description of
       ``arb_trk_alloc_p0`` as a core request only. An MSHR that last held a
       ReadUnique of partition 2 and is taken by a stash I/O write of
       partition 9 would run its data pass with partition 2 and no stash.
     - Serious
     - The store is written on every MSHR taken, and the signal's meaning
       says so.
     - ``tb_trackers`` (passes, an MSHR taken by a core request and then by
       an I/O request with another row), assertion ``a_store_written``
   * - T3
     - ``pipe_io_line_p4`` had no valid, so a reserved atomic at P4 followed
       by a read of another line could log the read's line.
     - Minor
     - The I/O port registers the line in the cycle of the plan with
       ``log_protocol``, which is the atomic's own P4 cycle.
     - ``tb_tag_pipe`` (passes, the P4 line of every pass) and assertion
       ``a_p1_line``. ``top_protocol_errors`` checks the line in the
       first-error record after an atomic with the reserved ``amo_op``,
       beside twelve cores of traffic on other lines, but does not place a
       read of another line in the next P4 cycle. It passes.
   * - T4
     - The checker compared all of the P1 record with a copy of the
       allocation record, which carries no ``cleanup_core``.
     - Minor
     - The checker's copy of ``cleanup_core`` starts at zero and follows the
       SnpShared answers that the table accepts.
     - Assertion ``a_p1_record`` in every test, ``tb_trackers`` (passes)
   * - T5
     - The flop count left out ``p1_req_q`` and the request store's read
       register.
     - Minor
     - The count includes them, and the operand store's write register too.
     - ``make -C syn unit UNIT=nb_trackers`` (measured, see the physical
       design)
   * - L1
     - The writers of each line-buffer array had fixed priority. Under a
       stream of AXI R beats into the MSHR array, or of WB flits into a WBB
       array, snoop data (and ALU and I/O data) could wait without bound, and
       every tracker waiting on a snoop answer with it. Found by reading the
       RTL. On the fixed-priority RTL an SNPRSP data beat for a read waited
       83 cycles behind R beats in ``top_snprsp_accept_bound``.
     - Serious
     - Every array rotates its write priority among the writers that want
       it, each bank fill a writer of its own, and the ingress shows wants
       that depend on no ready. A writer waits for at most one write of every
       other writer of its array (7 cycles in the MSHR array of the slice, 5
       in a WBB array). doc/interface.rst bounds SNPRSP acceptance at 8
       cycles and ACK acceptance at 0.
     - ``tb_line_buf`` (contention phases, passes, and fails on the old RTL
       with waits of about 3,000 cycles), assertions ``a_wait_bound`` of
       ``nb_line_buf_chk``, ``nb_accept_chk`` at the ports in every
       top-level test, ``top_snprsp_accept_bound`` (passes)
   * - L2
     - The design text let a bank start a read into a buffer whenever its
       fill FIFO was empty. The room flag is registered and a read's beats
       arrive a few cycles later, so a bank with two buffer reads in a row,
       whose first fill waits for its turn, would start the second read and
       push four beats into a two-beat FIFO.
     - Serious (text)
     - A bank also waits until both beats of its previous buffer read have
       reached the FIFO, as the RTL already did (``fill_busy_q`` of
       ``nb_data_bank``). The text now says so.
     - Assertion in ``nb_line_buf_chk`` that no fill FIFO holds more than
       two beats, in every test
   * - L3
     - The readers of the MSHR array were listed without the modify step
       and the I/O port, so the wait of a reader could not be worked out.
     - Minor
     - Every reader is listed, and the read wait is stated (one read of
       every other reader of the array).
     - Documentation
   * - P1
     - The I/O port keeps one waiting error event for each of its three
       sources (AW, AR and reserved atomics or WB classes) and sends one
       event per cycle, the lowest source first. An event that arrives while
       its source still waits is dropped. For example, a FIXED AW and a
       FIXED AR are taken in cycle t and another FIXED AR in cycle t+1. The
       AW event goes out in t+1, the second AR event is dropped there, and
       ``NB_ERR_IO`` rises by 2 for three bursts, against one per burst in
       the interface specification.
     - Minor
     - Each of the three sources has an error line of its own to the
       register block. ``nb_io_err`` registers each event once and keeps
       nothing waiting, so no event can be dropped, and the register block
       counts every line of a cycle (as for row A2). ``nb_io_port`` was laid
       out again with this fix and passes (physical design notes).
     - ``top_io_fixed_error_count`` runs the example (AW and the first AR
       taken in one cycle, the second AR in the next) and needs
       ``NB_ERR_IO`` to rise by 3. It passes on seeds 1 to 3 in single runs
       outside CI, and on the RTL before the fix it failed on seed 1 with a
       rise of 2.
       ``nb_io_port_chk`` asserts, from the AW and AR ports, that every
       refused burst and every reserved atomic or WB class is reported on
       its own line in the next cycle and that nothing else is.
   * - P2
     - Core 0 holds line A in M and answers snoops 600 cycles late. One write
       burst (AWID 3, AWLEN 3, AWSIZE 5) writes all of A and then all of the
       next line B. The issue unit offered B's line operation once A's had
       made its first pass, so B took effect and a read of B returned the new
       data about 400 cycles before core 0 answered for A. Core 0 could see
       the new B and still its own old A. In the same way a partial stash of
       the end of A and the start of B at a partition limit of one line
       allocated B and sent A to memory when memory answered B's merge read
       first.
     - Serious
     - The write side offers the next line of a burst only after the line
       before it has taken effect: at its first plan when it neither snoops
       nor merges with a memory read, else at its data pass. A read that
       follows a snooping read of its burst waits until that read has its
       data (see the microarchitecture). ``nb_io_port_chk`` asserts both
       rules.
     - ``top_io_burst_snoop_order`` builds the write case with I/O reads and
       then core reads of B as the poll, and ``top_io_burst_alloc_order`` the
       stash case. Both failed on the RTL before the fix on seeds 1 to 3 and
       pass with it on seeds 1 to 3 in single runs outside CI.
       ``top_io_read_burst_order`` (a read burst over A and B while core 0
       stores to B and then to A) passes with the fix on seeds 1 to 3, and
       ``top_io_random`` on seeds 1 to 3. Before the
       fix it failed with "window not reached", because the earlier read of
       B kept its MSHR until A's data was read out, so core 0 could not
       store to B before answering for A.
   * - M1
     - An atomic that misses in an LLC set with a damaged mark, or finds no
       SF entry in an SF set with one, has ``force_poison`` in its plan. The
       modify step reads and writes back only the beat that holds the word,
       so only that beat takes the forced poison. The data pass copies the
       poison of each buffer beat, and the other beat is placed in the LLC,
       or written to memory, without poison. For example, core 10's dirty
       store to bytes 32 to 39 of line X is only in the LLC when that way's
       tag takes a double-bit error. A 64-bit ``NB_AMO_ADD`` at byte 0 of X
       gets a poisoned DAT and allocates X dirty, with beat 0 poisoned and
       beat 1 holding the old memory data unpoisoned. A later read of X hits
       and returns beat 1 clean, which is what the damaged mark must
       prevent. A partial I/O write under the same mark poisons both beats,
       because both go through the merge.
     - Serious
     - In ``nb_amo_modify``, an atomic whose slot has ``force_poison`` set
       reads and writes back both beats. The beat without the word goes
       first, through the ALU with the reserved operation as a merge with no
       written bytes does, and takes the forced poison. The word's beat
       follows as the atomic and is the last write of the MSHR.
     - ``top_amo_damaged_mark`` runs the example above. ``top_amo_mark_beat1``
       (word in beat 1), ``top_amo_sf_mark_hit`` (SF mark, LLC hit),
       ``top_amo_mark_32bit`` (32-bit SWAP and CAS), ``top_amo_mark_flush``
       and ``top_amo_mark_evict`` (the line leaves for memory with
       ``wuser`` on both beats) cover the other cases. All six pass, and
       all six failed at the beat without the word on the RTL before the fix
       (seeds 1 to 3 each). The unit testbench ``tb_amo_modify`` checks every
       atomic with ``force_poison`` against its reference (863 at seed 1) and
       passes seeds 1 to 5, and on the RTL before the fix it fails at the
       first such atomic.
   * - A1
     - The arbiter asked a spare WBB for every pass that might leave a
       victim, the data pass of a WBB included. Intake stops with 4 WBBs
       free, and four reads that each take a spare and turn it into a
       back-invalidation use those up. For example, 28 WriteBacks from cores
       0 and 1 link behind reads whose snoops wait at a held SNP port, and
       four reads of core 3 back-invalidate dirty lines of core 2. Once the
       port is free, the 28 WriteBacks and the 4 back-invalidations all ask
       for passes that need a spare, no WBB is free, and none of them can
       retire to free one. No WbAck is ever sent, and core reads and I/O
       operations, which need a spare too, stop as well.
     - Serious
     - The data pass of a WBB is always a back-invalidation, which writes
       its line in place, into an invalid way or to memory and never leaves
       a victim. ``nb_issue_arb`` therefore asks no spare for it, so every
       WBB made from a spare retires without one and the four reserved WBBs
       come back.
     - ``top_wbb_spare_deadlock`` builds the example, checks that every WBB
       is busy (cycle 3,811 at seed 1) and needs every WbAck and the final
       memory compare. It passes, and it failed before the fix with no WbAck
       in 3,000 cycles.
   * - A2
     - The ingress sends one protocol error event a cycle for a REQ beyond
       its credits, a WB flit with a wrong ``last`` and an SNPRSP flit with a
       wrong ``last``. When two meet in one cycle, ``NB_ERR_PROTOCOL`` rises
       by one instead of two.
     - Minor
     - The ingress reports each of the three on an error line of its own,
       one flop each, and the register block counts every valid line of a
       cycle. The register block picks the first-error record by lowest kind
       and then lowest line in parallel rather than through a compare chain,
       because its lines grew from 9 to 13. The interface specification now
       states that errors of one kind in one cycle all add. The layouts of
       ``nb_ingress`` and ``nb_regs`` in the physical design notes are of the
       RTL before this fix and were not made again.
     - ``top_ingress_error_same_cycle`` makes two such cycles among six
       notices and two dropped REQs. It passes (counter up by 8) on seeds 1
       to 4 in single runs outside CI. Before the fix it failed with the
       counter up by 6. ``nb_ingress_chk`` asserts that each of the three errors
       is reported on its own line in the next cycle and that nothing else
       is, and ``nb_regs_chk`` that every AXI, protocol and I/O event adds
       exactly one to its counter.
   * - Q1
     - A fill whose pass is in P3 in the cycle of a recount commit took its
       partition limit test from the count before the recount. For example,
       partition 1 has a limit of 4 and a count of 4 while a tag double-bit
       error has dropped one of its lines. A reclaim walk recounts 3, and a
       WriteBack of partition 1 in P3 at the commit is still treated as at
       its limit, so it replaces one of its own lines (or bypasses) instead
       of taking the invalid way. The count is only ever too high, so a
       partition never passes its limit this way.
     - Serious (a victim choice other than the specification's)
     - ``nb_part`` compares a pass in P3 at a commit against the value the
       count takes at that edge, which already holds the committing event.
     - Unit testbench ``tb_part_limit`` places fills one and two cycles after
       a recount commit and checks each limit test against the occupancy of
       the specification. It passes, and it failed before the fix.
       ``tb_part`` passes too.
   * - Q2
     - A read, atomic or I/O read that misses in an LLC set with a damaged
       mark and has an owner falls back to memory without poison if the
       owner answers without data.
     - Minor
     - None. An owner that follows the L2 rules of the interface always
       answers with data, and the LLC copy under an owner is clean, so memory
       is current. A plan flag that poisons the memory fallback would close
       it.
     - No test, because the case needs an L2 that breaks the rules.

   * - MR1
     - The full flush's drain waits for the engine's own trackers and takes a
       snapshot of the memory writes whose AW was presented. A flush-rule
       WriteBack held at the memory port by ``WRITE_CAP`` or behind an
       earlier write of its line has no AW yet, so ``FLUSH_DONE`` rises
       before its B and memory still holds the old data. Back-invalidation
       data of a core read during the flush is missed the same way.
     - Serious
     - The interface specification now states which writes a done bit
       covers: every memory write planned when the job's drain starts,
       queued ones and back-invalidation data still on its way included. The
       drain first waits until every tracker busy at its start is free (a
       write stays in its tracker until its last W beat), then until every
       write-pending-table entry in use at that point has its B. The tracker
       file and the memory port export their busy and valid vectors for it.
       ``nb_maint_chk`` asserts the rule at every done pulse, and
       ``nb_mem_port_chk`` checks the exported vector against the AXI port.
     - ``top_flush_done_pending_write`` (``WRITE_CAP`` = 1, B after 400
       cycles, eight WriteBacks in the last SF sets of the walk) passes with
       the default watchdog, where it failed with 7 of the 8 writes without
       their B when the flush interrupt rose. The flush took 2,851 cycles
       longer than before the fix, about the seven B responses it now waits
       for. ``top_range_done_pending_write`` (range clean and clean-invalidate,
       the same memory settings) passes.
   * - MR2
     - A range command whose ``END`` is the last line address never ends:
       the walk's line cursor wraps to zero after the last line, so it is
       never above ``END``. ``MAINT_BUSY`` stays set and every later
       command, a full flush included, is rejected.
     - Serious (hang)
     - The range cursor has one bit more than a line address, so it steps
       past an ``END`` at the last line address. The flush, reclaim, SF and
       clear walks already count with a top bit that ends their sweep, and a
       set/way command has no counter. ``nb_maint_chk`` asserts that no walk
       counter wraps and that a range past its end stops issuing in the next
       cycle.
     - ``top_range_top_of_space`` (ranges ending one line below and at the
       last line, a one-line range at the last line, set/way clean and
       clean-invalidate of the last way of the last set, then a range)
       failed before the fix, still busy after 4,007 cycles. With the fix
       both ranges complete in 25 cycles, the one-line range in 14, and the
       test passes.
   * - MR3
     - The end of a damage-clear walk zeroes the damage status and count,
       also when a tag double-bit error set a mark behind the walk, and an
       event of that cycle is dropped. Reads stay poisoned.
     - Minor
     - The ``CLEAR`` write zeroes the status and count, and a mark event of
       that cycle counts after the zeroing. The end of the walk no longer
       touches them. ``nb_regs_chk`` asserts that every mark event is
       reported and that only a ``CLEAR`` write lowers the status.
     - ``top_damage_clear_behind`` (a tag double-bit error found behind the
       walk while the clear runs) passes with the fix. It has not been run
       on the RTL before the fix. The damage tests of the verification plan
       pass with the fix.
   * - MR4
     - A narrowing mask or limit write in the last cycle of a reclaim walk
       raises the reclaim interrupt although the next walk is pending.
     - Minor
     - A reclaim request in the cycle of the done pulse holds it back and
       starts the next walk, so only the last walk raises ``RECLAIM_DONE``
       and its interrupt. A request in any earlier cycle of the walk is
       already in the engine's pending mask at the pulse. ``nb_maint_chk``
       and ``nb_regs_chk`` assert that the pulse and the interrupt leave no
       walk pending, and ``nb_regs_chk`` that ``RECLAIM_DONE`` never reads 1
       beside ``RECLAIM_BUSY``.
     - ``top_reclaim_done_pending`` moves the completion of a second
       narrowing write from two cycles before the walk's done pulse to two
       cycles after it. Before the fix, a mask write that completed in the
       cycle of the pulse raised the interrupt in the next cycle. The test
       still fails so, seed 1, on a copy of the RTL without the hold-back,
       and ``nb_maint_chk`` fires in that cycle. With the
       fix, seeds 1 to 3 pass. A write up to the cycle of the pulse gets its
       interrupt one walk later, and a write one or two cycles after it
       finds the interrupt and ``RECLAIM_DONE`` of the ended walk, clears
       ``RECLAIM_DONE`` and starts a new walk. Its earlier failure was a
       testbench fault (see below).
   * - CF1
     - Core 8 holds line L in M and queues a WriteBack of L. A range clean of
       L takes effect first, and its SnpShared finds L in core 8's eviction
       buffer, so core 8 answers with dirty data and ``final_shared`` clear.
       The clean's MSHR then makes a cleanup pass and a data pass to memory.
       No flow of ``NB_FLOW_TABLE`` had two later passes, so ``a_life_fits``
       of ``nb_trk_life_chk`` stopped the run, although memory, the WbAck
       and later reads were right. The completion bound was priced from the
       same table, and the tracker harness of the proofs had no line clean
       with an owner, so no proof could reach this life.
     - Minor (a checker fault, the outcome at the ports is right)
     - The flows were derived again from the decision table for every plan
       that snoops and every answer, an eviction buffer's included
       (doc/formal.rst, Flows of the decision table). The one missing life,
       a cleanup pass and then the data pass (133 cycles at four trackers),
       is added. The longest flow stays 149 cycles, so ``LIFE_MAX`` stays
       160. ``a_flow_budget`` and ``trk_flow`` take their longest flow from
       the table, and the tracker harness has the clean and clean-invalidate
       rows with an owner.
     - ``top_maint_clean_cross_wb`` (the WriteBack presented 0 to 12 cycles
       after the command's APB write, eight rounds) failed on the RTL and
       checkers before the fix, seed 1, with ``a_life_fits`` in its first round
       (at 809 ns).
       With the fix it passes at seeds 1 to 3, each with all eight rounds
       crossing, and ``top_flows``, ``top_maint_smoke``,
       ``top_maint_range_rules``, ``top_random_16core`` and ``top_amo_smoke``
       (seed 1) pass with no assertion. ``trk_life_bmc`` on the new harness
       with the old table fails at step 7, and with the new table finds no
       failure in 20 steps (``make formal FORMAL_KNOWN=skip``).
   * - CF2
     - ``NB_PART_WAYMASK(11)`` = 0, ``WRITE_CAP`` = 1 and memory answers
       every B 2,500 cycles after its AW. Cores 0 to 7 each store to a line
       of their own and evict it with a dirty WriteBack of partition 11, so
       all eight go to memory and their WBBs queue for the one write slot.
       A range clean of another line follows. About 4,100 cycles after the
       queue forms, ``a_head_retires`` of ``nb_trk_props_chk`` fails for
       WBB ``trk`` 50, which heads its chain while it waits behind the
       other writes. The slice itself is right.
     - Minor
     - The assertion counted every cycle at the head of a chain against
       4,096, also cycles spent waiting on memory, which nothing bounds. It
       is removed from the delivered checker. The same limit is now the
       testbench watchdog ``nb_head_watchdog``, which a test with slow
       models raises with ``+head_limit`` (doc/verification.rst, Time
       limits of the checkers). No other checker has a limit that rests on
       a neighbour's latency.
     - ``top_slow_b_write_queue``, run by hand. On the RTL and checkers
       before the fix, seed 1 stops on ``a_head_retires`` for ``trk`` 50.
       After it, seeds 1 to 3 pass: every B comes 2,500 cycles after its
       AW, six writes wait more than 4,096 cycles for their AW, the last B
       comes 17,521 cycles after the first, ``MAINT_DONE`` follows it and
       memory holds all eight lines. The watchdog saw 17,523 cycles at the
       head of a chain, under ``+head_limit=24000``. On a copy of the RTL in
       which WBB 50 never offers itself for retirement, the watchdog stops
       ``top_random_16core`` seed 1 for ``trk`` 50 at 4,096 cycles and
       ``top_slow_b_write_queue`` seed 1 at 24,000. These runs used the
       trees of ``b8f130b`` and ``e18ab09``, before the merge of the
       revised tracker flows.
   * - E1
     - The tracker file sends one protocol error per cycle to the register
       block and keeps the rest in a count that saturates at seven, while a
       CompAck and a snoop answer can both be wrong in every cycle. For
       example, sixteen cycles each with an unexpected CompAck and an
       unexpected one-flit snoop answer, taken together, raise
       ``NB_ERR_PROTOCOL`` by 23 instead of 32. Stale messages presented
       under a reset lose counts the same way once the walk ends.
     - Minor
     - ``nb_trk_errors`` has a registered line for CompAcks and one for
       snoop answers, loaded in the cycle after the error, and the register
       block counts both (as for rows A2 and P1). Nothing waits, so nothing
       can be dropped. ``nb_regs_chk`` asserts that every counter rises by
       exactly the reports of its kind in the cycle.
     - ``top_trk_error_burst`` runs the example from an idle slice and again
       from a reset, and fails unless the port logs show all sixteen pairs
       taken together in sixteen consecutive cycles. Seeds 1 to 3 pass,
       with a rise of 32 both times. On the RTL before the fix seeds 1 to 3
       fail with a rise of 23. That run stopped at the
       first count, so the reset form has not been run on that RTL.
   * - E2
     - The memory port shares one line to the register block between AXI
       read and write errors and takes turns, and each side holds one event
       at a time. A failed R beat waits in the skid buffer while an earlier
       read error is held, and BREADY stays low for up to four cycles after
       a failed B. No count is lost, but errors of both kinds never reach
       the register block in one cycle, and B is held back for the error
       log.
     - Minor
     - The memory port has a line for R errors and one for B errors. Each
       failed beat or B gets its line lookup in the next cycle and its event
       in the cycle after, one per cycle, so nothing waits and BREADY is low
       only in the first cycle after reset. ``nb_mem_port_chk`` asserts both
       the BREADY rule and that a failed B shows on the B line three cycles
       after its handshake.
     - ``top_axi_error_lines_same_cycle`` sweeps a failed core read against
       a failed B and fails unless both kinds reached the register block in
       one cycle at least once. Seeds 1 to 3 pass, each meeting at one offset
       of 51. On the RTL before the fix seeds 1 to 3 fail with "window not
       reached", with both counters right. ``top_axi_errors`` fails if the B
       after a failed B waits on BREADY, and passes on seed 1.
       ``tb_mem_port`` passes on seeds 1 to 3.

Testbench faults
================

Faults found in the testbench rather than the RTL are listed here with the
reason for the fix, because they changed the state of tests in the table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Symptom
     - Cause and fix
   * - ``top_ingress_error_same_cycle`` and ``top_io_fixed_error_count``
       counted right after the fixes of rows A2 and P1 and then failed at
       their end-of-test SF inclusion check
     - No L2 model holds a line in these tests, so the check looked at no
       holder. Their lines in ``top_tests.txt`` now carry
       ``+sf_inclusion_empty``. Before the fixes the tests never reached the
       check.
   * - ``top_random_16core`` and ``top_reset_under_traffic`` ended with a few
       lines whose data was right but whose beat carried poison
     - The scoreboard decoded the poison of dirty LLC copies with the
       reference model's SECDED function, whose column tables are built only
       when their first entry reads zero. The simulator randomizes initial
       values, so the tables were never built and every word showed a random
       syndrome, about one in 256 of them the poison pattern. Reads of the
       same lines at the ports carried no poison. The scoreboard now encodes
       with its own function, which builds the columns on every call, and both
       tests pass.
   * - ``top_reclaim_done_pending`` failed for a write that completed one
       cycle after the walk's done pulse, with the interrupt 6 cycles after
       the write
     - The walk had ended before the write, so its interrupt was right, and
       the write cleared ``RECLAIM_DONE`` and started a new walk. The test
       then cleared the interrupt and watched at once for the new walk's.
       A process woken by the edge that completes the clear still reads the
       old ``slice_irq``, so it took the old interrupt for the end of the new
       walk. The test now watches from the next edge and checks that the
       interrupt is low there. It then reached its end-of-test SF inclusion
       check for the first time and failed it with no holder looked at,
       because no L2 model sends in it, so its line in ``top_tests.txt`` now
       carries ``+sf_inclusion_empty``.
   * - ``a_read_write_row`` of ``nb_ram_1r1w_chk`` fired at the first clock
       edge, with reset asserted, on 12 of 1,000 Verilator seeds of any test
       (55 and 117 among them), always in a poison RAM of the line buffers
     - The RAM wrapper has no reset, and its enables come from flops that
       simulation starts at random values and that the reset clears only at
       the first edge when it starts low. The check now starts at the second
       edge, as the other power-on checks do. No seed of ``make test`` or
       the sweep is among the twelve.
   * - ``top_io_random`` fails on seeds 13, 20, 23, 24 and 35 with a fill whose
       data differs from the scoreboard's
     - Not fixed. The scoreboard meets the line first at a core fill while a
       partial I/O write merged with memory has reached memory but not yet
       its B. It takes the line from memory, which already holds the write,
       and then applies the write again at the B, over the cores' later
       stores. A line operation may be seen before its burst's B, so the
       slice is right. Seeds 13 and 20, from the seed sweep, are listed lines of
       ``make test``.
