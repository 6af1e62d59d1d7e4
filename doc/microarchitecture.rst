Microarchitecture
=================

Every operation starts as a pass through the tag pipeline (P0 to P5). At P0
one arbiter picks the pass from the ingress, the I/O port, maintenance, the
scrubber or a tracker. At P4 the pipeline decides what the pass does and
hands the plan to the operation's tracker, which finishes the work (snoops,
memory reads and writes, data moves, DAT and RSP) outside the pipeline and
asks for a later pass when it needs one. Data moves between the data banks,
the memory port and the egress through the line buffers. What is seen at the
ports is in the interface specification. Shared types are in
``rtl/nb_pkg.sv``, and every signal below uses them.

Units and instances
-------------------

.. code-block:: text

              REQ WB SNPRSP ACK                      SNP RSP DAT credit verdict
                     |                                     ^
                +----v-----+   P0 op   +-----------+  P4   |
                | ingress  |---------->| tag pipe  |-------+------------+
                | + arb    |<----------| P1 .. P5  |       |            |
                +----+-----+  P1 res   +-----+-----+       |            |
                     |                       | plans       |            |
                     |  alloc, answers  +----v-----+  DAT/RSP req  +----+----+
                     +----------------->| trackers |-------------->| egress  |
                                        | + snoop  |               +----^----+
                                        +--+----+--+                    | hit beats
                              AR/AW req    |    | copy            +-----+------+
                          +----------------+    |                 | data array |
                     +----v-----+        +------v------+  fills   | 4 banks    |
        AXI master <-| mem port |<------>| line buffers|<-------->|            |
                     +----------+        +-------------+  writes  +------------+

======================  ==================  =================================================
Instance                Module              Job
======================  ==================  =================================================
``u_rst_sync``          nb_rst_sync         synchronous release of ``rst_n``
``u_ingress``           nb_ingress          REQ entries, credits, WB, SNPRSP and ACK intake
``u_arb``               nb_issue_arb        P0: picks one operation per cycle
``u_tag_pipe``          nb_tag_pipe         P1 to P5, tag and SF rows, decision table
``u_trk``               nb_trackers         tracker file, hazard CAM, chains, completion
``u_snoop``             nb_snoop_engine     SNP dispatch (inside ``u_trk``)
``u_data_array``        nb_data_array       four data banks, queues, SECDED, poison
``u_line_buf``          nb_line_buf         the three line-buffer arrays and their ports
``u_mem_port``          nb_mem_port         AXI4 master, write-pending table, caps
``u_egress``            nb_egress           DAT and RSP channels
``u_regs``              nb_regs             APB registers, error log, interrupt
``u_modify``            nb_amo_modify       modify step of atomics and I/O writes, atomic ALU
``u_io``                nb_io_port          AXI4 I/O slave, burst split, I/O line operations
``u_learn``             nb_learn            class counters, threshold, verdict sideband
``u_learn_regs``        nb_learn_regs       learning control and per-class statistics on APB
======================  ==================  =================================================

Inside ``u_tag_pipe`` each bank is ``g_bank[b]`` with its rows in
``u_llc_ram`` and ``u_sf_ram``. Inside ``u_data_array`` each bank is
``g_bank[b]`` with its rows in ``u_data_ram``. The verification backdoor
depends on these names.

Trackers
--------

Tracker IDs 0 to 47 are MSHRs and 48 to 79 are write-back buffers (WBBs).
Every operation owns one tracker from P0, or from WB intake for a write-back,
until it retires. The tracker file keeps a plan (``nb_trk_plan_t``) for each,
and the part of its request record (``nb_trk_rec_t``) that control reads
every cycle. The rest of an MSHR's request sits in two small arrays, the
request store of the tracker file and the operand store of the modify step
(see `Payload store`_).

Allocation happens in three places, and each takes its ID from a registered
free list so that two allocators never pick the same tracker in one cycle:

* The arbiter takes the lowest free MSHR at P0 for a core request, an I/O
  line operation or a maintenance line pass, and writes its record
  (``arb_trk_alloc_p0``) and its operand row (``arb_mod_alloc_p0``). MSHR
  quotas are checked from
  ``trk_arb_mshr_free_cnt`` and ``trk_arb_core_busy``: core c may take an MSHR
  when it holds none (its reserved one), or when the free count is larger than
  the number of cores that hold none.
* The ingress takes the lowest free WBB for an incoming WriteBack or
  EvictNotice (``ing_trk_wbb_alloc``), only while more than four WBBs are free.
* The arbiter takes the highest free WBB as a spare (``arb_trk_spare_take_p0``)
  for any operation that may need one in P4 (a dirty LLC victim or a
  back-invalidation). P4 either turns the spare into a live tracker
  (``pipe_trk_alloc_p4``) or frees it (``pipe_trk_spare_free_p4``). A squash in
  P1 frees it too. The data pass of a WBB takes no spare, because it is a
  back-invalidation, which never leaves a victim. Every WBB made from a spare
  can then retire without another spare, so the four WBBs that intake leaves
  free always come back, even when every WriteBack waits for a spare.

Hazard CAM and chains
~~~~~~~~~~~~~~~~~~~~~

The CAM holds the line of every tracker that has passed P1 and not retired.
An operation enters it at the end of its P1, or at P4 for a tracker that P4
creates (victim or back-invalidation WBB). A P4 entry is safe because any
operation on the same SF set that reaches P1 while the creator is in P2 to P5
is squashed by the set-conflict check.

In P1 the pipe sends the line and tracker (``pipe_trk_cam_p1``) and the tracker
file answers in the same cycle (``trk_pipe_cam_p1``): hit, the tail of the
line's chain, and whether that tail is a WBB whose pass is done and whose data
is valid. The pipe then broadcasts the outcome (``pipe_all_p1_result``):

* squash on a set conflict. A core request stays in its ingress entry and its
  MSHR and spare are freed. A tracker's pass request stays set.
* link when the CAM hits a tail that cannot forward. The new tracker waits
  behind the tail and its request leaves the ingress entry.
* proceed otherwise, with ``fwd`` set when the tail can forward and the
  operation is a ReadShared or ReadUnique. P4 drops the forward when the
  owner or an LLC hit supplies the line, and that plan releases the WBB.

Operations with ``op.repass`` set are already in the CAM and skip the link.
Such a re-pass is squashed instead when its tracker is blocked
(``trk_pipe_stale_p1``), because a tracker created at P4 was put in front of
it after P0 picked it. It then waits to be woken again.
A linked or squashed operation leaves the pipe at P1, so its spare WBB is
freed and the arbiter takes back its credits there.

A tracker created at P4 goes behind the trackers of its line that have made
their pass (live or draining) and in front of the first one that has not.
Those that have passed always form the front of a chain, so the table keeps
one bit per tracker (``trail``) that says whether its successor has passed,
and the tracker file picks the passed member without it from the match of
the CAM's P4 port. When no passed member is left, the new tracker goes in
front of the head, the match that is not blocked. A tracker asks the
memory port for a read or a write only while it heads its chain, so the
writes of one line reach the write-pending table in chain order.

A retiring tracker wakes its successor, which sets its pass request with
``in_cam`` set. For a forwarding read the read is linked behind the WBB but
proceeds at once, the WBB is pinned until the copy has read both beats, and the
read does not retire before the WBB has. This keeps the read's successor asleep
until both are gone.

Busy ways
~~~~~~~~~

Every tracker exports the LLC and SF ways it owns (``trk_pipe_own``,
``nb_trk_own_t``), set from its plan at P4 and cleared at retirement. A
waiting plan (``repass``) sets none, so a way is busy only while a tracker
that has made its pass records it. P2
compares the pass's sets with all 80 and registers two masks for P3. LLC and
SF victim choice skip busy ways. When every candidate is busy, the plan asks
for a retry (``plan.repass``), and the tracker asks for its pass again only
after some tracker has retired.

Completion
~~~~~~~~~~

After its pass a tracker works through its plan without the pipe:

#. It hands its snoop targets to the snoop engine, which sends one SNP per
   target and counts answers (``ing_trk_snp_answer``). An owner that answers
   without data makes the tracker read memory instead. A SnpShared answered
   with I leaves a cleanup pass to run.
#. It asks for its data: an AXI read (``trk_mem_rd_req``), a copy from a WBB
   (``trk_lb_copy_req``), or it waits for the bank read that P4 queued. Each
   source reports completion (``mem_trk_rd_done``, ``lb_trk_done``).
#. When snoops and data are complete it sends what the plan asks: DAT from
   its buffer (``trk_egr_dat_req``), RSP (``trk_egr_rsp_req``), an AXI write
   (``trk_mem_wr_req``, done at the last W beat, ``mem_trk_wr_done``), a
   cleanup pass or a data pass (``trk_arb_pass_req``).
#. It retires when nothing is outstanding: CompAck if the plan waits for one,
   the last W beat of its write, the bank's read of its buffer for a queued
   bank write (``dat_trk_wr_done``), the egress's last DAT flit, and its
   forwarding WBB.

The grant of a ReadUnique whose owner answered dirty becomes M
(``plan.grant_m_if_dirty``). A ReadShared that gets dirty data from an owner
sends S to the requester and the data to memory (``plan.mem_write_if_dirty``).

All LLC data writes are queued by P4 of a pass whose data is already in the
tracker's buffer: a WriteBack's first pass, or the data pass of an atomic,
I/O write or back-invalidation with dirty data. Nothing writes a bank outside
the pipe, so the bank queues see writes and reads in pass order.

Plan fields
~~~~~~~~~~~

A plan from P4 replaces the tracker's previous plan. Fields not listed as
conditions act at once.

=======================  =====================================================================
Field                    What the tracker does
=======================  =====================================================================
``repass``               nothing changed in the rows, ask for the same pass again after a retire
``snoop_targets``        one SNP of ``snoop_op`` to each core in the mask, then count answers
``snoop_owner``          the single target is the exclusive owner and supplies the data, and
                         when it answers without data the tracker reads memory instead
