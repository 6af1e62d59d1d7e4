##############
Physical flow
##############

The slice is built with the stock OpenROAD flow (ORFS) on the ASAP7 PDK, from
one design config (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). Two builds use them. ``make synth`` synthesizes the
full 2 MiB slice (``LLC_SETS=2048``) and times it at the slow corner.
``make pnr`` lays out the units listed in ``syn/units.txt``, one at a time,
each with its parameters of the 256 KiB slice (``LLC_SETS=256``, snoop filter
scaled with it), and the data array as one bank. The 256 KiB slice as a
whole is not laid out (see Layout below). The full and the 256 KiB slice differ only in ``LLC_SETS``. Every array that shrinks with it is held in macros, so the
logic differs only in the tiling around them.

Running the flow
================

Both targets need ORFS at ``$FLOW_HOME`` (``/opt/orfs/flow`` when unset). They
run the tools under ``nice -n 10`` with ``NUM_CORES=4`` and write everything
to ``build/syn/``.

.. code-block:: text

   make synth                # full size, synthesis and slow-corner timing
   make -C syn synth SYNTH_SETS=256   # the same at 256 KiB, in synth_256/
   make pnr                  # units of syn/units.txt, to routed layouts
   make -C syn remainder     # tag pipeline and tracker file beside their parts
   make gate                 # routed nb_learn_regs against its RTL in Icarus
   make gate-slice           # synthesized 256 KiB slice from X, in Icarus
   make gate-slice-test      # top_smoke on the same netlist, in Verilator
   make -C syn unit UNIT=nb_issue_arb \
        UNIT_FILES="rtl/nb_pkg.sv rtl/nb_issue_arb.sv"

=============================  ==============================================
Under ``build/syn/``           Contents
=============================  ==============================================
``synth/``                     ORFS work area of ``make synth``
``synth/synth_report.txt``     slack per corner, worst paths, cell and macro
                               counts by unit, inferred memories
