############
Verification
############

We verify the slice at two levels. One top-level testbench drives the whole
slice through its ports, and a few unit testbenches drive the units that are
hardest to reach from outside. Expected values come from the transaction-level
reference model, from a scoreboard or from a model of the rule inside the
test, all written from the interface specification, never from the RTL.
Assertions in the checker modules of ``rtl/chk`` are bound into the RTL and
run in every simulation.

Testbench
=========

``tb_top`` instantiates one slice at the pnr size (``LLC_SETS`` = 256) with
the array backdoor compiled in, and surrounds it with the models below. One
binary runs every top-level test, picked with ``+test=<name>`` and seeded with
``+seed=<n>``. Verilator starts every flop and memory from a random value
(``--x-initial unique``), so each test also checks that nothing relies on an
initial value.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Part
     - What it does
   * - ``nb_l2_cluster``
     - Sixteen ``nb_l2_bfm`` L2 models on the shared upstream channels. Each is
       a MESI cache with a capacity the test sets, keeps the reuse class of
       every line, obeys the published verdicts, answers snoops from its
       eviction buffer and holds credits. The cluster also checks the channel
       rules that are not per core (one line of DAT at a time, no dead flag in
       a sample set).
   * - ``nb_coh_scoreboard``
     - Keeps every line's value in coherence order. Every fill, snoop answer
       and atomic old value is checked as it arrives, and at the end memory
       is compared with it.
   * - ``nb_ref_model``
     - Transaction-level model of the slice with one request in flight: LLC
       and SF rows, victim choice, dead hints, bypass, partitions, learning
       counters, verdicts and statistics registers. The policy tests compare
       it with the arrays and registers after every request.
   * - ``nb_ref_features``
     - Reference behaviour of atomics, I/O bursts, partition limits and the
       register map.
   * - ``nb_axi_mem``
     - AXI4 memory with random latency, backpressure per channel, reordering
       and interleaving, and poison, read errors and write errors (SLVERR or
       DECERR) on chosen lines. It can hold every B back, and it fails an AR
       of a line whose write still waits for its B.
   * - ``nb_io_bfm``, ``nb_apb_bfm``
     - Masters for the I/O slave port and the registers
   * - ``nb_reset_port_chk``
     - No port moves a transfer during reset or the initialization walk
   * - ``nb_accept_chk``
     - From the first REQ ready after reset, every CompAck is taken in the
       cycle it is presented and every SNPRSP beat within 8 cycles. A beat
       presented during the walk is timed from its end, and a reset ends a
       wait without error. It keeps the longest waits and counts the cycles
       in which an SNPRSP beat waits while a WB flit or an AXI R beat is
       taken (contention cycles)
   * - ``nb_io_order_chk``
     - Order of I/O write line operations. It keeps the AWID of every write
       burst from the AW handshakes and numbers each burst's lines from the W
       beats. When a write line binds to its MSHR, every live MSHR that holds
       an earlier line of its burst, or a line of an older burst with its
       AWID, must have no snoop answer or memory merge read outstanding in
       the tracker file, and, when it snooped or read memory, no modify step
       either. A line that snooped nobody and read no memory has taken
       effect on entry. The data pass itself is not visible there, so a line
       released between its modify step and its data pass is not caught. It prints how many binds had such a
       line still live. It reads the slice's internals, so it is built only
       with ``NB_SLICE_BACKDOOR``
   * - ``nb_head_watchdog``
     - Bound into ``nb_trackers`` from ``dv/tb/files.f``. A tracker that
       stays busy at the head of its line's chain for ``+head_limit`` cycles
       (4,096 unless the test's line sets it) fails the test (see `Time
       limits of the checkers`_)
   * - ``nb_cover_mon``
     - Cover points seen at the ports (see `Cover points`_)

A channel gate in ``tb_top`` can hold any upstream channel, which is how the
race tests choose an order. A test can also play core 15 itself as a raw
core, to send messages that no L2 model would (a reserved opcode, a wrong
``last``, an unexpected snoop answer or CompAck, a REQ without a credit). The
raw core answers snoops by the L2 rules, and the slice's messages and credits
for it never reach the cluster. Every test ends with a full flush through the
registers, after which the LLC and SF must be empty and memory alone must
equal the scoreboard. A test that checks every snoop against its own
one-request model (``top_policy_exact``) skips this with ``+no_final_flush``.
A cycle watchdog fails a test that stops making progress.

The unit testbenches each have their own model of the unit's rules.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit testbench
     - Checks
   * - ``tb_tag_pipe``
     - The tag pipeline with the testbench playing the arbiter and the
       trackers
   * - ``tb_trackers``
     - The tracker file against a tracker model, and the pipe's record of
       every P1 operation: first passes, passes of an MSHR taken again with
       another request, and the first request after a reset
   * - ``tb_line_buf``
     - Every writer and reader port of the line buffers against a copy of
       every line, with the write and read wait bounds of each array checked
       per beat. Snoop answers whose data no tracker keeps raise the want
       without a valid, and a WB header may move to another WBB, of either
       array, while it waits
   * - ``tb_data_array``
     - The data banks with SECDED, poison and scrub writes
   * - ``tb_amo_modify``
     - The modify step against a reference of every atomic operation, size
       and offset, merges partial and full, poison as read and forced, the
       old-value DAT read, and random back-pressure on every ready. It also
       makes reads that the slice does not make, to show that only an
       atomic's own DAT is answered from the old value: an atomic freed with
       its DAT unread, whose MSHR's next owner must read the line, and plain
       reads of either beat ahead of an atomic's DAT. It fails on the RTL
       before the fix of design review row M1, and on the RTL whose redirect
       followed a per-MSHR flag instead of the DAT header
   * - ``tb_egress``
     - DAT and RSP merging from banks and trackers under L2 backpressure,
       and the atomic mark (``egr_lb_rd_atomic``) on every MSHR buffer read
   * - ``tb_mem_port``
     - The AXI master against a random AXI slave, which in some rounds, and
       in a phase of its own, takes no AW before the first W beat of its
       write. The test counts such AWs and fails without one
   * - ``tb_srrip``
     - SRRIP and SF victim choices against models of the rules
   * - ``tb_sample_set``
     - The sample-set rule per 1,024 sets and per bank at both sizes
   * - ``tb_learn``, ``tb_verdict``
     - Class counters, saturation, halving, threshold and verdict sideband
   * - ``tb_learn_regs``
     - Learning and statistics registers against a model of the map
   * - ``tb_part``
     - Reclaim decisions and the occupancy recount
   * - ``tb_part_limit``
     - The limit test of fills one and two cycles after a recount commit,
       against the occupancy of the specification (design review row Q1)
   * - ``tb_maint``
     - The maintenance engine at 16 LLC sets, with the testbench playing the
       arbiter, the tag pipeline and the trackers. Ways, SF entries and lines
       are busy at random, one way for thousands of cycles, and P1 squashes
       and links passes. Every slot of a flush or reclaim walk, every SF set
       of the SF walk and of the damaged-mark clear, every line of a range
       and the way of a set/way command must act exactly once, a deferred
       way or SF set must be revisited until it acts, and
       ``maint_pipe_defer`` must follow the queue within a cycle. A done
       pulse must wait until every tracker busy when the job's own work
       ended has been seen free, and then every write-pending entry in use
       at that point. It also checks the status bits, the recount pulses
       and ``MAINT_CAP``, resets the engine in a flush, a reclaim walk and a
       damaged-mark clear, and fails if it caused no deferral, revisit,
       squash or drain wait. Early revisits that give way before they issue,
       or stay queued after a squash, are counted and allowed, as the
       maintenance engine's section of doc/microarchitecture.rst says
   * - ``tb_ram``, ``tb_ram_tiles``
     - The RAM wrappers, their simulation models, backdoor and macro tiling

What the line-buffer checks leave out
-------------------------------------

``nb_line_buf_chk`` counts the bank fills of one array as one write, because
it sees them only through ``fill_write``, so two fills granted to one array in
the same cycle pass its one-write check. Its poison shadow is written from the
array's own write port, so it finds a read of a row never written but not a
wrong row or a wrong poison bit. The write wait bound is checked per array,
and a WB header that moves to the other WBB array starts its count again. The
checker holds the MSHR array to 8 cycles in the slice as well, where the I/O
input is tied off and the bound is 7, and it has no read wait bound. A read
and a write of one row in the same cycle are caught by ``nb_ram_1r1w_chk``
(see `Reads of a row being written`_).

``tb_line_buf`` catches the first two with its copy of every line and checks
the read bounds (7 in the MSHR array, 5 in a WBB array) per beat. The proofs
``lb_wait_slice`` and ``lb_wait_unit`` of doc/formal.rst hold the one-write
rule, the write bounds (7 in the slice's MSHR array) and the read bounds for
every mix of requests.

In ``nb_accept_chk`` the CompAck bound cannot fail on the present RTL, because
``slice_l2_ack_ready`` and ``slice_l2_req_ready`` are both the end of the
initialization walk, and the check starts at the first edge with REQ ready. A
beat still waiting when the test ends is not reported unless it has already
waited 256 cycles.

``make test`` builds everything and runs the unit testbenches and every line
of ``dv/tests/cases/top_tests.txt``. Every build carries Verilator's line,
branch and cover-point counters, so the same run also writes the coverage
data (see `Coverage`_).

A failing test that is not fixed yet is listed in
``dv/tests/cases/known_issues.txt``, one line per seed, with the test and
seed, a fixed piece of its failure message and the reason, separated by
``|``::

   top_policy_hits_shared:1 | hits differ by more than 2% | The slice has 4.94% more hits ...

A unit testbench runs on seed 1 only and is listed as ``tb_maint:1``. The
failure message of a run is the first line of its log that reports a
failure, normally the ``TEST FAILED`` line of the testbench. A listed run is
reported as KNOWN-FAIL, and does not fail ``make test``, only when that line
is a ``TEST FAILED`` line containing the listed text. If it fails in any
other way, for example with another message, an assertion, the watchdog, a
crash, the CPU limit or the time-out, it counts as FAIL, and so does every
seed that is not listed. A listed run that passes is reported with a note to
take it off the list, and a line in another form stops ``make test`` before
anything is built. ``dv/run_tests.sh --report`` prints the report again from
the results of the last run.

Time limits of the checkers
---------------------------

A checker delivered with the slice may limit only the time the slice takes
on its own. Memory, the I/O master, APB and the L2s beyond rule 10 of the L2
obligations can take as long as they like, and rule 10 bounds only the L2s'
snoop answers and CompAcks. Every limit in time in ``rtl/chk`` and in the
checkers of ``dv/tb`` is listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Limit
     - Where
     - What it rests on
   * - ``a_pass_bounded``: a pass leaves the pipe within 5 cycles
     - ``rtl/chk/nb_trackers_chk.sv`` line 453
     - The pipe's fixed depth
   * - ``a_wait_bound``: a line-buffer writer is denied at most once per
       other writer of its array
     - ``rtl/chk/nb_line_buf_chk.sv`` line 160
     - The array's write arbitration, which counts only cycles in which
       the writer already asks
   * - ``BREADY`` low only in the first cycle after reset
     - ``rtl/chk/nb_mem_port_chk.sv`` line 438
     - The slice's own ready, which never waits for memory or the error log
   * - The verdict 3 cycles after a halving
     - ``rtl/chk/nb_learn_chk.sv`` line 31
     - The learning unit's fixed latency
   * - An ALU result 3 cycles after its beat
     - ``rtl/chk/nb_amo_modify_chk.sv`` line 58
     - The ALU's three stages, which never stall
   * - An unloaded hit beat on DAT the next cycle
     - ``rtl/chk/nb_egress_chk.sv`` line 175
     - The egress register, and only in a cycle with DAT free or DAT ready
       high
   * - Beat 1 of a bank's DAT and of a fill the cycle after beat 0
     - ``rtl/chk/nb_data_array_chk.sv`` lines 67 and 70
     - The bank's fixed read pipeline
   * - CompAck taken at once, an SNPRSP beat within 8 cycles
     - ``dv/tb/nb_accept_chk.sv`` lines 6 and 7
     - The slice's own acceptance rule (Flow control in doc/interface.rst),
       which waits for no L2 action
   * - The initialization walk within 144 cycles
     - ``dv/tb/nb_reset_port_chk.sv`` line 160
     - The walk over the slice's own arrays
   * - A head of a chain retires within ``+head_limit`` cycles
     - ``dv/tb/nb_head_watchdog.sv`` line 50
     - The testbench's own L2, memory and I/O models

The other relations in time of ``rtl/chk``, such as read data the cycle after
its read or an error report the cycle after its event, are fixed latencies of
the slice's own pipelines and are not listed. No limit of a delivered checker
rests on rule 10 or on a neighbour's latency. The head limit used to be ``a_head_retires`` in ``nb_trk_props_chk``,
which counted every cycle in which a tracker headed its chain against 4,096.
A WBB that waits behind other writes for ``WRITE_CAP`` heads its chain for as
long as memory takes to answer them, so that assertion failed on legal input
(``top_slow_b_write_queue``, design review row CF2). We did not keep it in the
checker by counting only the cycles in which a head waits on nothing outside
the slice, because the tracker file cannot tell those cycles apart. A request
slot that the memory port does not take may wait for a B or for the port's
own pipeline, a DAT slot that the egress does not take may wait for the L2's
DAT ready or for hit data of other requests, and a retry waits for any
retirement, which may itself wait for memory. So the limit is now a watchdog
of the testbench, where it is a fact about the models around the slice. At
4,096 it leaves every earlier test as it was, and a test whose models answer
more slowly raises it in its line of ``top_tests.txt``.

Reads of a row being written
----------------------------

The simulation model of ``nb_ram_1r1w`` and its flop form return the old
data when one row is read and written in the same cycle, but nothing shows
that the ``fakeregfile`` macros do. ``nb_ram_1r1w_chk`` is bound to every
instance of the wrapper and asserts that ``re`` and ``we`` are never both set
for one address. We hold the instances that stay in flops to the same rule,
because which form an instance gets depends only on its size (at most 4,096
bits stay in flops), and the size changes with the build. The old-value
store of the modify step, for example, would be cheaper as a macro, and the
8-MSHR layout builds put other arrays in flops. No instance is allowed to
depend on the flop behaviour, so any of them can move to a macro.

The checker is in ``rtl/nb_llc_chk.f`` and in the lists of ``tb_amo_modify``,
``tb_line_buf`` and ``tb_trackers``, so it runs in every top-level test and in
those three unit testbenches. It covers the ten instances of the slice: the
data and poison arrays of the three line-buffer arrays, the request store,
the operand store, the old-value store and the I/O staging RAM. ``tb_ram``
and ``tb_ram_tiles`` build without checkers, because they read and write one
row in the same cycle on purpose to check the wrapper's model.

It has not fired. It ran in all 102 lines of ``dv/tests/cases/top_tests.txt``
on the RTL of the commit that added it, in a tb_top build without coverage
counters, and in ``tb_amo_modify`` (seeds 1 to 5), ``tb_line_buf`` and
``tb_trackers`` (seeds 1 to 3). 98 lines passed, and the other four are the
tests of ``dv/tests/cases/known_issues.txt``, which stopped on their listed
reasons, so the check covered them only up to that point. Two faults on
copies of ``rtl/`` show that it can fire:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault on a copy
     - Run and result
   * - ``u_old_ram`` of ``nb_amo_modify`` read every cycle (``.re(1'b1)``
       instead of ``.re(redirect)``). The read data is still used only
       after a redirect, so nothing else changes.
     - ``tb_amo_modify`` seed 1 stops on "row 39 read and written in the
       same cycle". Without the checker the same copy passes.
   * - The request store of ``nb_trk_req_store`` also read at allocation,
       at the row being written.
     - ``tb_trackers`` seed 1 stops on "row 0 read and written in the same
       cycle" (``nb_trk_rec_chk`` also fails on it, on its store read rule).

SF inclusion check
------------------

Use case 1 asks that every holder appears in the snoop filter, which is
invariant 1 under Coherence state in doc/interface.rst. The scoreboard checks
it against the SF arrays, read through the backdoor that Verification access
in the same page describes. For every line that an L2 model holds in S, E or M,
the line's SF row must have exactly one valid way with its tag, the core's
presence bit must be set, and an E or M holder must be the only core in
presence, with X set. A presence bit without a holder is allowed.

A back-invalidation in progress may legally leave a holder out of presence,
so the check first waits until the slice is quiet: the L2 models idle, no
memory or I/O transfer outstanding and no transfer on any port for 64 cycles.
It runs at two points:

* before every ``l2_flush_all`` of a test, because most tests empty their L2
  models that way before they end,
* at the end of every test, before the final flush.

The holders looked at are added up over the test, and each point also
compares its count with the lines that the sixteen L2 models hold by their
own count, so a fill the scoreboard never heard of cannot hide a holder. A
test whose checks looked at no holder fails, unless its line in
``top_tests.txt`` carries ``+sf_inclusion_empty`` because its L2 models hold
nothing at any of its check points. Such a test fails instead if it does look
at a holder, so a stale plusarg shows up.

The check is left out, with ``+no_sf_inclusion``, only where the
specification allows a holder without an SF entry:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Run
     - Reason
   * - ``top_tag_sf_ue_poison``, ``top_uc5_error_injection``,
       ``top_first_error_same_cycle``, ``top_amo_sf_mark_hit``
     - Each injects an SF double-bit error into the entry of a line that L2s
       still hold (``top_amo_sf_mark_hit`` does so to mark the SF set that
       its atomic meets). The slice drops that entry, and the error table of
       the interface specification calls this a coherence loss for the line.
       The SF single-bit errors of the second and third tests go unchecked
       with it.
   * - The netlist run of ``dv/gate/run_slice_test.sh``
     - The netlist has no array backdoor, so there is no SF image to read

A line that is skipped still runs every other check of its test. The tests
whose L2 models hold nothing at any check point carry ``+sf_inclusion_empty``
with the reason beside them in ``top_tests.txt``. They are
``top_policy_dead_hint``, ``top_policy_saturation``,
``top_policy_verdict_128``, ``top_policy_dead_messages``,
``top_learn_shift_limit`` and ``top_walk_idle_flush`` (every line is evicted
by the test), ``top_flush_traffic``, ``top_flush_under_traffic`` and
``top_r12_tag_ue_occupancy`` (a full flush empties the L2 models first),
``top_registers``, ``top_io_cap``, ``top_ingress_error_same_cycle``,
``top_io_fixed_error_count``, ``top_trk_error_burst``,
``top_reclaim_done_pending``, ``top_maint_status``, ``top_maint_cap`` and
``top_maint_flush_order`` (no traffic of the L2 models, or none left at the
end), and
``top_flush_done_pending_write``, ``top_range_done_pending_write`` and
``top_range_top_of_space`` (their lines are written back or invalidated by
the test). Note that in ``top_flush_under_traffic`` and
``top_r7_final_flush`` the L2 models do hold lines before the test's own call
of the final flush, and no check point is placed there, so inclusion is not
checked in those states.

Run on the final RTL
~~~~~~~~~~~~~~~~~~~~

The check was run on one ``tb_top`` build of commit ``a526511``, made with
the flags of ``make test`` less the coverage counters. Every line of
``top_tests.txt`` was run once on its seed and plusargs, three runs at a
time:

.. code-block:: sh

   verilator --cc --exe --main --timing --assert --timescale 1ns/1ps \
     -Wno-fatal --x-assign unique --x-initial unique -j 2 -GLLC_SETS=256 \
     --output-groups 0 -CFLAGS -O0 --top-module tb_top -f dv/tb/files.f

The plusargs ``+sf_inclusion_empty`` were added to the list after this run
from its results, and those lines were run again with them on the same
build.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Result
     - Lines of ``top_tests.txt``
   * - Passed, with at least one holder checked
     - 77 (7,203 holders in 172 check points)
   * - Passed, check skipped (``+no_sf_inclusion``)
     - 3
   * - Failed with no holder checked, then passed with ``+sf_inclusion_empty``
     - 11
   * - Failed before the check (known issue ``top_fwd_stale_wbb``)
     - 1
   * - SF inclusion errors
     - none

The largest counts were 768 holders in ``top_snprsp_accept_bound``, 510 in
``top_policy_hits`` and 403 in ``top_random_16core`` seed 2.

To show that the check fails when inclusion is broken, the three skipped
tests were also run without ``+no_sf_inclusion`` on the same build. Each
failed at its first check point on exactly the lines whose SF entry the
injected double-bit error had dropped, for example in
``top_tag_sf_ue_poison``::

   ERROR SF inclusion line 0x0018000012d: core 5 holds NB_MESI_S but the line has no SF entry (bank 1 row 75)
   ERROR SF inclusion line 0x0018000012d: core 6 holds NB_MESI_S but the line has no SF entry (bank 1 row 75)
   TEST FAILED: SF inclusion: 2 errors at cycle 5018

``top_uc5_error_injection`` failed the same way on cores 13 and 15 of line
0x00640000172, and ``top_first_error_same_cycle`` on cores 2 and 3 of two
lines and cores 4 and 5 of two others. These runs reach only the branch for
a line with no SF entry.

Faults in the SF update
~~~~~~~~~~~~~~~~~~~~~~~

The other two branches were tried with two deliberate test bugs in the SF
update of ``nb_decide``. Each is a patch in ``dv/mutants/sf_check/``, listed
in its ``faults.tsv`` and applied to a copy of ``rtl/`` and ``dv/``, never to
the design. ``make sf-faults`` runs ``dv/mutants/sf_check/run.py``, which
builds ``tb_top`` on each copy with the flags of the code block above and
runs the tests that ``faults.tsv`` lists for the fault. A fault is shown only
when a test fails at a check point with an error of the branch it aims at.
Neither ``make mutants`` nor CI runs these faults, because each needs a
``tb_top`` build of its own (about 12 minutes).

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Fault
     - Change in ``rtl/nb_decide.sv``
     - Branch aimed at
   * - ``sharer_presence_clear``
     - A ReadShared that joins sharers, with no owner, writes back the old
       presence vector without the reader's bit
     - Holder missing from presence
   * - ``exclusive_x_clear``
     - An E or M grant (a ReadShared with no other holder, a ReadUnique or an
       Upgrade) writes the requester alone into presence with X clear
     - E or M holder without X

Both copies were made from commit ``126da54``, whose RTL is that of the
release. The runs were these, with ``B`` the build folder:

.. code-block:: sh

   run=dv/mutants/sf_check/run.py
   $run --build B --only sharer_presence_clear
   $run --build B --only sharer_presence_clear --no-build
   $run --build B --only sharer_presence_clear --no-build --all --jobs 2
   $run --build B --only exclusive_x_clear --objects-from sharer_presence_clear
   $run --build B --unchanged --objects-from sharer_presence_clear
   $run --build B --only exclusive_x_clear --no-build --all --jobs 3

In the first run the list of ``sharer_presence_clear`` was ``top_smoke``,
``top_flows``, ``top_random_16core`` seed 1 and ``top_policy_hits``, and none
of them showed the fault. Every line of ``top_tests.txt`` was then run on
that build, two at a time, and ``top_victim_ahead_of_waiter`` was the one
line that showed it. It took the place of ``top_smoke`` and
``top_policy_hits`` in the list, which the second command ran, and the
``--all`` command repeated the run of every line with the same outcome for
each. The ``exclusive_x_clear`` and unchanged builds took the C++ objects of
the first for every generated file that came out the same. The unchanged
copy passed the four tests of ``faults.tsv``, and without a fault every line
of ``top_tests.txt`` but the known issue ``top_fwd_stale_wbb`` passes (see
`Run on the final RTL`_).

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Result over the 92 lines of ``top_tests.txt``
     - ``sharer_presence_clear``
     - ``exclusive_x_clear``
   * - Failed on an SF inclusion error of the branch aimed at
     - 1
     - 18
   * - Failed on another check first
     - 32
     - 69
   * - Failed as without a fault (``top_fwd_stale_wbb``)
     - 1
     - 0
   * - Passed
     - 58
     - 5

``sharer_presence_clear`` was shown by ``top_victim_ahead_of_waiter``, where
core 14 reads a line that cores 12 and 13 share::

   ERROR SF inclusion line 0x00500000278: core 14 holds NB_MESI_S but is missing from presence 3000 (X 0)
   TEST FAILED: SF inclusion: 1 errors at cycle 1502

In 28 of the other 32 runs the scoreboard stopped the test first, because a
core that takes the line unique does not snoop the sharer that is missing
from presence, for example in ``top_flows``::

   ERROR scoreboard core 3 line 0x00040000128: takes NB_MESI_E while core 2 holds NB_MESI_S
   TEST FAILED: L2 cluster reports 2 errors

``top_random_16core`` seed 1 failed the same way at line 0x00200000908. The
L2 model stopped ``top_random_hot`` seed 3 and ``top_random_mix`` seed 6 on
an Upgrade answered with data while the line was held in S. The reference
model stopped ``top_policy_exact`` on its SF image, and the directed check of
``top_upgrade_grant_dirty`` on the presence it reads before its Upgrade. The
58 passing runs either take no ReadShared that joins sharers or drop the
line before the next check point. The runs do not tell these apart.

``exclusive_x_clear`` was shown by 18 lines, ``top_smoke`` among them, where
core 1 ends the test holding M::

   ERROR SF inclusion line 0x00040000105: core 1 holds NB_MESI_M but the SF entry has X 0 presence 0002
   TEST FAILED: SF inclusion: 1 errors at cycle 385

With X clear a ReadShared from a second core finds no owner, so it sends no
snoop and gets S while the first core still holds E or M. In 42 of the 69
other runs the scoreboard stopped the test on that grant, for example in
``top_flows``::

   ERROR scoreboard core 1 line 0x00040000128: takes S while core 0 holds NB_MESI_E
   TEST FAILED: L2 cluster reports 1 errors

In 20 runs the scoreboard stopped it on a fill, an atomic or an I/O read that
returned the old data, in 5 the reference model did, and in 2 a test's own
memory comparison after a flush. ``top_fwd_stale_wbb`` is among the 42 and
stopped before the step where it fails without a fault. The 5 passing runs
are lines that carry ``+sf_inclusion_empty``, whose L2 models hold no line at
any check point.

Both branches can therefore fail. The presence branch, though, was shown
by one line of the 92 on its listed seed, because a sharer left out of
presence is usually found by the scoreboard first, when another core takes
the line unique and does not snoop it. A fault that hides a sharer only
where no core takes the line unique before the next check point would be
seen by ``top_victim_ahead_of_waiter`` alone, and only if its traffic reaches
that fault.

Test plan
=========

The tables list the tests by feature area. A test can serve several areas
and is listed where it aims. Seeds are those of ``top_tests.txt``.

Coherence flows
---------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_smoke``
     - A miss, a store, its dirty eviction into the LLC and a hit by another
       core
   * - ``top_flows``
     - Each row of the read, Upgrade, WriteBack and EvictNotice tables once,
       including a stale WriteBack
   * - ``top_two_core_races``
     - ReadUnique against ReadShared, two Upgrades, and Upgrade against
       ReadUnique in both orders. It counts the ReadUnique and ReadShared
       rounds that linked in the slice, and the rounds of the other races in
       which each request was taken before the other was answered. It fails
       when any of the four counts is zero
   * - ``top_upgrade_grant_compack``
     - The line stays blocked until the UpgradeGrant's CompAck arrives
   * - ``top_evict_cross_backinval``
     - EvictNotice and dirty WriteBack meeting a back-invalidation of their
       line in three orders. The eviction takes effect first, or the snoop
       reaches the core while the WB channel still holds the eviction, or
       the slice takes the eviction while the SNP channel holds the snoop.
       In the third order the snoop reaches the core between the eviction's
       acceptance and its WbAck, which the test counts with the cover
       monitor's condition for ``cp_notice_crosses_back_invalidation`` and
       ``cp_writeback_crosses_back_invalidation``. It fails naming the
       message that never crossed. It also counts the four snoops answered
       from an eviction buffer, checks the dirty data of those answered for
       a WriteBack, that the stale eviction gets its WbAck only after the
       answer, and memory at the end
   * - ``top_r2_sf_victim_busy``
     - A busy SF way is never taken as a victim
   * - ``top_cross_victim_retry``
     - A read that needs a way of a full SF set retries until a tracker
       retires
   * - ``top_random_16core`` (seeds 1 to 4 and 6)
     - Sixteen cores over more lines than the SF and LLC hold, backpressure
       on every channel, reordering memory. On seed 6 the slice's internal
       reset starts low, which the power-on reset checks must allow for
   * - ``top_random_16core`` (seed 9, ``+req_noise``)
     - The same, with random atomic fields and address bits [5:0] in every
       read and Upgrade, which draw no error answer
   * - ``top_random_16core`` (seed 5) and ``top_smoke`` (seed 2), both with
       ``+mem_aw_waits_w``
     - The memory model raises AWREADY only once the first W beat of the
       write has arrived, which AXI allows a slave. The run counts the AWs
       taken after their W beat and fails without one. A master that waits
       for AWREADY before it sends W hangs here
   * - ``top_random_hot`` (seeds 1 to 4)
     - Sixteen cores on two LLC sets and four SF sets, so back-invalidations,
       chains and forwards happen all the time
   * - ``top_r7_final_flush``
     - The final flush with lines in M in the L2s, dirty in the LLC and in
       memory alone, and full SF sets
   * - ``top_random_mix`` (seeds 4, 5 and 6)
     - Sixteen cores, I/O writes with and without stash, partition changes,
       range and set/way commands, all on one hot set of lines at once. The
       register actions take turns, commands first, and count only while the
       cores run. A limit write reads the partition's occupancy through APB
       and sets the limit at or up to two below it (at least 1), so the
       partition's next allocation meets its limit. It counts fourteen kinds
       of event and fails when one never happens, and it also fails without
       an allocation at a partition limit. Seeds 1 to 8 passed on a build
       from before the memory port and first-error changes (see `Seed
       sweep`_), with 14, 27, 22, 16, 16, 18, 22 and 23 allocations at a
       limit
   * - ``top_upgrade_grant_dirty``
     - UpgradeGrant from a sharer, alone and beside another sharer, over a
       dirty LLC copy: the grant carries ``dirty`` (M) and the copy becomes
       clean. Port traffic never leaves a dirty copy beside a sharer, so the
       test sets the dirty bit of a clean copy through the backdoor, with the
       entry's check bits. Aims at ``cp_upgrade_grant_dirty``,
       ``cp_upgrade_in_presence_alone``, ``cp_upgrade_in_presence_with_sharers``

Hazards and forwarding
----------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_miss_on_dirty_wbb``
     - A read that misses on a line dirty in a WBB, before and after the W
       beats have gone
   * - ``top_fwd_pin_wbb``
     - A WBB stays pinned until a forwarding read has copied both beats
   * - ``top_wbb_spare_deadlock``
     - Every WBB busy, 28 with WriteBacks linked behind reads whose snoops
       wait at a held SNP port and 4 with back-invalidations made from
       spares. Every WriteBack must get its WbAck once the port is free
       (design review row A1). The test fails if the WBBs were never all busy
   * - ``top_fwd_stale_wbb``
     - A read must take the newer LLC copy, not an older WBB (known issue,
       the window is not reached)
   * - ``top_r4_forward_wake``
     - A second memory write of a forwarded line waits for the first one's B
   * - ``top_mem_write_chain_order``
     - Two writes of one line reach memory in chain order. The memory model
       holds AWREADY low while the victim buffer of B sends its W beats and
       retires, so a back-invalidation of B owes the second write before the
       first AW is taken. The test counts that state and fails without it
   * - ``top_r1_mem_write_order``
     - No read of a line overtakes its pending memory write
   * - ``top_repass_after_insert``
     - A woken EvictNotice does not pass a back-invalidation inserted ahead
       of it
   * - ``top_victim_ahead_of_waiter``
     - A back-invalidation is inserted ahead of a waiting read of the same
       line
   * - ``top_r3_llc_victim_busy``
     - An LLC way owned by a waiting atomic or stash is never taken or
       touched

Unit testbenches: ``tb_trackers``, ``tb_line_buf``.

The known-issue test above (``top_fwd_stale_wbb``) cannot build its window at
the slice ports, because the forwarding read keeps the line's SF way until its
WBB retires (see doc/protocol_models.rst). ``tb_trackers`` drives the tracker
file's own ports, so it builds the states of rules 2 and 4 of the protocol
models directly (write order toward memory, and forwarding only from the
tail) and checks the RTL there.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Case in ``tb_trackers``
     - State built and expected outcome
     - Counted, fails when zero
   * - write order toward memory
     - A WriteBack of B drains to memory with AWREADY low. A ReadShared of B
       forwards from it at P1, meets a dirty X owner at P4 and drops the
       forward, so it owes a write of B. Then a dirty victim of B waits for
       memory while a back-invalidation of B, placed behind it, gets dirty
       data. The second write of each pair may send its AW only after the
       first tracker has retired, from the head of the chain.
     - writes of a line owed behind an unsent write of it (3 on seed 1),
       and the AWs checked in order (4)
   * - forwarding only from the tail
     - A ReadShared forwards from a draining WBB of B and a ReadUnique of B
       comes next. Then a back-invalidation of B with newer dirty data is
       placed behind a second draining WBB, and a ReadShared of B looks the
       line up. Neither later read may forward, and each takes effect only
       after every tracker ahead of it has retired (the forwarding read and
       its WBB, or the WBB and the back-invalidation).
     - newer data behind a draining WBB, and P1 lookups that met such a WBB
       while it was not the tail

The testbench plays the tag pipe and forwards whatever the CAM allows, so the
rule that only ReadShared and ReadUnique forward is the tag pipe's and is not
checked here.

The windows of ``top_repass_after_insert`` and ``top_victim_ahead_of_waiter``
are a few cycles wide, and where they fall moves with any change of pipeline
timing. Each test therefore sweeps the offset between its two triggering
actions (the W release against the read of A, and the CompAck release
against the eviction of Z), starting at the offset that meets the window
on the present RTL and moving out one cycle at a time to either side, 16
cycles for the first and 12 for the second (``+span=<n>``). It stops at the first round that
counts its event (``EV_REPASS_RACE`` with ``EV_INSERT_AHEAD``, or
``EV_INSERT_AHEAD``) and fails, naming the range, when no round does. For
example, ``top_victim_ahead_of_waiter`` started 12 cycles either side of its usual offset
(``+centre=1`` and ``+centre=25``) still found it, in round 12 and round 18.

Replacement and learning
------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_policy_exact``
     - Every victim way, hint, bypass and counter against the reference
       model, one request at a time, in dynamic and static mode
   * - ``top_policy_hits``
     - Total LLC hits under full traffic within 2% of the model replayed in
       port handshake order
   * - ``top_policy_hits_shared``
     - The same on lines that all sixteen cores share, beside I/O bursts
       (see `Hit replay`_)
   * - ``top_policy_verdict_128``
     - The verdict comes at the 128th sample eviction and not before, within
       8 cycles of its WbAck
   * - ``top_policy_saturation``
     - An L counter saturates at 255 and halves to 127
   * - ``top_policy_dead_hint``
     - A dead notice for a resident line sets RRPV 3, and one for a line
       already victimized changes nothing but the SF
   * - ``top_learn_halving_random``
     - Sixteen cores of random traffic on the sample sets until they halve.
       Every verdict vector and, at the end, every core's counters are
       predicted by a reference model fed with the slice's learning events,
       and the events are checked against the ports.
   * - ``top_learn_shift_limit``
     - Three halvings of one core at the largest shift, n = 8: two in dynamic
       mode with E(4) = 0 and one in static mode with ``STATIC_N`` written as
       12. Two of them declare class 1 live where n = 7 would declare it dead.
       Aims at ``cp_class_declared_dead``, ``cp_verdict_published``,
       ``cp_sample_read_hit_counted``

Unit testbenches: ``tb_srrip``, ``tb_sample_set``, ``tb_learn``,
``tb_verdict``, ``tb_learn_regs``.

Note that ``top_learn_halving_random`` takes its learning events from the
slice (``pipe_lrn_evt_p5``), because under full traffic no model can say
which WriteBacks are stale. What it checks independently is the counting,
halving, threshold and publication, and at the ports that every sample-set
read hit event matches a DAT line with ``c4`` set and that no class counts
more evictions than were sent.

Hit replay
----------

Use case 2 asks that under full traffic the slice's total hits come within
2% of the reference model replayed in port handshake order. A hit is a read
line on DAT with ``c4`` set. ``top_policy_hits`` measures it on lines that
cores seldom share and ``top_policy_hits_shared`` on lines that all cores
share. Both run their traffic, flush the L2 models and wait until the slice
is quiet. They then feed the logged transfers one at a time to a second
``nb_ref_model`` (``u_policy_replay``), which completes each operation before
it takes the next, and count the read hits it predicts.

``top_policy_hits_shared`` runs this traffic at the pnr size:

* The pool holds 448 lines in LLC sets 0x10 to 0x1F, 28 per set, so every
  set overflows, and one line in each of the 200 sets from 0x20 on.
* Cores 0 to 7 are in partition 1 (ways 0 to 11) and cores 8 to 15 in
  partition 2 (ways 4 to 15). Each L2 holds up to 12 lines and evicts by the
  published verdict.
* For 10,000 cycles each core acts with probability 0.08 per cycle. It picks
  ReadShared, ReadUnique, Upgrade, atomic, store and eviction with weights 6,
  3, 2, 1, 4 and 5. A ReadShared or ReadUnique is a load or a store to a pool
  line the core does not hold, an Upgrade is a store to a line it holds in S,
  a store goes to any line it holds, and an atomic to any pool line. Upgrade,
  store and eviction draw from the last 24 lines the core asked for, and a
  turn that finds no such line is skipped and counted.
* An I/O burst starts with probability 0.01 per cycle. It covers one to four
  whole lines of the sixteen sets and is a write (one AWID, random stash hint
  and partition) or a read.
* DAT, SNP and RSP ready are high with probability 0.9, snoop answers take 0
  to 8 cycles, and the channel gate holds ACK for 0 to 8 cycles at a time.

The replay takes every REQ, every WB header, every I/O line operation and
every silent store in the order of its handshake. A write line operation is
taken at the W beat that completes its line, a read line operation at its
AR. A silent store is a store to a line that the core holds in E, which no
port shows, so the test logs it when it posts the store. Within one cycle a
WB goes first, because a WB never waits for a REQ, then the REQ, the I/O
writes, the I/O reads and the stores. The L2s of the replay answer snoops
from the states that the replay granted them (``replay_from_states``): E or
M answers with data, dirty in M, a SnpShared leaves the holder in S, and a
core that asked with ReadUnique or Upgrade holds M. ``top_policy_hits`` keeps
the simpler replay, in which an owner keeps S and returns clean data, and its
traffic has no I/O.

``top_policy_hits_shared`` fails with "hits differ by more than 2%" when the
slice's hits differ from the handshake-order replay's by more than 2% of the
replay's. It then checks that the sum of ``NB_CLASS_HITS`` equals the DAT
count. It also replays the same records in the order of their answers (a
REQ at the first valid of its DAT or at its RSP, a WB at its WbAck, an I/O
write at its burst's B and an I/O read at the first R beat of its line) and
prints that figure without checking it. When the handshake figure misses
and the answer figure does not, the gap comes from operations that take
effect in another order than their handshakes, not from the model.

The figures below were measured on the final RTL, on a ``tb_top`` built
with the flags of ``make test``, each run alone with its line's plusargs
(``make test`` runs seed 1 of each). The difference is that of the slice to
the replay, in percent of the replay. ``top_policy_hits`` passed seeds 1 to
4 with these hits:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Seed
     - 1
     - 2
     - 3
     - 4
   * - Slice
     - 1792
     - 1798
     - 1801
     - 1798
   * - Handshake order
     - 1778 (+0.79%)
     - 1783 (+0.84%)
     - 1786 (+0.84%)
     - 1789 (+0.50%)

``top_policy_hits_shared`` fails the target on every seed. We ran it with
``dv/seed_sweep.sh`` on seeds 1 to 40, and on seeds 1 to 60 of a copy of
the test whose I/O bursts take one of four AWIDs or ARIDs and are at most
six outstanding. The copy is not part of the tree.

.. list-table::
   :header-rows: 1
   :widths: 34 10 28 28

   * - Traffic
     - Seeds
     - Handshake order
     - Answer order
   * - ``top_policy_hits_shared``
     - 1 to 40
     - +2.76% to +6.16%
     - -0.28% to +1.75%
   * - The same with four I/O IDs
     - 1 to 60
     - +2.30% to +6.14%
     - -0.44% to +2.03%

The worst run is seed 26 of the committed test, 2790 slice hits against
2628 in handshake order and 2768 in answer order. Seed 1, the line of
``make test``, gives 2785 against 2654 (+4.94%). We list the miss as 2% to
6.2% more hits than the handshake-order replay on shared lines, a range
that holds every run above, and the same records replayed in answer order
agree within 2.1%. The slice has
the more hits, which fits requests that wait in ingress or behind a
hazard while a WriteBack of the same line, taken after them, takes effect
first. In every run the class statistics equalled the DAT count (printed,
because the check that compares them comes after the 2% check and is not
reached).

The offered load of ``top_policy_hits_shared`` is above what the slice
serves, so commands queue in the L2 models (the drain after the 10,000
cycles takes about 4,000 cycles). We take this to be why most Upgrade,
store and eviction turns find no held line among the core's last 24 and are
skipped, because those lines are then mostly requests still queued. This
was not measured separately. On seed 1 the turns taken were 3,599
ReadShared, 1,810 ReadUnique, 73 Upgrade, 638 atomic, 567 store and 705
eviction, and 5,283 turns were skipped, so the mix that ran is not the 6,
3, 2, 1, 4 and 5 of the draw. The figures hold for the traffic that ran.

Bypass and allocation
---------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_policy_exact``
     - Allocation and bypass of live and dead WriteBacks, hits and misses,
       against the model
   * - ``top_policy_hits``
     - Dead notices, dead WriteBacks and their bypasses under full traffic
   * - ``top_io_stash_at_limit``
     - A stash replaces its own partition's line at the limit, or goes to
       memory without a candidate
   * - ``top_r1_mem_write_order``
     - Atomic results that bypass the LLC because no partition may allocate
   * - ``top_policy_dead_messages``
     - Messages that eviction rule 7 keeps an L2 from sending, from L2 models
       told to send them, against the reference model: a dead clean
       WriteBack in an ordinary set, dropped on a miss and set to RRPV 3 on a
       hit, and dead EvictNotices and WriteBacks in a sample set, handled as
       live. Aims at ``cp_writeback_clean_miss_dead_dropped`` and
       ``cp_writeback_hit_dead``

Partitions
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_part_smoke``
     - Allocation beyond a limit replaces the partition's own lines, and a
       narrowed mask is enforced by the reclaim walk
   * - ``top_r9_partition_change``
     - A mask move and a limit drop under another partition's traffic, with
       every reclaimed line's data in memory. It counts the allocations made
       while status reads still show the walk of the mask move, and fails
       without one
   * - ``top_reclaim_mask_change``
     - A mask change while a reclaim walk runs starts a second walk
   * - ``top_uc4_partitions_stash``
     - Four partitions under sixteen cores with masks and limits changing,
       checked every cycle
   * - ``top_r12_tag_ue_occupancy``
     - Occupancy after a tag double-bit error, recounted by a walk and by a
       flush
   * - ``top_amo_reclaim``
     - A reclaim walk passes over a way an atomic owns and comes back to it

Unit testbenches: ``tb_part``, ``tb_part_limit``.

I/O and stash
-------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_io_smoke``
     - Full and partial writes with and without stash, reads of owned lines,
       same-ID writes, WRAP and FIXED bursts answered with SLVERR
   * - ``top_io_stash_modified``
     - Partial stashes merged with data from an L2 in M, a dirty LLC copy and
       memory
   * - ``top_io_random``
     - Four I/O streams beside sixteen cores, every fill and I/O read
       checked against the line's history
   * - ``top_io_cap``
     - The slave never holds more line operations than ``IO_CAP``
   * - ``top_io_same_line_ids``
     - Two writes to one line, in order with one AWID and atomic per line
       with two. It counts the rounds in which both writes were open at the
       port in one cycle, and fails without one
   * - ``top_io_read_vs_read_unique``
     - An I/O read and a ReadUnique of an owned line, either order
   * - ``top_r5_io_same_id_order``
     - Producer and consumer: a payload write and a descriptor stash with
       one AWID. It counts the rounds in which both writes were taken before
       the payload holder answered its snoop, and fails without one
   * - ``top_uc4_partitions_stash``
     - A stash to a line held in M invalidates the holder and hits on the
       next read
   * - ``top_io_burst_snoop_order``
     - One write burst over line A, held in M by core 0 with a late snoop
       answer, and line B. No I/O or core read returns the new B before
       core 0 has answered for A
   * - ``top_io_same_id_snoop_order``
     - The same across two bursts: A in one burst, B in the next with the
       same AWID, sent before the first burst's B. Polls of B made while the
       answer for A is outstanding are counted, and the test fails without
       one. With another AWID for B the order is free and only the data is
       checked
   * - ``top_io_burst_alloc_order``
     - A partial stash over the end of A and the start of B into a partition
       with room for one line, with memory answering the merge reads out of
       order. A allocates and B goes to memory
   * - ``top_io_read_burst_order``
     - A read burst over A and B while core 0 stores to B and then to A
   * - ``top_io_write_burst_rate``
     - Full-line write bursts of 8 and 16 lines that snoop no core, to
       memory, with the stash hint and on LLC hits, and two 8-line bursts of
       one AWID back to back. Each must issue a line at most every six
       cycles, and every line is read back

Atomics
-------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_amo_smoke``
     - Atomics on a miss, on a line held in M by another core or by the
       requester, on LLC hits, misaligned, and two at once
   * - ``top_amo_ops``
     - Every operation at 32 and 64 bits on signed and unsigned edges, from
       an owner, the LLC and memory
   * - ``top_amo_holder``
     - The requester holds the line in S, E or M
   * - ``top_amo_random``
     - Atomics mixed into sixteen-core random traffic
   * - ``top_amo_race_smoke``, ``top_amo_upgrade_race``
     - An atomic racing an Upgrade, in both orders
   * - ``top_amo_victim_ahead_of_waiter``
     - A victim buffer goes ahead of a waiting atomic
   * - ``top_amo_flush``
     - Atomics while a full flush runs write their results to memory

Maintenance, flush and registers
--------------------------------

Unit testbench: ``tb_maint``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_maint_smoke``
     - Range clean and clean-invalidate, set/way clean-invalidate and
       command rejection
   * - ``top_maint_setway_clean``
     - Set/way clean of dirty lines in ways 0, 3, 9 and 15 (memory takes the
       data, the line stays valid and clean, the next read hits with E), of a
       clean way an L2 holds, of an invalid way, and of a way a waiting atomic
       owns, which the command waits for. Aims at ``cp_setway_clean``,
       ``cp_atomic_llc_hit``, ``cp_atomic_with_holders``
   * - ``top_maint_share``
     - A range clean-invalidate beside LLC hit traffic finishes within its
       share of pipeline slots
   * - ``top_flush_smoke``
     - A full flush with dirty lines in the LLC and the L2s
   * - ``top_flush_traffic``
     - A full flush under eight cores of random traffic
   * - ``top_flush_under_traffic``
     - A full flush under sixteen cores, which keep running throughout
   * - ``top_registers``
     - Reset values, writable fields, strobes, read-only registers and
       PSLVERR on unmapped addresses
   * - ``top_walk_revisit``
     - A flush and a reclaim walk under traffic that keeps ways busy. It
       counts the deferred ways and their revisits and checks memory after
       the flush and residency and occupancy after the reclaim
   * - ``top_walk_idle_flush``
     - The cycles of an idle full flush, with and without dirty lines
   * - ``top_flush_done_pending_write``
     - Eight dirty WriteBacks take effect during the SF walk of a flush with
       ``WRITE_CAP`` at 1 and B after 400 cycles, so their writes queue at
       the memory port. Memory must hold all eight lines when the flush
       interrupt rises (design review row MR1)
   * - ``top_walk_scrub_revisit``
     - A patrol pass that meets a busy way comes back to it. Atomics on four
       lines that L2s hold in M own their ways while the holders delay their
       snoop answers, and the scrubber passes those ways meanwhile. Aims at
       ``cp_scrub_pass``
   * - ``top_range_done_pending_write``
     - A range clean and a range clean-invalidate of eight dirty lines (four
       in the LLC, four in M in an L2) with ``WRITE_CAP`` = 1 and every B
       held 400 cycles. When the ``MAINT_DONE`` interrupt rises, every range
       write seen at the AXI port must have its B and memory must hold every
       new value
   * - ``top_range_top_of_space``
     - Range cleans that end one line below and at the last line address, a
       one-line range at the last line, and a set/way clean and
       clean-invalidate of the last way of the last set. Each must complete
       and leave the engine free for the next command
   * - ``top_reclaim_done_pending``
     - A second narrowing write swept, cycle by cycle, over the end of an
       idle reclaim walk. The reclaim interrupt must not rise before the walk
       that the write started is done, and ``RECLAIM_DONE`` never reads 1
       with ``RECLAIM_BUSY``
   * - ``top_damage_clear_behind``
     - A tag double-bit error found while the damaged-mark clear runs, in an
       LLC set that the walk has passed for the last time (the walk's SF set
       counter is probed). After the clear, ``NB_DAMAGE_STATUS`` must read
       ``LLC_MARKED``, ``NB_DAMAGE_COUNT`` must read one LLC row, the mark
       must be in the array, and a miss in the set must be poisoned
   * - ``top_maint_status``
     - A range clean written during the initialization walk is accepted
       and done only after the walk. Opcodes 0, 6 and 7, set indexes 256
       and 2047, and five commands written while a range clean waits 2000
       cycles for its snoop answer are rejected, and so are three written
       during a full flush. Each rejection may change only
       ``MAINT_REJECTED``, which stays set until the next accepted command.
       Acceptance clears ``MAINT_DONE``, ``FLUSH_DONE`` survives a range
       command and clears when a flush is accepted, and ``slice_irq``
       follows the enable and the W1C strobes
   * - ``top_maint_range_rules``
     - Range clean and clean-invalidate of four lines in four states (owner
       in M over a clean LLC copy, dirty LLC copy alone, two sharers, owner
       in E), checked snoop by snoop and write by write against the
       maintenance table of the interface specification. A range whose end
       is below its start and a set/way command on an invalid way touch no
       line, but their ``MAINT_DONE`` waits for the B of four bypassed
       WriteBacks queued behind ``WRITE_CAP`` = 1. A set/way
       clean-invalidate leaves the SF entry and the L2 copy of its line
       alone
   * - ``top_maint_engine_order``
     - A narrowing mask write while a range clean waits for a held snoop
       answer reclaims nothing until the command is done, and a range clean
       accepted behind a reclaim walk reads ``MAINT_BUSY`` at once but
       snoops only when the walk ends
   * - ``top_maint_cap``
     - A range clean-invalidate of twelve lines in M, whose owners hold
       their answers 400 cycles, at ``MAINT_CAP`` 4 (never written), 2 and
       1. The snoops waiting for an answer at once must reach the cap and
       never pass it
   * - ``top_maint_flush_marks``
     - A full flush clears an LLC and an SF damaged mark in the arrays, so
       misses in both sets are clean again, and leaves
       ``NB_DAMAGE_STATUS`` and ``NB_DAMAGE_COUNT`` as they were
   * - ``top_maint_flush_order``
     - The first and last LLC sets full of dirty lines and four lines in M
       with entries in the first and last SF sets. Every flush snoop must
       come after the LLC walk has invalidated every way of both sets

Every test also ends with a full flush (see `Testbench`_).

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_r8_poison_wb``
     - Poison from RUSER, a data double-bit error and an AXI read error
       travels per beat
   * - ``top_tag_sf_ue_poison``
     - Tag and SF double-bit errors: invalidation, damaged marks, poisoned
       reads, counters and interrupts, and clearing the marks
   * - ``top_amo_damaged_mark``
     - An atomic on beat 0 of a line whose dirty LLC copy a tag double-bit
       error dropped. Both beats of the line it places must carry poison.
       Fails today (design review row M1), listed in ``known_issues.txt``
   * - ``top_amo_mark_beat1``
     - A 64-bit ``NB_AMO_ADD`` at byte 40 misses in a set with an LLC
       damaged mark. Its DAT must be poisoned, the placed line must hold the
       poison pattern in both beats, and a hit on beat 0 must return poison
   * - ``top_amo_sf_mark_hit``
     - An atomic on a line that sits clean in the LLC with no SF entry, in
       an SF set with a damaged mark. It must hit (no memory read), return
       a poisoned DAT and leave both beats poisoned, which reads after the
       marks are cleared must see
   * - ``top_amo_mark_32bit``
     - 32-bit ``NB_AMO_SWAP``, and ``NB_AMO_CAS`` with a matching and a
       mismatching compare value, each missing in a set with an LLC damaged
       mark. Each DAT must be poisoned and each placed line poisoned in both
       beats
   * - ``top_amo_mark_flush``, ``top_amo_mark_evict``
     - The line that an atomic placed under an LLC damaged mark leaves the
       LLC by a full flush, or as the victim of clean WriteBacks into its
       set. Its one memory write must carry ``wuser`` on both W beats, and
       the next read must come back poisoned from memory
   * - ``top_uc5_error_injection``
     - Errors injected in every array under sixteen cores, corrected or
       poisoned, counted once, with the first-error record
   * - ``top_first_error_same_cycle``
     - Two ECC errors of different kinds in the rows that one ReadShared
       reads (tag CE with tag UE, SF CE with SF UE, tag UE with SF CE, and
       tag CE with SF UE), each pair once with the lower kind in the lower
       way and once in the higher way. Both counters must move by one for
       the one access, and the first-error record must hold the lower kind
       with its bank, row and way
   * - ``top_scrub_smoke``, ``top_scrub_errors``
     - The patrol scrubber corrects single-bit errors and poisons double-bit
       ones, each counted once
   * - ``top_axi_errors``
     - SLVERR on the B of a bypassed WriteBack and of a full-flush write,
       DECERR on the B of an I/O write, and SLVERR and DECERR on R under a
       core read and an I/O read, beside twelve cores of checked traffic.
       Each is counted, raises its interrupt, fills the first-error record,
       and leaves memory with the line's older value or the reader with
       poison. Then two bypassed WriteBacks are held in memory until both
       are due and answered in consecutive cycles, SLVERR first, and the
       second B must be taken without waiting on BREADY. Points
       ``cp_memory_write_error``, ``cp_error_logged_axi_write``,
       ``cp_memory_read_error`` and ``cp_error_logged_axi_read``
   * - ``top_protocol_errors``
     - Every upstream protocol error of the error table, sent by the raw
       core beside twelve cores of checked traffic: REQs with each reserved
       ``op``, an atomic with the reserved ``amo_op``, misaligned atomics of
       both sizes, WBs with each reserved class, a WB and a snoop answer whose
       ``last`` disagrees with the header, unexpected snoop answers and
       CompAcks, and REQs without a credit. Points
       ``cp_error_logged_protocol`` and ``cp_request_error_answer``
   * - ``top_ingress_error_same_cycle``
     - A REQ beyond its credits in the same cycle as a WB flit with a wrong
       ``last``. Both must count in ``NB_ERR_PROTOCOL`` (design review row
       A2). Point ``cp_protocol_errors_same_cycle``
   * - ``top_io_fixed_error_count``
     - A FIXED AW and a FIXED AR taken in one cycle and a second FIXED AR in
       the next. Each gets SLVERR, and ``NB_ERR_IO`` must rise by 3 (design
       review row P1). Point ``cp_io_errors_same_cycle``
   * - ``top_error_kinds_same_cycle``
     - Eight pairs of error kinds brought into one cycle. A data single-bit
       error, an AXI read error and an AXI write error are each paired with
       an unexpected CompAck and with a FIXED I/O read, and an atomic with a
       reserved ``amo_op`` and a stale EvictNotice without ``last`` each
       with a FIXED I/O read. Each pair is swept over the offset between its
       two stimuli. Every trial checks all ten counters, and the first-error
       record must hold the event that reached the register block first, or
       the lower kind of two that reached it in one cycle. That cycle is read
       from the inputs of ``nb_regs_chk``, because the ports do not show it,
       and the test fails unless every pair met in one cycle at least once
   * - ``top_trk_error_burst``
     - Sixteen cycles in a row, each with an unexpected CompAck and an
       unexpected one-flit snoop answer of core c taken together, from an
       idle slice. Then the same sixteen pairs presented under a reset and
       taken once the walk ends. ``NB_ERR_PROTOCOL`` must rise by 32 both
       times, and the test fails unless the port logs show every pair in one
       cycle and the sixteen cycles back to back (design review row E1)
   * - ``top_axi_error_lines_same_cycle``
     - A core read that memory fails with SLVERR beside the release of a
       held B with SLVERR, swept over the offset between the two as in
       ``top_error_kinds_same_cycle``. Both counters must move and the test
       fails unless an AXI read and an AXI write error reached the register
       block in one cycle at least once (design review row E2)

The error lines into the register block are checked exactly by the bound
checkers, each against its own handshakes:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Error line rule
   * - ``nb_mem_port_chk``
     - The write line is high exactly three cycles after a B of an open
       write with ``bresp`` other than OKAY. Every R beat of an open read
       is followed to its line-buffer write, which must come in R order
       with the beat's tracker, beat number and poison. The read line is
       high exactly two cycles after the line-buffer write of a beat with
       ``rresp`` other than OKAY, which is three cycles after its R
       handshake when the line buffer takes it at once
   * - ``nb_trackers_chk``
     - The CompAck line is high exactly one cycle after the tracker file
       sees a CompAck for a tracker out of range, one that expects no
       CompAck, or one recorded for another core. The snoop answer line is
       high exactly one cycle after it sees a snoop answer for a tracker out
       of range or one that waits for no answer from that core

In each case no other cycle may raise the line. A deliberate fault on a copy
of ``rtl/`` shows that each rule can fail. With the read line's event flop
tied to 0 in ``nb_mem_rd``, ``tb_mem_port`` stops on seeds 1 to 3 on "read
error line 0, failed R beat written two cycles ago 1". With the snoop answer
flop of ``nb_trk_errors`` tied to 0, ``tb_trackers`` stops on seeds 1 to 3 on
"snoop answer error line 0, unexpected answer 1", and with the CompAck flop
tied to 0 on "CompAck error line 0, unexpected CompAck 1".

The scoreboard does not model damaged marks. When an atomic comes back
poisoned it poisons only the beat of the word in its record of the line, so
the tests of atomics under a mark name both beats through
``scoreboard_add_poison`` once they have found both beats poisoned in the
data array. The final flush comparison then expects the line poisoned in
memory.

Unit testbench: ``tb_data_array``.

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_reset_under_traffic``
     - Reset in sixteen-core traffic, then a request presented during the
       walk is taken in its last cycle. It counts the core reads open at the
       last rising edge before the reset, as
       ``cp_reset_with_reads_in_flight`` samples them, and fails without one
   * - ``top_reset_points``
     - Reset with the MSHRs nearly all taken, with an AXI burst half done,
       and during the walk of the previous reset. The test records the
       state at the last rising edge before each reset, as the reset cover
       points sample it, and fails unless at most 8 MSHRs were free in the
       cycle before the first reset and a memory burst was half done in the
       cycle before the second. Those points take the state at the last
       rising edge before rst_n falls, as it was before that edge, so the
       test lets rst_n fall one whole cycle after the falling edge at which
       it found the state. Falling at that edge itself, rst_n left both
       points the state of the cycle before, which the test had just found
       outside them
   * - ``top_r15_reset_axi_busy``
     - Reset in a cycle in which memory reads and writes and I/O reads and
       writes are all open. Point ``cp_reset_with_memory_and_io_busy``
   * - ``top_reset_ports_first_cycle``
     - The same reset, then an APB read started during reset and answered in
       the first cycle after it, and a REQ, a WB, a snoop answer, a CompAck
       and I/O reads and writes presented during the walk. REQ must be taken
       in the cycle ``INIT_DONE`` rises, and no port earlier. Points
       ``cp_reset_with_memory_and_io_busy``, ``cp_request_held_through_walk``
       and ``cp_ack_backpressure_held``

The slice has one reset domain, so every reset is of the whole slice.

Backpressure
------------

Most channels are held by the models' random stalls in the random tests.
These tests hold the three that no other test held long.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_ack_backpressure``
     - Fifteen cores of hit traffic that ends every read with a CompAck, and
       the cycles in which the slice held ACK ready low, then a CompAck held
       through a whole initialization walk, dropped and counted as a
       protocol error. Point ``cp_ack_backpressure_held``
   * - ``top_mem_b_backpressure``
     - Memory holds every B back for stretches of 300 to 700 cycles while
       sixteen cores evict dirty lines through two ways per set at a write
       cap of eight. Reads, the write cap and the final memory image are
       checked. It also counts the cycles in which the slice held BREADY
       low, which it never does after the first cycle out of reset (see
       `Assertions in place of cover points`_)
   * - ``top_io_ar_backpressure``
     - Four I/O streams queue two-line reads at ``IO_CAP`` one while eight
       cores write the same lines, and every line read is checked against
       the line's history. Point ``cp_io_ar_backpressure_held``

``nb_accept_chk`` checks the acceptance of SNPRSP beats and CompAcks in
every test, and ``top_snprsp_accept_bound`` builds the traffic that the line
buffers' writer priority could make wait. First, eight cores evict 48 dirty
lines each at once, so the WB channel carries a flit in nearly every cycle,
while two pairs of cores store in turn to lines that the other core of the
pair holds in M, and two cores read fresh lines of full SF sets whose
back-invalidations are answered with data. Then forty read-miss streams keep
the memory R channel busy while three pairs go on storing in turn. In that
phase the memory model skips half of the cycles in which it could present an
R beat, so R beats come in uneven runs rather than back to back. Phase 2 can
be changed with ``+r_gap=`` (percent of skipped cycles), ``+readers=``,
``+streams=``, ``+latency_min=`` and ``+latency_max=``. The test fails when
the first phase has no contention cycle with a WB flit or the second none
with an R beat. It prints the longest SNPRSP wait of each phase, and for
phase 2 the cycles in which an SNPRSP beat was held and how many of them had
an R beat presented. On seed 1 in ``make test`` (the CI run of the rotating
write priority, before phase 2 had gaps in R) the first phase carried 768 WB
flits in 812 cycles and 218 snoop answers with data, the second phase 848
snoop answers with data beside 844 reads, and no SNPRSP beat waited more
than 1 cycle (2,132 beats, 275 contention cycles). On the line buffers'
earlier fixed priority the same seed held a data beat 83 cycles while R beats
were taken, and top_random_16core, top_ack_backpressure and top_amo_random
broke the bound too (14, 9 and 9 cycles). With the gaps in R, seeds 1 to 7
(run directly on a ``tb_top`` built as ``make test`` builds it) held an
SNPRSP beat beside a taken R beat in 343 to 362 cycles of phase 2, where the
same build with ``+r_gap=0`` held none on seed 2.

The raw senders return after the falling edge that follows their last
transfer. The port logs, the hold
counters and the walk monitor update at the transfer edge itself, in no fixed
order with a test process woken by that edge, so a test that read them as soon
as the edge woke it could find them one edge old. That was the whole failure
of ``top_ack_backpressure``: it read the hold counters and ``walk_done_cycle``
as ``raw_send_ack`` returned, and saw a CompAck held for 127 cycles with no
transfer after it and no end of the walk, while the slice had taken the
CompAck in the cycle the walk ended.

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Aim
   * - ``top_hit_latency``
     - Unloaded hit latency of at most 12 cycles to the first beat, in each
       bank
   * - ``top_hit_bandwidth``
     - Random hits over all banks carry at least 90% of a line every two
       cycles
   * - ``top_r11_mem_bandwidth``
     - The AXI R channel is busy at least 85% of the cycles against a
       60-cycle memory

Seed sweep
==========

``make test`` runs each random test on the seeds of its lines in
``top_tests.txt`` only. Before a release, every top-level test whose requests
are drawn from its seed must also pass seeds 1 to 20. The seed sets the
addresses, operations and order of those requests, and in every test it also
sets the memory model's latencies and the L2 models' delays.
``dv/seed_sweep.sh`` runs the sweep on a given ``Vtb_top`` built with the
flags of ``make test``. The coverage counters (``--coverage-line`` and
``--coverage-user``) may be left out of that build, because they cost a test
up to about 40% more CPU time (see `Coverage`_):

.. code-block:: sh

   SWEEP_JOBS=3 dv/seed_sweep.sh <build>/Vtb_top <log folder>

It runs ``SWEEP_JOBS`` tests at a time (two by default) at the lowest
priority, with the plusargs of each test's first line in ``top_tests.txt``,
and stops a run after an hour of CPU time. The runs go seed by seed, every
test on one seed before any test on the next, so a sweep that is cut short
leaves every test with the same seeds, give or take one. Each run leaves its
log in the folder and one line in ``results.txt`` there. A run that passed
before is skipped, so an interrupted sweep can be started again. The tests
swept are ``top_random_16core``, ``top_random_hot``, ``top_reset_under_traffic``, ``top_amo_random``,
``top_io_random``, ``top_policy_hits``, ``top_learn_halving_random``,
``top_random_mix``, ``top_hit_bandwidth``, ``top_policy_exact``,
``top_policy_verdict_128``, ``top_reset_points``, ``top_flush_traffic``,
``top_uc4_partitions_stash``, ``top_r9_partition_change``,
``top_r7_final_flush``, ``top_flush_under_traffic``,
``top_reclaim_mask_change``, ``top_maint_share``,
``top_uc5_error_injection``, ``top_io_cap``, ``top_axi_errors``,
``top_protocol_errors``, ``top_ack_backpressure``, ``top_mem_b_backpressure``,
``top_io_ar_backpressure``, ``top_snprsp_accept_bound`` and
``top_policy_hits_shared``. Note that
``top_policy_hits`` draws its traffic from fixed streams, so only its memory
and L2 timing follow the seed.

Sweep of the RTL of ``43eca02``
-------------------------------

The ``rtl/`` of ``43eca02``, before the change to the I/O write order, was swept on one ``tb_top``
build of commit ``a17f367``, made by the flags of ``make test`` less the
coverage counters and at ``-O1`` instead of ``-O0``, which made the tests
about four times faster. One C++ file of that build
(``Vtb_top_tb_top__39.cpp``, the scheduler's triggers) was compiled at
``-O0``, because gcc was still at work on it after 38 minutes of CPU at
``-O1``. The sweep ran beside a CI run, two syntheses, layouts and other
simulations:

.. code-block:: sh

   FIRST_SEED=1 LAST_SEED=20 SWEEP_JOBS=5 dv/seed_sweep.sh <build>/Vtb_top <logs>

All 560 runs (28 tests, seeds 1 to 20) ended, 537 passed, and the longest
took 2,451 s of wall time on the loaded machine. The 23 failures have three
causes, each listed:

* ``top_policy_hits_shared`` fails on every seed with "hits differ by more
  than 2%". Against the model replayed in port handshake order the slice
  has 3.47% to 5.07% more hits on this build, the target miss listed in
  the README. On seed 1 the build of ``make test`` then gave 2.79% instead of
  4.44%, so the two builds do not run the same cycles from one seed. We
  have not found which of their differences causes that.
* ``top_io_random`` fails on seeds 13 and 20 with a scoreboard mismatch.
  The expected words are the test's own I/O payload, which the scoreboard
  applies a second time at the write's B (doc/design_review.rst, Testbench
  faults). Both seeds are now listed lines of ``make test``.
* ``top_snprsp_accept_bound`` fails seed 2 with its window not reached, as
  listed before. The test has since changed its phase 2 so that R beats
  meet the snoop answers, and the changed test passes seeds 1 to 20 on a
  build of its own tree (the same RTL), with 343 to 362 contention cycles
  with R beats on seeds 1 to 7.

Every other test passed every seed, ``top_r9_partition_change`` among them,
before it gained the count of allocations during the walk that it now
fails (its line in ``known_issues.txt``).

Earlier sweeps
--------------

The seeds were swept on four ``tb_top`` builds. The first, second and fourth
were made with the flags of ``make test`` less the coverage counters:

.. code-block:: sh

   verilator --cc --exe --main --timing --assert --timescale 1ns/1ps \
     -Wno-fatal --x-assign unique --x-initial unique -GLLC_SETS=256 \
     --output-groups 0 -CFLAGS -O0 --top-module tb_top -f dv/tb/files.f

The first build was of commit ``ecef5ba``. Its sweep ran seeds 1 to 10 or 11
of the twenty-one tests then in the list (219 runs, ``SWEEP_JOBS`` of 3 and
later 2) and was stopped there. The product RTL has changed since in four
places (``git log ecef5ba..b265dbf -- rtl``):

* WLAST, WUSER, RLAST and RUSER are qualified with their valid
  (``a788399``).
* A write's W beats follow its AW from the cycle the AW is presented
  (``25d27cd``).
* The first-error record takes the lowest kind code of its cycle
  (``f769292``).
* The line buffers rotate their write priority per array, and the ingress
  shows them every beat that wants an array (``781f4e9``). This is the
  only one of the four that the second build below does not have.

The other commits of that range change only the bound checkers of
``rtl/chk`` and the layout size ``NB_LAYOUT_TRACKERS`` of ``rtl/nb_pkg.sv``,
which no simulation sets.

The second build was of the RTL of commit ``f769292``, before the line buffers
rotated their write priority. Its sweep was
started with the commands below, for seeds 11 to 20 of the same twenty-one
tests, then seeds 1 to 10 of ``top_random_mix``, and beside them, one run at a
time, seeds 1 to 20 of the five error and backpressure tests:

.. code-block:: sh

   FIRST_SEED=11 LAST_SEED=20 SWEEP_JOBS=3 dv/seed_sweep.sh <build>/Vtb_top <logs> <twenty-one tests>
   FIRST_SEED=1 LAST_SEED=10 SWEEP_JOBS=3 dv/seed_sweep.sh <build>/Vtb_top <logs> top_random_mix
   FIRST_SEED=1 LAST_SEED=20 SWEEP_JOBS=1 dv/seed_sweep.sh <build>/Vtb_top <logs> <five tests>

The sweep was stopped to leave the machine to a CI run, when the twenty-one
tests had reached seed 13 or 14 and the five tests seed 15 or 16. The runs
still going then have no result, and they and the runs not yet started are
not in this record. It holds 157 runs on that
RTL. All of them passed. No run reached the CPU limit, and the longest
took 1,203 s of wall time.

The runs of ``top_reset_points`` on ``f769292`` are of the test before it
was changed to drop reset one cycle after the state it checks is seen. Apart
from that test and new cover points, the testbench of the swept tests is the
same as in that build.

.. list-table::
   :header-rows: 1
   :widths: 30 16 20 12 22

   * - Test
     - Passed on ``ecef5ba``
     - Passed on ``f769292``
     - Failed
     - Failure
   * - ``top_random_16core``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_random_hot``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_reset_under_traffic``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_amo_random``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_io_random``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_policy_hits``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_learn_halving_random``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_random_mix``
     - 1 to 3 in its older form
     - 11 to 14
     - 4 to 6 on ``ecef5ba`` in its older form
     - "no allocation at a partition limit in the mixed run"
   * - ``top_hit_bandwidth``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_policy_exact``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_policy_verdict_128``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_reset_points``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_flush_traffic``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_uc4_partitions_stash``
     - 1 to 10
     - 11 to 14
     - none
     -
   * - ``top_r9_partition_change``
     - 1 to 10
     - 11 to 14
     - none
     -
   * - ``top_r7_final_flush``
     - 1 to 11
     - 11 to 14
     - none
     -
   * - ``top_flush_under_traffic``
     - 1 to 10
     - 11 to 13
     - none
     -
   * - ``top_reclaim_mask_change``
     - 1 to 10
     - 11 to 13
     - none
     -
   * - ``top_maint_share``
     - 1 to 10
     - 11 to 13
     - none
     -
   * - ``top_uc5_error_injection``
     - 1 to 10
     - 11 to 13
     - none
     -
   * - ``top_io_cap``
     - 1 to 10
     - 11 to 13
     - none
     -
   * - ``top_axi_errors``
     - not run
     - 1 to 16
     - none
     -
   * - ``top_protocol_errors``
     - not run
     - 1 to 16
     - none
     -
   * - ``top_ack_backpressure``
     - not run
     - 1 to 16
     - none
     -
   * - ``top_mem_b_backpressure``
     - not run
     - 1 to 15
     - none
     -
   * - ``top_io_ar_backpressure``
     - not run
     - 1 to 15
     - none
     -

``top_random_mix`` ran on the first build in its form before a limit write
read the partition's occupancy back, and failed its own count on seeds 4, 5
and 6 ("no allocation at a partition limit in the mixed run"), with no data
error or watchdog before the count. Seeds 4 and 5 became lines of
``top_tests.txt`` beside seed 6. The test in its current form passed seeds
1 to 8 one at a time on an earlier ``make test`` build, from before the
memory port and first-error record changes.

The third sweep is on the final RTL, with the line-buffer write rotation. It
used the top-level build of the CI run of commit ``89314dc`` as it was, with
its coverage counters, and its results below come from these commands, for
the twenty-seven tests of ``dv/seed_sweep.sh`` (the twenty-six above and
``top_snprsp_accept_bound``):

.. code-block:: sh

   FIRST_SEED=2 LAST_SEED=10 SWEEP_JOBS=3 dv/seed_sweep.sh <build>/Vtb_top <logs>

Seed 1 of every one of these tests but ``top_random_mix``, and seeds 2 to 6
and 9 of ``top_random_16core``, 2 to 4 of ``top_random_hot`` and 4 to 6 of
``top_random_mix``, are lines of ``make test`` and passed in that CI run.
Seed 1 of ``top_random_mix`` ran afterwards on its own with ``FIRST_SEED=1
LAST_SEED=1``. The
sweep was stopped to leave time for its record, and the three runs still
going then (seed 5 of ``top_random_hot``, ``top_random_mix`` and
``top_hit_bandwidth``) have no result. It holds 88 runs, seeds 2 to 5 of six
tests, 1 to 4 of ``top_random_mix`` and 2 to 4 of the other twenty, and every one of them passed. The
longest took 884 s of wall time.

The fourth sweep is also on the final RTL. It runs on a ``tb_top`` build of
commit ``c198a8c``, made with the flags above and so without the coverage
counters. The RTL of that commit is that of ``b265dbf`` and its testbench is
that of ``89314dc``. The sweep covers seeds 5 to 20 of the twenty-seven tests,
every test on one seed before any test on the next, and seed 5 of the six
tests that passed it in the third sweep ran again:

.. code-block:: sh

   FIRST_SEED=5 LAST_SEED=20 SWEEP_JOBS=4 dv/seed_sweep.sh <build>/Vtb_top <logs>

Its first part holds 146 runs: seeds 5 to 9 of every test, and seed 10 of
11 of them. Every one of them passed. The longest took 424 s of wall time, on
a machine shared with layouts and a synthesis, and no run reached the CPU
limit. That part was stopped there, and its build was not kept.

The second part ran on a new build of the same commit with the same flags,
and took the seeds that had no result, seed 10 of the other 16 tests and then
seeds 11 to 20 of all twenty-seven, four runs at a time:

.. code-block:: sh

   FIRST_SEED=10 LAST_SEED=10 SWEEP_JOBS=4 dv/seed_sweep.sh <build>/Vtb_top <logs> <sixteen tests>
   FIRST_SEED=11 LAST_SEED=20 SWEEP_JOBS=4 dv/seed_sweep.sh <build>/Vtb_top <logs>

It holds 286 runs, and every one of them passed. The longest took 425 s of
wall time (``top_policy_exact`` seed 13), on a machine shared with two
layouts, a gate-level build and a CI run, and no run reached the CPU limit.

With seed 1 of every test passing in ``make test`` on that RTL, every
random top-level test has passed seeds 1 to 20 on the RTL of ``b265dbf``,
and none failed. That RTL lacks the fixes of design review rows M1, A1 and
Q1. On a ``tb_top`` build of ``b77fa5f``, which has the fixes of M1 and A1,
``top_amo_random``, ``top_amo_race_smoke`` and ``top_amo_smoke`` passed
seeds 2 to 6 (15 runs, built with the flags of the sweeps), and no other test was
swept on the fixed RTL. The seeds of each test and the sweep they ran in are these.

.. list-table::
   :header-rows: 1
   :widths: 30 17 17 12 24

   * - Test
     - Passed, third sweep
     - Passed, fourth sweep
     - Failed
     - Not run
   * - ``top_random_16core``
     - 2 to 5
     - 5 to 20
     - none
     - none
   * - ``top_random_hot``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_reset_under_traffic``
     - 2 to 5
     - 5 to 20
     - none
     - none
   * - ``top_amo_random``
     - 2 to 5
     - 5 to 20
     - none
     - none
   * - ``top_io_random``
     - 2 to 5
     - 5 to 20
     - none
     - none
   * - ``top_policy_hits``
     - 2 to 5
     - 5 to 20
     - none
     - none
   * - ``top_learn_halving_random``
     - 2 to 5
     - 5 to 20
     - none
     - none
   * - ``top_random_mix``
     - 1 to 4
     - 5 to 20
     - none
     - none
   * - ``top_hit_bandwidth``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_policy_exact``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_policy_verdict_128``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_reset_points``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_flush_traffic``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_uc4_partitions_stash``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_r9_partition_change``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_r7_final_flush``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_flush_under_traffic``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_reclaim_mask_change``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_maint_share``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_uc5_error_injection``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_io_cap``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_axi_errors``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_protocol_errors``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_ack_backpressure``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_mem_b_backpressure``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_io_ar_backpressure``
     - 2 to 4
     - 5 to 20
     - none
     - none
   * - ``top_snprsp_accept_bound``
     - 2 to 4
     - 5 to 20
     - none
     - none

Coverage
========

``make test`` builds every testbench with ``--coverage-line`` and
``--coverage-user``, and each passing test writes its counts to
``<build>/test/data``. ``make coverage`` merges that data with
``verilator_coverage`` and prints the figures of ``rtl/`` with
``dv/coverage/report.py``. It runs ``make test`` first only when the data
there was not written from the current sources, which it tells from a digest
of ``rtl/``, ``dv/``, the Verilator version and the flags that ``make test``
stores beside the data (the mutant and coverage scripts are left out of the
digest). In CI it follows ``make test`` and only reports.

The target is 90% of lines and of branches, and every declared cover point
hit. Lines excluded from the figures are listed with their reason in
``dv/coverage/exclusions.txt``. A cover point that is never hit stays
declared and is written down below with its reason.

``make coverage`` exits non-zero, and so fails CI, when a target is unmet:
lines or branches of ``rtl/`` under 90%, a declared cover point that no test
hit, or a test of ``make test`` with no result. A declared point is every
``cover property`` in ``rtl/`` and ``dv/tb/``, so one that no build counted
is missed too. The target also fails when an exclusion has no reason, when
there is no data, when a passing test wrote no data, when a line of the data
does not read, or when ``verilator_coverage`` fails. A test that failed stops
before it writes its data, so it is left out of the figures and the report
names it.

The figures count only what Verilator instruments, which is the statements
and branches of procedural code. A module built only of continuous
assignments, instances and constant functions has no counter, so it is not in
the figures, and its logic shows only through the modules it feeds. In the data of one ``top_smoke`` run, 19 files of
``rtl/nb_llc.f`` had no counter: five of the six packages (all but
``nb_ecc_pkg``), the eight macro stubs in ``rtl/asap7``, and
``nb_llc_slice``, ``nb_trk_cam``, ``nb_trk_find_first``, ``nb_data_array``,
``nb_entry_ecc`` and ``nb_io_port``.

The counters cost little. Against the run times of a plain build, a
top-level test took between 0.84 and 1.44 times the CPU time, and all of
them together about the same. The longest test (``top_scrub_errors``, about
190 s of CPU) took 604 s of wall time at ``JOBS=4`` on a loaded machine, and
more than 1,200 s in a CI run beside two layouts, a synthesis and a seed
sweep, where every top-level test took five to seven times its usual time.
``dv/run_tests.sh`` therefore stops a test at 1,200 s of CPU time
(``TEST_CPU_LIMIT``) and keeps a wall-clock limit of four hours
(``TEST_TIMEOUT``) only for a test that blocks without running. A hang that
still runs is caught sooner by the testbench's cycle watchdog.

Cover points
------------

Cover points are plain ``cover property`` statements, each a boolean or a
short ``##1`` sequence, because Verilator does not check the sequence
operators ``or``, ``within`` or ``[->N]``. Those visible at the ports are in
``dv/tb/nb_cover_mon.sv``, bound into ``tb_top``. Those that need the state a
pass reads are in the checker modules, built from the signals the checkers
already receive, so the unit testbenches that bind a checker count its
points too. A point counts as hit when any test hit it.

In ``nb_tag_pipe_chk`` a point is taken in the cycle a pass is in P4 and takes
effect, that is, it is not a waiting pass. "Others" are the holders other than
the requesting core, and "owner" is another core holding the line exclusively.

.. list-table:: Decision rows (``nb_tag_pipe_chk``)
   :header-rows: 1
   :widths: 42 58

   * - Point
     - Shows
   * - ``cp_read_shared_no_holder``
     - ReadShared with no other holder
   * - ``cp_read_shared_shared_holders``
     - ReadShared with sharers and no owner
   * - ``cp_read_shared_exclusive_owner``
     - ReadShared with an owner, which gets SnpShared
   * - ``cp_read_shared_llc_hit_no_holder``
     - ReadShared hit in the LLC with no other holder
   * - ``cp_read_unique_no_holder``
     - ReadUnique with no other holder
   * - ``cp_read_unique_shared_holders``
     - ReadUnique that invalidates sharers
   * - ``cp_read_unique_exclusive_owner``
     - ReadUnique that invalidates an owner
   * - ``cp_upgrade_in_presence_alone``
     - Upgrade from the only holder
   * - ``cp_upgrade_in_presence_with_sharers``
     - Upgrade that invalidates other sharers
   * - ``cp_upgrade_not_in_presence``
     - Upgrade handled as a ReadUnique after a race
   * - ``cp_atomic_llc_hit``, ``cp_atomic_llc_miss``
     - Atomic on an LLC hit and on a miss
   * - ``cp_atomic_with_holders``
     - Atomic on a line that L2s hold
   * - ``cp_writeback_stale``, ``cp_notice_stale``
     - WriteBack and EvictNotice from a core not in presence
   * - ``cp_writeback_hit_live``, ``cp_writeback_hit_dead``
     - WriteBack hit, live and with a dead flag
   * - ``cp_notice_hit_live``, ``cp_notice_hit_dead``
     - EvictNotice hit, live and with the dead hint
   * - ``cp_notice_miss_live``
     - EvictNotice miss without a dead flag
   * - ``cp_dead_hint_line_already_victimized``
     - Dead EvictNotice that misses in the LLC (corner case)
   * - ``cp_writeback_miss_live_allocates``
     - Live WriteBack miss that allocates
   * - ``cp_writeback_miss_live_bypasses``
     - Live WriteBack miss without a candidate
   * - ``cp_writeback_dirty_miss_dead_allocates``
     - Dead dirty WriteBack miss into an allowed invalid way
   * - ``cp_writeback_dirty_miss_dead_to_memory``
     - Dead dirty WriteBack miss sent to memory
   * - ``cp_writeback_clean_miss_dead_dropped``
     - Dead clean WriteBack miss dropped
   * - ``cp_writeback_allocates_over_valid_victim``
     - WriteBack allocation that replaces a valid line

.. list-table:: Other internal points
   :header-rows: 1
   :widths: 42 58

   * - Point
     - Shows
   * - ``cp_read_forwarded_from_wbb``
     - P1 grants a read a forward from a WBB
   * - ``cp_miss_on_line_dirty_in_wbb``
     - A read's plan keeps a forward from a WBB (corner case)
   * - ``cp_pass_waits_on_busy_way``
     - A pass waits because every candidate way is busy
   * - ``cp_snoop_filter_victim_back_invalidated``
     - An SF victim becomes a back-invalidation with snoop targets
   * - ``cp_stash_to_owned_line``, ``cp_stash_llc_miss``
     - Stash to a line an L2 holds exclusively, and a stash that misses
   * - ``cp_io_write_without_stash_llc_hit``
     - I/O write without the hint updating an LLC copy
   * - ``cp_io_read_with_holders``
     - I/O read of a line that L2s hold
   * - ``cp_range_clean``, ``cp_range_clean_invalidate``
     - Range maintenance passes
   * - ``cp_setway_clean``, ``cp_setway_clean_invalidate``
     - Set/way maintenance passes
   * - ``cp_reclaim_walk_step``, ``cp_reclaim_walk_evicts_line``
     - A reclaim walk step, and one that removes a line
   * - ``cp_flush_step_beside_core_request``
     - A flush step in P4 while a core request issues (flush under traffic)
   * - ``cp_flush_step_cleans_dirty_line``
     - A flush step on a dirty line
   * - ``cp_drain_waits_for_write`` (``nb_maint_chk``)
     - A maintenance job ends after its drain waited for a write-pending-table
       entry
   * - ``cp_scrub_pass``
     - A patrol scrub pass
   * - ``cp_halving_with_its_increment`` (``nb_learn_chk``)
     - A sample eviction that wraps the count, so the halving meets its own
       increment (corner case)
   * - ``cp_event_while_verdict_computed``
     - A learning event in the cycle after a halving
   * - ``cp_sample_read_hit_counted``
     - A sample-set read hit on a class below C4
   * - ``cp_class_declared_dead``
     - A class found dead
   * - ``cp_verdict_published``
     - A verdict pulse from the learning block
   * - ``cp_atomic_ahead_of_upgrade``, ``cp_upgrade_ahead_of_atomic``
       (``nb_trackers_chk``)
     - An atomic and an Upgrade of one line chained, in each order (corner
       case)
   * - ``cp_stash_to_modified_line``
     - A stash tracker gets dirty data from a snooped L2 (corner case)
   * - ``cp_snoop_answer_from_eviction_buffer``
     - An owner answers a SnpShared with data and ``final_shared`` clear
   * - ``cp_four_trackers_wait_on_lines``
     - Four trackers blocked behind others at once
   * - ``cp_all_mshrs_taken``
     - No MSHR free
   * - ``cp_reset_with_mshrs_nearly_full``
     - A reset with at most 8 MSHRs free in the cycle before it
   * - unnamed, on ``req_overflow`` (``nb_ingress_chk``)
     - A REQ without a credit, dropped and logged
   * - ``cp_protocol_errors_same_cycle`` (``nb_regs_chk``)
     - Two protocol errors reach the register block in one cycle
   * - ``cp_io_errors_same_cycle`` (``nb_regs_chk``)
     - Two I/O errors reach the register block in one cycle

.. list-table:: Port points (``nb_cover_mon``)
   :header-rows: 1
   :widths: 42 58

   * - Point
     - Shows
   * - ``cp_dat_grant_shared``, ``cp_dat_grant_exclusive``,
       ``cp_dat_grant_modified``
     - DAT granting S, E and M
   * - ``cp_dat_read_hit_c4``
     - A read served from the LLC
   * - ``cp_upgrade_grant``, ``cp_upgrade_grant_dirty``
     - UpgradeGrant, and one that reports a dirty LLC copy
   * - ``cp_request_error_answer``
     - RSP error for a bad request
   * - ``cp_snoop_shared``, ``cp_snoop_invalidate_by_request``,
       ``cp_back_invalidation_snoop``
     - SnpShared, SnpInvalidate from an MSHR and from a WBB
   * - ``cp_snoop_answer_dirty_data``
     - A snoop answer with dirty data
   * - ``cp_notice_crosses_back_invalidation``
     - A back-invalidation snoop reaches a core whose EvictNotice for the
       line has been accepted and not yet acknowledged (corner case)
   * - ``cp_writeback_crosses_back_invalidation``
     - The same for a WriteBack
   * - ``cp_eviction_crosses_request_snoop``
     - The same for a request's SnpInvalidate
   * - ``cp_atomic_add`` to ``cp_atomic_unsigned_max``
     - Each of the seven atomic operations
   * - ``cp_atomic_32_bit``, ``cp_atomic_64_bit``, ``cp_atomic_result``
     - Both sizes, and an atomic result on DAT
   * - ``cp_io_write_with_stash``, ``cp_io_write_without_stash``,
       ``cp_io_write_partial_beat``, ``cp_io_read``
     - I/O writes with and without the hint, a partial beat, a read
   * - ``cp_io_write_slverr``, ``cp_io_read_slverr``
     - SLVERR on each direction
   * - ``cp_io_writes_share_an_id``
     - A write accepted while another of its AWID is open
   * - ``cp_memory_read_error``, ``cp_memory_write_error``
     - ``rresp`` or ``bresp`` not OKAY
   * - ``cp_memory_write_poisoned``, ``cp_dat_poisoned``
     - Poison on W and on DAT
   * - ``cp_error_logged_data_ce`` to ``cp_error_logged_io``
     - One point per error kind: an APB read of its counter returns a
       non-zero count
   * - ``cp_interrupt_raised``
     - ``slice_irq`` high
   * - ``cp_verdict_pulse``, ``cp_verdict_pulse_with_dead_class``
     - A verdict publication, and one with a dead class
   * - ``cp_verdict_pulse_during_eviction``
     - A pulse in the cycle a WB flit is accepted
   * - ``cp_way_mask_write_under_traffic``, ``cp_limit_write_under_traffic``
     - A mask or limit write while core reads are open
   * - ``cp_reclaim_walk_seen_running``
     - A status read shows ``RECLAIM_BUSY``
   * - ``cp_core_request_while_flush_runs``,
       ``cp_writeback_while_flush_runs``
     - A REQ, or a dirty WriteBack, accepted between the full flush command
       and the first status read without ``FLUSH_BUSY``
   * - ``cp_<channel>_backpressure_held``
     - For each of REQ, WB, SNPRSP, ACK, SNP, RSP, DAT, the five memory
       channels and the five I/O channels: valid held with ready low for two
       cycles, then the transfer
   * - ``cp_reset_with_reads_in_flight``
     - A reset while core reads are open
   * - ``cp_reset_with_axi_burst_half_done``
     - A reset between the two beats of a memory burst
   * - ``cp_reset_with_memory_and_io_busy``
     - A reset with memory reads, memory writes, I/O reads and I/O writes
       all open
   * - ``cp_reset_during_init_walk``
     - A reset before the walk of the previous one ended
   * - ``cp_request_held_through_walk``
     - A REQ presented during the walk and taken as it ends
   * - ``cp_dat_eight_beats_back_to_back``
     - Eight DAT beats in consecutive cycles
   * - ``cp_memory_read_sixteen_beats_back_to_back``
     - Sixteen R beats in consecutive cycles

Results
-------

The figures below come from the data that ``make test`` wrote in the last
run of ``.ci/run`` on a clean clone (commit ``89314dc``), merged by
``dv/coverage/report.py`` as ``make coverage`` does. The one known failure of
that run (``top_fwd_stale_wbb``) wrote no coverage data and is left out.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Figure
     - Measured (``make coverage``)
     - Target
     - Status
   * - Lines of ``rtl/``
     - 3,328 of 3,364 (98.9%)
     - 90%
     - met
   * - Branches of ``rtl/``
     - 1,193 of 1,212 (98.4%)
     - 90%
     - met
   * - Cover points
     - 135 of 135
     - all
     - met

In an earlier run (commit ``8a7c780``), where ``top_protocol_errors``
missed its credit race and wrote no data, the figures were 98.7% of lines,
97.8% of branches and 134 of 135 points, the missing one being the REQ without
a credit in ``nb_ingress_chk``. ``cp_dynamic_shift_above_eight``
is no longer declared, because it cannot be reached and is now an assertion
(see `Assertions in place of cover points`_).

``cp_upgrade_grant_dirty`` is hit only by ``top_upgrade_grant_dirty``, which
sets the dirty bit of an LLC copy beside a sharer through the backdoor,
because no port traffic leads to that state. Every flow that makes an LLC copy
dirty (WriteBack, back-invalidation data, atomic, I/O write) leaves the line
with no holder, the first reader then gets E or M and the copy turns clean,
and the copy of a line with an owner is clean. Sharers come only from an
owner, so they never meet a dirty copy.

``cp_ack_backpressure_held`` is hit only by ``top_reset_ports_first_cycle``
and ``top_ack_backpressure``, each of which presents a CompAck during the
initialization walk that the slice holds until the walk ends. Under traffic
the slice never holds ACK ready low. In the run behind these figures
``top_ack_backpressure`` counted 4,119 CompAcks under hit traffic and no
cycle with ACK ready low.

The reset points are sampled in their form ``(rst_n && ...) ##1 !rst_n``, so
the power-on reset does not hit them.

Assertions in place of cover points
-----------------------------------

A state that the design can never reach is no cover point. We write what the
design does instead as a concurrent assertion in the unit's bound checker,
and check that the assertion can fail by running a one-line fault, applied
to a copy of ``rtl/``, in a test that reaches it.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Assertion
     - Why
     - Fault on a copy, and the run that fails
   * - ``nb_learn_chk``: a verdict's threshold shift n is at most 8. It
       replaces ``cp_dynamic_shift_above_eight`` (n of 9 or 10) and the
       older bound of 10.
     - The counters halve after every 128th sample eviction, so S is below
       256 at every verdict and n is at most 7 while E_c(4) is not zero.
       With E_c(4) zero n is 8, and ``STATIC_N`` is clamped to 8. Any n of
       8 or more gives the same verdict, because no E counter exceeds 255,
       so ``top_learn_shift_limit`` checks the verdicts at n = 8 in both
       modes.
     - ``NoHitShift`` of ``nb_learn`` set to 9. ``tb_learn`` and
       ``tb_verdict`` on seed 1 both stop on "threshold shift above 8".
   * - ``nb_mem_port_chk``: BREADY is low only in the first cycle after
       reset. It replaces ``cp_mem_b_backpressure_held``.
     - The write side takes a B in every cycle, and a failed B goes to the
       error log on its own line without holding B back.
     - ``slice_mem_bready`` of ``nb_mem_wr`` dropped for a cycle after every
       B. ``tb_mem_port`` on seed 1 stops on "BREADY low after the first
       cycle out of reset".

``top_axi_errors`` still answers two bypassed WriteBacks in consecutive
cycles, SLVERR first, and fails if the second B waited on BREADY.

Mutants
=======

The mutants are deliberate test bugs. ``dv/mutants/table.tsv`` holds 34
one-line faults, drawn with shuf by ``dv/mutants/draw.py``, half of them in
control lines. M01 to M20 come from the data array, RAM wrappers, ECC, line
buffer, memory port and egress, M21 to M30 from the trackers, tag pipeline,
maintenance, ingress and I/O port, and M31 to M36 (a later draw, one row per
file) from the atomic modify step and ALU, the partitions, the register file
and the learning units. Each row names its test, a unit testbench where the
unit has one and otherwise one top-level test with its seed.

Row M28 (a fault in the snapshot of the maintenance drain) left the table
when the drain was rewritten to wait for every write planned at its start,
because its line is gone. Row M07 (the clear of the memory port's write
error event on its acknowledge) left it for the same reason when each AXI
error got its own line to the register block.

``make mutants`` applies every row to a copy of the tree and fails unless
each one is killed, proved equivalent by eqy, waived, or listed in
``dv/mutants/open.tsv`` as a survivor that still owes a test. None is listed
there. The top-level rows start from the ``tb_top`` build of ``make test``
when it was made from the same sources and flags, and recompile only the C++
files their fault changes. A build killed by a signal is started again, and a
build error or time-out is never a kill.

In CI the run starts beside ``make test``
(``MUTANT_ARGS=--wait-test-build``). The unit rows start at once, their
builds niced so that they do not hold up the top-level build of
``make test``, and the tb_top rows start when that build is done, sharing
the cores with its tests, up to four builds at once (``MUTANT_TOP_JOBS=4``).
Most tb_top rows then recompile one or two design files (M21, M22 and M24 in
a run beside ``make test``), so most of their build is the Verilator pass.
M25 changes a header Verilator generates, so its build compiles all of
tb_top again, about 750 objects. Such a build compiles on up to ``JOBS``
jobs, one for every 20 files and every 1.5 GB of available memory, instead
of two. Verilator's runtime objects are taken from the baseline too, because
the generated makefiles differ only in the folder Verilator ran in. Mutant
builds are the kernel's first choice when memory runs out, because a killed
build is started again, but a killed test fails the run.

The outcomes below are those of ``make mutants`` in the CI run of ``89314dc``
on a clean clone (33 killed, 1 equivalent, 2 waived, 1,290 s). The result
column of the table was written with ``run.py --record-from`` from an earlier
run on a loaded machine, which gave the same outcome for every row.

.. list-table::
   :header-rows: 1
   :widths: 34 24 42

   * - Rows
     - Test
     - Outcome
   * - M01, M02, M03, M09, M13, M14
     - ``tb_data_array``
     - killed
   * - M04, M12, M16, M18
     - ``tb_mem_port``
     - killed
   * - M05, M08
     - ``tb_egress``
     - killed
   * - M06
     - ``tb_ram``
     - killed
   * - M11, M17, M20
     - ``tb_line_buf``
     - killed
   * - M23, M26, M27
     - ``tb_tag_pipe``
     - killed
   * - M29
     - ``tb_trackers``
     - killed
   * - M21
     - ``top_flush_smoke``
     - killed (the full flush never reports done)
   * - M22
     - ``top_random_16core``
     - killed (``a_head_retires`` of the tracker checker, whose limit has
       since moved, unchanged, to ``nb_head_watchdog``. M22 has not run
       against the watchdog)
   * - M24
     - ``top_maint_smoke``
     - killed
   * - M25
     - ``top_io_smoke``
     - killed
   * - M10, M15
     - ``tb_mem_port``
     - survived, waived
   * - M19
     - eqy
     - proved equivalent (14 s)
   * - M30
     - ``top_io_cap``
     - killed (the I/O slot checker)
   * - M31
     - ``top_amo_ops``
     - killed (the line buffer checker)
   * - M32
     - ``tb_part``
     - killed
   * - M33
     - ``top_amo_ops``
     - killed (the atomic ALU latency assertion)
   * - M34
     - ``top_registers``
     - killed
   * - M35
     - ``tb_learn``
     - killed
   * - M36
     - ``tb_learn_regs``
     - killed

M10 and M15 are waived in ``dv/mutants/waivers.tsv``, because no legal
stimulus can tell them from the design. M19 turns ``>`` into ``>=`` in the
write cap clamp of ``nb_mem_port``, which gives ``CapLimit`` either way when
the register equals ``CapLimit``. eqy proves it equivalent with the
submodules of ``nb_mem_port`` kept as black boxes (``dv/mutants/equiv.py
M19``), and ``make mutants`` reruns that proof every time.

Three rows name a different test than the draw gave them, each because the
drawn test never reaches what the line drives. M25 names ``top_io_smoke``,
the I/O test that reads ``NB_ERR_IO``. M21 (no spare WBB for a flush pass)
survived ``top_maint_smoke``, whose flushes meet no dirty LLC line, and names
``top_flush_smoke``. M30 (one I/O slot above ``IO_CAP``) survived
``top_io_random``, which never lowers the cap, and names ``top_io_cap``, a
test that runs four I/O streams at a cap of two and counts the cycles at and
above the cap. M21's statement moved when the walks gained their queue, and
the nearest identical line had become the set/way pass, so its line number
was moved to the flush pass again. M33 (the first valid of the atomic ALU
reset to one) survived until the modify checker gained an assertion that
every ALU result follows its beat by three cycles.