``mem_read``             AXI read into the buffer
``bank_read``            P4 queued a bank read into the buffer, wait for ``lb_trk_done``
``fwd_valid``            copy the line from WBB ``fwd_wbb`` (pinned until the copy is done)
``send_dat``             when snoops and data are complete, DAT from the buffer with ``grant``
                         (M instead when ``grant_m_if_dirty`` and the data came dirty),
                         ``grant_c4``, and poison when ``force_poison``
``dat_by_hit``           the bank sends the DAT through the egress, nothing to send
``send_rsp``             when snoops and data are complete, RSP ``rsp_op`` with ``rsp_dirty``
``wait_compack``         retire only after CompAck
``mem_write``            when data is complete, AXI write of the buffer
``mem_write_if_dirty``   the same, only when the snoop data came dirty
``bank_write``           P4 queued a bank write from the buffer, wait for ``dat_trk_wr_done``
``data_pass``            when snoops and data are complete, ask for a ``NB_OP_DATA_WRITE`` pass
``data_pass_if_dirty``   the same, only when the snoop data came dirty, else retire
``own_llc``, ``own_sf``  the ways this tracker owns until it retires
``modify``               once snoops and data are in, run the modify step on the buffer. DAT,
                         memory writes and the data pass wait for it
``io_read``              once data is complete, hold the buffer until the I/O port has read it
``log_protocol``         the pass found a reserved atomic operation or a WB class of 5 to 7,
                         which the I/O port logs
=======================  =====================================================================

A SnpShared answered with ``final_shared`` clear makes the tracker run a
``NB_OP_CLEANUP`` pass for that core (``rec.cleanup_core``) before it retires.

Decisions by flow, where dead means the message's ``dead`` flag outside a
sample set:

=====================================  ==========================================================
Pass                                   Plan and bank operations
=====================================  ==========================================================
ReadShared, LLC hit, no owner          ``dat_by_hit``, READ_EGRESS, grant E/M or S, c4, wait CompAck
ReadShared, miss, no owner             ``mem_read``, ``send_dat`` E or S, wait CompAck
ReadShared, owner o                    snoop o (SnpShared, owner), ``send_dat`` S,
                                       ``mem_write_if_dirty``, LLC copy invalidated, wait CompAck
ReadUnique, owner o                    snoop o (SnpInvalidate, owner), ``send_dat`` E,
                                       ``grant_m_if_dirty``, wait CompAck
ReadUnique, sharers or none, LLC hit   snoop sharers, ``bank_read`` (READ_BUF), ``own_llc``,
                                       ``send_dat`` E or M, LLC copy marked clean, wait CompAck
ReadUnique, sharers or none, miss      snoop sharers, ``mem_read``, ``send_dat`` E, wait CompAck
Upgrade, requester in presence         snoop other sharers, ``send_rsp`` UpgradeGrant
                                       (dirty if the LLC copy was dirty), wait CompAck
WriteBack, stale                       ``send_rsp`` WbAck
WB with ``cls`` 5 to 7                 ``send_rsp`` WbAck, ``log_protocol``, nothing else
WriteBack, LLC hit                     WRITE_BUF in place, ``bank_write``, RRPV 3 when dead,
                                       ``send_rsp`` WbAck
WriteBack, LLC miss, live              allocate: victim READ_BUF into the spare when dirty,
                                       then WRITE_BUF, ``bank_write``, ``own_llc``, WbAck
WriteBack, LLC miss, dead and dirty    allocate only into an invalid way at RRPV 3, else
                                       ``mem_write``, WbAck
WriteBack, LLC miss, dead and clean    dropped, WbAck
EvictNotice                            presence update, RRPV 3 on an LLC hit when dead,
                                       ``send_rsp`` WbAck
Dirty LLC victim (spare)               ``bank_read``, ``mem_write``
Back-invalidation (spare)              snoop every holder (SnpInvalidate), ``data_pass_if_dirty``
Data pass of a back-invalidation       WRITE_BUF in place on an LLC hit, else into an invalid
                                       way, else ``mem_write``
Cleanup                                clear the core's presence bit, nothing else
Atomic or I/O write                    snoop every holder (SnpInvalidate), SF entry freed.
                                       An exclusive holder supplies the line (``snoop_owner``),
                                       else ``bank_read`` on a hit, else ``mem_read``, and a
                                       full-line I/O write gathers nothing. Then ``modify``,
                                       ``data_pass``, and ``send_dat`` for an atomic
Misaligned or reserved atomic          ``send_rsp`` error, nothing else
Data pass of an atomic or I/O write    WRITE_BUF in place on a hit. On a miss an atomic or
                                       stash allocates (victim READ_BUF into the spare when
                                       dirty), and a plain I/O write goes to memory
I/O read, owner o                      snoop o (SnpShared, owner), X cleared, LLC copy
                                       invalidated, ``mem_write_if_dirty``, ``io_read``
I/O read, no owner                     ``bank_read`` on a hit, else ``mem_read``, ``io_read``
=====================================  ==========================================================

Every read that inserts a presence bit owns that SF way (``own_sf``) until it
retires, so the entry cannot be victimized before the fill reaches the L2.

Payload store
~~~~~~~~~~~~~

Most of a request record is written once, when its tracker is taken, and is
later read by one unit at a time. For MSHRs we keep that part in two 1R1W
arrays indexed by MSHR number, and each array is read in a cycle that its
reader already spends on the tracker. The tracker table keeps in flops only
what its own control reads every cycle and what several units can read in
one cycle. WBB records stay in flops whole.

The request store (``u_trk.u_req_store``, module ``nb_trk_req_store``) holds
what only the pipe reads of an MSHR. It is written in the P0 cycle that takes
the MSHR and read in the P0 cycle that grants the MSHR a pass, so the row sits
in a register when P1 starts. The operand store (``u_modify.u_operand_ram``,
module ``nb_amo_operands``) holds an atomic's operation and operands, which
only the modify step reads. It takes its row in the same P0 cycle as the
request store, writes it one cycle later, and is read in the cycle in which
the modify step's request slot loads the MSHR.

Fields
^^^^^^

Every field of a request record, where it is kept and who reads it:

==================================  ====  ====================  ===========================================
Field                               Bits  Kept in               Readers, cycle
==================================  ====  ====================  ===========================================
``op``                              4     flops, all 80         P1 record (P4 decision of data passes),
                                                                modify load (I/O write or atomic), DAT
                                                                header load (atomic flit), ``pass_op`` at
                                                                allocation
``src``                             3     flops, MSHRs, as      MSHR quotas every cycle (``src`` is
                                          ``of_core`` (1 bit)   ``NB_SRC_CORE``). A WBB has no reader
``core``                            4     flops, all 80         MSHR quotas every cycle, CompAck check on
                                                                arrival, P1 record (P3 lookup, P4), DAT
                                                                and RSP header loads
``txn``                             6     flops, all 80         P1 record (header of a hit at P4, I/O full
                                                                flag), DAT and RSP header loads, modify
                                                                load (I/O slot and full flag)
``line``                            42    flops, all 80         CAM at P1 and P4, pass requests every
                                                                cycle, memory request loads, SNP, error log
``offset``                          6     bit 5 in flops as     bit 5 addresses the line buffer in the
                                          ``amo_beat``, bits    cycle after the modify load, bits [4:0] go
                                          [4:0] in the operand  to ALU stage 1. The alignment check moves
                                          store                 to ``amo_misaligned``
``part``                            4     request store for     P1 record, used in P2 (way mask and
                                          MSHRs, flops for      limit), P3 and P4
                                          WBBs
``cls``, ``dead``, ``dirty``        5     flops, WBBs           P1 record, used in P4. Always zero for an
                                                                MSHR, which stores none of them
``poison``                          1     not kept              no reader. WB poison travels with the
                                                                beats in the line buffer
``amo_op``, ``amo_dword``           4     operand store         ALU stage 1. The P4 error check moves to
                                                                ``amo_reserved`` and ``amo_misaligned``
``amo_operand``, ``amo_compare``    128   operand store         ALU stage 1
``stash``                           1     request store         P1 record (data pass of an I/O write)
``maint``                           1     flops, WBBs           P1 record. For an MSHR it is ``op`` =
                                                                ``NB_OP_MAINT_LINE`` and is not stored
``maint_inval``                     1     request store         P1 record (maintenance line pass)
``cleanup_core``                    4     flops, MSHRs          P1 record of a cleanup pass. Cleared when
                                                                the MSHR is taken, written by a SnpShared
                                                                answered without ``final_shared``
==================================  ====  ====================  ===========================================

The arbiter makes two new bits at P0. ``amo_reserved`` is set for a REQ
with a reserved ``op``, and for an atomic with a reserved ``amo_op``.
``amo_misaligned`` is set for an atomic whose address is not a multiple of
its size. A read or an Upgrade leaves its ``amo_*`` fields and address bits
[5:0] undefined, so both bits are zero for it, and for every I/O and
maintenance row. Both go into the request store, so P4 decides an atomic's
error answer without the operand store. An atomic that is both misaligned
and reserved is answered with ``NB_RSP_ERROR`` and logged, because
``amo_reserved`` alone sets ``log_protocol``.

The fields that stay in flops do so for one of these reasons:

* ``line``, ``core`` and ``of_core`` feed logic that runs every cycle over all
  trackers (the CAM, the pass requests, the MSHR quotas).
* ``op``, ``core`` and ``txn`` have up to four readers that can load four
  different trackers in one cycle: the P1 record, the DAT slot, the RSP slot
  and the modify slot. An array would need one copy per reader, and each copy
  (80 rows of 14 bits) is small enough that the wrapper keeps it in flops, so
  copies would only multiply the flops. We keep one set and select from it.
* ``amo_beat`` is needed in the cycle after the modify load, before the
  operand store can answer.
* ``cleanup_core`` has its own writer, the snoop answer.
* A WBB is taken by WB intake or by P4, and both can take one in the same
  cycle, while a 1R1W array has one write port. The WBB payload is 320 bits,
  which the wrapper would keep in flops anyway, so a second array would only
  double it.

Arrays
^^^^^^

=============  =====  =====  ==================  ============================================
Array          Depth  Width  Row type            Implementation
=============  =====  =====  ==================  ============================================
request store  48     8      ``nb_trk_req_t``    ``nb_ram_1r1w``, 384 bits, flops inside the
                                                 wrapper
