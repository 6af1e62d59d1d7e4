#############
Formal proofs
#############

We prove three properties of the slice with SymbiYosys, each on the smallest
unit that holds it, and check the same three as concurrent assertions in every
top-level simulation. The completion bound is proved in parts, as a bound on
each stage of a tracker's life and a set of step rules that chain the stages
together, and a record of which stages each tracker enters, checked against
the flows of the decision table, ties the parts to the tracker file. The proofs run at four trackers (two MSHRs and two
WBBs). The SF proof is on the P3 and P4 logic of the tag pipe at the pnr size
(``LLC_SETS`` = 256), which is the smallest geometry the interface
specification allows. We also prove the write and read wait bounds of the
line buffers (``lb_wait``), at the product size, because the SNPRSP
acceptance bound of doc/interface.rst rests on them.

``make formal`` runs the proofs one at a time and fails unless every one
reports PASS. A failed, undecided, crashed or timed-out proof is a failure,
unless ``formal/known_issues.txt`` lists it for that outcome. A line there
gives the proof, the sby outcomes it covers and the reason::

   trk_bound | TIMEOUT UNKNOWN | The whole-lifetime form is undecided: ...

Only TIMEOUT and UNKNOWN can be listed, so a listed proof that ends with a
counterexample (FAIL) or an ERROR still fails the target. A proof stopped by
the time limit of ``formal/run.sh`` counts as TIMEOUT. A listed proof is
still run and reported. With ``FORMAL_KNOWN=skip``, which CI sets, it is not
started at all, and its name and reason are printed instead.
Logs and traces go to ``build/formal``. The tracker harness writes its
traces with the Yosys simulator (``vcd_sim``), because replaying a
counterexample through ``smtbmc`` with all the chain invariants took longer
than finding it (9 minutes against 2 s for ``cam_skips_head``).
``make formal-faults`` applies each planted fault of ``formal/faults`` to a
copy of ``rtl/`` and expects its proof to fail.

Proof size
==========

Compiling with ``NB_FORMAL_TRACKERS`` defined gives ``nb_pkg`` two MSHRs
(IDs 0 and 1) and two WBBs (IDs 2 and 3). Write-back intake then keeps one
WBB back instead of four, so that a WriteBack can still take a WBB while a
spare remains for a victim. Tracker IDs keep their product width. Without the
define the package is unchanged, so no product build sees the small size.

Properties
==========

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 28

   * - Proof
     - Property
     - Unit and harness
     - Method
   * - ``sf_holder``
     - A core that a valid SF entry lists leaves the presence vector only by
       its own WriteBack or EvictNotice, by a cleanup pass for that core, by a
       SnpInvalidate that the pass sends it, or by the back-invalidation WBB
       that the pass creates for the entry's line.
     - ``nb_tag_lookup`` and ``nb_decide``,
       ``formal/nb_sf_holder_formal.sv``
     - k-induction (``smtbmc yices``). The logic has no state, so one step
       decides it for every input.
   * - ``trk_line``
     - At most one live tracker per line. A tracker is live from the P4 pass
       that takes effect (a plan without retry, or creation at P4) until it
       retires, except a WBB whose plan only moves its data to memory or the
       data array. A retirement candidate is held by P1 lookups of its line
       for fewer than four cycles in a row.
     - ``nb_trackers``, ``formal/nb_trk_formal.sv``
     - ``abc pdr`` (unbounded) over the two rules and every chain invariant
       below at once (``trk_line_pdr``), and a bounded run of 18 steps from
       reset (``abc bmc3``) of the same properties that finds a fault faster.
   * - ``trk_stage``
     - Under the ready rule of the fair environment, a tracker that asks for a
       request slot is loaded within ``N`` x ``RESP_MAX`` - 1 cycles (7 over
       the MSHRs, 15 over all four trackers), a retirement candidate retires
       within 1 cycle, and every SNP of a plan with at most two targets is
       sent within 2 x 4 x ``RESP_MAX`` = 32 cycles.
     - ``nb_trk_slot``, ``nb_trk_rr_pick`` and ``nb_snoop_engine``,
       ``formal/nb_trk_stage_formal.sv``
     - ``abc pdr`` (unbounded). Each bound is tight: one cycle less fails.
   * - ``trk_step``
     - A CompAck, snoop answer or completion clears the flag that waits for
       it, a retirement candidate leaves the busy set, and a tracker keeps
       asking for a pass, a request slot, the modify step, the I/O port or
       retirement until it is served. The rules hold unless a plan arrives,
       the tracker passes P1, is put behind another tracker, or is allocated
       or released in that cycle.
     - ``nb_trackers``, ``formal/nb_trk_step_formal.sv``
     - k-induction, depth 6 (``smtbmc yices``), every input free
   * - ``trk_sum``
     - Along every flow of the decision table, the stage bounds add up to
       less than ``LIFE_MAX`` = 160 cycles.
     - none, ``formal/nb_trk_sum_formal.sv``
     - k-induction, depth 2 (``smtbmc yices``)
   * - ``trk_flow``
     - The stages that a tracker passes through in one life, priced at the
       stage bounds that ``trk_sum`` adds, come to no more than its longest
       flow (149 cycles).
     - ``nb_trackers``, ``formal/nb_trk_formal.sv``
     - bounded, 30 steps from reset (``abc bmc3``), with the chain
       invariants assumed. ``abc pdr`` (``trk_flow_pdr``) does not decide
       it.
   * - ``trk_life``, ``trk_life_bmc``
     - In one life a tracker enters no stage more often than some flow of
       ``trk_sum`` does, and on the same side of its later pass.
     - ``nb_trackers``, ``formal/nb_trk_formal.sv``
     - k-induction, depth 2 (``smtbmc yices``), with the chain invariants
       assumed and the strengthening of Stages of a life below, and a
       bounded run of 20 steps from reset (``abc bmc3``) that finds the
       planted fault
   * - ``trk_bound``
     - A tracker that heads its chain retires within ``LIFE_MAX`` = 160 cycles
       of allocation or of being woken, under the fair environment below.
     - ``nb_trackers``, ``formal/nb_trk_formal.sv``
     - the whole property: ``abc pdr``, not decided. In parts: ``trk_stage``,
       ``trk_step`` and ``trk_line_pdr``, summed by ``trk_sum`` and tied to
       the tracker file by ``trk_flow`` and ``trk_life`` below.
   * - ``lb_wait_slice``, ``lb_wait_unit``
     - Each line-buffer array grants at most one writer per cycle, writes
       a WB or snoop beat only when it is valid, and serves a writer that
       keeps asking within one turn of every other writer of the array (7
       cycles of waiting in the MSHR array with the I/O input tied off as in
       the slice, 8 with it in use, 5 in a WBB array). A reader that keeps
       asking waits at most 7 cycles for the MSHR array and 5 for a WBB
       array, and no bank fill FIFO holds more than two beats.
     - ``nb_line_buf`` with storage-free RAMs,
       ``formal/nb_lb_formal.sv``
     - ``abc pdr`` (unbounded). Each bound is tight: one cycle less fails.

