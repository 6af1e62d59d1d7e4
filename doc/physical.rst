##############
Physical flow
##############

The slice is built with the stock OpenROAD flow (ORFS) on the ASAP7 PDK, from
one design config (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). Two builds use them. ``make synth`` synthesizes the
full 2 MiB slice (``LLC_SETS=2048``) and times it at the slow corner.
``make pnr`` takes the 256 KiB slice (``LLC_SETS=256``, snoop filter scaled
with it) through the whole flow to a routed layout. The two builds differ only
in ``LLC_SETS``, and every array that shrinks with it is a macro, so the logic
is the same at both sizes.

Running the flow
================

Both targets need ORFS at ``$FLOW_HOME`` (``/opt/orfs/flow`` when unset). They
run the tools under ``nice -n 10`` with ``NUM_CORES=4`` and write everything
to ``build/syn/``.

.. code-block:: text

   make synth                # full size, synthesis and slow-corner timing
   make pnr                  # 256 KiB, synthesis to routed layout
   make -C syn unit UNIT=nb_issue_arb \
        UNIT_FILES="rtl/nb_pkg.sv rtl/nb_issue_arb.sv"

=============================  ==============================================
Output                         Contents
=============================  ==============================================
``build/syn/synth/``           ORFS work area of ``make synth``
``synth/synth_report.txt``     slack per corner, worst paths, cell and macro
                               counts, inferred memories
``build/syn/pnr/src/``         the copy of ``rtl/`` and ``syn/`` that the
                               layout was built from
``pnr/nb_llc_slice_256.v``     synthesized netlist for the gate-level test
``pnr/pnr_report.txt``         the same summary after routing, with unrouted
                               nets and router DRC count
``build/syn/unit/<name>/``     one out-of-context unit run
=============================  ==============================================

A layout of the slice runs for hours, so ``make pnr`` copies ``rtl/`` and
``syn/`` first and builds from the copy. Edits in the tree then cannot reach a
run in progress, and the copy records what was laid out.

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
``ADDITIONAL_LEFS``, ``_LIBS``     every fakeram and fakeregfile macro the
                                   wrappers can tile with
``CORNER = WC``                    synthesis maps against the slow libraries
``CORNERS = WC BC``                timing at slow and fast corners
``WC_LIB_FILES``, ``BC_LIB_FILES`` the corner's cell libraries, then the macro
                                   libraries
``MACRO_PLACE_HALO = 2 2``         matches the halo of the platform's macro
                                   power grid
``GDS_ALLOW_EMPTY = fake.*``       the fake macros have no GDS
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

=================================  ==========================================
Exception                          Reason
=================================  ==========================================
false path from ``rst_n``          the port reaches only the asynchronous
                                   clear of ``nb_rst_sync``, which releases
                                   two clock edges later. The synchronized
                                   reset is timed for recovery and removal.
=================================  ==========================================

The SDC has no ``current_design``, so out-of-context unit runs can read it.

Before placement the synchronized reset is a single unbuffered net to every
flop. The synthesis report therefore times data pins only and leaves recovery
and removal to the layout. Nets that no logic sits on (a port or a flop
driving many macro pins directly) are also unbuffered until placement, so a
pre-layout path through such a net looks slower than it will be. The
report's full worst path lists fanout, which shows these cases.

Macros
======

``nb_ram_sp`` (single port) and ``nb_ram_1r1w`` (one read, one write) hold
every RAM. An array of at most 4,096 bits stays in flops. A larger
single-port array is cut into tiles of 64, 128 or 256 rows, each a row of
256-bit macros followed by narrow ones for the remaining bits. A 1R1W array
uses the smallest register-file macro that holds its depth. The counts below
were measured by synthesizing each wrapper alone at the slice's sizes with
``make -C syn unit``. Every array mapped to macros and none inferred a memory.

.. list-table:: Macros per bank (data, tag and SF) or per array (line buffers)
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
     - 96 x 257
     - 5 fakeregfile_128x64
     - 96 x 257
     - 5 fakeregfile_128x64
   * - WBB line buffers (two)
     - 32 x 257
     - 6 fakeregfile_32x46 each
     - 32 x 257
     - 6 fakeregfile_32x46 each

With four banks the slice holds 721 macros at full size and 153 at 256 KiB.
Note that a 257-bit line-buffer row needs five 64-bit or six 46-bit
register-file columns, one more than a 256-bit row would.

Results
=======

RESULTS

Not run
=======

NOTRUN