operand store  48     137    ``nb_amo_args_t``   ``nb_ram_1r1w``, three ``fakeregfile_64x64``
                                                 (192 bits wide, 55 unused)
=============  =====  =====  ==================  ============================================

=============  ======  ============================  ==========================  ==========================
Array          Port    Enable                        Address                     Cycle
=============  ======  ============================  ==========================  ==========================
request store  write   ``arb_trk_alloc_p0``          ``arb_trk_alloc_id_p0``     P0 of every MSHR taken
request store  read    ``arb_trk_pass_grant_p0``     ``arb_trk_pass_id_p0``      P0, row registered for P1
                       with an MSHR ID
operand store  write   ``arb_mod_alloc_p0``,         ``arb_mod_alloc_id_p0``,    P1 of every MSHR taken
                       registered at P0              registered at P0
operand store  read    load of the modify slot       MSHR the slot loads         load cycle L, row captured
                                                                                 at the end of L+1
=============  ======  ============================  ==========================  ==========================

Every MSHR allocation writes both arrays (core requests, I/O line operations
and maintenance line passes), because ``arb_trk_alloc_p0`` is asserted for
all three. A store that skipped I/O or maintenance rows would hand a later
pass the row of the MSHR's previous owner: MSHR 4 last held a ReadUnique of
partition 2, is taken by a stash I/O write of partition 9, and its data pass
would then read partition 2 without stash and write in place or to memory
instead of allocating. The operand store's write is registered once in
``u_modify`` and reaches the macro at P1, because ``arb_mod_alloc_p0`` is a
late P0 result and the macro sits in another unit. Its row is first read
after the MSHR's first plan at P4, so the extra cycle is never seen. The
operand row is zero for anything but an atomic. No row is read before its
tracker's allocation has written it.
Because P0 issues one operation per cycle, the request store sees a read or
a write in a cycle but never both. The operand store can see both, on two
different rows, when an MSHR is taken while the modify slot loads another.

Read cycles
^^^^^^^^^^^

==========================  ========================  ==================================================
Reader                      Address, cycle            Source and use
==========================  ========================  ==================================================
pipe, MSHR pass             ``arb_trk_pass_id_p0``,   request store, registered at the end of P0,
                            P0                        picked at P1 into ``p2_rec_q``
pipe, MSHR taken at P0      none                      ``p1_req_q``, the row being written, held for P1
pipe, WBB pass              P1 tracker ID, P1         WBB flops, 32-to-1 select into ``p2_rec_q``
pipe, table fields          P1 tracker ID, P1         ``op``, ``core``, ``txn`` (80 to 1) and
                                                      ``cleanup_core`` (48 to 1) into ``p2_rec_q``
modify step, control        slot pick, L              table flops, 48-to-1 select into the slot
                                                      (``nb_mod_ctl_t``), issue from L+1
modify step, operands       slot pick, L              operand store, captured in ``operand_q`` at the
                                                      end of L+1, used by ALU stage 1 in the cycle
                                                      after the issue
DAT header load             DAT slot pick             table flops (``core``, ``txn``, ``op``) and plan
                                                      flags, registered in the DAT slot
RSP load                    RSP slot pick             table flops, registered in the RSP slot
CompAck check               ``ing_trk_ack.trk``       ``core`` flops, same cycle
MSHR quotas                 all, every cycle          ``core`` and ``of_core`` flops
reserved-atomic log line    P4                        line of the P4 pass (``pipe_io_line_p4``), taken
                                                      into the I/O port's protocol error line in the
                                                      cycle of the plan with ``log_protocol``
==========================  ========================  ==================================================

The pipe's record (``trk_pipe_rec_p1``, ``nb_pipe_rec_t``) is put together in
``nb_trk_req_store`` at P1. ``op``, ``core`` and ``txn`` come from the table by
the P1 tracker ID. The rest depends on what the P1 operation holds:

* An MSHR granted a pass at P0 takes the request store's row.
* An MSHR taken at P0 for its first pass takes ``p1_req_q``.
* A WBB takes its flops, with ``stash``, ``maint_inval`` and the two atomic
  bits zero.
* An operation without a tracker (set/way, scrub) gets zeros.

For an MSHR, ``cls``, ``dead`` and ``dirty`` are zero and ``maint`` is
``op`` = ``NB_OP_MAINT_LINE``. The request store is under 4,096 bits, so
its row is a register output at the start of P1 like every other source, and
the pick costs no more than the select it replaces. If the store ever grows
past 4,096 bits and is tiled with macros, the pick must move to P2, because
a macro read takes the whole of P1.

The modify step loads the 9-bit control of one MSHR into its slot,
and the index of the load addresses the operand store in the same cycle. The
store's outputs go straight into ``operand_q`` at the end of the next cycle,
with no logic in between, and ALU stage 1 takes the operation, size, offset,
operand and compare value from there. ``operand_q`` loads every cycle. This
is safe because the store is read only when the slot loads, and the slot
loads again at the earliest in the cycle of the last issue of the MSHR it
holds, so the row of that MSHR is still on the store's outputs at the end of
that cycle. For example, with MSHR 5 and then MSHR 9:

=====  =================================  =====================  ==============  ============
Cycle  Slot                               Store outputs at end   ``operand_q``   ALU stage 1
=====  =================================  =====================  ==============  ============
L      loads 5, reads row 5               older row              older row
L+1    5 issues its beat, loads 9,        row 5                  older row
       reads row 9
L+2    9 issues its beat                  row 9                  row 5           MSHR 5
L+3                                       row 9                  row 9           MSHR 9
=====  =================================  =====================  ==============  ============

The slot's ``kind`` picks the ALU operation. An atomic takes ``amo_op`` from
``operand_q``, and an I/O write's merged beats take the reserved code 7,
which leaves the beat unchanged whatever ``operand_q`` holds (an I/O row is
all zeros, which would read as ``NB_AMO_ADD``). The capture above relies on
the store's read register holding between reads. The wrapper's simulation
model loads it only when ``re`` is set, and the ``fakeregfile_64x64`` macros
(LEF and Liberty in the ASAP7 platform) hold their output between reads. The atomic's old value
still goes to ``u_old_ram``, and its DAT is read from there, as described in
`Atomics and I/O`_.

Copies
^^^^^^

No array holds a second copy of a field. Three bits are kept twice in another
form, because two readers need them at different times: offset bit 5 is in
flops as ``amo_beat`` for the modify step's line buffer read, and
``amo_reserved`` and ``amo_misaligned`` in the request store stand for
``amo_op``, ``amo_dword`` and offset bits [2:0] of the operand store, for P4.

Selects
^^^^^^^

=========================  =================  ===============================  ===============================
Select                     Unit               Before                           After
=========================  =================  ===============================  ===============================
record to the pipe         ``nb_trackers``    80 to 1 of 214 bits, at P1       80 to 1 of 14 bits, 32 to 1 of
                                                                               10, 48 to 1 of 4, at P1, and 48
                                                                               to 1 of 8 inside the request
                                                                               store at P0
modify slot                ``nb_amo_modify``  48 to 1 of 146 bits              48 to 1 of 9 bits
reserved-atomic log line   ``nb_io_port``     48 to 1 of 42 bits               none, the pipe sends the line
record at P2, P3 and P4    ``nb_tag_pipe``    3 registers of 214 bits          3 registers of 32 bits
=========================  =================  ===============================  ===============================

The DAT select (48 to 1 of the 21-bit header and its poison bit), the RSP select
(80 to 1, 20 bits), the memory request and SNP selects (line only), the
error log lines and the arbiter's pass select (operation and line) already
carry only what their readers use, so they stay.

Cases
^^^^^

A tracker freed and taken again while a read of its old owner is in flight
   A request store read is made at P0 for a tracker whose pass is in flight,
   and such a tracker cannot retire before its plan arrives at P4. The only
   MSHR freed at P1 is one whose first pass was squashed, and that pass
   read ``p1_req_q``, not the store. An MSHR retired in cycle R can be
   taken again at R+1 at the earliest, because the free views are
   registered. An operand row is read at the modify load and used in the
   cycle after the issue, and the MSHR retires only after ``mod_trk_done``,
   which follows the last ALU write. For example, MSHR 5's atomic issues its
   beat in cycle G and ALU stage 1 uses the operands at G+1. The done report
   comes after the three ALU stages and the write into the buffer, and the
   DAT and the data pass follow before MSHR 5 retires. A new atomic that
   takes MSHR 5 in the cycle after writes row 5 at its own P0, long after
   the old operands left ``operand_q``. The DAT and RSP slots hold their
   headers in their own registers, and a tracker retires only after its
   last DAT flit or its RSP handshake. So no read of a freed tracker's row
   is ever used.

Two units want one tracker's payload in the same cycle
   Each array has one reader, and the fields with more than one reader are
   in flops, so no array is asked twice. In one cycle the arbiter can grant
   MSHR 3 a pass (request store), the modify slot can load MSHR 12 (operand
   store), the DAT slot can load the header of MSHR 20 and the RSP slot the
   WbAck of WBB 50 (both from flops). No flow asks two units for the payload
   of one tracker at once, but nothing depends on that. Every reader gets
   its row in its own cycle.

A pass granted in the very cycle its payload is written
   This is the first pass of every MSHR taken at P0. The wrapper's model
   returns the old row when one row is read and written in the same cycle,
   and the macros promise nothing for that case, so the store is not read
   then (the arbiter never grants and allocates in one cycle). P1 takes
   ``p1_req_q`` instead, and ``op``, ``core`` and ``txn`` come from table
   flops written at the end of P0. For example, MSHR 4 last held a
   ReadUnique of partition 2. At cycle t it is taken by an I/O write with
   stash in partition 9. At t+1 the P1 record shows partition 9 with stash
   set, while the store's row would still have shown partition 2. A later
   pass of the same MSHR is granted two cycles after the write at the
   earliest (a link at P1 makes it wait, and a plan at P4 makes it retry or
   ask for a data pass). WBB records are flops, and the earliest WBB pass
   (an EvictNotice granted in the cycle after intake) reads them at P1, two
   cycles after the write. The operand store is first read after the first
   pass has reached P4 and the line is gathered. A pass always sees the
   request of its own owner.