The first proof covers the decision for every operation, SF and LLC row and
busy mask that the assumptions allow. It does not cover the P5 write or the
set-conflict squash that keeps a row from being read stale, because those
belong to the pipe around it.

Chain invariants
================

The line rule is not inductive on its own. From a state that no run reaches,
for example a waiting tracker whose predecessor has retired, one step can give
a line two live trackers. We therefore assert a set of invariants beside it
that describe the chains and the harness around them, each as a property of
its own, and the checkers of the product carry those that hold in the full
design too.

``trk_line_pdr`` proves the line rule, the retirement hold and all of these
invariants, 288 assertions at four trackers, without a bound. ABC folds the
harness's assumptions into the assertions and ORs them into one output
(``orpos``) before ``pdr``, so the frames it builds may rest on every
invariant at once. Run per assertion, ``pdr`` proved the line rule and 281
of the others in 33 minutes but not the forwarding group (``inv_fwd_hold``,
``inv_pinned``, ``inv_pinned_head``), and k-induction (``smtbmc yices``)
still found a counterexample to induction at every depth up to 5. Each
invariant was first added for such a counterexample, so the list may be
longer than ``pdr`` needs, and we have not tried to trim it.

.. list-table::
   :header-rows: 1
   :widths: 20 52 28

   * - Group (harness names)
     - What holds
     - Simulation assertion
   * - Links (``inv_succ``, ``inv_succ_same``, ``inv_blocked_pred``,
       ``inv_one_pred``, ``inv_acyclic``, ``inv_one_head``)
     - A successor link points to another blocked tracker of the same line.
       A blocked tracker has exactly one predecessor, no tracker has two, no
       chain is a cycle (at four trackers, no tracker is ahead of itself
       within four links), and each line has one head.
     - ``a_succ_forward``, ``a_chain``, ``a_chain_list``, ``a_one_head``
   * - Forwarding (``inv_fwd_hold``, ``inv_pinned``, ``inv_pinned_head``,
       ``inv_pinned_trail``, ``inv_fwd_*``, ``inv_copy_need``,
       ``inv_copy_slot``, ``inv_copy_owed``)
     - A read that holds a forward is blocked right behind its WBB, which is
       pinned by that read alone, heads the chain, has passed and only
       drains, and has ``trail`` once the read has passed. A read between P1
       and P4 carries its forward, and a copy asked for, loaded or in flight
       belongs to a read that holds one.
     - ``a_fwd_hold_linked``, ``a_pinned_held``
   * - Insertion point (``inv_trail``, ``inv_trail_needed``,
       ``inv_one_last``, ``inv_last_front``)
     - ``trail`` is set only on a tracker with a successor that has passed,
       and is set whenever the successor has passed and lacks it. Behind a
       passed tracker without ``trail``, every passed tracker has ``trail``,
       so one passed tracker per line lacks it and P4 finds exactly one place
       to insert.
     - ``a_trail_linked``, ``a_one_last_passed``
   * - Order (``inv_passed_front``, ``inv_live_first``)
     - A blocked tracker that has passed, or is between P1 and P4, sits behind
       a passed tracker. Every tracker ahead of a live one, or of one between
       P1 and P4, is a WBB that only drains. This is the line rule in the form
       that induction keeps.
     - ``a_live_behind_drain`` (the next tracker ahead only)
   * - Requests (``inv_ask_out``, ``inv_ask_one``, ``inv_waiting``,
       ``inv_ask_head``, ``inv_retry_cam``, ``inv_dpass_taken``,
       ``inv_dpass_no_cleanup``, ``inv_ask_no_snoop``, ``inv_wb_no_dpass``,
       ``inv_wbb_no_cleanup``, ``inv_wbb_snoop_inv``, ``inv_unpassed_clean``,
       ``inv_drained_quiet``)
     - A tracker asks for a pass in one way at a time, never while in the
       pipe and never with a snoop outstanding. Only a blocked tracker waits,
       a data pass is taken off its flags when it is asked for, a WBB never
       owes a cleanup, a tracker that has not passed has no plan state, and a
       draining WBB asks for nothing more.
     - ``a_ask_outside_pipe``
   * - Free trackers (``inv_idle``, ``inv_data_wait``, ``inv_snp_idle``,
       ``inv_snp_busy``)
     - A free tracker or spare has every flag clear and no snoop left, and a
       WriteBack waiting for its data has done nothing else.
     - ``a_idle_clear``
   * - Retirement hold (``inv_hold``)
     - The hold count of a tracker is at most the number of other trackers in
       its line's chain, so it stays below four.
     - ``a_retire_hold``
   * - Harness and pipe (``inv_busy``, ``inv_line``, ``inv_cam_busy``,
       ``inv_passed_cam``, ``inv_dut_passed``, ``inv_planned_cam``,
       ``inv_drain_wbb``, ``inv_wbb_drain``, ``inv_wbb_cond``, ``inv_wbb_op``,
       ``inv_in_pipe``, ``inv_spare``, ``inv_spare_busy``, ``inv_p1_repass``,
       ``inv_stage_line*``, ``inv_op_*``, ``inv_ids_*``, ``inv_sets_*``,
       ``inv_inflight``, ``inv_inflight_blocked``, ``inv_free_count``,
       ``inv_ing_free``, ``inv_spare_free``, ``inv_ids_apart``)
     - The harness's shadow of each tracker agrees with the tracker table,
       every operation in P1 to P4 holds its tracker and spare with the
       tracker's line and operation, operations in P2 to P5 are in different
       sets, and the allocator's free views are right.
     - harness only, because they speak of the harness's model of the pipe
       (``a_views`` and ``a_ids_differ`` cover the allocator)