``synth/*_summary.txt``        what ``syn/summary.py`` prints from the report
``unit/<name>/``               one out-of-context unit run, with
                               ``pnr_report.txt`` after routing (unrouted
                               nets, router DRC count, area, run time)
``pnr_<name>.log``             flow output of one unit of ``make pnr``
=============================  ==============================================

The ``unit`` target in ``syn/Makefile`` synthesizes and times any module out
of context with the same config and SDC. ``UNIT_PARAMS`` sets its parameters
(``"DEPTH 512 WIDTH 835"``), ``UNIT_TAG`` names the run, and
``UNIT_STAGE=finish`` carries it on to a routed layout.

What the config does
====================

=================================  ==========================================
Setting                            Purpose
=================================  ==========================================
``VERILOG_FILES``                  files of ``rtl/nb_llc.f``, plus the macro
                                   blackboxes in ``rtl/asap7/`` if the list
                                   does not name them
``VERILOG_TOP_PARAMS``             ``LLC_SETS`` from the make variable
``VERILOG_DEFINES``                ``SYNTHESIS``, which selects the macro
                                   tiling in the RAM wrappers
``SYNTH_HDL_FRONTEND = slang``     SystemVerilog front end
``SYNTH_ARGS = -noabc``            the flow maps with its own ABC script later
``ADDER_MAP_FILE`` (empty)         adders are left to ABC
``SYNTH_HIERARCHICAL = 1``         ABC maps each kept module on its own,
                                   since a flat run of the slice stayed in
                                   ABC for hours
``ADDITIONAL_LEFS``, ``_LIBS``     every fakeram and fakeregfile macro the
                                   wrappers can tile with
``CORNER = WC``                    synthesis maps against the slow libraries
``CORNERS = WC BC``                timing at slow and fast corners
``WC_``, ``BC_LIB_FILES``          the corner's cell libraries, then the macro
                                   libraries
``MACRO_PLACE_HALO = 2 2``         matches the halo of the platform's macro
                                   power grid
``GDS_ALLOW_EMPTY = fake.*``       the fake macros have no GDS
``CORE_UTILIZATION = 40``          floorplan sized from cell and macro area,
                                   except for units whose pins do not fit
                                   the edge of that die (10 for
                                   ``nb_scrub``, and the parts below), and
                                   50 with an aspect of 1.45 and its own
                                   macro placement for ``nb_ram_sp_staged``,
                                   and 30 with its own macro placement for
                                   ``nb_line_buf``
``PLACE_DENSITY = 0.55``           leaves room for the macro halos
=================================  ==========================================

The macro Liberty views have one corner, so they join both cell corners. They
are listed after the cell libraries because the first library read sets the
SDC units, and the macro views are in nanoseconds.

The flow refuses any inferred memory over 4,096 bits (``SYNTH_MEMORY_MAX_BITS``
at its default). The RAM wrappers keep arrays up to that size in flops and
tile anything larger with macros, so an array over the limit is a finding in
the RTL, never a setting to raise.

Constraints
===========

One clock, ``core_clock`` on ``clk``, has a period of 3,000 ps. Setup keeps
60 ps of uncertainty and hold keeps 20 ps. Every data port has a maximum delay
of 900 ps (30% of the cycle for the block on the far side) and a minimum
delay of 20 ps, on inputs and outputs alike. Inputs are driven by a
``BUFx2`` and outputs carry 2 fF.

The port delays count from the clock at one of our own flops, given to
``set_input_delay`` and ``set_output_delay`` as ``-reference_pin`` (the clock
pin of the first register that ``all_registers`` returns). The block on the
far side of a port sits on the same balanced clock tree, so its flops see the
clock when ours do. Before CTS the clock is ideal and that pin sees it at
0 ps, and after CTS the port delays move with the propagated tree.

We first used a virtual clock with a fixed source latency of 300 ps, the
insertion delay expected of the slice. The first unit layout (``nb_maint``,
969 flops) built a far shorter tree, so every output failed hold at the fast
corner by about 250 ps, and CTS stopped at its buffer limit after 1,279 hold
buffers. Against the clock at the port instead, every input would fail hold
by the whole insertion delay of our own tree. The layout report prints the
measured insertion delay.

=================================  ==========================================
Exception                          Reason
=================================  ==========================================
false path from ``rst_n``          the port reaches only the asynchronous
                                   clear of ``nb_rst_sync``, which releases
                                   two clock edges later. The synchronized
                                   reset is timed for recovery and removal.
=================================  ==========================================

The SDC has no ``current_design``, so out-of-context unit runs can read it.
The false path applies only when the top is ``nb_llc_slice``. In a unit run
``rst_n`` is the synchronized reset, so it keeps the port delays and its
recovery and removal are timed like those of any input.

Before placement the synchronized reset is a single unbuffered net to every
flop. The synthesis report therefore times data pins only and leaves recovery
and removal to the layout. ABC buffers only the logic it maps, so a net from a
port, a flop or a gate straight to many macro pins is also unbuffered until
placement, and a pre-layout path through it looks much slower than it will
be. The report's full worst path lists fanout, which shows these cases.

Macros
======

``nb_ram_sp`` (single port) and ``nb_ram_1r1w`` (one read, one write) hold
every RAM. An array of at most 4,096 bits stays in flops. A larger
single-port array is cut into tiles of 64, 128 or 256 rows, each a row of
256-bit macros followed by narrow ones for the remaining bits. A 1R1W array
uses the smallest register-file macro that holds its depth. The counts below
were measured by synthesizing each wrapper alone at the slice's sizes with
``make -C syn unit``. Every array mapped to macros and none inferred a memory.

.. list-table:: Macros per bank (tag, SF and data) or per array (line buffers)
   :header-rows: 1

   * - Array
     - Full size
     - Macros
     - 256 KiB
     - Macros
   * - LLC tag rows
     - 512 x 835
     - 6 fakeram7_256x256, 6 fakeram7_256x32
     - 64 x 835
     - 3 fakeram7_64x256, 3 fakeram7_64x28
   * - SF rows
     - 1024 x 711
     - 8 fakeram7_256x256, 28 fakeram7_256x32
     - 128 x 711
     - 12 fakeram7_128x64
   * - Data rows
     - 16384 x 288
     - 64 fakeram7_256x256, 64 fakeram7_256x32
     - 2048 x 288
     - 8 fakeram7_256x256, 8 fakeram7_256x32
   * - MSHR line buffer
     - 96 x 256
     - 4 fakeregfile_128x64
     - 96 x 256
     - 4 fakeregfile_128x64
   * - WBB line buffers (two)
     - 32 x 256
     - 6 fakeregfile_32x46 each
     - 32 x 256
     - 6 fakeregfile_32x46 each

With four banks these arrays take 720 macros at full size and 152 at
256 KiB. The staging RAM of the I/O port (13 macros) and the operand store of
the modify step (three fakeregfile_64x64) bring the slice to 736 and 168,
which is what ``make synth`` and ``make -C syn synth SYNTH_SETS=256`` count
on the final RTL. The line buffers keep
the poison bit of each beat in a separate 1-bit array, which stays in flops.
We also ran the line-buffer wrapper at 257 bits, the width with poison
included, and it needs one more column (5 and 6 macros).

Results
=======

Slack is in picoseconds. Setup is reported at the slow corner (WC) and hold at
both. Hold before CTS is given for completeness only, because the flow fixes
hold after the clock tree is built. ``syn/summary.py`` prints the cell, flop
and macro counts, the worst slack and the ten worst paths with their units
from each report, and fails on a missing report or a line it cannot parse.

Project targets
---------------

=================  ==========================================================
Target             Outcome
=================  ==========================================================
``make synth``     finished in 40 to 81 minutes with ``NUM_CORES=4`` and
                   ``SYNTH_HIERARCHICAL=1``, peaking at 4.9 GB, the longer
                   times on a machine busy with simulation builds. See the
                   full-size slice below. An earlier run on a machine loaded
                   with simulation builds took about seven hours, and a flat
                   run sat in ABC technology mapping for hours, because ABC
                   mapped the whole slice as one module.
256 KiB synthesis  finished in all six runs of the 256 KiB table below
                   (``make -C syn synth SYNTH_SETS=256``), in 18 to 62
                   minutes where the time is given, and in the two runs
                   before the line tag that are kept after it.
``make pnr``       unit layouts, see Layout below.
=================  ==========================================================

The full-size slice
-------------------

Every figure here comes from ``make synth`` (WC corner, before placement).
The table gives the runs in order, each on the RTL named.

.. list-table:: Full-size slice, WC corner before placement (slack in ps)
   :header-rows: 1

   * - RTL
     - Cells
     - Flops
     - Macros
     - Setup WNS
     - Failing endpoints
     - Run time
   * - before the ``sf_line_q`` fix
     - 879,731
     - 97,178
     - 733
     - -185,859.0
     - 504
     - about 7 h (loaded machine)
   * - walk queue, retirement beside a squashed lookup
     - 892,426
     - 99,338
     - 733
     - -15.0
     - 154
     - 48 min
   * - retirement pick steered by the P1 squash
     - 893,476
     - 99,338
     - 733
     - 278.2 (port), 393.3 (register)
     - 0
     - 40 min
   * - payload store, nb_decide_special, P0 arbiter change
     - 791,026
     - 91,595
     - 736
     - 312.8 (port), 357.6 (register)
     - 0
     - 81 min (machine loaded)
   * - error-log fixes, APB answered from a copy of the synchronized reset
     - 776,477
     - 91,509
     - 736
     - -162,832.3
     - 1,894
     - 49 min
   * - APB answered from a self-holding copy of the synchronized reset
     - 776,686
     - 91,510
     - 736
     - 334.5 (port), 383.0 (register)
     - 0
     - 68 min (machine loaded)
   * - W beats from the AW's presentation, first error by kind code
     - 775,921
     - 91,503
     - 736
     - 357.7 (port), 347.8 (register)
     - 0
     - 49 min (machine loaded)
   * - line-buffer writes in rotation, with wants from the ingress
     - 771,375
     - 91,515
     - 736
     - 254.5 (port), 331.0 (register)
     - 0
     - 53 min (machine loaded)
   * - atomics under a damaged mark read both beats, no spare for a WBB's
       data pass, limit test at a recount commit
     - 771,548
     - 91,516
     - 736
     - 280.1 (port), 297.2 (register)
     - 0
     - 17 min (NUM_CORES=3, beside three layouts)

In the first run every failing endpoint was a flop of ``sf_line_q`` in
``u_maint``. That register sat in an asynchronous-reset block without a reset
value, so synthesis held it while reset was asserted and the synchronized reset
(fanout about 97,000, unbuffered before placement) reached its data pins. The
register now has a block of its own without reset (``rtl/nb_maint.sv``).

The second run failed by 15 ps from the P1 CAM line (``pipe_trk_cam_line_p1``)
to the successor flags of the tracker table. The line went through the CAM,
the P1 outcome in the tag pipeline, the squash that gates the retirement
candidates, the round-robin retirement pick and the wake-up of the successor.
The retirement pick now runs twice in parallel from one pointer, once without
the trackers of P1's line and once with every candidate, and the squash only
selects between the two results (``rtl/nb_trk_rr_pick_late.sv``). The pick
order is unchanged, and the third run has no failing endpoint. Its worst
register path runs from the partition event register of P4 to the successor
flags (``u_tag_pipe/u_part/event_q`` to ``u_trk/u_table/succ``), and its
worst path is the port path from ``l2_slice_snprsp_msg`` to
``slice_l2_snprsp_ready``. Hold before CTS is -0.6 ps at WC and -26.2 ps at
BC, with 74,817 endpoints short at BC, which the layout's hold repair is
there to fix.

The fourth run has the payload store of the tracker file, the split of
``nb_decide`` and the P0 arbiter change. It has no failing endpoint either.
Its worst register path again runs from the P1 CAM line to the successor flags
(``pipe_trk_cam_line_p1`` to ``u_trk/u_table/succ``), now with 357.6 ps to
spare, and its worst path is the same port path as before. The error-log
fixes and the copy of the synchronized reset that feeds the register ports
came after it. Hold before CTS is 0.6 ps at WC and -22.9 ps at BC.

The fifth run fails 1,894 endpoints by up to 162,832.3 ps, all of them in
``u_learn_regs``, ``u_regs`` and ``u_maint`` or on ports, and all starting at
the flop that gates the APB answer. That flop was a plain copy of the
synchronizer's second stage, kept in an instance of its own so that it would
drive only the register ports. Synthesis flattened the two small instances
into ``u_rst_sync`` and merged the identical flops, so the gate hung on the
clear net of every flop in the slice, which is unbuffered before placement
(the same effect as ``sf_line_q`` in the first run).

The copy now holds itself set (its input is the first stage OR its own
output), so it rises on the same edge as the clearing stage but is a
different function, and no merge of equal flops can join the two.
``nb_rst_sync_chk`` asserts that both stages are equal at every edge after
reset. The sixth run is on that RTL and has no failing endpoint. Its worst
path is the port path from ``l2_slice_snprsp_msg`` to
``slice_l2_snprsp_ready`` (334.5 ps), and its worst register path runs from
the partition event register of P4 to the successor flags of the tracker
table (``u_tag_pipe/u_part/event_q`` to ``u_trk/u_table/succ_valid``, 383.0
ps). Hold before CTS is 0.6 ps at WC and -22.9 ps at BC, with 74,970
endpoints short at BC, left to the layout's hold repair. Yosys peaked at
1.8 GB and the timing step at 3.1 GB.

The seventh run is on the RTL of commit ``f769292``. The memory port
now loads a write into its W queue when the AW register loads, not when the
AW is taken, and the registers pick the first error of a cycle by its kind
code. Neither touches the worst paths. The worst path is now a register path
from the partition event register of P4 to the pass requests of the tracker
table (``u_tag_pipe/u_part/event_q`` to ``u_trk/u_table/pass_req``, 347.8
ps), and the worst port path has 357.7 ps. Hold before CTS is -0.1 ps at WC
and -25.9 ps at BC, with 74,972 endpoints short at BC, again left to the
layout's hold repair. The whole flow peaked at 4.3 GB.

The eighth run is on the RTL of ``b265dbf``, in which the line buffers
rotate their write priority and the ingress shows the line buffer every beat
that wants an array. The worst path is again the port path from
``l2_slice_snprsp_msg`` to ``slice_l2_snprsp_ready``, now through the wants
and the rotation of the write arbitration, with 254.5 ps to spare. The worst
register path runs from the partition event register of P4 to the successor
flags of the tracker table (``u_tag_pipe/u_part/event_q`` to
``u_trk/u_table/succ``, 331.0 ps). Hold before CTS is -0.1 ps at WC and
-25.9 ps at BC, with 74,972 endpoints short at BC.

The ninth run is on the final RTL (commit ``55edead``), with the fixes of
design review rows M1, A1 and Q1. The worst path is the same port path,
with 280.1 ps.
The worst register path now starts at the partition unit's shadow event
register, because a pass in P3 at a recount commit compares against the
recounted count (``u_tag_pipe/u_part/shadow_event_q`` through
``part_at_limit_p4`` to ``u_trk/u_table/pass_req``, 297.2 ps). Hold before
CTS is again -0.1 ps at WC and -25.9 ps at BC, with 74,972 endpoints short
at BC. The 256 KiB slice was not synthesized again on this RTL.

The tenth run is on the final RTL (the ``rtl/`` of ``ed4c812``, synthesized
at ``d2ec3ad``), with the fixes of design review rows MR1 to MR3, A2 and P1,
the exact old-value redirect and the CAM's head pick in the tracker file.
No setup endpoint fails at WC. The worst path is the same port path, with
279.4 ps, and the worst register path again starts at the partition unit's
shadow event register (``u_tag_pipe/u_part/shadow_event_q`` to
``u_trk/u_table/succ``, 497.4 ps). Hold before CTS is +0.6 ps at WC and
-23.0 ps at BC, with 74,716 endpoints short at BC, left to the layout's hold
repair. It has 771,928 cells, 91,550 flops and 736 macros, and took
38.5 minutes (``NUM_CORES=3``) beside a CI run, a layout and a gate-level
build.

The eleventh run is on the ``rtl/`` of ``43eca02`` (synthesized at
``a17f367``), with one error line per source in the tracker file and the
memory port and the beat order of I/O bursts. No setup
endpoint fails at WC. The worst path is the same port path, with 319.3 ps,
and the worst register path again runs from the partition unit's shadow
event register to the successor flags of the tracker table (466.7 ps). Hold
before CTS is +0.6 ps at WC and -22.0 ps at BC, with 74,972 endpoints short
at BC. It has 772,537 cells (175,323 in the tracker file), 91,555 flops and
736 macros, and took 63.9 minutes beside the 256 KiB run, layouts and a
seed sweep.

The twelfth run is on the final RTL (synthesized at ``1793327``), in which
an I/O write line waits only until the line before it has taken effect. No
setup endpoint fails at WC. The worst path is the same port path, with
319.3 ps, and the worst register path runs from the P1 CAM line to the
successor flags of the tracker table (488.7 ps). No endpoint of the I/O port
is among the 200 worst, which end at 513.2 ps. Hold before CTS is +0.6 ps at
WC and -23.1 ps at BC, with 74,972 endpoints short at BC, the worst of them
``io_slice_wdata`` into the I/O staging macros. It has 772,732 cells
(20,927 in the I/O port), 91,593 flops and 736 macros, and took
25.9 minutes and 4.3 GB beside a layout and simulation builds.

The unit table below is from the sixth run, with the fourth beside it.

================  =========  ========  ======  ===========
Unit              Cells      Flops     Macros  Fourth run
================  =========  ========  ======  ===========
u_data_array      241,903    27,664    512     241,687
u_trk             176,899    17,233    0       190,282
u_tag_pipe        112,498    7,685     192     112,802
u_mem_port        43,177     7,119     0       43,330
u_egress          41,468     8,275     0       41,510
u_modify          33,248     6,036     3       33,377
u_line_buf        32,617     2,915     16      33,010
u_ingress         29,880     6,465     0       30,112
u_io              20,356     3,604     13      20,316
u_arb             12,138     56        0       11,971
u_learn           10,929     1,484     0       10,930
u_regs            9,888      1,096     0       9,983
u_maint           5,972      1,115     0       6,014
u_learn_regs      4,606      710       0       4,603
u_scrub           50         50        0       50
top and others    1,057      3         0       1,049
================  =========  ========  ======  ===========

The 256 KiB slice
-----------------

Every figure in this section was measured with
``make -C syn synth SYNTH_SETS=256`` (``NUM_CORES=2`` for the first two
rows and the last, 3 or 4 for the others). We ran it twice on the RTL that
carries the line tag with every data-bank request. The first run took that RTL as it
was, and the second took it with the victim-entry change described below.
The third row adds the payload store, the walk queue, the retirement changes
and the self-holding APB reset copy, the fourth the memory port and
first-error changes, and the fifth the line-buffer write rotation. The
sixth is the final RTL again, synthesized at commit ``c198a8c``, whose
``rtl/`` equals that of ``b265dbf``. The gate-level checks below name the
netlist they used. The earlier runs, before the tag, are kept at the end.

.. list-table:: 256 KiB slice, WC corner before placement (slack in ps)
   :header-rows: 1

   * - RTL
     - Cells
     - Flops
     - Macros
     - Setup WNS, WC
     - Failing endpoints
     - Hold WNS, WC
     - Hold WNS, BC
   * - line tag, victim entry read in P4
     - 691,391
     - 82,423
     - 165
     - 134.6
     - 0
     - 0.6
     - -14.9
   * - line tag, victim entry read in P3
     - 693,239
     - 82,513
     - 165
     - 268.9
     - 0
     - 0.6
     - -14.9
   * - self-holding APB reset copy (commit ``ecef5ba``)
     - 578,276
     - 74,832
     - 168
     - 335.7
     - 0
     - 0.6
     - -22.8
   * - W beats from the AW's presentation, first error by kind code (commit
       ``769cc37``)
     - 576,910
     - 74,825
     - 168
     - 318.8
     - 0
     - 0.6
     - -22.9
   * - line-buffer writes in rotation (commit ``b265dbf``, the final RTL)
     - 573,388
     - 74,837
     - 168
     - 274.9
     - 0
     - 0.6
     - -22.0
   * - the same RTL, commit ``c198a8c``
     - 573,388
     - 74,837
     - 168
     - 274.9
     - 0
     - 0.6
     - -22.0
   * - the final RTL (``rtl/`` of ``ed4c812``), synthesized at ``d2ec3ad``
     - 573,234
     - 74,872
     - 168
     - 279.4
     - 0
     - -0.6
     - -26.2
   * - ``rtl/`` of ``43eca02``, synthesized at ``a17f367``
     - 574,096
     - 74,877
     - 168
     - 306.0
     - 0
     - 0.6
     - -23.1
   * - the final RTL, synthesized at ``1793327``
     - 574,244
     - 74,915
     - 168
     - 306.0
     - 0
     - 0.6
     - -23.1

No setup endpoint fails in any run. In the run of ``ecef5ba`` the worst path
is the port path from ``l2_slice_snprsp_msg`` to ``slice_l2_snprsp_ready``
(335.7 ps), and the worst register path runs from ``u_part/event_q`` to
``u_trk/u_table/succ_valid`` (354.4 ps). It took 62 minutes on a loaded
machine. The run of ``769cc37`` took 35 minutes, and its worst path runs
from ``u_part/event_q`` to ``u_trk/u_table/succ`` (318.8 ps). The run of the
final RTL took 34 minutes, and its worst path is the port path from
``l2_slice_snprsp_msg`` to ``slice_l2_snprsp_ready`` through the write
rotation of the line buffers (274.9 ps). Its worst register path runs from
the P1 CAM line to the successor flags of the tracker table (334.2 ps). The
run of ``c198a8c`` took 18 minutes (930 s in the flow steps) and gave the
same figures and the same worst paths, with 10,460 hold endpoints failing at
BC before clock-tree synthesis. The run of the final RTL, with the fixes of
design review rows M1, A1, Q1, MR1 to MR3, A2 and P1, the exact old-value
redirect and the CAM's head pick in the tracker file, took 64 minutes beside
a layout, a simulation build and many test runs. Its worst path is the same
port path (279.4 ps), and its worst register path runs from the P1 CAM line
to the successor flags of the tracker table (445.2 ps, against 334.2 ps on
the RTL of ``b265dbf``). Hold before clock-tree synthesis is -0.6 ps at WC and
-26.2 ps at BC, with 10,205 endpoints short at BC, left to the layout's hold
repair. The run of ``rtl/`` of ``43eca02`` (with the error lines per source
and the beat order of I/O bursts) took 59 minutes beside the full-size run. Its worst path is the same port path (306.0 ps), and its
worst register path runs from the P1 CAM line to the I/O write side's count
of open line operations (``u_io.u_wr/entry_ops_q``, 480.0 ps), which the
beat order added. Hold before clock-tree synthesis is +0.6 ps at WC and
-23.1 ps at BC, with 10,460 endpoints short at BC. The run of the final RTL
(synthesized at ``1793327``) took 22.3 minutes and 3.2 GB beside a layout.
Its worst path is the same port path (306.0 ps), and its worst register path
still ends at ``u_io.u_wr/entry_ops_q`` (463.2 ps), the count of line
operations that gates B, from the P1 CAM line through the retirement of an
MSHR and the release of its slot. It has 574,244 cells, 74,915 flops and
168 macros, and hold before clock-tree synthesis is +0.6 ps at WC and
-23.1 ps at BC, with 10,460 endpoints short at BC. The text below is about
the first two runs. The worst register paths run from
the occupancy event of ``nb_part`` in P4 (``u_tag_pipe/u_part/event_q``) to
the successor flags of the tracker table (``u_trk/u_table/succ`` and
``succ_valid``). Along the way they pass the partition-limit choice, the
victim way, the victim's dirty bit, the dirty-victim test, the WBB record,
the CAM and the chain update in the table. Port paths have 269.8 ps to
spare in both runs, from ``l2_slice_snprsp_msg`` through the trackers to
``slice_l2_snprsp_ready``. The hold figures are before clock-tree
synthesis. The worst of them at BC are input ports straight to the
write-data pins of the I/O staging macros, which the layout's hold repair is
expected to fix. The report also counts 32,591 slew and 15 capacitance
violations on nets that stay unbuffered until placement.

.. list-table:: Worst register endpoints by unit (slack in ps)
   :header-rows: 1

   * - Unit
     - Victim entry read in P4
     - Victim entry read in P3
   * - u_trk (tracker table)
     - 134.6 (200 worst, all from ``u_part/event_q``)
     - 268.9 (200 worst, all from ``u_part/event_q``)
   * - u_data_array (bank queue)
     - over 140.9, not among the 200 worst
     - over 275.2, not among the 200 worst
   * - ports
     - 269.8
     - 269.8

The report lists the 200 worst endpoints of each clock, so a unit that is
missing from the list has more slack than the last endpoint listed.

The line tag path
~~~~~~~~~~~~~~~~~

Every bank request from P4 carries the tag of its line. The tag comes from
one of three places: the line of the pass, the victim's entry for a dirty
victim, or the set/way entry for a set/way or scrub read. The bank pushes it
into its queue in the same cycle. We counted the victim's share by hand from
the gate delays of the first run. The partition-limit choice is ready about
470 ps after the clock edge. The victim way and its buffering take about
150 ps more, the 16-to-1 select of the victim entry about 250 ps, the
three-way source select, which waits for the dirty-victim test, about
350 ps, and the bank match and the queue's write select about 300 ps. That
puts the queue input near 1.5 ns after the edge, against the 2.9 ns left
after uncertainty and setup, and the report agrees, since no queue flop is
among the 200 worst endpoints. The set/way entry is selected straight from
the P4 operation register, so it arrives earlier.

The same 16-to-1 select of the victim entry also sits on the worst path of
the slice, where it feeds the dirty-victim test and the record of the WBB
that takes the victim. The lookup in P3 therefore reads two entries out of
the row, one for the SRRIP victim and one for the partition's own victim,
and P4 keeps them in its stage register. The limit choice in P4 then picks
one of two registered entries with a single 2-to-1 select, for the tag, the
dirty bit, the partition and the class alike. This moved the worst path
from 134.6 to 268.9 ps of slack, and the two entries add 90 flops to P4. The
out-of-context run of the tag pipeline below left P3 more than 950 ps to
spare, and no P3 endpoint is among the 200 worst of the second run. No stage
was added, so the pipeline still takes one pass per cycle and the unloaded
hit latency stays at 11 cycles (``make test``, ``top_hit_latency``).

.. list-table:: Cells, flops and macros by unit
   :header-rows: 1

   * - Unit
     - Cells, P4 read
     - Flops
     - Cells, P3 read
     - Flops
     - Macros
   * - ``u_trk``
     - 270,522
     - 24,535
     - 270,522
     - 24,535
     - 0
   * - ``u_tag_pipe``
     - 81,954
     - 8,106
     - 83,861
     - 8,196
     - 72
   * - ``u_data_array``
     - 73,466
     - 11,040
     - 73,466
     - 11,040
     - 64
   * - ``u_modify``
     - 45,210
     - 6,033
     - 45,210
     - 6,033
     - 0
   * - ``u_mem_port``
     - 43,162
     - 7,119
     - 43,103
     - 7,119
     - 0
   * - ``u_egress``
     - 41,496
     - 8,275
     - 41,496
     - 8,275
     - 0
   * - ``u_line_buf``
     - 34,224
     - 2,915
     - 34,224
     - 2,915
     - 16
   * - ``u_ingress``
     - 29,601
     - 6,464
     - 29,601
     - 6,464
     - 0
   * - ``u_io``
     - 24,700
     - 3,604
     - 24,700
     - 3,604
     - 13
   * - ``u_arb``
     - 16,201
     - 40
     - 16,201
     - 40
     - 0
   * - ``u_learn``
     - 10,981
     - 1,484
     - 10,981
     - 1,484
     - 0
   * - ``u_regs``
     - 9,903
     - 1,096
     - 9,903
     - 1,096
     - 0
   * - ``u_maint``
     - 4,986
     - 969
     - 4,986
     - 969
     - 0
   * - ``u_learn_regs``
     - 4,603
     - 711
     - 4,603
     - 711
     - 0
   * - top and others
     - 382
     - 32
     - 382
     - 32
     - 0

The line buffers hold the 16 register-file macros of review row R17. The
I/O port adds 13 macros to the 152 counted earlier. The data array grew by
9,440 cells and 1,904 flops with the tag, which every bank keeps in its
8-entry queue, its read pipeline and the second beat of a scrub.

The runs before the tag, with the same make target, had 682,636 cells,
80,519 flops and 165 macros with 166.3 ps of setup slack on the same
tracker-table path, and -22.9 ps of hold at BC. The one before the
``sf_line_q`` fix failed the same 504 ``sf_line_q`` endpoints as the full
size (-185,631.6 ps). At 691,391 cells the slice is 17 times the 40,000 cells
past which a block may be laid out unit by unit, and far above the 60,000 to
80,000 cells that design review row R16 expected.

RTL changes for synthesis
-------------------------

Two findings of earlier diagnostic runs were fixed in the RTL. Those runs
raised ``SYNTH_MEMORY_MAX_BITS`` to 8,192 bits, so they do not count as
``make synth``, and they used older RTL.

* The ingress kept the REQ entries of all cores in one array, which the flow
  inferred as one memory of 6,304 bits, over its 4,096-bit limit. Each core
  now keeps its two entries in flops of its own (``rtl/nb_ingress.sv``).
* At full size every failing endpoint (4,110 of them, worst slack -2,553.8)
  was in ``u_data_array``. A data bank is 64 tiles of 256 rows there, so its
  enables, address and write data each drove 128 macro pins and its read data
  passed a 64-to-1 mux. The worst path spent 4.1 ns on one unbuffered
  inverter that drove 130 macro pins.

The data banks now use ``nb_ram_sp_staged``. It cuts the array into groups of
eight tiles (2,048 rows), and every group has its own registered copy of the
enable, address and write data and its own read-data register. No net reaches
more than one group's macros (16 address and enable pins, 8 write-data pins),
and the read mux is split into an 8-to-1 mux in front of the group register
and an 8-to-1 mux in front of SECDED. The bank decodes SECDED straight from
the second mux into its output register, so reads take one cycle more than
before and the unloaded hit latency is 11 cycles (``make test``, ``top_hit_latency``), within
the limit of 12. At 256 KiB a bank is one group. Counted from the RTL, the staging
adds about 4,400 flops per bank at full size and about 300 at 256 KiB, net of
the read register it replaces.

Units out of context
--------------------

Each unit below was synthesized alone with ``make -C syn unit`` at its default
parameters (full size) on the current RTL and constraints, with
``NUM_CORES=2``. The run of each unit names its own files in ``UNIT_FILES``,
which are the packages it imports and the files of its instances.

.. code-block:: text

   make -C syn unit UNIT=nb_tag_pipe UNIT_FILES="rtl/nb_pkg.sv rtl/nb_io_pkg.sv \
        rtl/nb_ecc_pkg.sv rtl/nb_ram_sp.sv rtl/nb_tag_pkg.sv rtl/nb_maint_pkg.sv \
        rtl/nb_entry_ecc.sv rtl/nb_srrip.sv rtl/nb_sf_victim.sv \
        rtl/nb_tag_lookup.sv rtl/nb_part.sv rtl/nb_decide_special.sv \
        rtl/nb_decide.sv rtl/nb_tag_pipe.sv"
   make -C syn unit UNIT=nb_issue_arb UNIT_FILES="rtl/nb_pkg.sv \
        rtl/nb_io_pkg.sv rtl/nb_maint_pkg.sv rtl/nb_issue_arb.sv"
   make -C syn unit UNIT=nb_trackers UNIT_FILES="rtl/nb_pkg.sv \
        rtl/nb_io_pkg.sv rtl/nb_ram_1r1w.sv $(cat rtl/trk.f)"

A unit run charges 900 ps to the far side of every port, on inputs and
outputs alike. A path from an input port to an output port therefore gets
only 1,140 ps of logic, although in the slice such a path usually starts at a
flop of one unit and ends at a flop of another. We read port paths as the
share a unit takes of a path that crosses it, and add the shares by hand for
the paths that matter. Register-to-register paths inside a unit are timed as
they are in the slice, without wires.

.. list-table:: Current RTL, WC corner, before placement (slack in ps)
   :header-rows: 1

   * - Unit
     - Setup WNS
     - Worst path
     - Worst register or macro endpoint
     - Cells
     - Flops
     - Macros
   * - nb_tag_pipe
     - 106.8
     - port to port, ``maint_pipe_flush_active`` to ``pipe_trk_upd_plan_p4``
     - 758.7 (``p5_valid_q`` to the SF macro enables)
     - 103,840
     - 7,475
     - 192
   * - nb_issue_arb (before the change below)
     - -277.8
     - port to port, ``trk_arb_core_busy`` to ``arb_trk_alloc_rec_p0``
     - 572.7 (``trk_arb_core_busy`` to ``bq_credit_q``)
     - 16,155
     - 44
     - 0
   * - nb_trackers
     - 52.9
     - ``pipe_trk_cam_line_p1`` to the ``succ`` flops of ``u_table``
     - 52.9 (the same path), 907.4 between registers
     - 187,509
     - 17,319
     - 0

No register-to-register path of the tag pipeline fails. Its P3 and P4 logic
(tag compare, both SRRIP choices, the SF victim and its LLC copy, the
decision table and the occupancy event of ``nb_part``) ends with more than
950 ps to spare, and the worst register endpoints are the macro enables and
addresses of the tag and SF RAMs. These nets are unbuffered before placement
(48 macro pins per bank), so the 758.7 ps is pessimistic. The 192 macros are
48 per bank (14 fakeram7_256x256 and 34 fakeram7_256x32).

The P0 arbiter
~~~~~~~~~~~~~~

The arbiter row above is the RTL before the change described here, at the
module's own defaults (four egress lines). Its flops are only the round-robin
pointers, the maintenance share counter and the bank credits. At the
parameters of the slice (``EGR_LINES=3``, ``BQ_DEPTH=8``) the same RTL failed
247 endpoints, all of them output ports, with a worst slack of -225.5 ps.
Two inputs started the failing paths, and each needed about 1.36 ns to reach
an output, against the 1.14 ns that a port-to-port path gets:

* ``trk_arb_core_busy``, through the count of idle cores (about 550 ps on
  its own), the MSHR reservation test, the core round robin and the request
  mux to ``arb_trk_alloc_rec_p0`` and ``arb_pipe_op_p0``.
* ``pipe_arb_port_busy``, through the readiness of every candidate, the
  round robins and the muxes to ``arb_pipe_op_p0``. This is the arbiter's
  share of the P0 path of review row R10.

We changed the RTL, not the budgets, in three ways, and no decision of the
arbiter changed with them:

* The arbiter keeps its own registered copy of the P5 write flags (see
  "Pipeline" in the microarchitecture), so bank readiness comes from its own
  flops. Its checker asserts that the copy equals ``pipe_arb_port_busy``.
* Every choice that depends on the reservation test (maintenance and I/O
  readiness, the core pick, the request record and the pipe operation) is
  made for both answers of the test, and the test picks one at the end. The
  count of idle cores now runs beside the round robins instead of in front
  of them.
* The tracker and core round robins give one-hot grants, and the granted
  pass or request is an AND-OR mux over the grant.

To check that the order of issue is unchanged, we ran the new and the old
arbiter side by side in Verilator on the same random inputs, with a model of
the pipe that feeds the P1 outcome back and raises the P5 write flags four
cycles later. Over five seeds of 300,000 cycles every valid, grant, issue,
allocation and spare output was the same in every cycle, and the pipe
operation and the tracker record were the same whenever they were valid.
Swapping the two answers of the reservation test, or shortening the copy of
the write flags by a cycle, made the comparison fail. The comparison uses a
copy of the old RTL and is not part of the repository.

.. list-table:: nb_issue_arb at ``EGR_LINES=3``, ``BQ_DEPTH=8``, WC before placement (slack in ps, ``make -C syn unit``)
   :header-rows: 1

   * - RTL
     - Setup WNS
     - Failing endpoints
     - Worst path
     - Worst register endpoint
     - Cells
     - Flops
   * - before the change
     - -225.5
     - 247
     - ``trk_arb_core_busy`` to ``arb_pipe_op_p0``
     - 627.5 (``trk_arb_core_busy`` to ``bq_credit_q``)
     - 15,887
     - 40
   * - after the change
     - 100.7
     - 0
     - ``trk_arb_spare_avail`` to ``arb_pipe_op_p0``
     - 911.2 (``trk_arb_core_busy`` to ``egr_credit_q``)
     - 12,286
     - 56

The register endpoints were read with ``report_checks -to [all_registers
-data_pins]`` on the synthesized netlist of each run, since the report lists
only the 200 worst endpoints. The worst path left runs from the spare-WBB
flag, which gates the readiness of every tracker pass and every core
request, to the line of the pipe operation. The 16 new flops are the copy of the write flags. The layout of
the arbiter is in the Layout table below.

The P0 path of review row R10 crosses three units. With the shares of the
runs above it now reads:

==============================================================  =========
Share of the P0 path                                            ps
==============================================================  =========
an arbiter input from the flop of its unit                      about 100
arbiter, worst input to ``arb_pipe_op_p0``                      1,039
tag pipeline, ``arb_pipe_op_p0`` to the macro pins with setup   909
==============================================================  =========

That is about 2.05 ns against the 2.94 ns left after the clock uncertainty,
before wires, and about 2.4 ns before the change. It is a sum of unit
figures, not a timed path, and only ``make synth`` times it whole.

No register-to-register path of the trackers fails either. The worst one
runs from the line flops of the table to its ``succ`` flops with 907.4 ps to
spare, and the worst figures of the run are port paths.

The P1 round trip starts at ``p1_op_q`` in the tag pipeline, which drives
``pipe_trk_cam_line_p1`` directly. The trackers take about 650 ps from there
to the chain tail (``trk_pipe_cam_tail_p1``), and the pipe adds 109 ps to
``pipe_all_p1_result`` and 350 ps to its P2 enables. Inside the trackers the
same CAM result also gates the retirement pick (``retire_cand`` leaves out the
trackers whose line P1 is looking up). The 650, 109 and 350 ps come from an
earlier run of the trackers. In the current one the CAM input reaches the
``succ`` flops of the table through the CAM, the MSHR retirement pick and
the glue that places a tracker created at P4 in its chain, with 52.9 ps to
spare after a 900 ps input budget that in the slice is only a
clock-to-Q. The data bank was not run, because the tracker run alone took
more than an hour to map on the loaded machine.

The tracker file was run twice for the payload store (see the
microarchitecture), with the command above, ``UNIT_TAG=nb_trackers_before``
on the RTL before the change (without ``rtl/nb_ram_1r1w.sv``, which it did
not use) and ``UNIT_TAG=nb_trackers_after`` on the RTL with it.

.. list-table:: Tracker file before and after the payload store, WC before placement (slack in ps)
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Setup WNS
     - Worst between registers
     - Hold WNS
   * - ``nb_trackers_before``
     - 268,751
     - 24,535
     - -40.9
     - 810.2
     - -13.1
   * - ``nb_trackers_after``
     - 187,509
     - 17,319
     - 52.9
     - 907.4
     - -7.3

The flops fell by 7,216, which is what the field widths give for this unit:
the operands leave the table (6,624), the table keeps narrower rows (992),
and the request store adds 400 (the 384-bit array, its read register and
``p1_req_q``). The request store itself is 5,801 cells. The glue of the
tracker file, which held the 80-to-1 select of the whole record, fell from
74,583 cells to 36,288. In both runs the worst path starts at the input
``pipe_trk_cam_line_p1`` under its 900 ps budget and ends at the ``succ``
flops of the table. It failed by 40.9 ps before the change and meets timing
after it. The operand store (three ``fakeregfile_64x64`` macros) and its
write register sit in ``u_modify`` and are not part of this unit. The
fourth full-size run above is the first slice with the payload store. Hold
before clock-tree synthesis
fails on 10 endpoints in both runs.

The runs of older RTL, made before the ingress and data bank changes above
and before the virtual I/O clock, are kept here for the cell counts of the
units that were not run again. They are the best figures we have of where the
cells go, not a sign-off.

.. list-table:: Older RTL and constraints
   :header-rows: 1

   * - Unit
     - Parameters
     - WC setup WNS
     - Cells
     - Flops
     - Macros
   * - nb_tag_pipe
     - LLC_SETS 256
     - 959.1
     - 60,355
     - 6,239
     - 72
   * - nb_data_array
     - LLC_SETS 256
     - 941.9
     - 63,411
     - 7,684
     - 64
   * - nb_egress
     - HIT_LINES 3
     - 1,374.8
     - 44,624
     - 8,275
     - 0
   * - nb_mem_port
     - defaults
     - 1,263.1
     - 43,891
     - 7,118
     - 0
   * - nb_ingress (limit 8,192)
     - defaults
     - 885.5
     - 30,724
     - 6,463
     - 0
   * - nb_line_buf
     - defaults
     - 444.1
     - 30,362
     - 2,915
     - 16
   * - nb_regs
     - defaults
     - 614.3
     - 8,048
     - 1,062
     - 0

No unit infers a latch, and no unit but the ingress of the older runs infers
a memory over 4,096 bits.

Stores held in flops
--------------------

The flow refuses to infer a memory over 4,096 bits, and ``nb_ram_sp`` and
``nb_ram_1r1w`` keep an array of up to 4,096 bits in flops themselves. We
therefore move an array behind a wrapper only when it is larger than that and
one RAM port can serve its readers in a cycle they already have. Pipeline and
fan-out registers that timing needs stay in flops. The table below applies
this rule to the largest flop holders of the 256 KiB slice. None of them
qualifies, so the RTL of these units was not changed. Widths are counted from
the RTL and its packed types.

.. list-table:: Flop holders and why they stay in flops
   :header-rows: 1

   * - Unit
     - Store
     - Bits
     - Reason
   * - ``u_modify``
     - old value and poison of each MSHR's atomic (``u_old_ram``)
     - 48 x 65 = 3,120
     - Already behind ``nb_ram_1r1w``, which keeps it in flops because it is
       under 4,096 bits. It takes 16,778 of the unit's 45,253 cells.
   * - ``u_egress``
     - hit FIFO of each bank (``g_bank[b].u_hit_fifo``)
     - 6 x 279 = 1,674 per bank
     - Under 4,096 bits. All four banks can push in one cycle, so the four
       FIFOs cannot share one RAM. The head also goes straight into the DAT
       output register in the cycle the bank wins, and a registered RAM read
       would add a cycle to every hit beat that waits.
   * - ``u_egress``
     - tracker beat FIFO (``u_trk_fifo``) and the DAT output register
     - 4 x 279 = 1,116, and 279
     - Under 4,096 bits. The output register is the channel's register.
   * - ``u_data_array``
     - operation queue of each bank (``u_queue``)
     - 8 x 77 = 616 per bank
     - Under 4,096 bits, and P4 pushes two operations in one cycle.
   * - ``u_data_array``
     - write-data slots (``slot_row_q``)
     - 2 x 288 = 576 per bank
     - Pipeline registers. They hold the two encoded beats fetched ahead from
       the line buffer, so a write holds the RAM port for two cycles only.
   * - ``u_data_array``
     - read pipeline (``ram_beat_q``, ``result_beat_q``, ``result_q``)
     - 4 x 79 + 295 = 611 per bank
     - Pipeline registers of the three-cycle RAM read and of SECDED.
   * - ``u_data_array``
     - staging of ``nb_ram_sp_staged`` (enable, address, write data, read data)
     - 589 per group, one group per bank at 256 KiB and eight at full size
     - Fan-out registers that timing needs (see `RTL changes for
       synthesis`_).
   * - ``u_mem_port``
     - line of each read-table slot (``u_rd.line_q``)
     - 48 x 42 = 2,016
     - Under 4,096 bits.
   * - ``u_mem_port``
     - line of each write-pending entry (``u_wr.line_q``)
     - 48 x 42 = 2,016
     - Every entry is compared with the line of each new read and write in
       one cycle, which a RAM cannot do.
   * - ``u_mem_port``
     - R skid buffer and W FIFO
     - 2 x 266 and 3 x 265
     - Pipeline registers. The skid buffer keeps ``rready`` registered.
   * - ``u_ingress``
     - REQ entries, two per core (``g_core[c].req_entry_q``)
     - 32 x 197 = 6,304
     - Over 4,096 bits, but the arbiter reads the bank and opcode of all
       sixteen head entries in every cycle, and the winner's whole entry in
       the same P0 cycle for the row address and the tracker record. One
       RAM gives one registered read. The part that P0 does not need to
       decide (the atomic operand and compare value, 128 bits per entry)
       comes to 4,096 bits, which the wrapper would keep in flops, and taking
       it a cycle later would need a second write into the tracker records.

Each unit was synthesized out of context before and after the split of
``nb_decide`` described below, with the same command and the parameters the
unit has in the 256 KiB slice:

.. code-block:: text

   make -C syn unit UNIT=<module> UNIT_FILES="<files>" UNIT_PARAMS="<parameters>" \
        UNIT_TAG=<name>_before NUM_CORES=2

=================  ===============================  ===============================================
Unit               ``UNIT_PARAMS``                  ``UNIT_FILES`` beside ``rtl/nb_pkg.sv``
=================  ===============================  ===============================================
``nb_amo_modify``  none                             ``nb_io_pkg``, ``nb_mem_fifo``,
                                                    ``nb_ram_1r1w``, ``nb_trk_prefix_or``,
                                                    ``nb_trk_find_first``, ``nb_trk_rr_pick``,
                                                    ``nb_trk_slot``, ``nb_amo_alu``,
                                                    ``nb_amo_modify``
``nb_egress``      ``HIT_LINES 3``                  ``nb_mem_fifo``, ``nb_mem_rr_pick``,
                                                    ``nb_egress``
``nb_data_array``  ``LLC_SETS 256 QUEUE_DEPTH 8``   ``nb_ecc_pkg``, ``nb_ram_sp``,
                                                    ``nb_ram_sp_staged``, ``nb_fifo_2in``,
                                                    ``nb_data_bank``, ``nb_data_array``
``nb_mem_port``    none                             ``nb_mem_fifo``, ``nb_mem_rr_pick``,
                                                    ``nb_mem_rd``, ``nb_mem_wr``,
                                                    ``nb_mem_port``
``nb_ingress``     none                             ``nb_ingress``
``nb_tag_pipe``    ``LLC_SETS 256``                 as in `Units out of context`_
=================  ===============================  ===============================================

.. list-table:: Out-of-context units at 256 KiB parameters, WC before placement
   :header-rows: 1

   * - Unit
     - Run
     - Cells
     - Flops
     - Macros
     - Setup WNS (ps)
   * - ``nb_amo_modify``
     - before, after
     - 45,253
     - 6,033
     - 0
     - 610.1
   * - ``nb_egress``
     - before, after
     - 41,057
     - 8,275
     - 0
     - 1,240.2
   * - ``nb_data_array``
     - before
     - 73,196
     - 11,040
     - 64
     - 1,475.1
   * - ``nb_mem_port``
     - before, after
     - 43,300
     - 7,119
     - 0
     - 1,493.2
   * - ``nb_ingress``
     - before
     - 30,022
     - 6,464
     - 0
     - 859.1
   * - ``nb_tag_pipe``
     - before
     - 84,302
     - 8,213
     - 72
     - 446.0
   * - ``nb_tag_pipe``
     - after
     - 85,211
     - 8,213
     - 72
     - 378.7

The "before" runs are on the RTL before the split and the "after" runs on
the RTL with it. Where both runs of a unit give one line, their figures are
identical, as they should be, because none of the unit's files changed.
``nb_data_array`` and ``nb_ingress`` were run only before the split, and
their files did not change either. The
flop counts agree with the 256 KiB slice above. The worst path of
``nb_amo_modify`` is a port path (``trk_mod_want`` to ``mod_trk_load``), and
within it the old value store ``u_old_ram`` has 16,778 cells and 3,185 flops
(its 3,120 bits and the 65-bit read register).

The tag pipeline changed because P4 is now two modules, ``nb_decide`` and
``nb_decide_special`` (see the microarchitecture). ``SYNTH_HIERARCHICAL``
keeps every module above 1,000 gate equivalents, so ABC maps the two apart
and cannot optimize across the boundary. Our first version handed the row
images of ``nb_decide`` to ``nb_decide_special`` and took them back, so the
wait decision (``act``) crossed the boundary twice. That run had 87,037
cells and failed 27 port endpoints at -74.1 ps, from
``maint_pipe_flush_active`` to ``pipe_trk_upd_plan_p4``, and its worst
register path (``u_part/event_q`` to ``u_part/shadow_event_q``) fell from
979.1 to 711.4 ps. ``nb_decide_special`` now returns masks of ways to empty
or clean, which do not depend on ``act``, and ``nb_decide`` applies them. The
run in the table has no failing endpoint. The same port path is the worst at
378.7 ps against 446.0 ps before the split, and the worst register path is
886.3 ps against 979.1 ps. We checked the split against the original
``nb_decide`` by hand in Yosys (``read_slang`` of both, ``miter -equiv`` and
``sat -prove-asserts``), which found no difference on any output at
``LLC_SETS`` 256 and 2048. The first version was checked at 256 only. The
check is not a make target.

Layout
======

The 256 KiB slice of the final RTL has 573,388 cells (``make -C syn synth
SYNTH_SETS=256``), more than 14 times the 40,000 cells past
which a block may be laid out unit by unit. A layout that size does not fit the
memory or the time of our machines (about 30,000 cells route in an hour, and
60,000 cells take about 18 GB), so the slice as a whole is not laid out.
``make pnr`` lays out the units listed in ``syn/units.txt`` instead, smallest
first, with the same config and SDC as the slice. Each unit runs through
``make -C syn unit UNIT_STAGE=finish`` from an empty folder, and
``syn/summary.py --release`` prints one line per unit. The target fails if a
unit's flow fails, a report section is missing, or a unit misses any of these
criteria: every net routed, no router DRC violation, and no negative setup or
hold slack at WC or BC.

``syn/units.txt`` has one line for every instance of ``nb_llc_slice``, each
with its parameters in the 256 KiB slice, with four exceptions:

* The data array is laid out as one bank, its logic (``nb_data_bank`` with
  ``BANK=0``) and its staged RAM (``nb_ram_sp_staged``, 2,048 rows of 288
  bits) on two lines, because the four banks are alike and the whole array
  is 73,466 cells and 64 macros. ``LLC_SETS`` sets only the depth of the
  RAMs, and 256 is already the smaller of the slice's two sizes.
  Synthesized alone with the files and parameters of its line, the staged
  RAM has 5,529 cells, 594 flops and 16 macros (eight fakeram7_256x256 and
  eight fakeram7_256x32) and 1,837.7 ps of setup slack at WC before
  placement.
* The memory port and the modify step are laid out with 8 MSHRs and 8 WBBs
  (``+NB_LAYOUT_TRACKERS``, the define of the tracker table below), and the
  egress with one line in each bank's hit FIFO (``HIT_LINES=1``). At their
  slice sizes (43,412, 33,236 and 41,468 cells in the full-size run) they
  would not route here in a few hours beside the other units.
  Their logic is the same at every size. The line buffers stay at their
  slice size, because at 8 MSHRs their arrays would fall under the macro
  threshold and be built from flops, which is a different design.
* ``nb_rst_sync``, the two reset flops, has no line of its own.
* The tag pipeline and the tracker file are laid out by their submodules
  (see `Tag pipeline and tracker file`_).

The table gives every layout that finished, with the RTL it was made from.
"Current" is the RTL as it is in the repository. Slack is
in ps, setup as WNS and TNS, hold as the worst slack, and hold includes the
removal check of ``rst_n``. The flow time is for a machine shared with
several simulation builds, with ``NUM_CORES`` in parentheses, so it is long
for the size.

.. list-table:: Unit layouts of ``make pnr`` at 3.0 ns
   :header-rows: 1

   * - Unit
     - RTL
     - Routed nets
     - DRC
     - WC setup
     - BC setup
     - WC hold
     - BC hold
     - Cells
     - Cell area (um2)
     - Flow time
   * - nb_scrub
     - current
     - 424 of 424
     - 0
     - 1,659.2 / 0.0
     - 1,866.0 / 0.0
     - 14.3
     - 4.8
     - 385
     - 44.6
     - 20 min (4)
   * - nb_learn_regs
     - current
     - 5,610 of 5,610
     - 0
     - 1,027.7 / 0.0
     - 1,091.4 / 0.0
     - 21.1
     - 8.7
     - 5,454
     - 704.0
     - 49 min (3)
   * - nb_maint
     - current
     - 7,833 of 7,833
     - 0
     - 865.2 / 0.0
     - 1,013.7 / 0.0
     - 6.6
     - 5.7
     - 7,113
     - 951.0
     - 46 min (2)
   * - nb_regs
     - current
     - 13,053 of 13,053
     - 0
     - 140.3 / 0.0
     - 674.7 / 0.0
     - 31.1
     - 9.1
     - 12,132
     - 1,401.1
     - 90 min (2)
   * - nb_data_bank
     - current
     - 13,889 of 13,889
     - 0
     - 757.0 / 0.0
     - 967.6 / 0.0
     - 29.8
     - 8.0
     - 13,287
     - 1,954.3
     - 119 min (2)
   * - nb_learn
     - current
     - 11,956 of 11,956
     - 0
     - 491.6 / 0.0
     - 805.8 / 0.0
     - 5.7
     - 1.6
     - 12,012
     - 1,490.8
     - 120 min (3)
   * - nb_egress, ``HIT_LINES=1``
     - current
     - 21,566 of 21,566
     - 0
     - 903.3 / 0.0
     - 1,483.6 / 0.0
     - 19.2
     - 1.8
     - 20,331
     - 3,026.2
     - 58 min (2)
   * - nb_amo_modify, 8 MSHRs and 8 WBBs
     - current
     - 25,849 of 25,849
     - 0
     - 570.7 / 0.0
     - 869.9 / 0.0
     - 33.8
     - 3.9
     - 24,745
     - 3,581.7
     - 57 min (2)
   * - nb_ingress
     - current
     - 33,332 of 33,332
     - 0
     - 708.3 / 0.0
     - 953.0 / 0.0
     - 23.6
     - 6.3
     - 32,826
     - 4,803.6
     - 85 min (2)
   * - nb_mem_port, 8 MSHRs and 8 WBBs
     - current
     - 32,468 of 32,468
     - 0
     - 966.6 / 0.0
     - 1,629.6 / 0.0
     - 18.7
     - 5.7
     - 32,073
     - 4,711.3
     - 91 min (2)

All listed units meet every criterion. The lines that ``syn/summary.py
--release`` printed:

.. code-block:: text

   nb_scrub       PASS  nets 424/424 routed, DRC 0, WC setup 1659.2/0.0, hold WC 14.3 BC 4.8, BC setup 1866.0 ps, cells 385, area 44.6 um2, 20 min
   nb_learn_regs  PASS  nets 5610/5610 routed, DRC 0, WC setup 1027.7/0.0, hold WC 21.1 BC 8.7, BC setup 1091.4 ps, cells 5454, area 704.0 um2, 49 min
   nb_learn       PASS  nets 11956/11956 routed, DRC 0, WC setup 491.6/0.0, hold WC 5.7 BC 1.6, BC setup 805.8 ps, cells 12012, area 1490.8 um2, 120 min
   nb_regs        PASS  nets 13053/13053 routed, DRC 0, WC setup 140.3/0.0, hold WC 31.1 BC 9.1, BC setup 674.7 ps, cells 12132, area 1401.1 um2, 90 min
   nb_data_bank   PASS  nets 13889/13889 routed, DRC 0, WC setup 757.0/0.0, hold WC 29.8 BC 8.0, BC setup 967.6 ps, cells 13287, area 1954.3 um2, 119 min
   nb_maint       PASS  nets 7833/7833 routed, DRC 0, WC setup 865.2/0.0, hold WC 6.6 BC 5.7, BC setup 1013.7 ps, cells 7113, area 951.0 um2, 46 min
   nb_egress      PASS  nets 21566/21566 routed, DRC 0, WC setup 903.3/0.0, hold WC 19.2 BC 1.8, BC setup 1483.6 ps, cells 20331, area 3026.2 um2, 58 min
   nb_amo_modify  PASS  nets 25849/25849 routed, DRC 0, WC setup 570.7/0.0, hold WC 33.8 BC 3.9, BC setup 869.9 ps, cells 24745, area 3581.7 um2, 57 min
   nb_ingress     PASS  nets 33332/33332 routed, DRC 0, WC setup 708.3/0.0, hold WC 23.6 BC 6.3, BC setup 953.0 ps, cells 32826, area 4803.6 um2, 85 min
   nb_mem_port    PASS  nets 32468/32468 routed, DRC 0, WC setup 966.6/0.0, hold WC 18.7 BC 5.7, BC setup 1629.6 ps, cells 32073, area 4711.3 um2, 91 min

``nb_scrub`` has 722 pins and 304 cells after synthesis. At the default
utilization of 40% its die edge held only 524 pin positions and pin placement
stopped (``PPL-0024``), so ``syn/config.mk`` sizes its die at 10%. The
second try with that setting passed.

An early try of ``nb_issue_arb`` stopped the same way (7,704 pins against
2,556 positions), and a try on a die at 3% (about 220 um wide) was stopped
before it finished. The arbiter now places a pin on every track at 8% (a die of
135 um, 11,140 pin positions). Its first try in that form was stopped in the
repair after CTS, with setup at WC stuck between -152 and -158 ps on all 250
endpoints of ``arb_pipe_op_p0``. On the placed design the worst path
(``trk_arb_pass`` to ``arb_pipe_op_p0``, 900 ps in and 900 ps out, so
1,140 ps of logic) took 1,332.8 ps, of which 932.9 ps was logic, as the same
netlist timed without wires showed, and 399.9 ps was wire: the input pin
alone carried 16 fF, and the OR tree of the output mux drove 6 to 8 fF per
gate. In the slice every input of the arbiter but the P1 outcome
(``pipe_all_p1_*``), the P4 credit return (``pipe_arb_credit_*_p4``) and the
pipe's port flags (``pipe_arb_port_busy``) comes straight from a flop of its
source unit (the ingress picks one of two entry flops first). Those inputs now
arrive at 400 ps, the time a part's register gets, and the three others keep
900 ps. The pipe operation leaves at 2,000 ps, 100 ps earlier than the port
model gives, which leaves the tag pipeline the 909 ps it needs from
``arb_pipe_op_p0`` to its RAM pins (``syn/constraint.sdc``). On the placed
netlist of the first try these times give +207.2 ps. In the second try with
them the synthesized arbiter had 519.6 ps of setup slack at WC and the placed
one 35.4 ps on ``arb_pipe_op_p0``, CTS found no setup violation, and after
global routing two endpoints of ``arb_pipe_op_p0`` missed by up to 14.9 ps,
which the repair brought to +0.9 ps. The first detailed-routing pass ended
with 11,117 violations, and in the second pass, at 11.5 GB beside two other
layouts, the kernel killed the router for want of memory, so the try has no
result. The die at 8% is about 131 um wide, and the pins on every track of a
die that large give long nets, so its router needs far more memory than its
12,300 cells suggest. The try ran under the earlier output times of the
arbiter's tracker outputs (the 900 ps port model). A layout of
``nb_io_port`` was stopped earlier at 40% of its first detailed
routing pass, because the port's RTL had changed since it started.

The clock tree of ``nb_maint`` has an
insertion delay of 115 to 135 ps at WC. Its worst setup path is a port path
(``pipe_maint_p5`` to ``maint_pipe_recount_commit``), and its worst hold
figures are the removal checks of ``rst_n`` at the flops of the walk queue
(``defer_head_q``, ``defer_valid_q``). Its router peaked at 2.9 GB. Two
earlier layouts of ``nb_maint`` met every criterion too, on its RTL with the
walk queue but before the narrow tracker record (7,834 routed nets, 866.9 ps
of setup slack at WC) and on its RTL before the walk queue (6,705 routed
nets, 831.1 ps). The cell counts
include the buffers, hold cells and clock tree of the layout, so they are
above the counts after synthesis.

The first layout of ``nb_ram_sp_staged`` stopped in CTS. Hold repair found
2,354 endpoints at BC, the worst at -362.8 ps, inserted 2,579 buffers and
reached the flow's buffer limit (``RSZ-0060``). The failing paths ran from the
staging flops of the write data, address and enable to the macro pins, and
the cause was the clock tree of the macros. The macro placer had packed the
16 macros against the die edges and against each other, with only their
halos between them. Every pin of a fakeram macro is on one edge, with ``clk``
at its upper end, and those corners faced either the die edge or a 4 um gap
next to another macro. CTS found no row near them, so each leaf buffer drove
up to four macros (25 fF of clock pin each) over 40 to 90 um of wire, and the
macros saw the clock about 370 ps after the staging flops. Latency balancing
added only four delay buffers, because its estimate missed those wires.
Smaller macro clusters in CTS, and wider halos on a larger die, only cut the
miss to between 86 and 228 ps.

The unit now places its macros itself (``syn/macros_nb_ram_sp_staged.tcl``,
given to the flow as ``MACRO_PLACEMENT_TCL``). The macros stand in four
columns whose pin edges face two channels of about 24 um, on a die at 50%
utilization that is 1.45 times as tall as it is wide (193 by 278 um). Each
pair of macros is flipped so that its ``clk`` pins meet, and CTS puts one leaf
buffer at each of the four points where four ``clk`` pins meet, about 12 um
from each. Before repair, hold then failed on 50 endpoints by at most 30 ps at
BC, all of them input ports and the removal check of ``rst_n``, and CTS fixed
them with 50 hold buffers. After global routing the layout had no overflow,
setup was +1,392.8 ps at WC and hold +0.13 ps at BC (``group_rdata_q`` to the
``rdata`` outputs). This second layout was stopped in its first detailed
routing pass (2,454 violations at 60% of it, the router at about 11 GB), so it
has no release line.

The third layout ran the same form with no other layout beside it, only
simulation builds, on the RTL of ``23de42d`` (the unit's files are unchanged since the
second). It routed every one of its 11,750 nets with no DRC violation in
76 minutes, the router peaking at 12.8 GB. Setup is +1,402.2 ps at WC and
+1,707.6 ps at BC, hold +32.1 ps at WC, but hold misses at BC by 4.9 ps on 7
endpoints (TNS -14.4 ps), all from the write-data staging flops to the
``wd_in`` pins of the two macros of the second row. The hold repair after
CTS left those paths with a few picoseconds that detailed routing then took,
as it did for the removal checks of ``nb_trk_errors`` and the staging macros
of the I/O port. The unit now keeps the 20 ps hold margin of those units in
its repair (``syn/config.mk``).

The fourth layout is that form, on the tree of ``8c51203`` (the unit's files
are those of the third), with simulation builds and tests beside it. It meets
every criterion:

.. code-block:: text

   nb_ram_sp_staged PASS  nets 12694/12694 routed, DRC 0, WC setup 1404.9/0.0, hold WC 69.3 BC 3.2, BC setup 1731.0 ps, cells 10132, area 26238.3 um2, 48 min

The hold repair added about 950 nets against the third try, and the worst
hold path at BC is still a write-data staging flop to a macro's ``wd_in``
pin, now with +3.2 ps. The router peaked at about 13 GB.

The drain of design review row MR1 and the range cursor of row MR2 changed
``nb_maint`` after its layout above, so it was laid out again on the final
RTL (tree of ``fc6e5be``, whose ``rtl/`` is that of ``ed4c812``), beside a
CI run, a synthesis and a gate-level build. It meets every criterion, with
a thin hold margin at BC:

.. code-block:: text

   nb_maint       PASS  nets 8123/8123 routed, DRC 0, WC setup 861.9/0.0, hold WC 8.3 BC 0.7, BC setup 1012.0 ps, cells 7289, area 964.2 um2, 22 min

The worst setup slack is within 4 ps of the earlier layout's.

The per-source error lines of design review rows A2 and P1 and the damage
clear of row MR3 changed ``nb_regs``, so it was laid out again on the same
tree, beside a CI run and a seed sweep. It meets every criterion:

.. code-block:: text

   nb_regs        PASS  nets 13996/13996 routed, DRC 0, WC setup 137.9/0.0, hold WC 14.9 BC 7.3, BC setup 675.9 ps, cells 12826, area 1485.2 um2, 44 min

Its worst setup path is still the port path from the APB inputs to the
reclaim request (``apb_slice_pwdata`` to ``reg_maint_reclaim_valid``).

The worst setup path of ``nb_regs`` is a port path from the APB inputs to
the reclaim start of a partition write (``apb_slice_pstrb`` to
``reg_maint_reclaim_part``), at 140.3 ps in the layout on the current RTL
(178.5 and 186.6 ps on the two RTL versions before it, before the first
error was chosen by its kind code), and the read mux to ``slice_apb_prdata``
follows at 224.4 ps. In the layout before it the first detailed routing pass
left 3,231 violations, which later passes cleared.

The first layout of ``nb_data_bank`` (bank 0 at 256 KiB, queue depth 8)
meets every criterion on a die of 72 um at the default 40% utilization and
pin spacing. Its worst setup path is the port path from ``lb_dat_fill_room``
to the RAM write enable ``bank_ram_we`` (757.0 ps at WC), and the SECDED read
path from ``ram_bank_rdata`` into ``result_q`` follows at 856.1 ps. No hold
repair was needed after CTS or global routing, and the worst hold slack at
BC is 8.0 ps, on the removal check of ``rst_n``. The clock tree has an
insertion delay of 149 to 178 ps at WC. The router needed four passes (3,563
violations after the first) and peaked at about 5 GB.
The worst setup path of ``nb_learn`` is a port path from ``reg_lrn_core`` to
the counter read-out ``lrn_reg_learn_l``. Its layout on the current RTL gave
the same figures as the one before, and its clock tree has an insertion delay
of 151 to 174 ps at WC. The flow took 120 minutes, most of them in
detailed routing on a machine loaded far beyond its eight cores. The clock tree of
``nb_learn_regs`` has an insertion delay of 133 to 154 ps at WC.

The egress is laid out with one line in each bank's hit FIFO
(``HIT_LINES=1``), on a die of 89 um at the default 40% and pin spacing
(1,751 pins on 3,640 positions). Its layout was made on ``c198a8c``, whose
RTL is that of ``b265dbf``, by the step of ``make pnr`` for its line
(``make -C syn unit UNIT=nb_egress UNIT_PARAMS="HIT_LINES 1"
UNIT_STAGE=finish``, two cores), and it meets every criterion. Its worst setup
path runs from the input ``dat_egr_valid`` to the slots of a hit FIFO
(903.3 ps at WC), and its worst hold slack at BC is 1.8 ps, on the removal
check of ``rst_n`` at the count of the header FIFO. CTS put in one hold
buffer, and global routing found no violation. The clock tree has an
insertion delay of 167 to 201 ps at WC. The router needed four optimization
passes after the first (6,153 violations after it) and peaked at 7.3 GB.

The modify step is laid out with 8 MSHRs and 8 WBBs
(``+NB_LAYOUT_TRACKERS``), on a die of 96 um at the default 40% and pin
spacing (1,895 pins on 3,948 positions), from the same tree and by the same
step (``UNIT=nb_amo_modify UNIT_DEFINES=NB_LAYOUT_TRACKERS``). It meets every
criterion. Its worst setup path is the port path from ``egr_lb_rd`` to
``amo_lb_rd_valid`` (570.7 ps at WC), and its worst hold slack at BC is 3.9 ps,
from the read register of the operand store to ``operands``. CTS put in four
hold buffers, and global routing found no violation. The clock tree has an
insertion delay of 175 to 209 ps at WC, and the router peaked at 8.2 GB. Note
that at 8 MSHRs the operand store holds 8 x 138 bits, which
``nb_ram_1r1w`` keeps in flops, so this layout has none of the three
``fakeregfile_64x64`` macros that the store takes at 48 MSHRs, and the read
path from those macros is timed only by ``make synth``.

The memory port is laid out with 8 MSHRs and 8 WBBs
(``+NB_LAYOUT_TRACKERS``) on a die of 111 um at the default 40% and pin
spacing (1,454 pins on 4,560 positions), from the tree of main, whose RTL is
that of ``b265dbf``, by the step of ``make pnr`` for its line
(``UNIT=nb_mem_port UNIT_DEFINES=NB_LAYOUT_TRACKERS``, two cores). At that
size it still has 32,061 cells and 4,984 flops after synthesis, 26,423 and
3,862 of them in the write side (``u_wr``), and 1,423.9 ps of setup slack at
WC. CTS found no setup or hold violation. After global routing the worst
setup slack at WC is 955.5 ps (``u_wr/valid_q`` to ``u_wr/aw_line_q``), and
the worst hold slack at BC is 8.4 ps, from ``mem_slice_arready`` to the
register of ``slice_mem_arvalid``. The first detailed-routing pass left
8,988 violations, and the router held about 11 GB in it and in the second
pass. Detailed routing cleared the violations in its later passes, and the
routed layout meets every criterion: 966.6 ps of setup at WC on the same
path, and 5.7 ps of hold at BC.

Our first layout of ``nb_maint`` used the older port model, a virtual clock
with a fixed latency of 300 ps. CTS then found 82 outputs failing hold at BC,
inserted 1,279 hold buffers, left the worst at -81.5 ps and stopped at its
buffer limit (``RSZ-0060``). That run led to the ``-reference_pin`` model
described under Constraints.

Tag pipeline and tracker file
-----------------------------

Neither unit can be made small enough to route here. The only size parameter
of the tag pipeline is ``LLC_SETS``, and at 256 it has 85,211 cells and 72
macros out of context. The tracker file has no size parameter and has
187,509 cells. We therefore lay both out by their submodules, which we call
parts below, each from the same config and SDC as every other unit and each
on its own line of ``syn/units.txt``. ``nb_srrip`` and ``nb_sf_victim`` are
laid out inside ``nb_tag_lookup``, and ``nb_decide_special`` inside
``nb_decide``, because each of them is small and its ports would only add
crossings.

Every part was first synthesized alone with the files and parameters of its
line (``make -C syn unit UNIT=<part> UNIT_FILES="..."``). These runs used the
900 ps port model on every port, before the crossing times below existed.
The three combinational parts have no clock port and are timed against a
virtual clock of the same period, so they got only 1,140 ps from any input
to any output, and ``nb_tag_lookup`` missed that by 88.4 ps.

.. list-table:: Parts synthesized alone, WC before placement, 900 ps on every port
   :header-rows: 1

   * - Part
     - Parent
     - Cells
     - Flops
     - Port bits
     - Setup WNS (ps)
   * - ``nb_trk_errors``
     - trackers
     - 92
     - 4
     - 68
     - 1,868.0
   * - ``nb_trk_alloc``
     - trackers
     - 1,658
     - 43
     - 543
     - 1,572.3
   * - ``nb_trk_req_store``
     - trackers
     - 5,808
     - 400
     - 1,765
     - 701.1
   * - ``nb_tag_lookup``
     - tag pipeline
     - 8,400
     - 0
     - 1,665
     - -88.4
   * - ``nb_part``
     - tag pipeline
     - 9,882
     - 657
     - 2,394
     - 827.2
   * - ``nb_decide``
     - tag pipeline
     - 10,790
     - 0
     - 4,180
     - 126.5
   * - ``nb_trk_cam``
     - trackers
     - 10,794
     - 0
     - 3,957
     - 594.2
   * - ``nb_trk_table``, 8 MSHRs and 8 WBBs
     - trackers
     - 18,613
     - 2,928
     - 4,389
     - 886.3
   * - ``nb_snoop_engine``
     - trackers
     - 19,641
     - 1,575
     - 3,560
     - 363.4
   * - ``nb_trk_complete``
     - trackers
     - 23,105
     - 488
     - 8,253
     - 506.7
   * - ``nb_trk_table``, 48 MSHRs and 32 WBBs
     - trackers
     - 92,475
     - 14,624
     - 20,165
     - 844.5

The tracker table is past what routes here at its slice size. Its RTL is
written for any tracker count (the proofs build it with two of each), so its
line carries the define ``NB_LAYOUT_TRACKERS``, which gives 8 MSHRs and 8
WBBs in ``rtl/nb_pkg.sv``. Tracker IDs keep their product width. No
simulation, lint or synthesis of the slice sets the define. In
``syn/units.txt`` a parameter written as ``+NAME`` is such a define, and
``make -C syn unit`` takes it as ``UNIT_DEFINES=NAME``.

Most parts have many port bits for their size, because their ports carry a
field for every tracker or every way. With the pin placer's default spacing
of two tracks a die edge holds about 11 pins per um, which is too few for
them at 40%. The units with the most pins for their size (``nb_issue_arb``,
``nb_ingress``, ``nb_part``, ``nb_decide``, ``nb_trk_cam``,
``nb_trk_table``, ``nb_snoop_engine`` and ``nb_trk_complete``, the list
``NB_DENSE_PINS`` of ``syn/config.mk``) therefore place a pin on every track,
about 22 per um, and ``syn/config.mk`` sizes a die for its pins only where
even that is too few. ``NB_PIN_UTILIZATION_<part>`` sets the utilization of
seven units, from 35% down to 2%. With a pin on every track, ``nb_trk_table`` is at 35%,
``nb_decide`` at 25%, ``nb_trk_complete`` at 14% and ``nb_issue_arb`` at 8%.
With the default spacing, ``nb_tag_lookup`` is at 35%, ``nb_trk_req_store``
at 20% and ``nb_trk_errors`` at 2%. The last has only 68 port bits, but the
die of its 92 cells is sized up to about 20 um for the power grid. The pins
still lie farther from the logic than in the slice, so a layout carries
wires from its edge that the slice does not have.

With a pin on every track, the first layout of ``nb_part`` kept two M5
spacing violations to the end of detailed routing, both between the clock
pin and the data pins on the tracks beside it (24 nm apart). The same gap
between two data pins is clean. ``syn/clock_pin.tcl`` therefore places the
clock pin of these units in the middle of the bottom edge and keeps two
tracks on each side of it free, and the second layout of ``nb_part`` was
clean.

What is left
~~~~~~~~~~~~

Nothing else of the two units has a layout, and what is left is not wiring
only. In the tag pipeline it is the eight RAM wrappers with all 72 macros,
the bank select of the rows read at P1, the SECDED correction of 16 LLC and
12 SF ways in P2, the busy-way compare against all 80 trackers, the stage
registers from P1 to P5 and the check-bit encoders of P5. In the tracker file
it is the event decodes, the chain selects of P4, the two retirement picks
(``nb_trk_rr_pick_late``), the completion reports and unpin events, and the
CompAck and snoop answer checks.

``make -C syn remainder`` measures it with ``syn/remainder.sh``. The script
reads ``rtl/nb_llc.f`` with ``read_slang`` as ``make elab`` does, at
``LLC_SETS=256`` for the tag pipeline and at 48 MSHRs and 32 WBBs for the
tracker file, and reads every instance of the unit that has a line in
``syn/units.txt`` as a black box (``--blackboxed-module``). Every cell left
therefore comes from the unit's own file, its RAM wrappers, the package
functions it calls or a helper module that no part contains. The script runs
a flattened generic ``synth``, maps the result to the WC cells of ASAP7 with
the flow's ABC script, driver, load and excluded cells, and times the mapped
netlist in OpenSTA with the clock of ``syn/constraint.sdc``. Everything goes
to ``build/syn/remainder/<unit>/``.

.. list-table:: What is left beside the parts, ``make -C syn remainder``
   :header-rows: 1

   * - Figure
     - ``nb_tag_pipe``
     - ``nb_trackers``
   * - Parts read as black boxes
     - ``nb_tag_lookup``, ``nb_part``, ``nb_decide``
     - all seven of ``syn/units.txt``
   * - Generic cells after ``synth``, without the black boxes
     - 38,839
     - 26,396
   * - Flops among them
     - 7,010
     - 99
   * - RAM macros
     - 72 (12 fakeram7_64x256, 12 fakeram7_64x28, 48 fakeram7_128x64)
     - 0
   * - Inferred memories (``memories.txt``)
     - 0
     - 0
   * - ASAP7 cells at WC, without the black boxes and macros
     - 53,605
     - 22,105
   * - ASAP7 cell area (um2)
     - 7,369.5
     - 2,042.3
   * - Longest path in generic gates (``ltp``), cut at parts, macros and flops
     - 22 levels, ``p3_op_q`` to ``p4_reclaim_outside_q``
     - 48 levels, ``u_retire_wbb.after_q`` to the table's ``succ_p4``
   * - Worst register path, setup at WC, before placement (ps)
     - +1,935.3 (``p5_valid_q`` to a ``ce_in`` of the SF macros)
     - +1,937.7 (between two of its 99 flops)
   * - Worst hold at WC before CTS (ps)
     - +78.8
     - +52.3
   * - Run time and peak memory (``/usr/bin/time -v``)
     - 2 min 34 s, 0.48 GB
     - 1 min 2 s, 0.22 GB

The two runs in the table ran side by side. Both units one after the other
through ``make -C syn remainder`` took 3 min 19 s and peaked at 0.47 GB. The generic count has more cells
than the 36,470 and 21,038 gates before ABC, because ABC builds the selects
from two-input gates. Of those gates, 2,468 and 2,674 carry no source line.

``gates_by_line.txt`` counts the gates before ABC by the source line that
made them, and shows where the cells go. In the tag pipeline the busy-way
compare of P2 takes 12,236 gates, the SECDED functions of ``nb_entry_ecc``
(syndromes and flips in P2, check bits in P5) 11,894, the bank select of the
rows into ``p2_llc_bits_q`` and ``p2_sf_bits_q`` 4,638, the correction and
error flags of P2 2,910, and the RAM addresses and write data with the
initialization walk 1,638. Its flops are the stage registers of P1 (79),
P2 (1,663), P3 (1,547), P4 (1,773) and P5 (1,356), ``pipe_maint_p5``
(549), the learning event (17), the SF pointers (16) and the walk (8). In
the tracker file the one-hot decodes and encodes of ``nb_trk_pkg`` take
6,081 gates. Of the lines of ``nb_trackers.sv``, the P4 placement of a new
tracker takes 3,482, the completion reports and unpin events 3,438, the
CompAck and snoop answer checks with the ingress query 3,168, and the
retirement and wake logic 1,178, beside 402 in the two retirement picks. Its
flops are the pointers of the two picks (80), the P1 registers (17) and the
retirement history (2).

OpenSTA times only the paths that start and end at a flop or a macro pin of
the remainder, with no wires and an ideal clock. It cannot end a path at a
pin of a black box, so the paths between parts, which the crossing times of
``syn/constraint.sdc`` budget (``retire_ok`` through the retirement picks to
``release_now``, ``p4_match`` through the head pick to ``succ_p4``), are not
timed by this run. ``ltp`` gives only their depth in generic gates. Its
mapping is also not the flow's synthesis, so its counts differ from those of
a ``make -C syn unit`` run (the unit runs less their parts give about 56,100
and 33,900 cells). No timing closure is claimed for the remainder.

The flow can leave a module out of synthesis as a black box
(``SYNTH_BLACKBOXES``), but placement needs a LEF and a Liberty view of every
instance. Its hierarchical mode (``BLOCKS``) makes them from each block's own
routed layout (``generate_abstract``) and places the blocks in the parent as
macros. That needs every part laid out at its slice size, which the tracker
table is not, and what is left of the tag pipeline, with its 72 macros, would
still be past what routes here. We have not tried it. The paths between parts
are timed only by ``make synth`` and by the out-of-context runs of the two
units (see `Units out of context`_).

Crossing times
~~~~~~~~~~~~~~

In the slice many paths run through two or three parts in one cycle. For
these the 900 ps model would give each part most of the cycle, so the shares
would not add up. ``syn/constraint.sdc`` therefore gives every port between
two parts, or between a part and a stage register of its parent, a crossing
time t. The input that receives the signal has an input delay of t and the
output that drives it an output delay of 3,000 ps less t, so the driver's
share ends where the receiver's begins. A stage register of the parent
launches at 150 ps and must see its data 100 ps before the clock. A register
of a part gets 400 ps (350 ps in ``nb_part``) to reach a crossing, because
its pins lie far from its logic. An unregistered port between a part and
another unit of the slice gets a crossing on both sides too (see `Ports that
leave a unit without a register`_). The other ports of the slice keep the
900 ps model, whose crossings only ``make synth`` times whole.

The times come from the worst paths of the parts synthesized alone, read
with ``report_checks`` from their synthesized netlists, and each leaves the
part some margin for the wires of its layout. The measured shares below are
those of the parts at their slice sizes. The glue between parts is not laid
out, and its share is what is left.

.. list-table:: The paths that cross parts (ps after the clock edge)
   :header-rows: 1

   * - Path
     - Crossing times
     - Measured shares
   * - P3 registers, ``nb_tag_lookup``, P4 register ``p4_look_q``
     - in 150, out 2,900
     - lookup 1,228 (the 88.4 ps miss above)
   * - ``nb_part`` occupancy flops to ``part_at_limit_p4``, the limit choice
       in ``nb_tag_pipe``, ``nb_decide`` to ``llc_next``, back into the
       occupancy events of ``nb_part``
     - 650, 750, 1,900
     - ``nb_part`` 471 to the limit, ``nb_decide`` 882 from ``look``,
       ``nb_part`` 810 from ``p4_llc_new``
   * - tracker table flops to the CAM, ``p4_match`` through the head and
       last-member picks of the glue to the table's ``succ_p4``,
       ``displace`` and ``succ_ins``
     - 400, 2,300, 2,550
     - CAM 488 from ``line``, 441 from ``p4_line`` (1,450), 276 from
       ``p4_valid`` (1,800), table at most 257 from any of these inputs
   * - table ``retire_ok`` to the retirement picks to ``release_now`` and
       ``unblock``
     - 1,000, 2,300 and 2,550
     - table 400 to ``retire_ok`` (at 8 and 8), 296 from ``snp_busy``
   * - table ``want_*`` to the slot picks of ``nb_trk_complete`` to the
       load vectors
     - 1,000, 2,200
     - ``nb_trk_complete`` 633 from ``want_*`` to the loads, 1,165 to its
       slot registers
   * - snoop engine flops to its pick to ``snp_trk_sent_*`` to the table
     - 1,900, 2,200
     - snoop engine 1,677 to ``snp_trk_sent_core``
   * - P4 plans of ``nb_decide`` to ``fwd_release`` to the unpin events
     - 1,450 and 1,950, 2,550, 2,700
     - table 252 from ``p4_alloc``, 218 from ``upd_plan``
   * - arbiter inputs from flops of their units to ``arb_pipe_op_p0``, to
       the tag pipeline's RAM pins
     - 400, 2,000
     - arbiter about 933 of logic from its worst input, tag pipeline 909

We timed the synthesized netlists of those ``make -C syn unit`` runs again
by hand, in OpenSTA with ``report_checks`` at WC after reading
``syn/constraint.sdc`` with the crossing times. No make target repeats this
step, and these figures come from before the arbiter's tracker outputs moved
to 2,000 ps (see below). The worst setup slack at WC is then 1,201 ps in
``nb_trk_req_store``, 1,460 ps in ``nb_tag_lookup``, 507 ps in
``nb_trk_complete``, 217 ps in ``nb_decide`` (``flush_active`` to
``llc_next``), 194 ps in ``nb_trk_cam`` (``p4_line`` to ``p4_head``), 163 ps
in ``nb_snoop_engine`` (its pick to ``snp_trk_sent_core``), 119 ps in
``nb_part`` (the occupancy flops to ``part_at_limit_p4``) and 88 ps in the
tracker table at 8 and 8 (``p4_alloc`` to ``fwd_release``, before that
crossing moved from 1,500 to 1,700 ps). These are the margins left for the
wires of each layout.

The tracker table used to take the arbiter's allocation outputs
(``arb_alloc*``, ``spare_take*``, ``grant*``) at 1,100 ps, while the arbiter
needs about 1,030 ps of logic to them and kept the 900 ps port model on those
outputs, so that pair did not add up. We loaded the netlist of ``make -C syn
synth SYNTH_SETS=256`` at ``769cc37`` in OpenSTA by hand and read with
``report_checks``, for every net between the arbiter and the tracker file,
when it arrives and how late each receiving part can take it. The times
after CTS below were read the same way from the placed and clocked netlist
of the arbiter's second layout try. No make target repeats these readings.
The arbiter's tracker outputs (``arb_trk_*``) now cross at 2,000 ps, the
time of ``arb_pipe_op_p0``, and the events that ``nb_trackers`` decodes from
them at 2,300 ps, because the decode takes up to 282 ps. After CTS in the
second layout try of the arbiter, it delivers them 126 ps before 2,000 ps.
Before wires, the table can take the decoded events up to 2,560 ps,
``nb_trk_alloc`` up to 2,507 ps and ``nb_trk_req_store`` the arbiter's own
outputs up to 2,537 ps, so the decode and the receiving parts keep 256 to
562 ps for their wires. The thinnest case is the allocation flag into the
MSHR count of ``nb_trk_alloc``, where the decode itself keeps only about
18 ps, and no layout covers the decode. The first layouts of
``nb_trk_alloc`` and ``nb_trk_req_store`` under Results below were made under
the old times. Both have passed again under the new ones, and the arbiter
and the table need layouts under them.

The arbiter's outputs to the modify step, the ingress, the I/O port, the
maintenance engine and the scrubber keep the 900 ps port model on both
sides, and that pairing does not add up either: ``arb_mod_args_p0`` leaves
the arbiter at 2,024 ps after CTS. In the slice before wires those paths keep
1,596 to 1,839 ps, apart from ``arb_maint_issue_p0`` at 815 ps, so only
``make synth`` times them whole.

Ports that leave a unit without a register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The P4 outputs of ``nb_decide`` (the plans, the new tracker's record, the bank
request, the credit return and the error event) leave the tag pipeline
without a register. Until this change none of them had a crossing, so the
layout of ``nb_decide`` let it deliver them as late as 2,040 ps while the CAM
and the table took them at 900 ps. We therefore went through every port
between two laid-out units or parts whose driver is not a flop or whose
receiver has logic before its first flop, and gave a crossing on both sides
to every such port that touches a part.

How the list was made
^^^^^^^^^^^^^^^^^^^^^

We read the 256 KiB slice with ``read_slang`` (as ``make elab`` does), with
every unit of ``syn/units.txt`` as a black box, flattened what is left to
generic gates and followed every output bit of a black box through the glue
to the inputs of the other black boxes. Each unit was read alone the same way
to tell whether a port comes straight from a flop and whether an input goes
straight into one. That gives 455 pairs of driving and receiving ports that do
not have a flop on both sides (the four data banks count once).

For each pair we took three figures, all at WC before placement:

* the driver's arrival, the latest data arrival at its output in the netlist
  of ``make -C syn unit UNIT=<unit>`` with the files and parameters of its
  line in ``syn/units.txt``,
* the receiver's need, the latest input delay at which every path from that
  input still meets the receiver's own constraints, read the same way,
* the glue between them, timed on the logic of ``nb_trackers`` and
  ``nb_tag_pipe`` alone with the parts cut out and turned into ports,
  mapped to ASAP7 with the flow's ABC script, with an ideal clock and no
  wires.

The arrivals and needs were read by hand with ``report_checks`` from those
netlists under ``syn/constraint.sdc`` as committed, so an arrival depends on
the crossings of the driver's own inputs. The glue was read by hand with
OpenSTA. No make target repeats these readings. The joined slack of a pair is
its need less its arrival and its glue, so it is the joined path's slack
before wires. We took the glue of the P1 outcome from the worst bit of
``pipe_all_p1_result``, which overstates it for ``p1_fwd``.

The P4 and P1 crossings
^^^^^^^^^^^^^^^^^^^^^^^

The crossing is given as the driver's time and, where glue lies between, the
receiver's time after it.

.. list-table:: Crossings at the P4 outputs of ``nb_decide`` and the P1 outputs of the CAM (ps, WC before placement)
   :header-rows: 1

   * - Driver port
     - Receiver port
     - Driver arrival
     - Glue
     - Receiver need
     - Crossing
     - Joined slack
   * - ``alloc_rec``
     - CAM ``p4_line``
     - 1,226
     - 0
     - 1,799
     - 1,450
     - 573
   * - ``alloc_rec``
     - table ``p4_rec``, ``nb_maint``
     - 1,226
     - 0
     - 2,678
     - 1,450
     - 1,452
   * - ``alloc_plan``
     - table ``p4_plan``
     - 1,218
     - 0
     - 2,253
     - 1,450
     - 1,036
   * - ``alloc_valid``
     - CAM ``p4_valid``
     - 1,622
     - 0
     - 1,964
     - 1,800
     - 343
   * - ``alloc_valid``
     - table ``p4_alloc`` (decoded)
     - 1,622
     - 294
     - 2,238
     - 1,800, 2,150
     - 322
   * - ``alloc_valid``
     - table ``succ_p4`` and the other chain inputs
     - 1,622
     - 390
     - 2,683
     - 1,800, 2,550
     - 690
   * - ``alloc_valid``
     - snoop engine ``trk_snp_load_valid``
     - 1,622
     - 0
     - 2,271
     - 1,800, 1,850
     - 649
   * - ``upd_valid``
     - table ``upd`` (decoded)
     - 353
     - 281
     - 2,268
     - 900, 1,200
     - 1,634
   * - ``upd_plan``
     - table ``upd_plan``
     - 1,727
     - 0
     - 2,272
     - 1,950
     - 545
   * - ``upd_plan``
     - snoop engine, I/O port
     - 1,727
     - 0
     - 2,512
     - 1,950
     - 785
   * - ``upd_plan``
     - table ``trail_set``, ``trail_clr``
     - 1,727
     - 192
     - 2,855
     - 1,950, 2,550
     - 955
   * - ``spare_free``
     - ``nb_trk_alloc`` ``wbb_free``, table ``release_now``
     - 1,616
     - 239
     - 2,513
     - 1,900, 2,300
     - 658
   * - ``bank_req``, ``bank_valid``
     - data bank ``pipe_dat_req_p4``
     - 1,693
     - 0
     - 2,502
     - 2,000
     - 819
   * - ``credit_valid``, ``credit_bankq``
     - arbiter ``pipe_arb_credit_*_p4``
     - 1,627
     - 0
     - 2,507
     - 2,000
     - 880
   * - ``err``, ``err_valid``, ``err_cnt``
     - ``nb_regs``
     - 736
     - 0
     - 1,915
     - 1,100
     - 1,320
   * - ``nb_maint`` ``maint_pipe_flush_active``
     - ``flush_active``
     - 331
     - 0
     - 1,105
     - 600
     - 774
   * - ``nb_part`` ``part_at_limit_p4``
     - ``look`` (limit select)
     - 438
     - 188
     - 1,013
     - 650, 850
     - 387
   * - CAM ``p1_hit``
     - table P1 events, retirement and chain inputs
     - 834
     - 1,266
     - 2,683
     - 1,100, 2,200 to 2,550
     - 583
   * - CAM ``p1_hit``
     - P1 outcome of the arbiter, ingress, I/O port, ``nb_maint``, ``nb_scrub``
     - 834
     - 139
     - 1,951
     - 1,100, 1,600
     - 978
   * - CAM ``p1_fwd``
     - I/O port ``trk_io_retire``
     - 1,280
     - 720
     - 1,973
     - 1,450, 1,900
     - -26
   * - CAM ``p4_match``
     - table ``succ_p4``
     - 2,126
     - 767
     - 2,683
     - 2,300, 2,550
     - -210
   * - CAM ``p4_match``
     - table ``succ_ins``, ``succ_p4_id``, ``displace``, ``trail_set``
     - 2,126
     - 779
     - 2,682
     - 2,300, 2,550
     - -137 to -2
   * - table ``fwd_release``
     - table ``unpin``
     - 2,402
     - 572
     - 2,858
     - 2,550, 2,700
     - -116

``alloc_valid`` crossed at 1,850 ps in the first layouts under these
crossings and now leaves ``nb_decide`` at 1,800 ps, for the CAM (see
`Layouts under the P4 and P1 crossings`_). The snoop engine and ``nb_maint``
still take it at 1,850 ps, which leaves those two pairs 50 ps for wires.

The audit found two more faults of the old crossings. The CAM's P1 inputs
come from the stage register ``p1_op_q`` but were taken at 900 ps, and the
table took the P1 events at 1,100 ps, although the P1 outcome reaches them
from the CAM through 500 to 840 ps of glue. The CAM's P1 inputs now cross at
150 ps and its P1 outputs at 1,100 ps (``p1_fwd`` at 1,450 ps, because
``fwd_ok`` crosses from the table at 1,000 ps), and the table's P1 events
at 2,200 ps. The limit select between ``part_at_limit_p4`` and ``look``
takes 188 ps where the old crossings left 100, so ``look`` now crosses at
850 ps.

Two P4 paths do not fit the cycle, and both are faults of the RTL, not of
the crossings:

* ``alloc_valid`` gates the CAM's P4 match (``p4_valid``), so ``p4_match``
  cannot leave the CAM before 2,126 ps, and the head and last-member picks
  of ``nb_trackers`` then need up to 779 ps to the table's chain inputs,
  which take them up to 2,683 ps. The joined path from ``look`` through
  ``nb_decide``, the CAM and the glue into the table misses by 210 ps before
  wires. Without ``p4_valid`` the match would leave at 1,891 ps (from
  ``p4_line``) and the path would keep 25 ps, so the pick itself also has to
  get shorter.
* A new tracker's plan can set ``fwd_release`` in the table in the same
  cycle (``p4_alloc`` to ``fwd_release`` takes 252 ps), and the glue then
  selects the holder by ID and decodes its WBB into ``unpin`` (572 ps). That
  path misses by 116 ps before wires.

In both cases the crossings give each part the time it needs on its own
(``p4_match`` at 2,300 ps, the chain inputs at 2,550 ps, ``fwd_release`` at
2,550 ps, ``unpin`` at 2,700 ps), and the shortfall is left to the glue,
which only ``make synth`` times. The ``p1_fwd`` figure of -26 ps comes from
the whole ``pipe_all_p1_result`` bus and was not traced bit by bit.

The other pairs
^^^^^^^^^^^^^^^

Of the 455 pairs, 270 now have a crossing on both sides. Of the other 185,
67 touch a part. In 50 of those the driver is a flop of another unit
(arrival 105 to 226 ps) and the part takes it at 400 ps or later, so the
driver keeps the 900 ps port model and the pair still adds up. The other 17
have logic on both sides, and the unit of the slice keeps the 900 ps model
on its side: the egress, line-buffer and memory-port readies into
``nb_trk_complete`` (arrivals 110 to 348 ps), ``maint_pipe_defer`` and the
recount strobes of ``nb_maint`` into ``nb_part`` (347 and about 1,100 ps,
taken at 900, 1,600 and 1,850 ps), the WBB allocation and record of the
ingress into the tracker file (1,010 and 967 ps, taken at 1,300 to
2,300 ps), ``mod_trk_load`` (1,259 ps, taken at 2,050 ps), the table's
``io_ready`` and ``want_mod`` (1,000 ps) into the I/O port and the modify
step, which take them at 900 ps, and ``upd_valid`` into the I/O port, which
meets at 900 ps on both sides. All of them keep at least 1,043 ps of joined
slack before wires. ``trk_reg_err`` of ``nb_trk_errors`` is a constant (the event's kind and
zeros), so it has no arrival.

The remaining 118 pairs lie between two units of the slice that are not
parts, and they keep the 900 ps model on both sides. In 41 of them the
driver arrives after 900 ps into logic of the receiver, so the two shares do
not add up. Every one of them has positive joined slack before wires, the
thinnest below. We tried crossings for these pairs set halfway between
arrival and need, and synthesized alone under them the ingress, the line
buffers, ``nb_maint``, the I/O port and the modify step missed by 564, 308,
97, 76 and 31 ps. Several of these ports form handshakes that run through
three units in one cycle (for example the read requests of the modify step
and the egress into the line buffers and the readies back), and they need a
budget per chain, which has not been done.

.. list-table:: Thinnest pairs between units of the slice that keep the 900 ps model (ps, WC before placement)
   :header-rows: 1

   * - Driver port
     - Receiver
     - Driver arrival
     - Receiver need
     - Joined slack
   * - ``nb_line_buf`` ``lb_alu_rd_ready``
     - ``nb_amo_modify``
     - 1,597
     - 1,722
     - 124
   * - ``nb_regs`` ``reg_maint_reclaim_valid``
     - ``nb_maint``
     - 1,777
     - 1,953
     - 175
   * - ``nb_io_port`` ``io_lb_rd_valid``
     - ``nb_line_buf``
     - 1,215
     - 1,427
     - 212
   * - ``nb_ingress`` ``ing_trk_snp_query_trk``
     - ``nb_ingress`` (through the tracker file)
     - 938
     - 1,848
     - 217 after 693 ps of glue
   * - ``nb_amo_modify`` ``amo_lb_rd_valid``
     - ``nb_line_buf``
     - 1,173
     - 1,427
     - 254
   * - ``nb_line_buf`` ``lb_egr_rd_ready``
     - ``nb_amo_modify``
     - 1,570
     - 1,999
     - 429
   * - ``nb_amo_modify`` ``amo_lb_rd``
     - ``nb_line_buf``
     - 946
     - 1,384
     - 438

Results
~~~~~~~

.. list-table:: Parts of the tag pipeline and the tracker file, ``make pnr`` at 3.0 ns (slack in ps)
   :header-rows: 1

   * - Part
     - Routed nets
     - DRC
     - WC setup
     - BC setup
     - WC hold
     - BC hold
     - Cells
     - Cell area (um2)
     - Flow time
   * - ``nb_trk_errors``, first try
     - 105 of 105
     - 0
     - 1,140.3 / 0.0
     - 1,249.2 / 0.0
     - 1.6
     - -2.7
     - 101
     - 7.0
     - 11 min (3)
   * - ``nb_trk_errors``, second try
     - 107 of 107
     - 0
     - 1,140.3 / 0.0
     - 1,249.2 / 0.0
     - 46.6
     - 18.6
     - 103
     - 7.2
     - 9 min (3)
   * - ``nb_trk_alloc``, earlier crossing times
     - 2,666 of 2,666
     - 0
     - 274.8 / 0.0
     - 527.8 / 0.0
     - 35.4
     - 15.5
     - 2,165
     - 208.0
     - 46 min (3)
   * - ``nb_trk_alloc``, current crossing times
     - 2,670 of 2,670
     - 0
     - 133.1 / 0.0
     - 412.4 / 0.0
     - 38.4
     - 16.6
     - 2,169
     - 208.2
     - 9 min (2)
   * - ``nb_trk_req_store``, earlier crossing times
     - 8,750 of 8,750
     - 0
     - 605.1 / 0.0
     - 1,148.7 / 0.0
     - 68.1
     - 28.2
     - 7,102
     - 710.6
     - 44 min (2)
   * - ``nb_trk_req_store``, current crossing times
     - 8,752 of 8,752
     - 0
     - 299.7 / 0.0
     - 625.5 / 0.0
     - 55.8
     - 24.9
     - 7,102
     - 710.9
     - 16 min (2)
   * - ``nb_tag_lookup``
     - 10,974 of 10,974
     - 0
     - 862.7 / 0.0
     - 1,745.8 / 0.0
     - 75.8
     - 25.2
     - 9,532
     - 976.3
     - 45 min (2)
   * - ``nb_part``, second try
     - 14,041 of 14,041
     - 0
     - 29.7 / 0.0
     - 220.6 / 0.0
     - 46.4
     - 24.1
     - 12,150
     - 1,354.5
     - 72 min (2)
   * - ``nb_decide``, before the P4 crossings
     - 14,261 of 14,261
     - 0
     - 78.6 / 0.0
     - 533.5 / 0.0
     - 62.4
     - 18.7
     - 12,583
     - 1,116.1
     - 72 min (2)
   * - ``nb_decide``, P4 crossings, ``alloc_valid`` at 1,850 ps
     - 14,342 of 14,342
     - 0
     - 21.8 / 0.0
     - 279.5 / 0.0
     - 64.1
     - 17.4
     - 12,664
     - 1,123.8
     - 31 min (3)
   * - ``nb_trk_cam``, P4 crossings, ``alloc_valid`` at 1,850 ps, first try (fails setup)
     - 17,724 of 17,724
     - 0
     - -33.3 / -42.9
     - 183.5 / 0.0
     - 121.7
     - 45.9
     - 14,024
     - 1,707.3
     - 16 min (3)
   * - ``nb_trk_cam``, P4 crossings, ``alloc_valid`` at 1,850 ps, second try (fails setup)
     - 17,733 of 17,733
     - 0
     - -10.5 / -21.1
     - 208.0 / 0.0
     - 119.1
     - 44.0
     - 14,033
     - 1,704.9
     - 18 min (3)
   * - ``nb_trk_cam``, second try (fails setup)
     - 18,804 of 18,804
     - 0
     - -9.7 / -23.5
     - 334.7 / 0.0
     - 133.5
     - 54.0
     - 15,024
     - 1,810.2
     - 77 min (2)
   * - ``nb_snoop_engine``
     - 26,558 of 26,558
     - 0
     - 2.1 / 0.0
     - 227.9 / 0.0
     - 61.7
     - 19.5
     - 23,232
     - 2,621.6
     - 108 min (2)

The first try of ``nb_trk_errors`` failed hold at BC by 2.7 ps on four
endpoints, all of them removal checks of ``rst_n`` at its four flops. The
hold repair after CTS and after global routing had found no violation, so
the parts now keep 20 ps in hand there (``HOLD_SLACK_MARGIN`` in
``syn/config.mk``). With it the second try passes, with 18.6 ps of hold
at BC on the same checks.

The first layout of ``nb_trk_alloc`` started before that setting and passes
without it. Its worst setup path runs from ``wbb_free``, which crosses at
2,200 ps, to the registered WBB pick for the ingress (``ing_id``), and its
first detailed routing pass left 1,467 violations on its die of about 21 um,
which the later passes cleared. Under the current crossing times, with
``mshr_take``, ``take_core`` and ``wbb_take`` at 2,300 ps, the part passes
again (``make pnr``, run alone as ``make -C syn unit UNIT=nb_trk_alloc
UNIT_STAGE=finish`` from the tree of commit ``c198a8c``, whose RTL is that of
``b265dbf``). Its worst setup path now runs from ``mshr_take`` to the MSHR
free count (``mshr_free_cnt``) with 133.1 ps to spare, and ``wbb_take`` to
``ing_id`` follows at 152.9 ps. The synthesized part had 172.3 ps on the same
path. The worst hold slack at BC, 16.6 ps, is the removal check of ``rst_n``.
The first detailed routing pass left 1,422 violations, the sixth cleared
them, and the router peaked at 1.7 GB.

``nb_trk_req_store`` meets every criterion on its die at 20% with the
default pin spacing. Its worst setup path runs from ``p1_id_q``, which crosses
at 400 ps, to the record output ``trk_pipe_rec_p1``, and its router peaked at
3.1 GB. Under the current crossing times, with the arbiter's outputs
(``arb_trk_*``) at 2,000 ps, it passes again, from the same tree as
``nb_trk_alloc``. Its worst setup path now runs from ``arb_trk_pass_id_p0``
to the read register of the request store (``u_ram.rdata``), with 299.7 ps to
spare against 512.1 ps after synthesis. The worst hold slack at BC, 24.9 ps,
is on ``arb_trk_alloc_rec_p0`` into the array. The router cleared 1,777
violations in five passes and peaked at 3.2 GB.

``nb_tag_lookup`` meets every criterion at 35% with the default pin
spacing. Its worst setup path runs from ``alloc_mask``, which crosses at
350 ps, to ``look``, so the layout kept most of the 1,460 ps that the
synthesized part had left.

The first try of ``nb_part`` placed the clock pin between two data pins on
the next tracks. Detailed routing cleared every other violation by its fourth
pass but kept two M5 spacing violations between ``clk`` and those pins for
twenty passes, and we stopped it at 67 minutes. The second try, with the clock
pin of ``syn/clock_pin.tcl``, passes with 29.7 ps of setup slack at WC on
``p4_part`` to ``part_at_limit_p4``, the crossing on which the synthesized
part had 119 ps. ``nb_decide`` meets every criterion on a die at 25% with
4,180 pins on 5,440 pin positions. Its worst setup path runs from
``flush_active`` (a slice port at 900 ps) to ``llc_next`` (1,900 ps), with
78.6 ps left of the 217 ps that the synthesized part had, and CTS repair put
in 101 hold buffers for the port-to-port paths that missed hold at BC by up
to 7.7 ps after synthesis.

On a die sized for its pins at 27% (78 um), ``p4_line`` of ``nb_trk_cam``
fans out to the compares of all 80 trackers across the die, and the path to
``p4_head`` missed its crossing by 12.0 ps after global routing, which the
repair could not close. Of that path 222 ps went to the buffer tree of the
input, 432 ps to the compare and the encode of the head, and 98 ps to the
last gate and the wire to the pin. ``p4_line`` is the tracker record of
``nb_decide``, which depends on the SF victim choice, so it cannot arrive
earlier than the 900 ps of a slice port, and we stopped that try before
detailed routing. The second try uses the default 40% (a die of 65 um). It
left global routing with 0.1 ps of setup slack at WC, and after detailed
routing it misses setup at WC by 9.7 ps (TNS -23.5 ps) on the same path, with
every net routed and no DRC. The flow has no setup repair after detailed
routing. That is the best figure of two tries, and the part is listed as a
miss. Moving the crossing of ``p4_head`` and ``p4_match`` 50 ps later, with
the table's ``succ_p4`` group, would fit the table's measured share of at
most 364 ps in its 740, but it should wait for a layout of the table.

We fixed that path in the RTL rather than in its crossing. The CAM used to
mask the blocked trackers out of the P4 match and encode the one left, the
head, before the 1,700 ps crossing. Now its P4 port returns only
``p4_match``, and ``nb_trackers`` picks the head itself, as a one-hot vector
(``p4_match`` without the blocked trackers). The head's retirement and
successor are AND-OR selects over that vector, and the head is encoded only
for the successor ID of the new tracker, beside those selects. The glue used
to index ``retire``, ``succ_valid`` and ``succ`` with the encoded head, so by
a count of gate levels its path from the crossing is no longer than before.
The glue was timed on its own only later (see `Ports that leave a unit
without a register`_). Where each new tracker goes in its chain is
unchanged. The CAM loses its ``blocked`` input and its two head outputs,
which leaves 3,869 port bits.

.. list-table:: ``nb_trk_cam`` before and after the head pick moved to the glue, WC before placement (slack in ps, ``make -C syn unit UNIT=nb_trk_cam`` with the files of its line)
   :header-rows: 1

   * - RTL
     - Cells
     - Setup WNS
     - Worst path
     - Worst P4 path
   * - before
     - 10,794
     - 194.2
     - ``p4_line`` to ``p4_head``
     - 194.2
   * - after
     - 10,334
     - 263.0
     - ``p1_line`` to ``p1_match``
     - 299.0 (``p4_line`` to ``p4_match``)

Before placement the old path had 194.2 ps, so the layout lost about 204 ps
on it, mostly in the buffer tree of ``p4_line`` and the wires across the
die. The worst path of the part is now the P1 compare, from ``p1_line`` to
``p1_match`` (then crossing at 1,600 ps), which the change does not touch and
which had 224.8 ps before placement in the run before it.

The third layout, on this RTL (tree of ``917a337``, by the step that ``make
pnr`` runs), meets every criterion. All 17,712 nets are routed with no DRC
violation in 27 minutes, the router peaking at 2.9 GB. Setup is +9.0 ps at
WC and +315.5 ps at BC, hold +132.8 ps at WC and +49.9 ps at BC, with
14,012 cells. The worst path is the P1 compare (``p1_line`` to
``p1_match``), as the synthesis predicted, and placement and routing took
about 254 ps of its 263.0 ps, so its margin is thin.

``nb_snoop_engine`` meets every criterion on the default 40% die (81 um) with
a pin on every track, from the same tree as ``nb_trk_alloc``. It passes by a
thin margin. Its worst setup path runs from the busy flags (``busy_q``, which
are also the ``snp_trk_busy`` outputs) through the round-robin pick over the
80 trackers, the mux of the chosen tracker's target mask and the first-core
encode to ``snp_trk_sent_core``, which crosses at 1,900 ps. The synthesized
part had 163.4 ps on that path. After detailed placement it missed by
32.7 ps, and about 250 ps of the path was the buffer tree that carries the
pick to the select of the 80-way mux. The repair after CTS brought it to
+8.7 ps, global routing left +0.3 ps and the routed layout has +2.1 ps. The worst hold slack at BC,
19.5 ps, is on flops that feed themselves (the pick pointer and the SNP
register). The first detailed routing pass left 11,595 violations, mostly
end-of-line keep-out on M2, and the seventh pass cleared them after 87
minutes. The router used about 7 GB until the last pass, a stubborn-tiles
pass over the seven violations left, in which it grew to 13.5 GB, so a
layout of this part needs about 14 GB of memory.

``nb_trk_complete`` is laid out on a die sized for its pins at 14% (133 um,
8,252 pins on 10,947 positions with a pin on every track), from the tree of
``0ac1584``, whose ``nb_trk_complete`` is that of the final RTL, by the step
of ``make pnr`` for its line (``make -C syn unit UNIT=nb_trk_complete
UNIT_STAGE=finish``, two cores). Synthesis gave 23,105 cells and 488 flops,
with 506.7 ps of setup slack at WC from ``want_rsp`` and ``want_wr`` to the
load vectors. After CTS no setup path failed, and 267 endpoints failed hold
by up to 47.0 ps with the 20 ps margin counted, mostly the slot registers and
the pick pointers of the slot groups, which the repair fixed with 629 hold
buffers. Global routing left 75.3 ps of setup slack at WC. The routed layout
meets every criterion: 37,124 nets routed, no DRC, setup +85.7 ps at WC
(``want_rsp`` to the data register of the response slot,
``u_rsp_slot/data``) and +747.3 ps at BC, hold +53.8 ps at WC and +15.3 ps
at BC (``want_copy`` into the pick pointer of the copy slot). The first
detailed routing pass left 10,741 violations, the router peaked at 12.7 GB,
and the flow took 87 minutes.

The tracker table at 8 MSHRs and 8 WBBs (``+NB_LAYOUT_TRACKERS``) meets every
criterion on its die at 35% with a pin on every track, from the tree of
``e7ed523``, whose ``nb_trk_table`` is that of the final RTL: 25,420 nets
routed, no DRC, setup +95.7 ps at WC (from the ``fwd_hold`` flops to the
output of the same name) and +234.1 ps at BC, hold +31.5 ps at WC and
+13.9 ps at BC (``mod_done`` into ``mod_need_q``), 24,569 cells, 37 minutes.
The router peaked at 7.4 GB. An earlier try at 12% utilization with the
default pin spacing reached detailed routing with its router at 11 GB and
was stopped.

The first layout of ``nb_io_port`` on its current RTL (tree of ``0ac1584``)
routed every net with no DRC and met setup (+247.1 ps at WC), but missed hold
at BC by 2.9 ps on eight endpoints, all write-data pins of the staging
macros fed from the write side's accumulation flops (``u_wr/acc_q``), which
passed the repair after CTS and global routing. The I/O port now keeps the
20 ps hold margin of the parts (``syn/config.mk``). The second try (tree of
``e7ed523``) meets every criterion: 26,908 nets routed, no DRC, setup
+244.9 ps at WC (``reg_io_cap`` to the read side's split line,
``u_rd/split_line_q``) and +891.3 ps at BC, hold +36.9 ps at WC and +7.8 ps
at BC (``io_slice_wdata`` into a staging macro), 25,616 cells, 43 minutes,
router peak 8.3 GB.

The error reporting of the I/O port changed after that layout (each error
source has its own line to the registers, design review row P1), so the
unit was laid out again on the RTL of ``ed4c812`` (tree of ``8c51203``),
under the earlier crossings, with a staged-RAM layout and then test runs, a
synthesis and simulation builds beside it. It meets every criterion:

.. code-block:: text

   nb_io_port     PASS  nets 26969/26969 routed, DRC 0, WC setup 323.5/0.0, hold WC 39.2 BC 11.0, BC setup 859.2 ps, cells 25682, area 4567.9 um2, 111 min

The router peaked at 8.3 GB. The run time is that of a loaded machine.

The fixes of design review rows M1 and Q1 changed ``nb_amo_modify`` and
``nb_part``, so both were laid out again on the final RTL (trees of
``e7ed523`` and ``a7de39b``, whose RTL of the two units is that of
``55edead``), and both meet every criterion. ``nb_amo_modify`` at 8 MSHRs and
8 WBBs: 25,837 nets routed, no DRC, setup +524.6 ps at WC (``egr_lb_rd`` to
``lb_egr_rd_ready``) and +824.7 ps at BC, hold +34.0 ps at WC and +6.3 ps at
BC (``egr_lb_rd`` to ``amo_lb_rd``), 24,721 cells, 57 minutes, router peak
8.4 GB. ``nb_part``: 14,627 nets routed, no DRC, setup +32.3 ps at WC
(``p4_llc_new`` to ``shadow_event_q``) and +222.5 ps at BC, hold +41.2 ps at
WC and +20.7 ps at BC (removal of ``rst_n``), 12,739 cells, 33 minutes,
router peak 4.1 GB. The limit test's new select at a recount commit is not
on the worst path of the part.

The line buffers (``nb_line_buf``) synthesize to 27,267 cells, 2,927 flops,
16 macros and +424.0 ps of setup at WC. The first two tries left the macros
to the macro placer and failed before detailed routing. At the default 40%
utilization global routing ended with 59 overflows (``GRT-0116``), spread
over M2 to M7 in the narrow channels between the macros. At 30% global
routing had no overflow, but the slew repair that follows it inserted 24
buffers, one of which detailed placement could not legalize (``DPL-0036``).

To see where the congestion sits, we ran the flow of the unit to its grt target
in the form of those tries (30%, with the repair after global
routing skipped) on the RTL of ``23de42d``. The placer put the macros
against the left and bottom edges of the 143 um die, in columns 4 um apart.
Every pin of a fakeregfile macro is on one side (212 pins along 33.6 um on
the MSHR macros, 154 along 16.8 um on the WBB macros), and each of those
sides faced the back of the next macro. With the 2 um halos the gaps hold
no cells at all. Global routing cleared its overflow only in the 24th of
its 30 extra iterations. After the fifth, 501 gcells overflowed (726 tracks),
500 of them in the horizontal direction. All but a few lie in the 40 by 40 um
corner where the 12 WBB macros stand and along the left edge beside the
MSHR macros. The nets through them are mostly read data leaving the macros:
the bank read ports ``lb_dat_rdata`` make 2,926 of the 5,599 entries, the
macro outputs, the ALU read port and the port buffers most of the rest,
then the bank fill inputs and the tie nets of the write masks. The write
data into the macros appears only 17 times.

The unit is a crossbar cut by bit. The write mux of an array takes the same
bit of each of its writers, and the read mux of each reader takes the same
bit of all three arrays, so the wires of one bit stay among themselves but
reach every array. ``syn/macros_nb_line_buf.tcl`` now places the macros for
that (``MACRO_PLACEMENT_TCL``). Each array has one row, with the MSHR array
between the two WBB arrays and 17.8 um of open core between the rows. Within
a row each macro stands at the right end of the column of its own bits,
facing left, so bit 100 of all three arrays lies in one vertical band of the
die. Every macro is an island with 24 um (MSHR) or 15.7 um (WBB) of core on
its pin side and routing on all layers around it. The repair after global
routing runs again, because the closed gaps where its buffer failed are gone,
and the unit repairs hold with the 20 ps margin of the I/O port, whose
staging macros missed hold at their write-data pins by 2.9 ps.

The third try ran ``make -C syn unit UNIT=nb_line_buf UNIT_STAGE=finish``
(``NUM_CORES=3``) from an empty folder on the tree of ``c7ab460``, whose RTL
is that of ``23de42d``. Against the diagnostic run of the old form, global
placement ended at 308,702 um of wire instead of 444,372 um, and global
routing needed one extra iteration instead of 24, with 427,644 um of wire
instead of 620,060 um and 22.7% of the routing resources in use instead of
33.8%. No layer overflowed. The repair after global routing found one slew
violation and inserted one buffer, then 154 hold buffers for 121 endpoints,
and detailed placement legalized all of them. After that repair the worst
setup slack was +136.9 ps over both corners. Detailed routing started 14 minutes into
the run. Its first pass left 12,507 violations with the router at 12.6 GB
(peak).

That try had not finished detailed routing when these figures were taken,
so the unit has no release line yet and stays listed as a miss. Its report
will be ``build/syn/unit/nb_line_buf/pnr_report.txt``, to be read with
``syn/summary.py --release``.

Layouts under the P4 and P1 crossings
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The crossings of `Ports that leave a unit without a register`_ changed the
constraints of ``nb_decide``, ``nb_trk_cam``, ``nb_trk_table``,
``nb_snoop_engine``, ``nb_trk_alloc``, ``nb_part``, ``nb_trk_complete``,
``nb_trk_errors``, ``nb_issue_arb``, ``nb_data_bank``, ``nb_regs``,
``nb_maint``, ``nb_io_port``, ``nb_ingress`` and ``nb_scrub``. Each is laid
out again from an empty folder with the step that ``make pnr`` runs for its
line (``make -C syn unit UNIT=<unit> UNIT_STAGE=finish`` with
``NUM_CORES=3``), one at a time, and judged with ``syn/summary.py
--release``. The joined slack of a crossing from two layouts is the driver's
slack at its output plus the receiver's slack at its input, both read by
hand from the routed layouts with extracted parasitics and the propagated
clock. Because each slack counts the 60 ps setup uncertainty, the sum counts
it twice.

The present crossings are those of ``25b9d08``. The layouts below ran on
that tree or on the trees of ``1e0357a`` and ``bee39c0``, which have the same
constraints and add only the setup margin of the CAM and then the hold margin
of ``nb_maint`` to ``syn/config.mk``. The router peak
is the peak memory of the detailed-routing step in its log.

.. list-table:: Layouts under the present crossings, ``make pnr`` step of each unit at 3.0 ns (slack in ps)
   :header-rows: 1

   * - Unit
     - Tree
     - Routed nets
     - DRC
     - WC setup
     - BC setup
     - WC hold
     - BC hold
     - Cells
     - Cell area (um2)
     - Flow time
     - Router peak
   * - ``nb_trk_cam``, first try (fails setup)
     - ``25b9d08``
     - 17,715 of 17,715
     - 0
     - -3.1 / -3.1
     - 244.5 / 0.0
     - 122.1
     - 46.1
     - 14,015
     - 1,703.6
     - 16 min (3)
     - 2.9 GB
   * - ``nb_decide``
     - ``25b9d08``
     - 14,342 of 14,342
     - 0
     - 21.8 / 0.0
     - 279.5 / 0.0
     - 64.1
     - 17.4
     - 12,664
     - 1,123.8
     - 16 min (3)
     - 2.8 GB
   * - ``nb_trk_cam``, second try
     - ``1e0357a``
     - 17,715 of 17,715
     - 0
     - 17.9 / 0.0
     - 247.9 / 0.0
     - 122.8
     - 46.3
     - 14,015
     - 1,704.1
     - 15 min (3)
     - 2.9 GB
   * - ``nb_trk_errors``
     - ``1e0357a``
     - 151 of 151
     - 0
     - 192.3 / 0.0
     - 273.0 / 0.0
     - 59.7
     - 22.3
     - 147
     - 7.9
     - 1 min (3)
     - 1.1 GB
   * - ``nb_maint``, first try (fails hold)
     - ``1e0357a``
     - 8,140 of 8,140
     - 0
     - 162.2 / 0.0
     - 374.0 / 0.0
     - 7.4
     - -0.3
     - 7,307
     - 965.9
     - 10 min (3)
     - 3.1 GB
   * - ``nb_scrub``
     - ``1e0357a``
     - 424 of 424
     - 0
     - 959.2 / 0.0
     - 1,166.0 / 0.0
     - 14.3
     - 4.8
     - 385
     - 44.6
     - 2 min (3)
     - 1.5 GB
   * - ``nb_maint``, second try
     - ``bee39c0``
     - 8,797 of 8,797
     - 0
     - 161.8 / 0.0
     - 374.5 / 0.0
     - 44.9
     - 17.7
     - 7,964
     - 1,013.8
     - 25 min (3)
     - 3.1 GB
   * - ``nb_part``
     - ``bee39c0``
     - 14,657 of 14,657
     - 0
     - 52.3 / 0.0
     - 223.4 / 0.0
     - 58.7
     - 20.9
     - 12,768
     - 1,413.0
     - 22 min (3)
     - 4.4 GB
   * - ``nb_trk_alloc``
     - ``bee39c0``
     - 2,666 of 2,666
     - 0
     - 113.2 / 0.0
     - 241.2 / 0.0
     - 40.2
     - 17.5
     - 2,165
     - 207.9
     - 8 min (3)
     - 2.1 GB
   * - ``nb_regs``
     - ``bee39c0``
     - 14,749 of 14,749
     - 0
     - 81.4 / 0.0
     - 651.8 / 0.0
     - 32.5
     - 8.1
     - 13,452
     - 1,540.4
     - 55 min (3)
     - 4.8 GB
   * - ``nb_io_port``, second try (flat synthesis)
     - ``ea771b9``
     - 28,424 of 28,424
     - 0
     - 33.5 / 0.0
     - 569.3 / 0.0
     - 45.1
     - 12.6
     - 27,126
     - 4,691.4
     - 62 min (4)
     - 8.8 GB

.. code-block:: text

   nb_trk_cam     FAIL  nets 17715/17715 routed, DRC 0, WC setup -3.1/-3.1, hold WC 122.1 BC 46.1, BC setup 244.5 ps, cells 14015, area 1703.6 um2, 16 min  missed: setup at WC
   nb_decide      PASS  nets 14342/14342 routed, DRC 0, WC setup 21.8/0.0, hold WC 64.1 BC 17.4, BC setup 279.5 ps, cells 12664, area 1123.8 um2, 16 min
   nb_trk_cam     PASS  nets 17715/17715 routed, DRC 0, WC setup 17.9/0.0, hold WC 122.8 BC 46.3, BC setup 247.9 ps, cells 14015, area 1704.1 um2, 15 min
   nb_trk_errors  PASS  nets 151/151 routed, DRC 0, WC setup 192.3/0.0, hold WC 59.7 BC 22.3, BC setup 273.0 ps, cells 147, area 7.9 um2, 1 min
   nb_maint       FAIL  nets 8140/8140 routed, DRC 0, WC setup 162.2/0.0, hold WC 7.4 BC -0.3, BC setup 374.0 ps, cells 7307, area 965.9 um2, 10 min  missed: hold at BC
   nb_scrub       PASS  nets 424/424 routed, DRC 0, WC setup 959.2/0.0, hold WC 14.3 BC 4.8, BC setup 1166.0 ps, cells 385, area 44.6 um2, 2 min
   nb_maint       PASS  nets 8797/8797 routed, DRC 0, WC setup 161.8/0.0, hold WC 44.9 BC 17.7, BC setup 374.5 ps, cells 7964, area 1013.8 um2, 25 min
   nb_part        PASS  nets 14657/14657 routed, DRC 0, WC setup 52.3/0.0, hold WC 58.7 BC 20.9, BC setup 223.4 ps, cells 12768, area 1413.0 um2, 22 min
   nb_trk_alloc   PASS  nets 2666/2666 routed, DRC 0, WC setup 113.2/0.0, hold WC 40.2 BC 17.5, BC setup 241.2 ps, cells 2165, area 207.9 um2, 8 min
   nb_regs        PASS  nets 14749/14749 routed, DRC 0, WC setup 81.4/0.0, hold WC 32.5 BC 8.1, BC setup 651.8 ps, cells 13452, area 1540.4 um2, 55 min
   nb_io_port     PASS  nets 28424/28424 routed, DRC 0, WC setup 33.5/0.0, hold WC 45.1 BC 12.6, BC setup 569.3 ps, cells 27126, area 4691.4 um2, 62 min

The first try of ``nb_trk_cam`` under the present crossings misses setup at
WC by 3.1 ps on one endpoint, again from ``p4_valid`` to ``p4_match``. Global
routing left that path +2.7 ps, and detailed routing took about 6 ps of it,
as it took 10.6 ps from the +0.1 ps that the second try at 1,850 ps had after
global routing. Of the 493 ps from ``p4_valid`` to the pin, about 220 ps are
the input and the buffer tree that carries it to the compares of all 80
trackers. The other ports of the CAM keep at least 30.5 ps (``line`` to
``p1_hit``), and ``fwd_ok`` to ``p1_fwd`` keeps 42.7 ps. The flow repairs
setup only up to global routing, so the second try keeps 25 ps in hand in
that repair (``SETUP_SLACK_MARGIN`` in ``syn/config.mk``) and changes
nothing else.

The second try of ``nb_trk_cam`` meets every criterion. After global routing
every path kept at least 25.3 ps, and the routed layout keeps 17.9 ps on
``p4_valid`` to ``p4_match``. The repair sized up the buffers of ``p4_valid``
and added no cell (14,015 cells, 0.5 um2 more than the first try). The P1
compare keeps 34.9 ps (``line`` to ``p1_tail``) and ``fwd_ok`` to ``p1_fwd``
47.3 ps.

``nb_decide`` meets every criterion. Its layout gives the same figures as
its layout with ``alloc_valid`` at 1,850 ps below, and the worst slack at
each of its ports equals that layout's timed again by hand at 1,800 ps.
``alloc_valid`` leaves at 1,352 ps and keeps 388.3 ps, so the earlier
crossing cost the flow nothing there. The worst path is still ``look`` to
``upd_plan`` (21.8 ps), which global routing had left with 4.1 ps.

``nb_trk_errors`` now has one report line for each of its two sources and
two flops (design review row E1). It meets every criterion on its die at 2%.
Its worst setup path runs from those flops to ``trk_reg_err_valid``, which
crosses at 400 ps, with 192.3 ps to spare, and its worst hold slack at BC,
22.3 ps, is on the same outputs.

The first try of ``nb_maint`` misses hold at BC by 0.3 ps on one endpoint,
from the input ``trk_arb_mshr_free`` to the flops of ``mshr_mine_q``. The
repair after CTS put in 68 hold buffers and global routing found no hold
violation, so detailed routing took the last picoseconds, as it did in
``nb_trk_errors`` and the I/O port. Its setup slack at WC fell from 861.9 to
162.2 ps, because ``maint_pipe_flush_active`` now leaves at 600 ps (from
``job_q``). The second try keeps the 20 ps hold margin of the parts in its
repair (``syn/config.mk``) and changes nothing else. It meets every
criterion. The repair after CTS put in 725 hold buffers, which add 657 cells
and 48 um2, and the worst hold slack at BC is 17.7 ps, between two flops of
the range cursor (``cmd_q`` to ``cursor_q``). Setup at WC is unchanged on the
same path (161.8 ps).

``nb_part`` meets every criterion. Its worst setup path runs from
``p4_llc_new`` (1,900 ps) to ``shadow_event_q`` with 52.3 ps, against
32.3 ps in its layout under the earlier crossings, and global routing had
left 29.1 ps over the whole part.

``nb_trk_alloc`` meets every criterion. Its worst setup path now runs from
the MSHR free count to its output ``mshr_free_cnt`` (400 ps) with 113.2 ps,
and ``mshr_take`` (2,300 ps) into that count follows at 137.1 ps. The worst
hold slack at BC, 17.5 ps, is the removal check of ``rst_n``.

``nb_scrub`` meets every criterion with the same cells, area and hold
figures as its layout under the 900 ps model. Its setup slack at WC fell by
700 ps, from 1,659.2 to 959.2 ps, because the P1 outcome now reaches it at
1,600 ps.

The first layouts under these crossings had ``alloc_valid`` cross at
1,850 ps. ``nb_decide`` was laid out under them on the tree of ``f8e2f96``,
whose constraints for it are those of ``b5e372f``, and met every criterion:

.. code-block:: text

   nb_decide      PASS  nets 14342/14342 routed, DRC 0, WC setup 21.8/0.0, hold WC 64.1 BC 17.4, BC setup 279.5 ps, cells 12664, area 1123.8 um2, 31 min

Its worst path ran from ``look`` (850 ps) to ``upd_plan`` (1,950 ps), which
the synthesized part met with 162.9 ps, and ``look`` to ``alloc_rec`` and
``alloc_plan`` (1,450 ps) followed at 36.1 and 48.4 ps. ``alloc_valid``
kept 438.3 ps in the layout, against 168.5 ps before placement, and
``bank_req`` kept 99.4 ps. The router peaked at 2.7 GB.

The first layout of ``nb_trk_cam`` under those crossings routed every one of
its 17,724 nets with no DRC in 16 minutes, but missed setup at WC by 33.3 ps
(TNS -42.9 ps) from ``fwd_ok`` (then 1,000 ps) to ``p1_fwd`` (1,450 ps), and
by 4.2 ps from ``p4_valid`` to ``p4_match`` (then 2,300 ps). Hold was
+121.7 ps at WC and +45.9 ps at BC, setup at BC +183.5 ps, with 14,024
cells. The table delivers ``fwd_ok`` by about 650 ps before placement, so
``fwd_ok`` now crosses at 900 ps on both sides. ``p4_match`` now crosses at
2,350 ps, which takes the 50 ps from the glue's share of a path that misses
anyway. The second try ran on the tree of ``b5e372f`` and passed everything
but setup at WC, which it missed by 10.5 ps (TNS -21.1 ps, five endpoints),
all from ``p4_valid`` to ``p4_match``:

.. code-block:: text

   nb_trk_cam     FAIL  nets 17733/17733 routed, DRC 0, WC setup -10.5/-21.1, hold WC 119.1 BC 44.0, BC setup 208.0 ps, cells 14033, area 1704.9 um2, 18 min  missed: setup at WC

``alloc_valid`` of ``nb_decide`` qualifies every one of the 80 compares of
the CAM's P4 match, so the CAM's share starts at the latest of the plan's
outputs and fans out across the die. In the routed ``nb_decide``
``alloc_valid`` had 438.3 ps to spare at 1,850 ps, so the miss was one of
sharing, not of the path. Timed again by hand with ``alloc_valid`` at
1,800 ps, the two routed layouts gave the CAM +39.5 ps on ``p4_valid`` and
+9.6 ps overall, and ``nb_decide`` +388.3 ps on ``alloc_valid`` and +21.8 ps
overall. That is the crossing the present constraints give.

.. list-table:: Joined slack of the P4 crossings from the routed layouts (ps, WC)
   :header-rows: 1

   * - Crossing
     - Layouts
     - Driver slack at its output
     - Receiver slack at its input
     - Joined slack
   * - ``alloc_rec`` to CAM ``p4_line`` (1,450)
     - present crossings, CAM second try
     - 36.1
     - 176.7
     - 212.8
   * - ``alloc_valid`` to CAM ``p4_valid`` (1,800)
     - present crossings, CAM second try
     - 388.3
     - 17.9
     - 406.2
   * - ``alloc_rec`` to CAM ``p4_line`` (1,450)
     - present crossings, CAM first try
     - 36.1
     - 183.8
     - 219.9
   * - ``alloc_valid`` to CAM ``p4_valid`` (1,800)
     - present crossings, CAM first try
     - 388.3
     - -3.1
     - 385.2
   * - ``alloc_rec`` to CAM ``p4_line`` (1,450)
     - ``alloc_valid`` at 1,850, CAM second try
     - 36.1
     - 199.8
     - 235.9
   * - ``alloc_valid`` to CAM ``p4_valid`` (1,850)
     - ``alloc_valid`` at 1,850, CAM second try
     - 438.3
     - -10.5
     - 427.8

The layout of ``nb_trk_table`` (8 MSHRs and 8 WBBs, tree of ``b5e372f``)
was stopped in its first detailed routing pass, at 60% with 2,799
violations and a router of 6.9 GB, and has no result. ``nb_trk_complete``,
whose router took 12.7 GB, did not start, because the machine had 14.5 GB
available against the 16 GB it needs. ``nb_regs`` was laid out instead on
the tree of ``bee39c0`` and passes, with +81.4 ps of setup at WC against
+137.9 ps under the earlier crossings.

``nb_io_port`` is laid out on the final RTL (the tree of ``ea771b9`` has the
RTL of ``1793327``, whose logic is that of the final RTL). Its first try,
with the I/O write side and the slot pool synthesized as separate modules,
missed setup at WC by 32.0 ps after global routing on eight paths from
``trk_io_retire`` (1,900 ps crossing) through the slot release of
``u_slots`` into the burst counters ``u_wr/entry_ops_q``. About 1,020 ps of
logic in 21 levels has to fit after the crossing, and repair after CTS
stopped at -14.3 ps with a setup margin of 0 or 40 ps alike. That path is
not new: on the RTL before the write order change it had +49.9 ps after
synthesis, against +73.5 ps now. Its router was then killed for want of
memory in detailed routing. The second try synthesizes the unit flat
(``SYNTH_HIERARCHICAL = 0`` for ``nb_io_port`` in ``syn/config.mk``), which
starts the same path at +127.3 ps, and meets every criterion. The worst path
at WC is still ``trk_io_retire`` into ``u_wr/entry_ops_q`` (+33.5 ps), and
the worst hold endpoint at BC a staging macro's write data from
``u_wr/acc_q`` (+12.6 ps). The registers of the write order change keep at
least +433.1 ps (``u_wr/open_q``, from the P4 plan). The cell area is
3,363.5 um2 and the macros 1,327.9 um2. The other units whose constraints
changed (``nb_trk_table``, ``nb_snoop_engine``, ``nb_trk_complete``,
``nb_issue_arb``, ``nb_data_bank`` and ``nb_ingress``) have no layout under
the present crossings, so their rows above are of the earlier crossing
times.

Gate-level check
----------------

``make gate`` simulates the routed netlist of ``nb_learn_regs``
(``6_final.v``) in Icarus with the ASAP7 cell models of the flow
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``), beside the RTL of the same
unit. Every flop of the netlist starts unknown. The testbench holds reset for
four cycles with the inputs idle, then drives random APB setup and access
phases to the learning registers and counters, random learning events and
verdicts for 2,000 cycles. In every cycle after reset it checks that every
output of the netlist is known and equal to the RTL's, and it also requires
that some reads return non-zero data. Inputs change on the falling edge,
because the zero-delay clock tree of the netlist could otherwise let an input
reach a flop ahead of its clock.

On the routed ``nb_learn_regs`` above (the 49-minute layout of the table),
``make gate`` printed ``TEST PASSED`` with seeds 1, 2 and 3 (no unknown
output, no mismatch, 1,249 to 1,321 reads with data), as it did on the
earlier layout. To see that the check can fail, we swapped one inverter of a copy
of the netlist for a buffer, and the run reported 17 mismatches. Faults in the
upper bits of the 32-bit counters would go unseen, because 2,000 cycles do not
reach them.

The synthesized 256 KiB slice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-slice`` runs an X check on the synthesized netlist of the whole
256 KiB slice (``1_2_yosys.v`` of ``make -C syn synth SYNTH_SETS=256``, or
the file ``NETLIST`` names) in Icarus, with the same ASAP7 cell models and
simple models of the fakeram and fakeregfile macros in
``dv/gate/asap7_macros.v``. Every flop and macro row starts unknown, and so do
the inputs and ``rst_n`` for two cycles. The testbench then holds reset for
eight cycles with every input idle and watches 26 outputs for 200 cycles,
through the initialization walk: every valid and ready, ``slice_apb_pready``,
``slice_apb_pslverr``, ``slice_irq``, and the last and user bits of memory W
and I/O R. It requires REQ ready to rise in that time and ends with an APB
read of ``NB_LEARN_CTRL``, whose reset value is 0x30. It names every output
that was unknown in any cycle.

``make gate-slice SIM=verilator`` runs the same testbench in Verilator on the
rewritten netlist described below. Verilator has no X, so its form of the
check is weaker. Every flop and macro row starts at a random value, the
testbench prints the 26 outputs in every cycle, and the runs of the seeds in
``SEEDS`` (1, 2 and 3 unless set) must agree in every cycle. An output that
depends on the initial state is found only where the seeds give it
different values.

``make gate-slice-test`` runs one top-level test (``TEST``, top_smoke unless
set) on the same netlist in Verilator. Verilator does not take the UDP tables
of the ASAP7 cell models, so ``dv/gate/netlist_to_assigns.py`` first rewrites
the netlist from the cells' Liberty views (typical corner, RVT): every
combinational cell becomes one continuous assignment of its Liberty function,
and every flop stays an instance of a model written from its ``ff`` group.
The design's modules, nets and macro instances are kept as they are. The
netlist ports are plain vectors of the widths of the packed structs, which
connect to the testbench by name. Verilator starts every flop and macro row
at a random value (``+verilator+rand+reset+2``), as in ``make test``.

The rewrite was compared once with the RTL on the synthesized ``nb_scrub``
in Verilator, with a testbench that is not kept: 20,000 cycles of random
inputs from two random initial states, about 2,000 of them with
``scrub_arb_valid`` high, gave no mismatch.

The gate build of tb_top (``dv/gate/files_top.f``) leaves out
``NB_SLICE_BACKDOOR``. Every reference of tb_top and its tests into the
slice's RTL sits behind that define, and the checkers of ``rtl/chk`` are not
compiled, because they bind into RTL modules. In the gate build:

* the reset port checker and the cover monitor take the end of the
  initialization walk from the first REQ ready after reset, not from the
  slice's ``pipe_all_init_done``. A transfer on any other channel before it
  is still caught, but the REQ check of the walk cannot fire.
* the final flush of every test runs and memory is compared with the
  scoreboard, but the LLC and SF are not counted afterwards, which needs the
  array backdoor.
* a test that reads the coherence events, the array backdoor or another
  probe of the slice's internals fails at its first use, with a message that
  names ``NB_SLICE_BACKDOOR``. top_smoke and top_hit_latency use none of them.

``BUILD_WRAPPER`` puts a command in front of the compile of either target,
for example a lock on a shared machine.

``make gate-slice`` ran first on a netlist of ``make -C syn synth
SYNTH_SETS=256`` at commit ``ecef5ba`` (578,108 cells, 74,832 flops and 168
macros, 80 MB), with Icarus 13.0 and with Verilator 5.052. The 256 KiB table
above gives 578,276 cells and the same flops for its run of that RTL, and the
difference was not traced. It then ran in Icarus on the netlist of commit
``8a7c780`` (578,301 cells, a run not in that table), whose RTL adds to that
of ``ecef5ba`` the valid gating of the four outputs the first run found
unknown. One later row is on the netlist of ``769cc37``, and the last rows
on the netlists of the final RTL, at ``b265dbf`` and at ``c198a8c``, whose
``rtl/`` equals that of ``b265dbf`` (573,388 cells, 74,837 flops and 168
macros, as in the table above), and on the netlist of commit ``126da54``,
whose ``rtl/`` and ``syn/`` are those of ``c198a8c``.

.. list-table:: Gate-level runs of the synthesized 256 KiB slice
   :header-rows: 1

   * - Target
     - Result
     - Cost
   * - ``make gate-slice``
     - Failed. ``slice_mem_wlast``, ``slice_mem_wuser``, ``slice_io_rlast``
       and ``slice_io_ruser`` were unknown in all 200 cycles after reset. The
       other 22 outputs were known in every cycle, REQ ready rose 130 cycles
       after reset, and ``NB_LEARN_CTRL`` read 0x30.
     - compile 91 s, peak 6.5 GB; 254 s in all, the simulation in about
       2.3 GB
   * - ``make gate-slice SIM=verilator``
     - Failed. ``slice_mem_wlast`` and ``slice_io_rlast`` differed between
       seeds 1, 2 and 3 in all 200 cycles. The other 24 outputs were equal in
       every cycle, and each run saw REQ ready 130 cycles after reset and
       read 0x30 from ``NB_LEARN_CTRL``.
     - build 1,697 s (Verilator 1,427 s in 5.5 GB, then the C++ compile at
       ``-O0``, two jobs); about 3 s per run
   * - ``make gate-slice``, commit ``8a7c780``
     - Passed. Every one of the 26 control outputs was known in every cycle
       from reset through 200 cycles after it, and REQ ready rose 130 cycles
       after reset.
     - compile 78 s; 192 s in all
   * - ``make gate-slice``, commit ``769cc37``
     - Passed, with the same figures, and ``NB_LEARN_CTRL`` read 0x30
     - compile 157 s, peak 6.4 GB; 429 s in all on a loaded machine
   * - ``make gate-slice``, commit ``b265dbf`` (final RTL)
     - Passed. No control output unknown in any cycle, REQ ready 130 cycles
       after reset, no error
     - compile 102 s; 244 s in all
   * - ``make gate-slice``, commit ``c198a8c`` (RTL of ``b265dbf``)
     - Passed. No control output unknown in any cycle, REQ ready 130 cycles
       after reset, and ``NB_LEARN_CTRL`` read 0x30
     - compile 67 s, peak 6.4 GB; 153 s in all
   * - ``make gate-slice SIM=verilator``, commit ``c198a8c``
     - Passed. All 26 control outputs were equal between seeds 1, 2 and 3
       in each of the 200 cycles. Each run saw REQ ready 130 cycles after
       reset and read 0x30 from ``NB_LEARN_CTRL``.
     - build 1,028 s (Verilator at 5.6 GB, then the C++ compile at ``-O0``,
       two jobs); 1,041 s in all
   * - ``make gate-slice``, netlist of the final RTL (synthesized at
       ``1793327``)
     - Passed. No control output unknown in any cycle, REQ ready 130 cycles
       after reset, no error
     - compile 538 s, peak 6.4 GB; 643 s in all, beside a layout
   * - ``make gate-slice-test``, top_smoke seed 1, the same netlist
     - Passed in 16,920 cycles, with no error
     - Verilator 1,704 s. The C++ compile at two jobs was stopped after
       about 14 minutes to give a layout its memory and finished by hand on
       one job in 1,052 s (9.4 GB for one compile unit); run 72 s
   * - top_hit_latency seed 1 on the same build, by hand with the script's
       plusargs
     - Passed in 17,667 cycles, 11 cycles from REQ to the first DAT beat in
       each of the four banks
     - run 85 s
   * - ``make gate-slice``, netlist of ``rtl/`` of ``43eca02`` (synthesized
       at ``a17f367``)
     - Passed. No control output unknown in any cycle, REQ ready 130 cycles
       after reset, no error
     - compile 67 s; 157 s in all
   * - ``make gate-slice-test``, top_smoke seed 1, the same netlist
     - Passed in 16,920 cycles, with no error
     - build 5,533 s at two jobs on a machine with a load of 20 to 30
       (a CI run, a seed sweep and layouts); run 116 s
   * - top_hit_latency seed 1 on the same build, by hand with the script's
       plusargs
     - Passed, 11 cycles from REQ to the first DAT beat in each of the four
       banks
     - run under the same load
   * - ``make gate-slice``, commit ``d2ec3ad`` (``rtl/`` of ``ed4c812``, an
       earlier final RTL)
     - Passed. No control output unknown in any cycle, REQ ready 130 cycles
       after reset, no error
     - compile 124 s; 303 s in all, beside a CI run and a synthesis
   * - ``make gate-slice-test``, top_smoke seed 1, commit ``d62b59b``
       (netlist of the final RTL, synthesized at ``d2ec3ad``)
     - Passed in 16,920 cycles, with no error
     - build 1,770 s at two jobs, beside a layout and a seed sweep; run 69 s
   * - top_hit_latency seed 1 on the same build, by hand with the script's
       plusargs
     - Passed in 17,667 cycles, 11 cycles from REQ to the first DAT beat in
       each of the four banks
     - run 61 s
   * - ``make gate-slice-test``, top_smoke seed 1, commit ``126da54``
       (RTL of ``b265dbf``)
     - Passed in 16,920 cycles, with no error
     - rewrite 9 s, build 2,325 s (peak 11.6 GB), run 70 s
   * - top_hit_latency seed 1 on the same build, commit ``126da54``
     - Passed in 17,667 cycles, 11 cycles from REQ to the first DAT beat in
       each of the four banks
     - run 86 s

The four outputs that stay unknown are the last and user bits of memory W
and I/O R. They come from the payload of FIFOs whose storage has no reset,
and they are unknown only while their valid is low, which the AXI rules
allow. The check treats them as control outputs and so fails. The Verilator
form agrees for the two of them that seeds 1 to 3 happen to set apart. We now
drive the four with an AND of their valid (``rtl/nb_mem_wr.sv`` and
``rtl/nb_io_rd.sv``), which changes nothing while valid is high, and both
forms of the check pass on the netlist of that RTL. The same seeds set
``slice_mem_wlast`` and ``slice_io_rlast`` apart on the old netlist, and on
the new one no output differs between them.

``make gate-slice-test`` ran top_smoke (seed 1) on the netlist of commit
``ecef5ba``, whose RTL lacks four changes of the final RTL: the valid gating
of the four outputs above, the W beats from the AW's presentation, the first
error by kind code and the write rotation of the line buffers. The test
passed: 16,920 cycles, every read checked against its scoreboard and memory
compared with the scoreboard after the final flush (the flush cannot count
the arrays without the backdoor). The
rewrite of the netlist took 23 s, the tb_top build on it 2,578 s on a loaded
machine, and the run 600 s of wall time (109 s of CPU).

On the netlist of ``769cc37``, ``make gate-slice SIM=verilator`` and ``make
gate-slice-test`` were started and stopped before any simulation, to leave
memory to a CI run beside them. The gate build of tb_top needs more than the
4 to 5 GB of an RTL build: Verilator took 6.3 GB, and each of its two largest
C++ files took about 5 GB to compile, so the build needs about 10 GB at two
jobs and should run alone.

On the netlist of ``c198a8c``, ``make gate-slice-test`` (top_smoke) was
stopped in the same way, 11 minutes into Verilator at 3.9 GB, because two
layout routers beside it held 15 GB and the build would have run the machine
out of memory.

The netlist of the final RTL that both tests ran on comes from ``make -C syn
synth SYNTH_SETS=256`` at commit ``126da54``. Its figures are those of the
``c198a8c`` run: 573,388 cells, 74,837 flops, 168 macros, setup +274.9 ps at
WC with the same worst paths, hold +0.6 ps at WC and -22.0 ps at BC before
CTS, and 10,460 hold endpoints short at BC. The flow steps took 19.4 minutes
and the largest process 3.2 GB. The test ran as

.. code-block:: sh

   JOBS=2 BUILD_WRAPPER="<memory lock>" make gate-slice-test \
     BUILD=<build> NETLIST=<synth_256>/results/asap7/nb_llc_slice/base/1_2_yosys.v

top_smoke passed in 16,920 cycles, the same count as on the netlist of
``ecef5ba``. It checks that a ReadShared miss is granted E after one memory
read, that the dirty write-back of the stored line allocates without a
memory write, and that a re-read by another core hits the LLC copy and is
granted M, and it compares every read and, after the final flush, memory
with the scoreboard. The rewrite took 9 s, the tb_top build
2,325 s at two jobs (Verilator up to 6.2 GB, then the C++ compile, whose
largest file took 6.7 GB), and the run 70 s. The script printed 6,019 s
for the build, because the wrapper first waited an hour for the memory to
be free. The 2,325 s run from the start of Verilator to the binary. Summed over its processes in
10 s samples, the build held more than 10 GB for about two minutes and
peaked at 11.6 GB, while two large C++ files compiled together.

``run_slice_test.sh`` removes the build before every test, so a second test
through the target costs another build. top_hit_latency (seed 1, no
plusargs in ``dv/tests/cases/top_tests.txt``) was therefore run on the
``Vtb_top`` of the top_smoke build, with the plusargs the script gives it:

.. code-block:: sh

   <build>/gate_slice_test/obj/Vtb_top +test=top_hit_latency +seed=1 \
     +verilator+seed+1 +verilator+rand+reset+2 +no_sf_inclusion

It passed in 17,667 cycles and 86 s. The hit latency from REQ to the first
DAT beat was 11 cycles in every bank, as in ``make test`` on the RTL, against
the limit of 12. Each of the four reads was checked to hit in the LLC, and
memory was compared with the scoreboard after the final flush. No other test
has run on a netlist.

Not run
=======

* A layout of the whole 256 KiB slice (see Layout).
* ``make pnr`` as one target. Its units were laid out one at a time through
  ``make -C syn unit``, which is what the target runs for each line.
* Finished layouts of ``nb_issue_arb`` (its second try was killed by the
  kernel for want of memory in its second detailed-routing pass, the router
  at 11.5 GB, after it met setup at global routing with +0.9 ps after
  repair; its RTL has changed since by the spare rule of design review row
  A1), of ``nb_ram_sp_staged`` (its second try was stopped in detailed
  routing) and of ``nb_line_buf`` (two tries failed before detailed
  routing, and the third, with its own macro placement, has no result from
  detailed routing yet, see Layout).
* Top-level tests on the netlist other than top_smoke and top_hit_latency
  (seed 1 each). top_hit_latency ran on the build of ``make
  gate-slice-test`` but not through the target, which rebuilds for every
  test.
* A layout of what is left of the tag pipeline and the tracker file beside
  their parts (see `What is left`_).
* ``make gate-slice`` on the routed netlist of the slice, which is not laid
  out (see Layout). Both gate-level targets take the netlist after synthesis.
* Recovery and removal of the reset before placement, by design of the
  synthesis report.
* Timing of the full-size slice after placement. The full size is only
  synthesized.
* Layouts under the present crossings of ``nb_trk_table``,
  ``nb_snoop_engine``, ``nb_trk_complete``, ``nb_issue_arb``,
  ``nb_data_bank`` and ``nb_ingress`` (see `Layouts under the P4 and P1 crossings`_).
* Crossings for the 118 pairs between units of the slice that are not parts,
  which need a budget per handshake chain.