Reset in mid-write
   The arrays have no reset, and a reset that asserts while a row is being
   written leaves that row unknown. After reset every tracker is free, and
   each row is written at allocation before anything uses it, because the
   first pass takes ``p1_req_q`` and the modify step reads only MSHRs whose
   plan asked for it. The read registers of the wrappers have no reset either,
   and they are used only under ``p1_grant_q`` or the ALU's input valid,
   which reset clears. No MSHR is taken during reset or the initialization
   walk, so no new write starts then. No control state depends on array
   contents, and random initial contents (``+verilator+rand+reset+2``) are
   harmless.

A first pass squashed at P1
   It frees its MSHR and leaves that MSHR's rows behind. The request is
   issued again later, on whatever MSHR is free then, and its own P0 writes
   that MSHR's rows.

Timing
^^^^^^

The request store's read address is the arbiter's tracker pick, which also
selects the P0 line that addresses the tag macros one 80-to-1 select later,
so the new path is no longer than the row address path that P0 already has.
The read select ends at the wrapper's output register. The arbiter's two new
bits add two gate levels after the core message select on the way to the
store's write data. The operand row takes the same select and is then
registered in ``u_modify``, so the macro's write pins see a flop. The
operand store's read address is the modify slot's load vector (its
round-robin pick gated by the slot's free term, which also enables the slot
register), encoded to an MSHR number in ``nb_amo_operands``. The Liberty view
of ``fakeregfile_64x64`` gives 218 ps from clock to data, but we plan on a
whole cycle, so that a real register file fits. No stage is added. A hit
still takes its DAT header from P4, so ``top_hit_latency`` stays at 11
cycles, and each store takes at most one read and one write per cycle, so
the pipe keeps one pass per cycle.

Signals of the payload store
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

==============================  =====================  ===========  ==================================================
Signal                          Type                   From, to     Meaning
==============================  =====================  ===========  ==================================================
``trk_pipe_rec_p1``             nb_pipe_rec_t (32)     trk,pipe     record of the P1 operation, zero without tracker
``arb_trk_alloc_rec_p0``        nb_trk_rec_t (74)      arb,trk      record without operands, with the two atomic
                                                                    bits and ``amo_beat``
``ing_trk_wbb_rec``             nb_trk_rec_t (74)      ingress,trk  same type, WBB fields only
``pipe_trk_alloc_rec_p4``       nb_trk_rec_t (74)      pipe,trk     same type, WBB fields only
``arb_mod_alloc_p0``            logic                  arb,modify   an MSHR is taken, write its operand row
``arb_mod_alloc_id_p0``         logic [5:0]            arb,modify   that MSHR
``arb_mod_args_p0``             nb_amo_args_t (137)    arb,modify   operation, size, offset [4:0], operand and
                                                                    compare, zero unless the request is an atomic
``trk_mod_payload[48]``         nb_mod_ctl_t (9)       trk,modify   kind, full, poison, beat and I/O slot
``pipe_io_line_p4``             nb_line_addr_t         pipe,io      line of the P4 pass, valid with
                                                                    ``pipe_trk_upd_valid_p4``, registered by the I/O
                                                                    port with a ``log_protocol`` plan
==============================  =====================  ===========  ==================================================

=================  ======  =========================================================================
Type               Bits    Fields
=================  ======  =========================================================================
``nb_trk_rec_t``   74      ``op``, ``src``, ``core``, ``txn``, ``line``, ``part``, ``cls``, ``dead``,
                           ``dirty``, ``stash``, ``maint``, ``maint_inval``, ``amo_reserved``,
                           ``amo_misaligned``, ``amo_beat`` (was 214 bits)
``nb_trk_req_t``   8       ``part``, ``stash``, ``maint_inval``, ``amo_reserved``, ``amo_misaligned``
``nb_pipe_rec_t``  32      ``op``, ``core``, ``txn``, ``part``, ``cls``, ``dead``, ``dirty``,
                           ``stash``, ``maint``, ``maint_inval``, ``amo_reserved``,
                           ``amo_misaligned``, ``cleanup_core``
``nb_mod_ctl_t``   9       ``kind``, ``full``, ``force_poison``, ``beat``, ``slot``
=================  ======  =========================================================================

In ``nb_mod_ctl_t``, ``full`` is set only for an I/O write of all 64 bytes
and is clear for an atomic, whose ``slot`` field holds request bits of no
meaning to the modify step.

``nb_decide`` takes ``nb_pipe_rec_t`` and tests ``amo_reserved`` and
``amo_misaligned`` in place of ``amo_op``, ``amo_dword`` and ``offset``.
``nb_maint`` still watches ``op`` and ``maint`` on the P4 allocation port.

Flops
^^^^^

The counts below come from the field widths, not from synthesis. The 76-bit
rows count
every record field that reached the table's output port, whether or not a
unit read it, because hierarchical synthesis keeps such flops. For the same
reason the table exports its MSHR and WBB fields as separate views, each
with only the fields kept for that kind of tracker.

==================================================================================  ========
Change                                                                              Flops
==================================================================================  ========
``amo_q`` leaves the table (48 rows of 138 bits)                                    -6,624
table records, 80 rows of 76 bits, become 48 MSHR rows of 62 and 32 WBB rows of 66  -992
request store, flops inside the wrapper                                             +384
``p1_req_q`` and the request store's read register                                  +16
operand store write register (valid, MSHR, 137-bit row)                             +144
modify slot and read register narrowed, ``operand_q`` added                         -137
pipe record registers at P2, P3 and P4                                              -546
total                                                                               -7,755
==================================================================================  ========

Out of context the tracker file lost 7,216 flops (``make -C syn unit
UNIT=nb_trackers``, see the physical design), which is what its own rows
above add up to (the operands, the table rows, the request store and
``p1_req_q`` with the read register). The other rows belong to
``nb_amo_modify`` and ``nb_tag_pipe`` and have not been measured.

The operand store adds three register-file macros. The P2 to P4 row counts
only what hierarchical synthesis keeps, which is every bit of the old record
while ``nb_decide`` keeps its whole record port.

Checks
^^^^^^

A checker bound to the tracker file (``nb_trk_rec_chk``) keeps its own copy
of every allocation record, taken from the three allocation ports, and
asserts that ``trk_pipe_rec_p1`` matches it for every operation that holds a
tracker at P1. Its copy of ``cleanup_core`` is cleared at allocation and
follows the SnpShared answers that the table accepts, since no allocation
port carries it. It also asserts that the request store is written for every
MSHR whose busy bit rises, that it is read only for a busy MSHR with a pass
request, and that ``amo_reserved`` and ``amo_misaligned`` are set only in
atomic rows (``op`` ``NB_OP_ATOMIC``). The modify
checker keeps a copy of ``arb_mod_args_p0`` per MSHR and asserts that ALU
stage 1 sees the operands of the MSHR it runs, and that the operand store is
read only on a slot load. The checkers take ``op``, ``core`` and ``of_core``
from the table, and ``stash`` from their own copy.

The tracker proof harnesses connect ``trk_pipe_rec_p1`` in place of the
record port and read ``core`` from the table, and the bound, line and step
proofs read ``nb_ram_1r1w`` and ``nb_trk_req_store`` as well. At the proof
size the request store has two rows, and no proved property reads it. The
planted fault in the CompAck check (``formal/faults/ack_ignored.patch``)
is written against this ``nb_trackers``, whose check reads ``core`` from the
table.
``tb_trackers`` checks ``trk_pipe_rec_p1`` in the cycle after each grant or
allocation it drives. ``tb_tag_pipe`` sets ``amo_reserved`` and
``amo_misaligned`` at random in the records of reads and Upgrades and
expects their usual plans, and it checks ``pipe_io_line_p4`` against the
line of every P4 pass. The record checker asserts that the line of every
P1 operation that holds a tracker is its record's line, so the line that
the I/O port logs with a reserved atomic is that atomic's. A top-level run
of ``top_random_16core`` with ``+req_noise`` makes every L2 model fill the
``amo_*`` fields and address bits [5:0] of its reads and Upgrades with
random values, and any error answer to them fails the test.

Pipeline
--------

======  ==========================================================================
Stage   Work
======  ==========================================================================
P0      ``nb_issue_arb`` picks from registered readiness and drives the row address
P1      row read of the LLC and SF rows, hazard CAM, set-conflict check, outcome
P2      SECDED correction of every way of both rows, busy-way masks
P3      tag compares, SRRIP victim, SF victim, presence decode
P4      decision table, plan, row images, bank operations, errors and events
P5      write of both rows with fresh check bits
======  ==========================================================================

P4 is ``nb_decide`` with ``nb_decide_special`` inside it. ``nb_decide`` holds
the rows of reads, write-backs, notices, cleanup passes and back-invalidation
data. ``nb_decide_special`` holds the rows of set/way, line, flush and scrub
passes and of the first and data passes of atomics and I/O operations.
``nb_decide`` takes its plan, bank operation and set/way WBB record when the
pass is one of its flows, and applies its row edits, which come as masks of
ways to empty or to clean (``llc_clear``, ``llc_clean``, ``sf_clear``,
``sf_share``). The two sets of flows never edit the same way in one pass, so
the order of the edits does not matter. The masks do not depend on whether
the pass acts or waits, which keeps the hierarchical synthesis from timing
the wait decision through ``nb_decide_special`` twice.

The tag and SF RAMs are single-port. The row address of the P0 operation
reaches the RAM in P0 and the row comes out in P1, while P5 drives its write
in its own cycle. The pipe therefore flags each bank that P5 writes in the
current cycle (``pipe_arb_port_busy``) and the arbiter issues nothing to it.
The arbiter reads a registered copy of these flags that it keeps itself. P5
writes a bank exactly when a pass to that bank proceeded in P1 four cycles
before, so the arbiter shifts the P1 outcome through four flops per bank of
its own, and its checker asserts that the copy equals ``pipe_arb_port_busy``
in every cycle.
A P1 operation whose LLC or SF set matches any operation in P2 to P5 is
squashed.