The invariants are written once, in ``formal/nb_trk_formal.sv``, with the
``NB_LEMMA`` macro. The line runs assert them. Every other run of that harness
(the bound, the flow check and the cover task) assumes them, so an
assumption there is word for word a property that ``trk_line_pdr`` proves.

Assumptions
===========

The SF harness assumes rows as the specification's invariants leave them: an
invalid entry is all zero, a valid entry has at least one holder, a tag sits
in at most one way of its set, and X means exactly one holder. A pass that
holds a tracker carries its record's core. Uncorrectable tag and SF
errors are tied off, because an SF double-bit error drops the entry by design
(see Errors in the interface specification).

The tracker harness replaces the arbiter, tag pipe, ingress, memory port,
line buffer, egress, modify step and I/O port with free inputs that obey the
following rules.

* Lines are four addresses in two sets. Every line operation lands in one of
  them, so chains, victims and set conflicts all happen.
* P0 takes a free MSHR for a core, I/O or maintenance operation, grants a
  pass only to a tracker that asks for one, and takes the spare WBB only when
  it is offered and not taken by write-back intake in the same cycle.
* P1 follows one cycle after P0. An operation whose set is held by an
  operation in P2 to P5 is squashed, and so is a stale re-pass. An operation
  whose line hits in the CAM is linked behind the tail, except that a
  ReadShared or ReadUnique may proceed with a forward when the CAM reports
  that the tail can forward.
* P4 follows three cycles after P1 and gives the pass's tracker a plan from
  the decisions-by-flow table of the microarchitecture, chosen freely among
  the rows that fit the operation. A line clean or clean-invalidate may
  snoop an owner, and the data pass of a line clean only writes memory, as
  in the RTL. A spare WBB becomes a dirty LLC victim or
  a back-invalidation of another line in the same set, or is freed. A victim
  line never has a tracker that owns its LLC way, and a back-invalidated line
  never has a live tracker, because such ways are busy.
* A snoop answer, CompAck, bank fill, bank write, copy, memory read or write
  completion, DAT completion, modify load or completion and I/O release comes
  only for work that was asked for. A SnpInvalidate is answered with
  ``final_shared`` clear, and only an answer with data can be dirty. CompAck
  follows a DAT, an UpgradeGrant or a hit DAT of a plan that waits for it.

For ``trk_bound`` the environment is also fair. Every ready is low for fewer
than ``RESP_MAX`` = 4 cycles in a row, a tracker that is owed an answer or a
completion gets one within ``RESP_MAX`` cycles, a tracker that asks for a
pass proceeds or links at P1 within ``GRANT_MAX`` = 24 cycles, and a tracker
is never asked to retry. A retry waits for some other tracker to retire, so
it would put one lifetime inside another. At four trackers a retry needs a
partition mask of fewer than four ways, because that is the only way every
candidate can be busy. ``GRANT_MAX`` leaves room for four trackers
of one set to pass one after another, since same-set passes are five cycles
apart. Time spent waiting in a chain is not counted, because the tracker ahead
is itself bounded, so a request behind three others retires within
4 x ``LIFE_MAX`` cycles of its allocation.

The stage harness drives each unit with free inputs that keep only its own
contract. A tracker asks for a slot until it is loaded, a ready is low for
fewer than ``RESP_MAX`` cycles in a row, and the two P4 ports never load one
tracker in the same cycle. Plans snoop at most two cores, as in the tracker
harness. This leaves out plans that snoop more cores, whose SNPs take
``RESP_MAX`` cycles each in the worst case, so the snoop bound grows with the
number of targets. The step harness has no assumptions at all.

The line-buffer harness drives every port of ``nb_line_buf`` with free
inputs. Valid/ready writers and readers hold their request until it is
taken, the ingress raises a WB or kept snoop valid only with its ready, and a
snoop beat that no tracker keeps raises the want alone. A bank sends beat 0
of a fill only while its FIFO is empty and beat 1 of the same line in any
later cycle, which covers every read latency of the bank. Each port names only
the lines it may (an MSHR line for AXI read data, ALU and I/O data and the
egress, ALU and I/O reads, a WBB line for WB data, a WBB source and an MSHR
destination for a copy). The RAMs hold no data, because no grant looks at it,
so the proof says nothing about the data written.

Completion bound
================

The whole-lifetime form of ``trk_bound`` is out of reach of ``abc pdr``, so we
prove the bound in parts. ``trk_stage`` bounds the time a tracker waits for
the shared units (request slots, the SNP channel, the retirement pick), the
fair environment bounds the time it waits for everything outside the tracker
file, and ``trk_step`` shows that a tracker keeps asking until it is served
and that every completion reaches its flag. The table gives each stage in
cycles, from the cycle it can start to the cycle the next one can. A ready
that is low for three cycles gives 4 cycles to fire, and an answer owed for
three cycles arrives in the fourth.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Stage
     - Cycles
     - Made of
   * - first pass, allocation at P0 to the plan at P4
     - 4
     - the pipe
   * - snoops, plan to the last answer taken
     - 41
     - 1 to load the engine, 31 more to send the last SNP (32 in all,
       ``trk_stage``), 4 to fire it, 4 for the answer, 1 to clear
   * - memory read or copy
     - 16
     - 7 in the MSHR slot (``trk_stage``), 4 to fire, 4 for the completion,
       1 to clear
   * - modify step
     - 8
     - 4 to load, 4 to finish
   * - DAT and its CompAck
     - 20
     - 16 as for a memory read, 4 for the CompAck
   * - RSP
     - 20
     - 15 in the slot over all trackers (``trk_stage``), 4 to fire, 1 to
       clear
   * - RSP and the CompAck of an UpgradeGrant
     - 24
     - 20 as for any RSP, 4 for the CompAck
   * - memory write
     - 24
     - 15 in the slot, 4 to fire, 4 for the completion, 1 to clear
   * - bank fill, bank write, I/O release
     - 4
     - ``RESP_MAX``
   * - later pass (cleanup or data pass), end of the work to its plan's work
     - 28
     - 1 to ask, 23 to reach P1, 3 to P4, 1 to load the plan
   * - pinned by a read that forwards from a WBB
     - 20
     - 3 to the read's P4, its copy (16), 1 to unpin
   * - retirement
     - 8
     - up to 3 held by P1 lookups of the line (``trk_line``), 1 in the pick
       (``trk_stage``), up to 3 held again, and the retiring cycle

The longest flow is an atomic that snoops an owner which answers without
data. It needs 4 cycles to reach its plan, 41 for the snoop, 16 for the
memory read, 8 for the modify step, 20 for its DAT and CompAck, 28 for the
data pass, 24 for the write and 8 to retire, which is 149 cycles. A WriteBack
that a read forwards from takes at most 80. We state ``LIFE_MAX`` = 160 to
leave a margin. The earlier estimate of 128 cycles did not hold up once each
stage had a proved bound, mainly because the slots and the SNP channel can
make a tracker wait for every other tracker.

``trk_sum`` checks this sum with a tool. Its harness walks one tracker's life
along each of the 24 flows of the decision table, as the stages of the table
above, and each stage as its steps. The flows are kept in
``rtl/chk/nb_trk_flow_pkg.sv``, which ``trk_life``, ``trk_flow`` and the
simulation checkers read too. A step takes from one cycle up to its
bound, and the bound is assumed in the same words as the proof it comes from
(``SNP_MAX``, ``SLOT_MSHR_MAX``, ``SLOT_ALL_MAX`` and ``RETIRE_MAX`` of
``trk_stage``, the hold limit that ``trk_line_pdr`` proves, ``RESP_MAX``
and ``GRANT_MAX`` of the fair environment). It asserts that the life ends within
``LIFE_MAX``, and that the cycles spent so far are at most the bounds of the
steps already taken plus the age of the current step, which makes the bound
inductive. With ``LIFE_MAX`` set to 150 it still proves, and with 149 it does
not, so the longest flow is exactly the 149 cycles above.

``trk_flow`` ties the sum to the tracker file. It runs the tracker harness
with the chain invariants assumed and prices every stage that a tracker
enters, at the figures of the table above, from the tracker file's own
events:

* a plan prices its pass (4 for the first, 28 for a later one, nothing for a
  tracker created at P4), its snoops (41), and its bank read, bank write and
  I/O release (4 each) or hit DAT with its CompAck (8);
* a load into the memory read or copy slot prices 16, the modify step 8, the
  DAT slot 20, the RSP slot 20 (24 for an UpgradeGrant) and the memory write
  slot 24;
* a pin by a forwarding read prices 20;
* every life starts at 8 for retirement, and a WriteBack at 4 more for its
  data.