Readiness for P0 is registered. The arbiter keeps credits per bank for the
egress hit FIFO (one line per operation that may hit) and the bank queue (two
operations per pass). Credits return from P4 when unused
(``pipe_arb_credit_ret_p4``), from the egress when a line leaves
(``egr_arb_hit_credit_ret``), and from the data array when an operation leaves
its queue (``dat_arb_credit_ret``).

Priorities in P0, highest first: tracker passes, I/O line operations, core
requests in round robin over cores, maintenance and scrub, with one slot in
sixteen guaranteed to the last two (see `Maintenance and scrubbing`_). Among tracker passes the arbiter takes the
lowest ready ID after a rotating pointer.

Partitions
----------

``nb_part`` sits in the tag pipe. The way mask and limit of a pass's
partition are read by partition ID in P2 and registered for P3, so P3 only
ANDs the mask into the candidate ways. P3 runs SRRIP twice over the same row:
once over every allowed way, and once over the allowed ways that hold a valid
line of the pass's partition (no invalid way, the at-limit choice). P4 picks
one of the two.

Occupancy changes are found by comparing the row P4 read with the row it
writes: a way whose valid line appears, disappears or changes tag or
partition gives one increment and one decrement at most per pass. The event is
registered and added to the counts in the next cycle. A pass's limit test must
see every pass ahead of it, so P3 adds the event being committed in that cycle
and registers the comparison for the three outcomes of the pass just ahead
(one line fewer, the same, one more). In P4 the registered event of that pass
selects the outcome. Two allocations that race for the last line under a
limit are therefore decided exactly in pass order. A tag double-bit error
clears the way in P2, before the comparison, so it changes no count.

A write to ``NB_PART_WAYMASK`` that clears a bit, or to ``NB_PART_LIMIT`` that
lowers the value, sets the partition in the engine's reclaim mask.

Every LLC walk (flush or reclaim) also keeps a shadow count per partition,
cleared when the walk starts. A walk pass adds the line it leaves in its way,
and any other pass adds its event only when its slot is one the walk has
already visited. A walk pass on a busy way it would clean adds nothing, and
the engine's queue of deferred ways (``maint_pipe_defer``) keeps the events
of those slots out of the shadow count until the revisit, which adds the
line it leaves like a first visit and leaves the walk position where it is.
When the walk's queue is empty at its end, the shadow counts replace the
live ones. A reclaim pass decides on the shadow count of the
line's partition and never on the live count, which a tag double-bit error
can leave high. The test is split like the allocation test: P3 computes the
room left (limit minus shadow count) for the line's partition and registers
the three outcomes, and P4 picks one by the shadow event of the pass just
ahead. Walk passes issue three cycles apart, so without that split every
walk pass would miss the eviction of the one before it and could reclaim
two lines of a partition in consecutive slots where one was enough.

Maintenance and scrubbing
-------------------------

``nb_maint`` runs one job at a time: a range command, a set/way command, a
full flush, a reclaim walk or the damaged-mark clear. Each job is a walk that
offers one pass at a time on the arbiter's maintenance input and moves on when
the pass has left P1 (a squash repeats it). The pass types are:

================================  ====================================================
Pass                              Work in P4
================================  ====================================================
``NB_OP_MAINT_LINE``, clean       snoop an owner with SnpShared and clear X, dirty
                                  owner data goes to memory by a data pass that also
                                  drops the LLC copy, a dirty LLC copy without owner
                                  is read into the MSHR and written to memory
``NB_OP_MAINT_LINE``, invalidate  snoop every holder with SnpInvalidate, free the SF
                                  entry, invalidate the LLC copy, dirty data (owner's
                                  or LLC's) to memory
set/way clean or invalidate       act on one way. A dirty line goes to the spare WBB
(also flush LLC walk, reclaim)    like a dirty victim (``bank_read``, ``mem_write``)
SF probe (flush SF walk)          report the SF row to the engine, clear its mark
damaged-mark clear                rewrite both rows with clear marks
``NB_OP_SCRUB``                   queue ``NB_BANK_SCRUB`` for a valid way no tracker
                                  owns
================================  ====================================================

Line passes take an MSHR under ``NB_MSHR_CAPS.MAINT_CAP``. Set/way passes own
no tracker and skip the CAM. A set/way pass that finds its way in the busy
mask reports it in ``pipe_maint_p5`` with its set and way. A set/way command
then repeats its pass. A flush or reclaim walk puts the slot in an
eight-entry queue and comes back to it after the sweep. It also comes back
earlier when the queue entries left are no more than the passes still
between issue and their report, so the queue can never overflow and the walk
never repeats. A revisit leaves the queue when its pass proceeds from P1,
and is queued again if its way is still busy. An early revisit is offered
only while the queue could fill, so it may give way to the next sweep slot
before it issues, and a squashed revisit stays in the queue instead of being
offered again at once. The arbiter picks from the offer of the cycle it
issues (``maint_arb_valid`` and ``maint_arb_pass`` feed its pick without a
register), so a changed offer costs nothing. A sweep pass, a range line and a
set/way pass are held until they issue and repeated at once after a squash. The SF walk queues an SF set
whose probe found a busy entry. The SF walk probes one SF set per pass and then issues one
clean-invalidate line pass for each valid entry, so back-invalidations of the
flush never allocate.

Every walk counter has one bit more than the array or address it steps
through, so it never wraps. The LLC walks count {way, set} slots and the SF
and clear walks count SF sets, and the top bit ends their sweep. The range
cursor is 43 bits wide, so a range whose end is the last line address (byte
address 0xFFFF_FFFF_FFC0) ends when the cursor steps to 2^42 rather than
wrapping to line 0. A set/way command has no counter and acts on its one
way.

Every job but the damaged-mark clear ends with a drain, which covers every
memory write planned when it starts (see the interface specification). It
starts once every MSHR the job took and every victim WBB it created is free
(the WBBs free at their last W beat) and no pass of the job is left in the
pipe. Then it waits in two steps:

1. The engine copies the busy vector of the tracker file
   (``trk_maint_busy``) and clears a bit when that tracker is free. A write
   planned before the drain sits in a busy tracker until its last W beat,
   whether its data is still to come (a back-invalidation answer), it waits
   behind an older write of its line, or it waits for the memory port.
2. Once the copy is empty, every such write holds a write-pending-table
   entry or already has its B, because an entry is taken before the AW and
   kept until the B. The
   engine then copies the table's valid vector (``mem_maint_wpt_valid``),
   clears a bit when that entry is free, and reports done when the copy is
   empty.

For example, with ``WRITE_CAP`` at 1 a queued write has no AW while the one
ahead of it waits for its B, but its entry is valid from its acceptance, so
step 2 waits for it. Both vectors are flops of their units, and an entry or
tracker that is freed stays free for at least one cycle before it can be
taken again, so a freed bit is never missed. Operations that take effect
after the drain started are not waited for, so new traffic cannot hold a
drain open. The cost is that a drain also waits for operations in progress
at its start that write nothing, such as core reads.

While a flush is accepted and not done, ``maint_pipe_flush_active`` sends
dirty WriteBacks and dirty back-invalidation data to memory and drops the LLC
copy.

``maint_reg_reclaim_done`` pulses only when no reclaim walk is pending. A
narrowing mask or limit write in the last cycle of a walk counts as pending,
so it suppresses the pulse and starts the next walk, and only the last walk
raises ``RECLAIM_DONE`` and its interrupt. The damaged-mark clear has no done
pulse. ``nb_regs`` zeroes ``NB_DAMAGE_STATUS`` and ``NB_DAMAGE_COUNT`` on the
``NB_DAMAGE_CTRL.CLEAR`` write itself, and a mark event of that cycle counts
after the zeroing. A tag or SF double-bit error that marks a row the clear
walk has already passed therefore stays reported, as its mark stays in the
array.

``nb_scrub`` walks every way of every set, offering an ``NB_OP_SCRUB`` pass
at most every ``NB_SCRUB_CTRL.INTERVAL`` cycles. A scrub pass on a valid busy
way is reported in ``pipe_maint_p5`` with its ``scrub`` bit set, which the
engine ignores, and the scrubber's next pass goes back to that way. Maintenance and scrub share
the arbiter's last place and its guaranteed slot: after fifteen slots taken by
others, the next ready maintenance or scrub pass wins over everything, and the
two alternate.

Data path
---------

Line buffers
~~~~~~~~~~~~

``nb_line_buf`` holds three 1R1W arrays, one beat per row: MSHR lines (96
rows), and the WBB lines split by the parity of the WBB index (32 rows each).
Each array has one write and one read per cycle, shared as follows.

==============  ==========================================  =========================
Array           Writers                                     Readers
==============  ==========================================  =========================
MSHR            four bank fills, copies, AXI read data,     egress, AXI write, four
                snoop data, ALU and I/O data                banks, modify step, I/O
                                                            port
WBB (two)       four bank fills, WB data, snoop data        AXI write, four banks,
                                                            copies
==============  ==========================================  =========================

Every array rotates its write priority. A flag per writer slot
(``wr_after_q``) marks the slots after the last winner, those come first, and
among equals the lower slot wins. A writer that wants an array therefore gets
it after at most one write of every other writer of that array: 8 cycles of
waiting in the MSHR array and 5 in a WBB array. In the slice the I/O write
input is tied off, so the MSHR figure is 7 there. A writer alone on its array
writes in every cycle. For example, under a WB stream with a flit in every
cycle to WBB array 1 and no bank fill for that array, a snoop data beat for it
waits one cycle at most, and then WB and snoop data alternate.
``nb_line_buf_chk`` asserts both bounds on every writer.

Each bank fill is a writer of its own. A bank has a two-beat fill FIFO in the
line buffer and starts a read into a buffer only while that FIFO is empty
(``lb_dat_fill_room``) and both beats of its previous read into a buffer have
reached the FIFO. The second condition matters because the room flag is
registered and a read's beats reach the FIFO a few cycles after the read
starts, so the flag alone would let a second read start while two beats of
the first are still on their way. A fill that waits for its turn therefore
holds the bank's queue rather than losing a beat, and ``nb_line_buf_chk``
asserts that no FIFO ever holds more than two beats. Every other writer has a valid/ready port and
reports its own completion when its last beat is accepted. The line buffer
reports completion for bank fills and copies (``lb_trk_done``).

The ingress raises ``ing_lb_wb_valid`` and ``ing_lb_snp_valid`` only when the
matching ready is high, so it also shows every beat it holds on
``ing_lb_wb_want`` and ``ing_lb_snp_want``, which depend on no ready. A ready
depends only on the rotation flags and the other writers' requests, never on
its own. The snoop want does not wait for the tracker lookup that decides
whether the data is kept, to keep that lookup off the WB ready. A first beat
whose data is dropped still takes its turn and writes nothing. AXI read data
comes from the memory port's skid buffer, whose valid does not depend on
ready, so it needs no want of its own.

Read data returns one cycle after the read is granted and cannot be stalled,
so a reader asks only when it can take the beat. Reads go round robin among
the readers of each array, so a reader that keeps asking waits for at most
one read of every other reader of that array (seven in the MSHR array).

Data array
~~~~~~~~~~

Each bank has an in-order queue of ``nb_bank_req_t`` operations. P4 pushes at
most two per pass, both to the pass's bank, the first one first (a victim read
before the write that replaces it). A line read or write holds the bank for
two cycles. Reads to the egress carry the DAT header and go out through the
bank's egress FIFO, whose room the arbiter reserved. Reads to a buffer go to
the line buffer's fill FIFO. Writes read the tracker's buffer, beat by beat,
through the line buffer's read port, and report ``dat_trk_wr_done`` once both
beats are read. Every operation also carries the LLC tag of the line in its
way (34 bits), which the bank uses only to log a data error with its full line
address. We carry the tag rather than the 42-bit line address because the
bank rebuilds the rest from its row and bank number, which saves 8 flops per
queue entry and pipeline register.