The price of a life must never exceed the longest flow of ``trk_sum``
(``FlowMax`` = 149). A retry is not priced, and the pass after it counts as
the one it repeats, so retries are allowed here even though ``trk_bound``
leaves them out. For example, a ReadUnique that misses and snoops the
sharers prices 4 + 41 + 16 + 20 + 8 = 89. An extra stage that no flow of
``trk_sum`` has fails the check. With the planted fault
``cleanup_after_invalidate``, an I/O write that snoops, reads memory, merges,
makes a cleanup pass after its SnpInvalidate, then its data pass and its
memory write prices 129 + 28 = 157, and the bounded run finds it at step 25.

Flows of the decision table
---------------------------

The flows are read off the decision table of the microarchitecture, one plan
at a time, with every answer that the snooped cores may give. The answers
matter because an L2 may answer from its eviction buffer (L2 obligation 4).
It then answers with ``final_shared`` clear, with data when the line was E
or M and without data when it was S. Two kinds of later pass exist:

* a cleanup pass, which follows a SnpShared answered with ``final_shared``
  clear and removes that core from presence;
* a data pass, which the plan asks for (``data_pass``) or asks for when the
  snoop data came dirty (``data_pass_if_dirty``).

A tracker that owes both runs the cleanup pass first, because the tracker
table starts a data pass only once no cleanup is pending. So a life has at
most two later passes. A retried pass is not a later pass of its own, since
the pass after the retry repeats it. The table below lists every plan that
snoops, with the answers that lead to different stages, and the flow that
covers each life. A flow covers a life when the life enters no stage more
often, and on no other side of its first later pass.

.. list-table::
   :header-rows: 1
   :widths: 24 14 30 32

   * - Plan
     - Snoop
     - Answers and what follows
     - Flow
   * - ReadShared, owner
     - SnpShared
     - dirty data: DAT, memory write, and a cleanup pass when
       ``final_shared`` is clear. Clean data: DAT, maybe a cleanup pass. No
       data: memory read, DAT, maybe a cleanup pass
     - ReadShared from a dirty owner, ReadShared from an owner that answers
       without data (125 and 117 cycles)
   * - I/O read, owner
     - SnpShared
     - as the ReadShared, with the I/O port's read of the buffer in place of
       the DAT
     - I/O read from a dirty owner, I/O read from an owner that answers
       without data (109 and 101)
   * - Range clean, owner
     - SnpShared
     - dirty data: a data pass that writes memory, after a cleanup pass when
       ``final_shared`` is clear. Clean data: maybe a cleanup pass. No data:
       a memory read (the owner's miss) and maybe a cleanup pass
     - maintenance line operation with a dirty answer (105), range clean
       whose owner answers dirty from its eviction buffer (133), ReadShared
       from an owner that answers without data
   * - ReadUnique, Upgrade
     - SnpInvalidate
     - no later pass. A ReadUnique takes the owner's data, or reads memory
       or the bank without it
     - ReadUnique miss (89), Upgrade (77)
   * - Range clean-invalidate, flush SF walk
     - SnpInvalidate
     - no later pass. An owner's dirty data is written to memory, and an
       owner without data makes the tracker read memory. Without an owner a
       dirty LLC copy is read and written to memory
     - ReadShared from a dirty owner, ReadUnique miss, I/O read from a dirty
       owner
   * - Atomic, I/O write
     - SnpInvalidate
     - one data pass, which writes the LLC or memory
     - the atomic and I/O write flows, the longest 149
   * - Back-invalidation (WBB)
     - SnpInvalidate
     - a data pass when the data came dirty, into the LLC or to memory,
       maybe pinned by a forwarding read
     - the three back-invalidation flows, the longest 121

Plans without snoops (hits, misses, forwards, WriteBack, EvictNotice, a
dirty LLC victim, a line clean of a dirty LLC copy, a misaligned atomic)
have no answer to vary and no later pass, and each has its own flow. Only the
range clean with an owner can take both later passes. Its flow, a cleanup
pass and then the data pass to memory, prices 4 + 41 + 28 + 28 + 24 + 8 =
133 cycles, so the longest flow and ``LIFE_MAX`` = 160 stay as they are.

Stages of a life
----------------

``trk_life`` checks the same thing as ``trk_flow`` without the sum, so that
induction can reach it. The harness keeps a record for each tracker of the
stages that its life has entered, counted up to three, once for the first
plan and once for the plan of its later pass, and the number of later passes.
The events are those that ``trk_flow`` prices. A life fits a flow of
``trk_sum`` when it has entered no stage more often than the flow, on the
same side of the later pass, and ``life_fits`` asserts that every life fits
some flow. For example, a ReadShared whose owner answers without data and
then asks for a cleanup records the first pass, the snoops, a memory read
and the DAT before the later pass and nothing after it, which fits the
third flow. A second DAT, a memory write, or a stage after a cleanup pass
fits none.

The record alone is not inductive, because the tracker table can hold work
that the record does not know about. We therefore also assert that the life
still fits once every stage that the table can still start has been added
(``life_ahead_*``), with the two outcomes of an owner's answer (a memory read
or, when dirty, a memory write) and of a data pass (a bank write or a memory
write) checked apart. The harness keeps the decision-table row of each plan,
and invariants tie the record and the table's pending flags to that row
(``life_first_half``, ``life_later_half``, ``life_flag_*``), the owner's
answer to one outcome (``life_owner_*``), and the tracker file's copy of P1
to the pipe model (``life_p1_*``).

Induction still found states in which the record and the tracker table
disagree on which pass a tracker is in, so we tie the record to the table's
own view of the pass. The harness and the table agree that a tracker has
planned, except while a retried pass waits or is in flight, because a retry
clears the table's planned flag (``life_planned_table``). A first pass
carries the record's operation, an MSHR holds a core, I/O or maintenance
operation and a WBB a WriteBack, EvictNotice or data write, only a WBB is
made at P4, and a later pass is a cleanup or a data pass (``life_pass_op``,
``life_wbb_pass_op``, ``life_rec_op``, ``life_row_*``). The later passes are
ordered too. Once a later pass has been planned, no snoop or cleanup is owed
and a new data pass is not asked for, and a second later pass can only be
the data pass after a cleanup (``life_cleanup_first``, ``life_dpass_first``,
``life_dpass_once``, ``life_second_pass``, ``life_later_two``). With these,
k-induction at depth 2 closes.

With the stage bounds proved, the record gives the bound by composition. A
stage is priced from the cycle it can start to the cycle the next one can,
so a life that enters only the stages of one flow, each within its bound, ends
within that flow's sum, and ``trk_sum`` shows that no flow exceeds 149
cycles, below ``LIFE_MAX`` = 160. Stages that overlap, such as the DAT and
the memory write of a read from a dirty owner, only shorten the life. The
order is checked only at the grain of the later pass. Within one plan the
stages start as their data arrives, and their order does not change the sum.
The argument still rests on two things that no proof covers: that nothing
outside the priced stages makes a tracker wait, which the step rules of
``trk_step`` support but do not show, and the two rules below.

The sum rests on two more rules. A tracker that has made its pass is never
put behind another tracker again, because a tracker created at P4 goes behind
the passed members of its chain. This is argued here, and ``trk_line_pdr``
proves a weaker form (every tracker ahead of a live tracker is a WBB that
only drains, ``inv_live_first``). The second is that a retirement
candidate is held by P1 lookups of its line for at most three cycles in a row
at four trackers. The tracker file holds a candidate only for a lookup that
links or forwards, because only those put a tracker into its chain, and each
of them takes one more of the other trackers. A squashed lookup does not hold
it, since a squashed core request is issued again and could otherwise hold
retirement for as long as the set stays busy. A bounded run of the tracker
harness found exactly that (a candidate held for four cycles in a row at step
13) before the tracker file was changed. ``trk_line_pdr`` proves the limit,
together with the invariant behind it (the hold count is at most the number
of other trackers in the chain, ``inv_hold``), and ``trk_bound`` assumes it.

Results
=======

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Proof
     - Result
     - Notes
   * - ``sf_holder``
     - PASS, k-induction
     - 16 s wall time (``make formal FORMAL_KNOWN=skip``)
   * - ``trk_line``
     - no failure in 18 steps from reset, bounded
     - 22 s wall time (``make formal FORMAL_KNOWN=skip``), with the line
       rule, the retirement hold and every chain invariant asserted
   * - ``trk_line_pdr``
     - PASS, unbounded
     - 610 s of wall time through ``formal/run.sh``'s command (sby on the
       ``pdr`` task, ``abc pdr`` with its anytime schedule), on the harness
       with the line clean rows with an owner, on a machine shared with
       other jobs. It runs in CI under its 5,400 s limit. Earlier forms of
       the harness took 1,477 s as ABC counts it, and over an hour through
       sby on a loaded machine. k-induction of the same properties
       (``smtbmc yices``, depth 6) found a counterexample to induction at
       every depth up to 5 and was stopped undecided at depth 6 after about
       30 minutes.
   * - ``trk_stage``
     - PASS, unbounded
     - 9 s wall time (``make formal FORMAL_KNOWN=skip``)
   * - ``trk_step``
     - PASS, k-induction
     - 2 s wall time (``make formal FORMAL_KNOWN=skip``). Depth 6 lets the base case reach a
       CompAck from reset, so a planted fault fails the proof instead of
       leaving it undecided.
   * - ``trk_sum``
     - PASS, k-induction
     - 18 s wall time (``make formal FORMAL_KNOWN=skip``) with the 24 flows.
       Run on its own, it still proves with ``LIFE_MAX`` = 150 (18 s) and
       does not with 149, where induction fails on ``life_bound`` and sby
       reports UNKNOWN (10 s).
   * - ``trk_life_bmc``
     - no failure in 20 steps from reset, bounded
     - 62 s wall time through sby on the ``bmc`` task, on a machine shared
       with other jobs, with every ``life_*`` assertion and the chain
       invariants assumed (86 s in ``make formal FORMAL_KNOWN=skip`` before
       the invariants that close ``trk_life`` were added). With the flow
       table from before the range clean flow was added, the same harness
       fails at step 7 (``life_ahead_b_bank`` and ``life_ahead_b_mem``, a
       clean whose owner has not yet answered).
   * - ``trk_life``
     - PASS, k-induction
     - 79 s wall time through sby on the ``ind`` task, as ``formal/run.sh``
       starts it, on a machine shared with other jobs, so it runs in CI
       under a 900 s limit. On this harness seven runs each found a
       counterexample to induction in a state that no run reaches, and each
       led to the invariants at the end of Stages of a life. The eighth
       closed. With the planted fault ``dat_sent_twice`` induction fails on
       the four ``life_ahead_*`` assertions and sby reports UNKNOWN, so
       ``trk_life_bmc`` is the run that catches that fault.
       ``abc pdr`` on earlier forms of the harness was stopped undecided
       after 45 and 37 minutes.
   * - ``trk_bound``
     - whole form not decided
     - Not run on the present harness. Earlier, ``abc pdr`` stopped at its
       time limit without a result, with
       ``LIFE_MAX`` = 128 after 900 s, with the earlier harness after 960 s,
       and with the chain invariants of ``trk_line`` assumed after 900 s
       (frame 21). The whole form is listed in ``formal/known_issues.txt`` and
       ``make formal FORMAL_KNOWN=skip``, which CI runs, leaves it out. A
       violation needs a trace longer than ``LIFE_MAX``, far past the depth a
       bounded run reaches. The parts are decided by ``trk_stage``,
       ``trk_step`` and ``trk_line_pdr``, ``trk_sum`` adds them up, and
       ``trk_life`` (without a bound) and ``trk_flow`` (30 steps) tie the
       stages to the tracker file.
   * - ``trk_flow``
     - no failure in 30 steps from reset, bounded
     - 298 s of ``abc bmc3`` on the shared machine (sby on the ``bmc``
       task, as ``formal/run.sh`` starts it), so it runs in CI under its
       1,800 s limit. An earlier form of the harness took 1,272 s. The trace of the
       planted fault shows the whole life of an I/O write, with both of its
       later passes, within 25 steps, but only because every answer comes
       promptly. Slower lives are not reached.
   * - ``trk_flow_pdr``
     - not decided
     - Not run on the present harness. Earlier, ``abc pdr`` was stopped
       undecided after 2,400 s of wall time on the shared machine, at frame
       17.
   * - ``lb_wait_slice``, ``lb_wait_unit``
     - PASS, unbounded
     - 27 s and 36 s wall time (``make formal FORMAL_KNOWN=skip``). With each
       bound one cycle lower (``WR_MSHR_MAX``, ``WR_WBB_MAX``,
       ``RD_MSHR_MAX``, ``RD_WBB_MAX``) ``pdr`` finds a counterexample, and
       the planted fault ``lb_dropped_snoop_writes`` fails
       ``lb_wait_slice``.