Memory port
~~~~~~~~~~~

The AXI read for MSHR m uses ARID m and writes the beats into m's buffer with
RUSER as poison (RRESP error also poisons). The AXI write of any tracker gets a
write-pending-table entry whose index is the AWID. An AR or AW whose line is
in the table waits for that entry's B.

A write joins the W queue when its AW is loaded into the AW register, and its
two beats are read from the tracker's buffer into a three-beat FIFO in front
of the W channel from then on. W therefore never waits for the AW handshake,
which matters because AXI allows a slave to hold AWREADY until it sees WVALID.
The tracker may reuse its buffer once its last beat has been taken on W, which
can be before the AW is. The entry stays in the table until its B, so the
line stays ordered.

A failed R beat or B needs its line address for the error event, and the
line tables have one read port each, which AR or AW issue also uses. The
lookup takes that port in the cycle after the failed beat leaves the skid
buffer, or after the failed B frees its entry, and issue waits that cycle.
The event is registered on the port's own R or B line in the cycle after
the lookup. Every failed beat and every failed B gets its lookup, one per
cycle, so R beats and B are never held for the error log and BREADY is low
only in the first cycle after reset. A run of failed beats delays AR issue by
one cycle each, which is bounded by the reads outstanding.

Egress
~~~~~~

DAT merges the four bank hit FIFOs and tracker requests (which read the MSHR
array), a whole line at a time. RSP takes tracker requests through a small
FIFO. SNP is driven by the snoop engine.

Learning and verdict
--------------------

P4 forms one learning event per pass (``nb_lrn_evt_t``) and P5 registers it.
The event says whether the pass was a core read hit, a non-stale eviction, a
dead hint, a bypass or an allocation, with the core, the class of the hit way
or the message, the class allocated and whether the set is a sample set.
``nb_learn`` counts only read hits and evictions in sample sets, and
``nb_learn_regs`` counts the per-class statistics from the same event in all
sets.

The counters of all sixteen cores are flops. In the event's cycle the event
core's counters are muxed out, incremented with saturation and written back,
halved when the event makes the core's sample count wrap. There is one event
per cycle, so a halving can only meet the increment of its own event, and the
halving acts on the incremented value. The wrapping event also loads a
snapshot of the incremented values, and two more stages follow:

=====  ===========================================================================
Cycle  Work
=====  ===========================================================================
t      counters updated, snapshot of the wrapping core loaded
t+1    S = E0 + ... + E4, n from the leading-one positions of S and E4 (8 when
       E4 is 0) or from ``STATIC_N``, registered
t+2    (L << n) < E for classes 0 to 3, the core's four bits written into the
       vector, pulse registered
t+3    ``slice_l2_verdict_valid`` high with the new vector
=====  ===========================================================================

Only one core can wrap per event, so the threshold logic exists once, and
wraps of different cores in back-to-back cycles each get their own pulse.

``nb_learn_regs`` registers its read data in the APB setup phase, because its
mux covers the statistics and the counters of sixteen cores. ``nb_regs`` only
selects that register for addresses 0x100 to 0x1FF and 0x600 to 0x6FF.

Atomics and I/O
---------------

An atomic and an I/O write line operation take the same three steps on one
MSHR. The first pass invalidates every holder and gathers the old line into
the MSHR buffer. Then the modify step (``nb_amo_modify``) reads the buffer,
runs it through the ALU and writes it back. Last, a data pass places the line
by the atomic and I/O rows of the allocation table. The tracker owns the LLC
way from the first pass (on a hit) until the data pass has queued its write,
so no victim choice or set/way walk can take it in between.

The modify step takes one MSHR at a time from a round-robin slot and reads
the beat that holds an atomic's word, or both beats of an I/O write. An
atomic under a damaged mark (``force_poison``) reads both beats too, the
other beat first as a merge with no written bytes, so both leave poisoned. The slot
holds the MSHR's 9-bit control (``nb_mod_ctl_t``), and its load reads the
atomic's operation and operands from the operand store
(``u_modify.u_operand_ram``) in time for ALU stage 1. A read is
issued only while the four-entry write-back FIFO has room held for it, so the
three ALU stages never stall. Merged I/O beats pass through the ALU with the
reserved operation code, which writes the old word back unchanged, so both
kinds keep one latency and one order. Written bytes of an I/O write come from
the port's staging RAM (one 64-byte line and its strobes per I/O slot). An
atomic's old value and its poison go to a 48-entry RAM by MSHR number. The
egress read of beat 0 for that MSHR's one-flit DAT is answered from there,
because the buffer already holds the new value. The DAT therefore leaves
after the modify step, and the data pass after the DAT.

The redirect keeps no state. The egress marks the read of a DAT header with
``op`` ``NB_DAT_ATOMIC`` (``egr_lb_rd_atomic``), and the modify step answers
a read from the old-value RAM exactly when it is so marked, is of beat 0 and
names an MSHR. Every other read of an MSHR goes to the line buffer, whatever
that MSHR did before. The tracker queues an atomic's DAT only after
``mod_trk_done``, which follows the write of the old value, and a tracker
retires only after its last DAT flit, so the row read is always that of the
MSHR's present atomic. For example, if MSHR 7 ran an atomic and were freed
without sending its DAT, a ReadShared that takes MSHR 7 next reads both
beats from the buffer, because its header says ``NB_DAT_READ``. The row left
behind is simply written again by the next atomic on MSHR 7 before its own
DAT. No flag is kept that could outlive the atomic, so neither a beat-1 read
nor a read by the next owner can get an old value. ``nb_amo_modify_chk``
asserts that a redirected read is an atomic's beat-0 DAT, that every such
read is redirected, and that it comes after that atomic's old-value write,
with no allocation of the MSHR and no other DAT read of it in between.

The I/O port (``nb_io_port``) has a write side, a read side, an issue unit
and a slot pool. Each side keeps a four-entry burst table in address-channel
order. The write side gathers W beats one line at a time, stages the line
under a slot, and offers it as an ``NB_OP_IO_WRITE`` line operation. A line
operation carries its slot and whether it writes all 64 bytes in the record's
``txn`` field, which I/O records do not otherwise use. The read side splits
each burst into ``NB_OP_IO_READ`` line operations and returns R beats in AR
order once each MSHR reports its data (``trk_io_ready``), then releases the
MSHR (``io_trk_done``).

The issue unit offers one line operation at a time and waits for its first
plan at P4 that is not a retry before offering the next. A squash at P1
offers it again. That first plan is where most line operations take effect,
so the port issues about one line every five to six cycles. A write that
snoops, or merges with a memory read, takes effect only at its data pass,
after the answers and the merge data, and a read that snoops takes effect at
the answer. So we hold the next line of a burst until the one before it has
taken effect:

* The issue unit reports each write's first plan to the write side
  (``wr_effect_valid``), with whether it snoops or reads memory
  (``wr_effect_wait``). The write side keeps one open line per burst
  (``open_q``): it opens when the issue unit takes the line and closes at
  that first plan, or, when the plan snoops or reads memory, at the MSHR's
  next plan that is not a retry (the data pass) or at its retirement,
  whichever comes first (``defer_q``, ``defer_mshr_q``). A write line
  operation is offered only when its burst has no open line and no older
  burst with its AWID has one.
* The read side marks every line operation that is not the first of its
  burst (``rd_issue_follows``). When the plan of the last read line operation
  snooped, the issue unit holds a marked read until that MSHR reports its
  data (``trk_io_ready``). A read whose plan snoops nobody has taken effect
  at that plan and holds nothing back.

A partial write that hits in the LLC merges with the LLC copy and is not
held, because any later access to the line waits behind its tracker. The
held line waits in the write side's line register, so W beats of later
lines and later bursts, of any AWID, stop at the end of the line after it.
Reads and writes still take turns at the issue unit, so a held write does not
stop reads, and a held read does not stop writes. No I/O throughput is
specified.

B for a burst is sent once all its MSHRs have retired, in AW order. Slots
come free when their MSHR retires. At most ``IO_CAP`` slots are in use.
``nb_io_port_chk`` keeps the burst of every bound line operation and asserts
that no line operation binds while another of its burst is open, and that no
write binds while a write of another burst with its AWID is open. A write is
open until its first plan when that plan neither snoops nor reads memory,
else until its next plan or its retirement. A read is open until its first
plan when that plan snoops nobody, else until its data is ready.

Signals between units
---------------------

Every handshake is valid/ready with the usual rule: a valid is held with its
payload stable until ready. The maintenance engine's revisits are the one
exception (see the maintenance engine above). Completion pulses (``*_done``) and credit returns
are registered, so they arrive the cycle after their event. Arrays are unpacked over cores, trackers or banks
as the width column says. ``[B]`` is over the four banks.

Ingress, arbiter and pipe
~~~~~~~~~~~~~~~~~~~~~~~~~

==============================  =====================  ===========  ==================================================
Signal                          Type                   From, to     Meaning
==============================  =====================  ===========  ==================================================
``ing_arb_req_valid[16]``       logic                  ingress,arb  head entry of core c waits and is not in flight
``ing_arb_req_msg[16]``         nb_req_msg_t           ingress,arb  that entry
``arb_ing_issue_p0``            logic                  arb,ingress  the head of ``arb_ing_issue_core_p0`` issued
``arb_ing_issue_core_p0``       nb_core_t              arb,ingress
``arb_pipe_valid_p0``           logic                  arb,pipe     an operation issues this cycle
``arb_pipe_op_p0``              nb_pipe_op_t           arb,pipe     the operation (drives the row address)
``pipe_all_p1_valid``           logic                  pipe,all     P1 holds an operation
``pipe_all_p1_result``          nb_p1_result_t         pipe,all     its outcome
``pipe_all_init_done``          logic                  pipe,all     row initialization walk finished
``pipe_arb_port_busy[B]``       logic                  pipe,arb     P5 writes the bank's rows this cycle
``pipe_arb_credit_valid_p4``    logic                  pipe,arb     unused credits return
``pipe_arb_credit_bank_p4``     nb_bank_t              pipe,arb
``pipe_arb_credit_egress_p4``   logic                  pipe,arb     one egress line
``pipe_arb_credit_bankq_p4``    logic [1:0]            pipe,arb     bank-queue slots
``egr_arb_hit_credit_ret[B]``   logic                  egress,arb   a hit line left the bank's egress FIFO
``dat_arb_credit_ret[B]``       logic                  data,arb     an operation left the bank's queue
==============================  =====================  ===========  ==================================================

Ingress, trackers and line buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==============================  =====================  ============  ==================================================
Signal                          Type                   From, to      Meaning
==============================  =====================  ============  ==================================================
``trk_ing_wbb_avail``           logic                  trk,ingress   more than four WBBs free (registered)
``trk_ing_wbb_id``              nb_trk_t               trk,ingress   lowest free WBB (registered)
``ing_trk_wbb_alloc``           logic                  ingress,trk   take that WBB with this record
``ing_trk_wbb_rec``             nb_trk_rec_t           ingress,trk
``ing_trk_wbb_ready``           logic                  ingress,trk   all data of ``ing_trk_wbb_ready_id`` is written
``ing_trk_wbb_ready_id``        nb_trk_t               ingress,trk
``ing_trk_snp_answer_valid``    logic                  ingress,trk   a snoop answer, after its data is written
``ing_trk_snp_answer``          nb_snp_answer_t        ingress,trk
``ing_trk_ack_valid``           logic                  ingress,trk   CompAck
``ing_trk_ack``                 nb_ack_msg_t           ingress,trk
``ing_trk_snp_query_trk``       nb_trk_t               ingress,trk   tracker named by the snoop answer at the head
``ing_trk_snp_query_core``      nb_core_t              ingress,trk
``trk_ing_snp_query_expected``  logic                  trk,ingress   that tracker waits for this core's answer
``trk_ing_snp_query_data``      logic                  trk,ingress   and takes its data (owner or back-invalidation)
``ing_lb_wb_want``              logic                  ingress,lb    a WB data beat waits, whatever the ready
``ing_lb_wb_valid``             logic                  ingress,lb    WB data beat (WBB arrays)
``lb_ing_wb_ready``             logic                  lb,ingress
``ing_lb_wb``                   nb_lb_wr_t             ingress,lb
``ing_lb_snp_want``             logic                  ingress,lb    a snoop data beat waits, whatever the ready
``ing_lb_snp_valid``            logic                  ingress,lb    snoop data beat (any array)
``lb_ing_snp_ready``            logic                  lb,ingress
``ing_lb_snp``                  nb_lb_wr_t             ingress,lb
``ing_reg_err_valid[3]``        logic                  ingress,regs  protocol error of REQ, WB, SNPRSP intake
``ing_reg_err[3]``              nb_err_evt_t           ingress,regs
==============================  =====================  ============  ==================================================

The ingress presents a WB or snoop data beat to the line buffer only in a
cycle in which the matching ready is high, so those two readies must not
depend on their own valid. The wants tell the line buffer which beats wait.

Arbiter and trackers
~~~~~~~~~~~~~~~~~~~~

==============================  =====================  ===========  ==================================================
Signal                          Type                   From, to     Meaning
==============================  =====================  ===========  ==================================================
``trk_arb_pass_req[80]``        logic                  trk,arb      tracker asks for a pass (registered)
``trk_arb_pass[80]``            nb_trk_pass_t          trk,arb      its operation and line
``arb_trk_pass_grant_p0``       logic                  arb,trk      pass of ``arb_trk_pass_id_p0`` issued
``arb_trk_pass_id_p0``          nb_trk_t               arb,trk
``trk_arb_mshr_free[48]``       logic                  trk,arb      free MSHRs (registered)
``trk_arb_mshr_free_cnt``       logic [6:0]            trk,arb
``trk_arb_core_busy[16]``       logic                  trk,arb      core holds at least one MSHR
``trk_arb_spare_avail``         logic                  trk,arb      a WBB is free for a spare
``trk_arb_spare_id``            nb_trk_t               trk,arb      highest free WBB
``arb_trk_alloc_p0``            logic                  arb,trk      MSHR taken for a core request, an I/O line
                                                                    operation or a maintenance line pass
``arb_trk_alloc_id_p0``         nb_trk_t               arb,trk
``arb_trk_alloc_rec_p0``        nb_trk_rec_t           arb,trk      its record, without operands
``arb_mod_alloc_p0``            logic                  arb,modify   an MSHR is taken, write its operand row
``arb_mod_alloc_id_p0``         logic [5:0]            arb,modify
``arb_mod_args_p0``             nb_amo_args_t          arb,modify   atomic operands, zero for any other request
``arb_trk_spare_take_p0``       logic                  arb,trk      spare WBB reserved
``arb_trk_spare_id_p0``         nb_trk_t               arb,trk
==============================  =====================  ===========  ==================================================

Pipe and trackers
~~~~~~~~~~~~~~~~~

==============================  =====================  ===========  ==================================================
Signal                          Type                   From, to     Meaning
==============================  =====================  ===========  ==================================================
``pipe_trk_cam_valid_p1``       logic                  pipe,trk     CAM lookup
``pipe_trk_cam_line_p1``        nb_line_addr_t         pipe,trk
``pipe_trk_cam_id_p1``          nb_trk_t               pipe,trk     the looking tracker, excluded from the match
``trk_pipe_cam_hit_p1``         logic                  trk,pipe     same-cycle answer
``trk_pipe_cam_tail_p1``        nb_trk_t               trk,pipe
``trk_pipe_cam_fwd_p1``         logic                  trk,pipe     the tail is a WBB that can forward
``trk_pipe_rec_p1``             nb_pipe_rec_t          trk,pipe     record of the P1 operation, zero without tracker
``trk_pipe_own[80]``            nb_trk_own_t           trk,pipe     ways each tracker owns (registered)
``pipe_trk_upd_valid_p4``       logic                  pipe,trk     plan for the pass's tracker
``pipe_trk_upd_id_p4``          nb_trk_t               pipe,trk
``pipe_trk_upd_plan_p4``        nb_trk_plan_t          pipe,trk
``pipe_trk_alloc_valid_p4``     logic                  pipe,trk     the spare becomes a victim or back-inval WBB
``pipe_trk_alloc_id_p4``        nb_trk_t               pipe,trk
``pipe_trk_alloc_rec_p4``       nb_trk_rec_t           pipe,trk
``pipe_trk_alloc_plan_p4``      nb_trk_plan_t          pipe,trk
``pipe_trk_spare_free_p4``      logic                  pipe,trk     the spare was not needed
``pipe_trk_spare_free_id_p4``   nb_trk_t               pipe,trk
``pipe_io_line_p4``             nb_line_addr_t         pipe,io      line of the P4 pass, logged with a ``log_protocol`` plan
==============================  =====================  ===========  ==================================================

Data movement
~~~~~~~~~~~~~