The times of the CI set above come from one run of ``make formal
FORMAL_KNOWN=skip`` on the harness as it is now, on a machine shared with
other jobs, and took 217 s in all, before ``trk_flow`` and ``trk_line_pdr``
joined that set. The same proofs have taken from 82 s to 664 s under other
loads. ``trk_flow``, ``trk_line_pdr``, ``trk_life`` and ``trk_life_bmc``
were run on their own. The proofs that ``formal/known_issues.txt`` lists
were not run on the present harness.

The cover task of ``formal/trk_line.sby`` asks for a link, a forward, a
back-invalidation, a wake-up after a snooped tracker retires, two live
trackers of different lines in one set, and a retirement candidate held by
P1 lookups for three cycles in a row, to show that the assumptions leave
those events reachable. It assumes the chain invariants, which
``trk_line_pdr`` proves. The task itself (``smtbmc yices``, 30 steps) was
stopped after 6 minutes at step 6, with nothing reached yet. On a copy of
the harness in which each cover became an assertion of its negation,
``abc bmc3`` reached the first five events within 11 steps (the
back-invalidation at step 6, the link, the forward and the two live
trackers at step 8, the wake-up at step 11), in 6 s. The held candidate was
not reached in 60 steps. At four trackers, write-back intake keeps one WBB
back, so only the other MSHR and one WBB can look a line up at P1, which
would make two held cycles the most this size allows. We have not proved
that, and ``trk_sum`` keeps the limit of three. Because the line rule is now
proved without a bound, a corner that the harness leaves out would make
that proof weaker than it reads, so these reached events matter.

Simulation checkers
===================

The same properties are written as concurrent assertions and bound into the
product through ``rtl/nb_llc_chk.f``, so every top-level test checks them at
the full tracker count.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Assertion
     - Checker, bound into
     - Checks
   * - ``a_sf_keeps_holders``
     - ``nb_sf_holder_chk``, ``nb_tag_pipe``
     - the SF holder rule at every P4 without an SF double-bit error
   * - ``a_one_live_per_line``
     - ``nb_trk_props_chk``, ``nb_trackers``
     - the line rule over all 80 trackers
   * - ``a_pass_held``, ``a_wake_asks``, ``a_rd_held``, ``a_copy_held``,
       ``a_dat_held``, ``a_rsp_held``, ``a_wr_held``, ``a_mod_held``,
       ``a_io_held``, ``a_retire_held``
     - ``nb_trk_props_chk``, ``nb_trackers``
     - the request rules of ``trk_step``, with the same exceptions
   * - ``a_ack_taken``, ``a_answer_taken``
     - ``nb_trk_props_chk``, ``nb_trackers``
     - an expected CompAck or snoop answer clears what waits for it
   * - ``a_live_behind_drain``, ``a_retire_hold``
     - ``nb_trk_props_chk``, ``nb_trackers``
     - a blocked live tracker sits right behind a draining WBB, and the
       retirement hold count never exceeds the other trackers of the chain
   * - ``a_flow_budget``
     - ``nb_trk_props_chk``, ``nb_trackers``
     - the priced stages of ``trk_flow``, with the stage bounds at the full
       tracker count, stay within its longest flow (1,627 at 80 trackers)
   * - ``a_life_fits``
     - ``nb_trk_life_chk``, ``nb_trackers``
     - the record of ``trk_life`` against the flows of
       ``rtl/chk/nb_trk_flow_pkg.sv``, the same at every size
   * - ``a_succ_forward``, ``a_chain_list``, ``a_trail_linked``,
       ``a_one_last_passed``, ``a_fwd_hold_linked``, ``a_pinned_held``,
       ``a_idle_clear``, ``a_ask_outside_pipe``
     - ``nb_trackers_chk``, ``nb_trackers``
     - the chain invariants of ``trk_line`` that hold at the full size, also
       in ``tb_trackers``