==============================  =====================  ===========  ==================================================
Signal                          Type                   From, to     Meaning
==============================  =====================  ===========  ==================================================
``pipe_dat_req_valid_p4[2]``    logic                  pipe,data    bank operations of one pass, index 0 first
``pipe_dat_req_p4[2]``          nb_bank_req_t          pipe,data
``dat_egr_valid[B]``            logic                  data,egress  hit beat (egress room was reserved)
``dat_egr_msg[B]``              nb_dat_msg_t           data,egress
``dat_lb_fill_valid[B]``        logic                  data,lb      bank read beat into a buffer (never stalled)
``dat_lb_fill[B]``              nb_lb_wr_t             data,lb
``lb_dat_fill_room[B]``         logic                  lb,data      the bank's fill FIFO is empty (registered)
``dat_lb_rd_valid[B]``          logic                  data,lb      buffer read for a bank write
``lb_dat_rd_ready[B]``          logic                  lb,data
``dat_lb_rd[B]``                nb_lb_rd_t             data,lb
``lb_dat_rdata_valid[B]``       logic                  lb,data      one cycle after the grant
``lb_dat_rdata[B]``             nb_lb_rdata_t          lb,data
``dat_trk_wr_done_valid[B]``    logic                  data,trk     both beats of a bank write were read
``dat_trk_wr_done_id[B]``       nb_trk_t               data,trk
``lb_trk_done_valid[3]``        logic                  lb,trk       a bank fill or copy completed, one per array
``lb_trk_done[3]``              nb_lb_done_t           lb,trk
``trk_lb_copy_valid``           logic                  trk,lb       copy a WBB line into an MSHR buffer
``lb_trk_copy_ready``           logic                  lb,trk
``trk_lb_copy_src``             nb_trk_t               trk,lb
``trk_lb_copy_dst``             nb_trk_t               trk,lb
``trk_mem_rd_valid``            logic                  trk,mem      AXI read into an MSHR buffer
``mem_trk_rd_ready``            logic                  mem,trk
``trk_mem_rd``                  nb_mem_req_t           trk,mem
``mem_trk_rd_done_valid``       logic                  mem,trk      last beat written
``mem_trk_rd_done_id``          nb_trk_t               mem,trk
``mem_trk_rd_done_err``         logic                  mem,trk      RRESP error (data poisoned)
``trk_mem_wr_valid``            logic                  trk,mem      AXI write from any buffer
``mem_trk_wr_ready``            logic                  mem,trk
``trk_mem_wr``                  nb_mem_req_t           trk,mem
``mem_trk_wr_done_valid``       logic                  mem,trk      last W beat sent, buffer free
``mem_trk_wr_done_id``          nb_trk_t               mem,trk
``mem_lb_wr_valid``             logic                  mem,lb       R beat into an MSHR buffer
``lb_mem_wr_ready``             logic                  lb,mem
``mem_lb_wr``                   nb_lb_wr_t             mem,lb
``mem_lb_rd_valid``             logic                  mem,lb       buffer read for W
``lb_mem_rd_ready``             logic                  lb,mem
``mem_lb_rd``                   nb_lb_rd_t             mem,lb
``lb_mem_rdata_valid``          logic                  lb,mem
``lb_mem_rdata``                nb_lb_rdata_t          lb,mem
``trk_egr_dat_valid``           logic                  trk,egress   DAT from an MSHR buffer
``egr_trk_dat_ready``           logic                  egress,trk
``trk_egr_dat_hdr``             nb_dat_hdr_t           trk,egress
``trk_egr_dat_poison``          logic                  trk,egress   poison both beats (damaged-row rule)
``egr_trk_dat_done_valid``      logic                  egress,trk   last flit sent
``egr_trk_dat_done_id``         nb_trk_t               egress,trk
``trk_egr_rsp_valid``           logic                  trk,egress   RSP message
``egr_trk_rsp_ready``           logic                  egress,trk
``trk_egr_rsp``                 nb_rsp_msg_t           trk,egress
``egr_lb_rd_valid``             logic                  egress,lb    buffer read for DAT (MSHR array)
``lb_egr_rd_ready``             logic                  lb,egress
``egr_lb_rd``                   nb_lb_rd_t             egress,lb
``egr_lb_rd_atomic``            logic                  egress,lb    the read is an atomic's one-flit DAT, which the
                                                                    modify step answers from its old-value RAM
``lb_egr_rdata_valid``          logic                  lb,egress
``lb_egr_rdata``                nb_lb_rdata_t          lb,egress
==============================  =====================  ===========  ==================================================

Registers and errors
~~~~~~~~~~~~~~~~~~~~

==============================  =====================  ===========  ==================================================
Signal                          Type                   From, to     Meaning
==============================  =====================  ===========  ==================================================
``pipe_reg_err_valid_p4``       logic                  pipe,regs    tag or SF error event
``pipe_reg_err_p4``             nb_err_evt_t           pipe,regs
``dat_reg_err_valid[B]``        logic                  data,regs    data error event
``dat_reg_err[B]``              nb_err_evt_t           data,regs
``mem_reg_err_valid[2]``        logic                  mem,regs     AXI error of R, B
``mem_reg_err[2]``              nb_err_evt_t           mem,regs
``trk_reg_err_valid[2]``        logic                  trk,regs     protocol error of CompAck, snoop answer
``trk_reg_err[2]``              nb_err_evt_t           trk,regs
``io_reg_err_valid[3]``         logic                  io,regs      I/O error of AW, AR, protocol error of P4
``io_reg_err[3]``               nb_err_evt_t           io,regs
``reg_mem_rd_cap``              logic [5:0]            regs,mem     outstanding read cap (0 means 48)
``reg_mem_wr_cap``              logic [5:0]            regs,mem     outstanding write cap (0 means 48)
``pipe_lrn_evt_valid_p5``       logic                  pipe,learn   learning and statistics event
``pipe_lrn_evt_p5``             nb_lrn_evt_t           pipe,learn
``reg_lrn_static``              logic                  regs,learn   ``NB_LEARN_CTRL.STATIC``
``reg_lrn_static_n``            logic [3:0]            regs,learn   ``NB_LEARN_CTRL.STATIC_N``
``reg_lrn_core``                nb_core_t              regs,learn   core shown on the counter read port
``lrn_reg_learn_l``             logic [31:0]           learn,regs   ``NB_LEARN_L`` of that core
``lrn_reg_learn_e``             logic [31:0]           learn,regs   ``NB_LEARN_E`` of that core
``lrn_reg_learn_e4``            logic [31:0]           learn,regs   ``NB_LEARN_E4`` of that core
``lrn_l2_verdict_valid``        logic                  learn,L2     verdict pulse, also counted in regs
``lrn_l2_verdict``              logic [63:0]           learn,L2     verdict vector
``learn_reg_hit``               logic                  regs         learning block address mapped, registered
``learn_reg_rdata``             logic [31:0]           regs         learning block read data, registered
==============================  =====================  ===========  ==================================================

Every error event (``nb_err_evt_t``) carries ``addr_valid``, which the
register block keeps for ``NB_ERR_FIRST_INFO.ADDR_VALID``. Data, AXI and I/O
errors set it, and so do the ingress and the I/O port for a REQ or WB. Tag and
SF errors clear it, as do the tracker file for a CompAck or snoop answer that
no tracker expects and the ingress for a SNPRSP with a wrong ``last``. Only
the data array and the tag pipe fill ``BANK``, ``ROW`` and ``WAY``.

Errors of different sources can meet in one cycle, so no unit merges its
sources into one event. The memory port has an error line for R and one for
B, the tracker file one for CompAcks and one for snoop answers, the ingress
one for each of REQ, WB and SNPRSP intake, and the I/O port one for AW, one
for AR and one for the reserved atomics and WB classes of P4 plans. Each line
is a flop loaded in the cycle of its error, or in the memory port two cycles
after it (see Memory port), so nothing waits and nothing is dropped. For example,
an unexpected CompAck and an unexpected snoop answer taken together in each
of sixteen cycles give two events in each of the next sixteen cycles, and
``NB_ERR_PROTOCOL`` rises by 32.

The register block adds one to a counter for every valid line of its kind in
a cycle, and the banks and the pipe add their word and way counts. For the
first-error record it takes the lowest kind code of the cycle and, among
equal kinds, the lowest line in the order banks 0 to 3, pipe, memory R, B,
tracker CompAck, snoop answer, ingress REQ, WB, SNPRSP, I/O AW, AR and P4.
``nb_regs_chk`` asserts that every counter rises by exactly the reports of its
kind in the cycle (one per AXI, protocol and I/O event, the word and way
counts for the others). The checkers of the ingress and the I/O port assert
that every error is reported on its own line in the next cycle and nothing
else is, and ``nb_mem_port_chk`` that a failed B shows on the B line three
cycles after its handshake.

Both register blocks gate the APB access phase with the synchronized reset
itself, not with a flop behind it, so an access that waited through reset
completes in the first cycle after the end of reset.

Partitions, maintenance and scrubbing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Types are in ``rtl/nb_maint_pkg.sv``.

==============================  =====================  ===========  ==================================================
Signal                          Type                   From, to     Meaning
==============================  =====================  ===========  ==================================================
``reg_part_mask[P]``            nb_way_mask_t          regs,pipe    way mask of each partition
``reg_part_limit[P]``           nb_part_count_t        regs,pipe    occupancy limit of each partition
``part_reg_occ[P]``             nb_part_count_t        pipe,regs    live occupancy of each partition
``reg_maint_cmd_valid``         logic                  regs,maint   an accepted ``NB_MAINT_CMD`` write
``reg_maint_cmd``               nb_maint_cmd_t         regs,maint   opcode, range and set/way operands
``reg_maint_reclaim_valid``     logic                  regs,maint   a mask or limit write narrowed partitions
``reg_maint_reclaim_part``      nb_part_mask_t         regs,maint   those partitions
``reg_maint_damage_clear``      logic                  regs,maint   ``NB_DAMAGE_CTRL.CLEAR`` written
``reg_maint_mshr_cap``          logic [5:0]            regs,maint   ``NB_MSHR_CAPS.MAINT_CAP``
``maint_reg_*_busy``            logic                  maint,regs   command, flush, reclaim and clear status
``maint_reg_*_done``            logic                  maint,regs   one-cycle done pulses of commands, flushes and reclaim walks
``maint_arb_valid``             logic                  maint,arb    a pass is offered (a flop)
``maint_arb_pass``              nb_maint_pass_t        maint,arb    opcode, kind, line or set, way, needs a spare
``arb_maint_issue_p0``          logic                  arb,maint    the pass issued
``scrub_arb_valid``             logic                  scrub,arb    a scrub pass is offered
``scrub_arb_pass``              nb_maint_pass_t        scrub,arb
``arb_scrub_issue_p0``          logic                  arb,scrub
``pipe_maint_valid_p5``         logic                  pipe,maint   report of a set/way pass
``pipe_maint_p5``               nb_maint_p4_t          pipe,maint   way busy, set and way, SF row valid and busy ways and lines
``maint_pipe_flush_active``     logic                  maint,pipe   flush rule in force
``maint_pipe_reclaim_part``     nb_part_mask_t         maint,pipe   partitions of the running reclaim walk
``maint_pipe_recount_start``    logic                  maint,pipe   an LLC walk starts, recount from zero
``maint_pipe_recount_commit``   logic                  maint,pipe   the walk's queue is empty, the recount replaces the counts
``maint_pipe_defer``            nb_maint_defer_list_t  maint,pipe   LLC ways the walk deferred, kept out of the recount
``trk_maint_busy``              logic [79:0]           trk,maint    busy trackers (registered), for the drain
``mem_maint_wpt_valid``         logic [47:0]           mem,maint    write-pending-table entries in use (registered)
==============================  =====================  ===========  ==================================================