The simulation limit is looser than ``LIFE_MAX`` because the testbench's
memory model and backpressure are not the fair environment of the proof.

``a_life_fits`` was run in 14 top-level tests chosen for the tracker flows
(``top_flows``, ``top_r4_forward_wake``, ``top_fwd_pin_wbb``,
``top_upgrade_grant_compack``, ``top_cross_victim_retry``,
``top_evict_cross_backinval``, ``top_miss_on_dirty_wbb``,
``top_two_core_races``, ``top_flush_smoke``, ``top_maint_smoke``,
``top_io_stash_modified``, ``top_io_read_vs_read_unique``, ``top_amo_ops``,
``top_amo_upgrade_race``, seed 1), from a ``tb_top`` built with assertions on at ``LLC_SETS`` = 256.
Every test passed and the assertion did not
fire. It does fire on a flow table that lacks a legal life.
``top_maint_clean_cross_wb`` runs a range clean whose SnpShared finds the
line in the owner's eviction buffer, and with the table from before the
range clean flow was added the run stops on ``a_life_fits`` at the clean's
data pass. With the present table it passes at seeds 1 to 3, and
``top_flows``, ``top_maint_smoke``, ``top_maint_range_rules``,
``top_random_16core`` and ``top_amo_smoke`` (seed 1) pass with no assertion.

``a_flow_budget`` was first run in 35 top-level tests chosen for the
tracker flows, from a ``tb_top`` built with the flags of ``make test``. No
concurrent assertion fired, and every test passed except the two that
``dv/tests/cases/known_issues.txt`` then listed for windows they did not
reach. It
also ran in ``tb_trackers`` with ``nb_trk_props_chk`` added to its file
list, seeds 1 to 3, without a failure. That unit run is not a valid test of the line rule:
``tb_trackers`` creates back-invalidations on lines chosen at random within
the set, also on a line with a live tracker, which the tag pipe never does,
so ``a_one_live_per_line`` and ``a_live_behind_drain`` fire there, and the
checker stays out of the unit file list. In the CI run on ``8a7c780`` the
checker ran in every top-level test of ``make test``, and no concurrent
assertion fired. The three tests that failed there stopped on a check of
their own (two windows not reached and the credit race of
``top_protocol_errors``). In the last CI run, on ``89314dc``, every
top-level test passed but ``top_fwd_stale_wbb``, which stops on its own
window check (see the README).

Planted faults
==============

Each fault is a deliberate test bug, kept as a patch in ``formal/faults`` and
applied only to a copy by ``make formal-faults``.

.. list-table::
   :header-rows: 1
   :widths: 20 40 14 26

   * - Fault
     - Change
     - Proof
     - Result (``make formal-faults``)
   * - ``sf_evict_any_core``
     - an eviction keeps the evicting core and drops every other holder
       (``nb_decide``)
     - ``sf_holder``
     - FAIL as expected, 15 s
   * - ``cam_skips_head``
     - the P1 CAM matches only trackers that are blocked, so a line's head is
       missed (``nb_trk_cam``)
     - ``trk_line``
     - FAIL as expected at step 9 (``inv_one_head``, two heads of one line),
       50 s
   * - ``rr_fixed_priority``
     - the round-robin pick always starts from the lowest index, so a high
       index can starve (``nb_trk_rr_pick``)
     - ``trk_stage``
     - FAIL as expected, 2 s
   * - ``ack_ignored``
     - CompAck never reaches the tracker table (``nb_trackers``)
     - ``trk_step``
     - FAIL as expected at step 5, 6 s
   * - ``cleanup_after_invalidate``
     - a snoop answer asks for a cleanup pass also after a SnpInvalidate
       (``nb_trk_table``)
     - ``trk_flow``
     - FAIL as expected at step 25 (``flow_budget``), 76 s
   * - ``dat_sent_twice``
     - a DAT load does not mark the DAT as issued, so the DAT slot loads it
       again (``nb_trk_table``)
     - ``trk_life_bmc``
     - FAIL as expected at step 9, 48 s and 80 s in two runs. The assertions that fail are the
       four ``life_ahead_*``, which see the second DAT that the table will
       load before ``life_fits`` does
   * - ``lb_dropped_snoop_writes``
     - a snoop beat that no tracker keeps is written when it gets its turn
       (``nb_line_buf``)
     - ``lb_wait_slice``
     - FAIL as expected, 7 s (run for this fault alone)

``trk_sum`` reads no RTL, so it has no planted fault. Its own check is that
it fails to prove with ``LIFE_MAX`` one below the longest flow.
