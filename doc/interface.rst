############################
Nessebar-LLC slice interface
############################

This page states what is seen at the ports and registers of ``nb_llc_slice``.
It is the reference for the transaction-level model and for every test, so a
rule that verification needs appears here once, in the table where it fits.

The design
==========

Nessebar-LLC is one slice of the shared last-level cache of a sixteen-core
chip. The chip instantiates eight slices behind an address hash that sits
outside the slice. A slice therefore sees full 48-bit physical addresses, but
only of the lines that the hash sends to it. Each core has a private 1 MiB
MESI L2 in front of the slices.

A slice holds 2 MiB in 2048 sets of 16 ways of 64-byte lines. Next to it sits
a snoop filter (SF) of 4096 sets by 12 ways that records, for every line an L2
may hold, a 16-bit presence vector. The slice keeps 48 read trackers (MSHRs)
and 32 write-back buffers (WBBs), so 48 misses can be in flight. Tags, SF
entries and data are split into four banks by address bits [7:6].

The LLC is a hybrid of exclusive and non-inclusive. A fill from memory goes
straight to the requesting L2 and does not allocate. An L2 eviction allocates
into the LLC unless the slice's learned verdict says the line is dead. A line
that hits in the LLC stays there and the L2 marks it C4, so it does not bounce
between the two levels. The SF alone records what the L2s hold. The LLC can
hold lines that no L2 holds, and the other way round.

The slice learns which reuse classes are dead from a few sample sets. After
every 128 sample evictions of a core it publishes a 64-bit verdict vector, and
the L2s use it to choose how to evict. The replacement and bypass scheme
follows *Hierarchy-aware Replacement and Bypass Algorithms for Last-level
Caches*, sections "Design of CHAR algorithms" and "Applying to exclusive LLC
design".

The slice talks to the L2s through a message set of its own on seven
valid/ready channels, a credit return and the verdict sideband. It reaches
memory through an AXI4 master of 256 bits, takes coherent I/O reads and writes
(with a stash hint) on an AXI4 slave of 256 bits, and has its registers on
APB. Every port runs on one clock of 333 MHz.

Sizes
-----

The parameter ``LLC_SETS`` of ``nb_llc_slice`` selects one of two sizes. The
full size is the product. The pnr size is used for place and route and
differs only in its set counts.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Item
     - Full size (``LLC_SETS`` = 2048)
     - pnr size (``LLC_SETS`` = 256)
   * - LLC capacity
     - 2 MiB, 2048 sets x 16 ways
     - 256 KiB, 256 sets x 16 ways
   * - SF
     - 4096 sets x 12 ways (49,152 entries)
     - 512 sets x 12 ways
   * - MSHRs, WBBs, banks
     - 48, 32, 4
     - 48, 32, 4

Address fields
--------------

A line address is bits [47:6] of the byte address. All set and tag fields
below are taken from the byte address.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Field
     - Full size
     - pnr size
   * - Byte offset in the line
     - [5:0]
     - [5:0]
   * - Bank
     - [7:6]
     - [7:6]
   * - LLC set index
     - [16:6]
     - [13:6]
   * - SF set index
     - [17:6]
     - [14:6]
   * - Stored LLC tag (34 bits)
     - [47:14]
     - [47:14]
   * - Stored SF tag (33 bits)
     - [47:15]
     - [47:15]

The stored tags are sized for the pnr build and kept at both sizes, so at
full size they overlap the top set-index bits. A tag matches when all its
stored bits equal the address bits.

Integration requirement
-----------------------

The address hash outside the slice must leave address bits [16:6] of the
lines that reach one slice evenly spread, as an XOR fold of upper address bits
does. A plain interleave on bits [8:6] would give each slice one bank and one
eighth of its sets. The slice does not check this.

Clock and reset
===============

The slice has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``. There is no other clock or reset domain, so a partial reset of the
slice does not exist.

``rst_n`` may be asserted at any time. Inside the slice it passes through a
two-flop synchronizer, so the logic leaves reset on the second rising edge of
``clk`` at which ``rst_n`` is sampled high. We call that edge the end of reset
below.

Reset does the following:

* Every tracker, queue, credit counter and pending transfer is dropped.
* Every register takes its reset value from the register tables. The learning
  counters, the verdict vector, the statistics and the error log are zero.
* Every output valid (``slice_l2_*_valid``, ``slice_l2_credit_valid``,
  ``slice_l2_verdict_valid``, the AXI master's ``awvalid``, ``wvalid`` and
  ``arvalid``, the AXI slave's ``bvalid`` and ``rvalid``) is low, and
  ``slice_irq`` is low.
* Every ready toward the L2s and the I/O master is low, and the AXI master's
  ``bready`` and ``rready`` are low.
* ``slice_apb_pready`` is low, so an APB access started during reset waits.

After the end of reset the slice walks every row of the tag and SF arrays and
writes it to all-invalid (all fields zero, with check bits of zero and clear
damaged marks). The walk writes one row per cycle in all four banks at once.
It takes as many cycles as a bank has SF rows, 1024 at full size and 128 at
the pnr size, plus at most 16 cycles. The data arrays are not initialized, and
nothing reads a data row of an invalid way.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - After the end of reset
     - Full size
     - pnr size
   * - APB answers (``slice_apb_pready`` high in every access phase)
     - from the first cycle
     - from the first cycle
   * - Initialization done (``NB_STATUS.INIT_DONE`` reads 1), at most
     - 1040 cycles
     - 144 cycles

No channel accepts a transfer before the walk ends. In the cycle in which
``NB_STATUS.INIT_DONE`` becomes 1, ``slice_l2_req_ready``,
``slice_l2_wb_ready``, ``slice_l2_snprsp_ready``, ``slice_l2_ack_ready``,
``slice_io_awready`` and ``slice_io_arready`` may rise, and a transfer in that
very cycle is valid. Writes to the registers during the walk take effect at
once, and a maintenance command written during the walk starts after it.

Each core's REQ credit count restarts at two on both sides.

No tracker survives a reset, so an SNPRSP or ACK that answers a message from
before the reset is dropped and counted as a protocol error, as `Errors`_
gives for any SNPRSP or ACK that no tracker expects. One presented during the
walk waits for ready like any other transfer and is dropped once taken. For
example, a CompAck presented in the second cycle after the end of reset is
held until ``slice_l2_ack_ready`` rises after the walk, and its transfer adds
1 to ``NB_ERR_PROTOCOL``.

Resets that go together
-----------------------

A slice reset clears the SF, so it requires a reset of every L2 at the same
time. An L2 that kept lines across a slice reset would hold them with no SF
entry. The memory controller and the I/O master share the slice's reset, as
AXI's ARESETn requires, so no AXI transfer is left half done. Memory keeps its
contents across a reset, and the APB master may or may not be reset.

Ports
=====

The port list is that of ``rtl/nb_llc_slice.sv``. Message types are the
packed structs of ``rtl/nb_pkg.sv``. Directions are seen from the slice.

Clock, reset and interrupt
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 333 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``slice_irq``
     - out
     - 1
     - Level interrupt, high while ``NB_IRQ_STATUS & NB_IRQ_ENABLE`` is
       non-zero

Upstream channels
-----------------

Each channel carries all sixteen cores, with the core ID in the message. The
interconnect outside the slice routes it.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``l2_slice_req_valid``
     - in
     - 1
     - REQ valid
   * - ``slice_l2_req_ready``
     - out
     - 1
     - REQ ready
   * - ``l2_slice_req_msg``
     - in
     - 197
     - ``nb_req_msg_t``
   * - ``l2_slice_wb_valid``
     - in
     - 1
     - WB valid
   * - ``slice_l2_wb_ready``
     - out
     - 1
     - WB ready
   * - ``l2_slice_wb_msg``
     - in
     - 320
     - ``nb_wb_msg_t``
   * - ``l2_slice_snprsp_valid``
     - in
     - 1
     - SNPRSP valid
   * - ``slice_l2_snprsp_ready``
     - out
     - 1
     - SNPRSP ready
   * - ``l2_slice_snprsp_msg``
     - in
     - 272
     - ``nb_snprsp_msg_t``
   * - ``l2_slice_ack_valid``
     - in
     - 1
     - ACK valid
   * - ``slice_l2_ack_ready``
     - out
     - 1
     - ACK ready
   * - ``l2_slice_ack_msg``
     - in
     - 11
     - ``nb_ack_msg_t``
   * - ``slice_l2_snp_valid``
     - out
     - 1
     - SNP valid
   * - ``l2_slice_snp_ready``
     - in
     - 1
     - SNP ready
   * - ``slice_l2_snp_msg``
     - out
     - 54
     - ``nb_snp_msg_t``
   * - ``slice_l2_rsp_valid``
     - out
     - 1
     - RSP valid
   * - ``l2_slice_rsp_ready``
     - in
     - 1
     - RSP ready
   * - ``slice_l2_rsp_msg``
     - out
     - 20
     - ``nb_rsp_msg_t``
   * - ``slice_l2_dat_valid``
     - out
     - 1
     - DAT valid
   * - ``l2_slice_dat_ready``
     - in
     - 1
     - DAT ready
   * - ``slice_l2_dat_msg``
     - out
     - 279
     - ``nb_dat_msg_t``
   * - ``slice_l2_credit_valid``
     - out
     - 1
     - One REQ credit returned this cycle
   * - ``slice_l2_credit_core``
     - out
     - 4
     - Core that gets the credit
   * - ``slice_l2_verdict_valid``
     - out
     - 1
     - One-cycle pulse when the verdict vector changes
   * - ``slice_l2_verdict``
     - out
     - 64
     - Verdict vector, bit 4c+k set when class k of core c is dead

AXI4 master to memory
---------------------

Data is 256 bits. AXI signals that are not listed (lock, QoS, region) are
absent, and the memory side must treat them as their AXI defaults.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``slice_mem_awvalid``
     - out
     - 1
     - AW valid
   * - ``mem_slice_awready``
     - in
     - 1
     - AW ready
   * - ``slice_mem_awid``
     - out
     - 6
     - Write-pending table index, 0 to 47
   * - ``slice_mem_awaddr``
     - out
     - 48
     - Line address, bits [5:0] zero
   * - ``slice_mem_awlen``
     - out
     - 8
     - Always 1 (two beats)
   * - ``slice_mem_awsize``
     - out
     - 3
     - Always 5 (32 bytes)
   * - ``slice_mem_awburst``
     - out
     - 2
     - Always INCR (2'b01)
   * - ``slice_mem_awcache``
     - out
     - 4
     - Always 4'b0011
   * - ``slice_mem_awprot``
     - out
     - 3
     - Always 3'b000
   * - ``slice_mem_wvalid``
     - out
     - 1
     - W valid
   * - ``mem_slice_wready``
     - in
     - 1
     - W ready
   * - ``slice_mem_wdata``
     - out
     - 256
     - Write data
   * - ``slice_mem_wstrb``
     - out
     - 32
     - Always all ones
   * - ``slice_mem_wlast``
     - out
     - 1
     - High on the second beat
   * - ``slice_mem_wuser``
     - out
     - 1
     - Poison of this beat
   * - ``mem_slice_bvalid``
     - in
     - 1
     - B valid
   * - ``slice_mem_bready``
     - out
     - 1
     - B ready
   * - ``mem_slice_bid``
     - in
     - 6
     - B ID
   * - ``mem_slice_bresp``
     - in
     - 2
     - B response
   * - ``slice_mem_arvalid``
     - out
     - 1
     - AR valid
   * - ``mem_slice_arready``
     - in
     - 1
     - AR ready
   * - ``slice_mem_arid``
     - out
     - 6
     - MSHR number, 0 to 47
   * - ``slice_mem_araddr``
     - out
     - 48
     - Line address, bits [5:0] zero
   * - ``slice_mem_arlen``
     - out
     - 8
     - Always 1
   * - ``slice_mem_arsize``
     - out
     - 3
     - Always 5
   * - ``slice_mem_arburst``
     - out
     - 2
     - Always INCR
   * - ``slice_mem_arcache``
     - out
     - 4
     - Always 4'b0011
   * - ``slice_mem_arprot``
     - out
     - 3
     - Always 3'b000
   * - ``mem_slice_rvalid``
     - in
     - 1
     - R valid
   * - ``slice_mem_rready``
     - out
     - 1
     - R ready
   * - ``mem_slice_rid``
     - in
     - 6
     - R ID
   * - ``mem_slice_rdata``
     - in
     - 256
     - Read data
   * - ``mem_slice_rresp``
     - in
     - 2
     - R response
   * - ``mem_slice_rlast``
     - in
     - 1
     - Last beat of the burst
   * - ``mem_slice_ruser``
     - in
     - 1
     - Poison of this beat

AXI4 slave for I/O
------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``io_slice_awvalid``
     - in
     - 1
     - AW valid
   * - ``slice_io_awready``
     - out
     - 1
     - AW ready
   * - ``io_slice_awid``
     - in
     - 8
     - AW ID
   * - ``io_slice_awaddr``
     - in
     - 48
     - Start address, any alignment
   * - ``io_slice_awlen``
     - in
     - 8
     - Beats minus one
   * - ``io_slice_awsize``
     - in
     - 3
     - Bytes per beat, log2
   * - ``io_slice_awburst``
     - in
     - 2
     - Burst type, only INCR is served
   * - ``io_slice_awuser``
     - in
     - 5
     - [0] stash hint, [4:1] partition ID
   * - ``io_slice_wvalid``
     - in
     - 1
     - W valid
   * - ``slice_io_wready``
     - out
     - 1
     - W ready
   * - ``io_slice_wdata``
     - in
     - 256
     - Write data
   * - ``io_slice_wstrb``
     - in
     - 32
     - Byte strobes
   * - ``io_slice_wlast``
     - in
     - 1
     - Last beat of the burst
   * - ``slice_io_bvalid``
     - out
     - 1
     - B valid
   * - ``io_slice_bready``
     - in
     - 1
     - B ready
   * - ``slice_io_bid``
     - out
     - 8
     - B ID
   * - ``slice_io_bresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``io_slice_arvalid``
     - in
     - 1
     - AR valid
   * - ``slice_io_arready``
     - out
     - 1
     - AR ready
   * - ``io_slice_arid``
     - in
     - 8
     - AR ID
   * - ``io_slice_araddr``
     - in
     - 48
     - Start address, any alignment
   * - ``io_slice_arlen``
     - in
     - 8
     - Beats minus one
   * - ``io_slice_arsize``
     - in
     - 3
     - Bytes per beat, log2
   * - ``io_slice_arburst``
     - in
     - 2
     - Burst type, only INCR is served
   * - ``slice_io_rvalid``
     - out
     - 1
     - R valid
   * - ``io_slice_rready``
     - in
     - 1
     - R ready
   * - ``slice_io_rid``
     - out
     - 8
     - R ID
   * - ``slice_io_rdata``
     - out
     - 256
     - Read data
   * - ``slice_io_rresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``slice_io_rlast``
     - out
     - 1
     - Last beat of the burst
   * - ``slice_io_ruser``
     - out
     - 1
     - Poison of this beat

APB
---

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``apb_slice_psel``
     - in
     - 1
     - Select
   * - ``apb_slice_penable``
     - in
     - 1
     - Access phase
   * - ``apb_slice_pwrite``
     - in
     - 1
     - Write
   * - ``apb_slice_paddr``
     - in
     - 12
     - Byte address
   * - ``apb_slice_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_slice_pstrb``
     - in
     - 4
     - Write byte strobes
   * - ``slice_apb_prdata``
     - out
     - 32
     - Read data, valid in the access phase
   * - ``slice_apb_pready``
     - out
     - 1
     - High in every access phase once out of reset
   * - ``slice_apb_pslverr``
     - out
     - 1
     - Error, for unmapped or misaligned addresses

Messages
========

The field order, widths and enum encodings are those of ``rtl/nb_pkg.sv``.
Bit positions below are those of the packed struct, most significant field
first.

Conventions shared by all messages:

* ``core`` is the L2 that sends the message (L2 to slice) or receives it
  (slice to L2).
* ``txn`` is the L2's own 6-bit transaction ID. The slice echoes it and does
  not interpret it. An L2 may reuse a ``txn`` once the transaction is complete.
* ``trk`` is a slice tracker ID, 0 to 79. IDs 0 to 47 are MSHRs and 48 to 79
  are WBBs. The L2 only copies it back.
* ``data`` is one 32-byte beat. Byte i of the beat is ``data[8i+7:8i]``, and
  beat 0 holds bytes 0 to 31 of the line. Data is little-endian.
* ``poison`` marks the beat in the same flit as unusable. It travels with the
  data through the LLC, memory and the L2s (see `Errors`_).
* ``last`` is set on the final flit of a message.
* A multi-flit message sends beat 0 first. Its flits are consecutive on the
  channel, with no flit of another message between them, but idle cycles are
  allowed between them.

REQ (``nb_req_msg_t``, 197 bits, L2 to slice, one flit)
-------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 8 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``core``
     - [196:193]
     - 4
     - Requesting core
   * - ``txn``
     - [192:187]
     - 6
     - Transaction ID, echoed in DAT or RSP
   * - ``op``
     - [186:184]
     - 3
     - ``nb_req_op_e``
   * - ``addr``
     - [183:136]
     - 48
     - Byte address. Reads and Upgrade ignore bits [5:0]. An atomic uses the
       whole address.
   * - ``part``
     - [135:132]
     - 4
     - Partition ID. Used only when the request can allocate into the LLC
       (an atomic, or the back-invalidation that the request starts)
   * - ``amo_op``
     - [131:129]
     - 3
     - ``nb_amo_op_e``, atomics only
   * - ``amo_dword``
     - [128]
     - 1
     - 0 for a 32-bit atomic, 1 for 64-bit
   * - ``amo_operand``
     - [127:64]
     - 64
     - Operand (bits [31:0] for 32-bit)
   * - ``amo_compare``
     - [63:0]
     - 64
     - Compare value of compare-and-swap (bits [31:0] for 32-bit)

.. list-table:: ``nb_req_op_e``
   :header-rows: 1
   :widths: 30 10 60

   * - Name
     - Code
     - Answer
   * - ``NB_REQ_READ_SHARED``
     - 0
     - DAT, two flits, state S, E or M
   * - ``NB_REQ_READ_UNIQUE``
     - 1
     - DAT, two flits, state E or M
   * - ``NB_REQ_UPGRADE``
     - 2
     - RSP UpgradeGrant, or DAT (E or M) when the core was invalidated in a
       race
   * - ``NB_REQ_ATOMIC``
     - 3
     - DAT, one flit, op ``NB_DAT_ATOMIC``
   * - reserved
     - 4 to 7
     - RSP ``NB_RSP_ERROR``, protocol error

.. list-table:: ``nb_amo_op_e`` (new value stored, with ``old`` the value in memory)
   :header-rows: 1
   :widths: 22 10 68

   * - Name
     - Code
     - New value
   * - ``NB_AMO_ADD``
     - 0
     - old + operand, wrapping
   * - ``NB_AMO_SWAP``
     - 1
     - operand
   * - ``NB_AMO_CAS``
     - 2
     - operand if old equals compare, else old
   * - ``NB_AMO_SMIN``
     - 3
     - the smaller of old and operand, as signed numbers
   * - ``NB_AMO_SMAX``
     - 4
     - the larger, signed
   * - ``NB_AMO_UMIN``
     - 5
     - the smaller, unsigned
   * - ``NB_AMO_UMAX``
     - 6
     - the larger, unsigned
   * - reserved
     - 7
     - RSP ``NB_RSP_ERROR``, protocol error

WB (``nb_wb_msg_t``, 320 bits, L2 to slice)
-------------------------------------------

A WriteBack is two flits (beat 0 with ``last`` clear, then beat 1 with
``last`` set). An EvictNotice is one flit with ``last`` set. The header fields
are equal on both flits of a WriteBack, and the slice takes them from beat 0.

.. list-table::
   :header-rows: 1
   :widths: 18 12 8 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``core``
     - [319:316]
     - 4
     - Evicting core
   * - ``txn``
     - [315:310]
     - 6
     - Transaction ID, echoed in WbAck
   * - ``op``
     - [309]
     - 1
     - ``NB_WB_WRITE_BACK`` (0) or ``NB_WB_EVICT_NOTICE`` (1)
   * - ``line``
     - [308:267]
     - 42
     - Line address (byte address bits [47:6])
   * - ``dirty``
     - [266]
     - 1
     - Set on a WriteBack whose data is newer than memory. Ignored on an
       EvictNotice.
   * - ``cls``
     - [265:263]
     - 3
     - Reuse class ``nb_class_e``, C0 to C4 (codes 0 to 4). Codes 5 to 7
       are a protocol error.
   * - ``dead``
     - [262]
     - 1
     - The L2 applied a dead verdict to this line
   * - ``part``
     - [261:258]
     - 4
     - Partition ID for an allocation
   * - ``data``
     - [257:2]
     - 256
     - WriteBack data, one beat. Don't care on an EvictNotice.
   * - ``poison``
     - [1]
     - 1
     - This beat is poisoned
   * - ``last``
     - [0]
     - 1
     - Final flit

The reuse classes are the L2's: C0 for a wrong or premature prefetch, C1 for
clean with no demand hit, C2 for dirty with no demand hit, C3 for at least one
demand hit, and C4 once the line has hit in the LLC.

SNPRSP (``nb_snprsp_msg_t``, 272 bits, L2 to slice)
---------------------------------------------------

An answer with data is two flits, one without data is one flit. The slice
takes ``final_shared``, ``has_data`` and ``dirty`` from the first flit.

.. list-table::
   :header-rows: 1
   :widths: 18 12 8 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``core``
     - [271:268]
     - 4
     - Answering core
   * - ``trk``
     - [267:261]
     - 7
     - ``trk`` of the SNP being answered
   * - ``final_shared``
     - [260]
     - 1
     - The core keeps an S copy after this snoop
   * - ``has_data``
     - [259]
     - 1
     - Data follows (two flits)
   * - ``dirty``
     - [258]
     - 1
     - The data is newer than memory
   * - ``data``
     - [257:2]
     - 256
     - One beat
   * - ``poison``
     - [1]
     - 1
     - This beat is poisoned
   * - ``last``
     - [0]
     - 1
     - Final flit

ACK (``nb_ack_msg_t``, 11 bits, L2 to slice, one flit)
------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 8 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``core``
     - [10:7]
     - 4
     - Core that received the response
   * - ``trk``
     - [6:0]
     - 7
     - ``trk`` of that DAT or RSP

SNP (``nb_snp_msg_t``, 54 bits, slice to L2, one flit)
------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 8 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``core``
     - [53:50]
     - 4
     - Snooped core
   * - ``trk``
     - [49:43]
     - 7
     - Tracker that expects the answer
   * - ``op``
     - [42]
     - 1
     - ``NB_SNP_SHARED`` (0) or ``NB_SNP_INVALIDATE`` (1)
   * - ``line``
     - [41:0]
     - 42
     - Line address

A SnpShared asks the holder to keep at most an S copy. A SnpInvalidate asks
it to keep nothing. `L2 obligations`_ gives the answers.

RSP (``nb_rsp_msg_t``, 20 bits, slice to L2, one flit)
------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 8 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``core``
     - [19:16]
     - 4
     - Destination core
   * - ``txn``
     - [15:10]
     - 6
     - ``txn`` of the REQ or WB
   * - ``trk``
     - [9:3]
     - 7
     - Tracker ID for UpgradeGrant, zero otherwise
   * - ``op``
     - [2:1]
     - 2
     - ``nb_rsp_op_e``
   * - ``dirty``
     - [0]
     - 1
     - Set on an UpgradeGrant when the line is newer than memory, so the L2
       takes it in M. Zero otherwise.

.. list-table:: ``nb_rsp_op_e``
   :header-rows: 1
   :widths: 30 10 60

   * - Name
     - Code
     - Use
   * - ``NB_RSP_WB_ACK``
     - 0
     - Answer to every WriteBack and EvictNotice, stale or not
   * - ``NB_RSP_UPGRADE_GRANT``
     - 1
     - Answer to an Upgrade from a core still in presence. Needs CompAck.
   * - ``NB_RSP_ERROR``
     - 2
     - Answer to a misaligned atomic or a REQ with a reserved ``op`` or
       ``amo_op``. No CompAck.

DAT (``nb_dat_msg_t``, 279 bits, slice to L2)
---------------------------------------------

Read data is two flits, beat 0 first, never interleaved with another line. An
atomic result is one flit with ``last`` set.

.. list-table::
   :header-rows: 1
   :widths: 18 12 8 62

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``core``
     - [278:275]
     - 4
     - Destination core
   * - ``txn``
     - [274:269]
     - 6
     - ``txn`` of the REQ
   * - ``trk``
     - [268:262]
     - 7
     - Tracker ID, copied into the CompAck
   * - ``op``
     - [261]
     - 1
     - ``NB_DAT_READ`` (0) or ``NB_DAT_ATOMIC`` (1)
   * - ``state``
     - [260:259]
     - 2
     - ``nb_mesi_e``. Granted S, E or M for a read, I for an atomic result.
   * - ``c4``
     - [258]
     - 1
     - The data came from an LLC hit. The LLC keeps the line, and the L2 marks
       it C4.
   * - ``data``
     - [257:2]
     - 256
     - One beat. For an atomic, the old value in ``data[63:0]``
       (zero-extended for 32 bits) and zero above.
   * - ``poison``
     - [1]
     - 1
     - This beat is poisoned
   * - ``last``
     - [0]
     - 1
     - Final flit

The MESI encoding is I = 0, S = 1, E = 2, M = 3.

Flow control and credits
========================

Every channel is valid/ready with the AXI rules. A transfer happens on a
rising edge at which valid and ready are both high. Once valid is high, the
sender holds it and the payload stable until the transfer. Valid never waits
for ready. Ready may rise before valid or after it.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Channel
     - Flow control
   * - REQ
     - Each core starts with two credits for the slice and sends a REQ only
       while it holds a credit. The slice returns a credit by raising
       ``slice_l2_credit_valid`` for one cycle with the core in
       ``slice_l2_credit_core`` when that core's request leaves its ingress
       entry. At most one credit is returned per cycle, and there is no
       handshake. ``slice_l2_req_ready`` is low only during reset and the
       initialization walk, so an L2 that respects its credits never sees it
       low otherwise.
   * - WB
     - The slice may hold ``slice_l2_wb_ready`` low, for example while fewer
       than five WBBs are free. WB acceptance does not wait for any L2
       action other than SNPRSP, ACK and RSP transfers.
   * - SNPRSP, ACK
     - Once the initialization walk is done, the slice takes every ACK in
       the cycle it is presented, and every SNPRSP beat within 8 cycles of
       the cycle it is presented, whatever the other channels carry. A
       stream of WB flits or memory read data without gaps does not hold an
       SNPRSP data beat longer. Acceptance never waits for an L2 action.
   * - SNP, RSP, DAT
     - The L2 may hold ready low. It must accept them whatever its own
       requests are waiting for (see `L2 obligations`_).
   * - Credit, verdict
     - No handshake. The L2 samples them on every cycle.

A REQ sent without a credit is accepted, dropped and counted as a protocol
error. It gets no answer and returns no credit. A returned credit belongs to
the core only after the rising edge at which it samples
``slice_l2_credit_valid``, so a REQ transferred on that same edge was sent
without it. For example, a core with both requests in the slice whose first
request's credit is raised in cycle 10 may send its next REQ from cycle 11 on.
A REQ transferred in cycle 10 is dropped, and the entry stays free for the
credit.

The slice keeps two request entries per core, so one core's requests do not
block another's at the REQ port. Core requests enter the tag pipeline round
robin over the cores that have a request ready to issue. The order in which
requests of different cores are served is otherwise free.

L2 obligations
==============

These rules are part of the protocol. The L2 bus-functional models of the
testbench obey them, and the slice is specified only for L2s that do.

1. An L2 accepts SNP, RSP and DAT whatever its own requests wait for, and
   answers every SNP without waiting for a request, a credit or a WbAck.
2. An L2 has at most one REQ outstanding per line. It sends no REQ for a line
   while its own eviction of that line waits for WbAck.
3. An L2 keeps an evicted line in an eviction buffer from the first WB flit
   until the WbAck, and answers snoops for the line from that buffer.
4. It answers a snoop as follows.

   .. list-table::
      :header-rows: 1
      :widths: 30 22 16 16 16

      * - L2 state of the line
        - Snoop
        - ``has_data``
        - ``dirty``
        - ``final_shared``
      * - M
        - SnpShared
        - 1
        - 1
        - 1
      * - E
        - SnpShared
        - 1
        - 0
        - 1
      * - M
        - SnpInvalidate
        - 1
        - 1
        - 0
      * - E
        - SnpInvalidate
        - 1
        - 0
        - 0
      * - S
        - either
        - 0
        - 0
        - 1 for SnpShared, 0 for SnpInvalidate
      * - In the eviction buffer, was E or M
        - either
        - 1
        - as the line
        - 0
      * - In the eviction buffer, was S
        - either
        - 0
        - 0
        - 0
      * - I, or an Upgrade pending from S that was invalidated
        - either
        - 0
        - 0
        - 0

   After a SnpShared the L2 holds S (or nothing, from the eviction buffer).
   After a SnpInvalidate it holds nothing.
5. An L2 sends CompAck (ACK with the response's ``trk``) after the last DAT
   flit of every ReadShared, ReadUnique and Upgrade answered with data, and
   after every UpgradeGrant. It sends none after WbAck, an error response or
   an atomic result. It sends CompAck without waiting for anything else,
   because the line stays blocked in the slice until it arrives.
6. An L2 that receives DAT for an Upgrade takes the data and the granted
   state, because its S copy was invalidated in a race.
7. Eviction messages follow the latest verdict the L2 has received from this
   slice, applied to the line's class and the L2's own core:

   .. list-table::
      :header-rows: 1
      :widths: 40 60

      * - Line being evicted
        - Message
      * - Dirty (M), live or dead
        - WriteBack with ``dirty`` set and its ``dead`` flag
      * - Clean, dead
        - EvictNotice with ``dead`` set
      * - Clean, C4
        - EvictNotice, ``dead`` clear, because the LLC kept the line
      * - Clean, live, not C4
        - WriteBack with ``dirty`` clear, so that it can allocate

   A line whose LLC set is a sample set is always evicted as live, whatever
   the verdict. C4 is never dead.
8. An L2 sets a line's class to C4 when it receives it with ``c4`` set. It
   never silently drops a line, so every eviction sends a WB message.
9. An L2 is reset whenever the slice is.
10. An L2 answers in bounded time. For every operation, the wait for its
    snoop answers and the wait for its CompAck together take at most 3,300
    cycles. The first is counted from the SNP transfer to the cycle in which
    the last flit of the latest answer is presented, and the second from the
    last DAT flit or the UpgradeGrant to the cycle in which the CompAck is
    presented. For example, when the owner holds its answer to the snoop of
    a ReadUnique for 3,000 cycles, the requesting L2 must present its
    CompAck within 300 cycles of the data.

The slice relies on rule 10 but does not check it. It has no time-out, so an
answer or a CompAck that comes later is taken and handled as usual and is not
counted as an error. Until it arrives, the operation keeps its tracker and
its line, later operations on that line wait behind it, and the done bit of
every maintenance job whose drain covers it waits too (see `Writes a job
waits for`_). Other cores can stall once trackers run out.

This specification states no completion time for a request, so rule 10 is
an assumption and not a latency promise. Nothing bounds how long memory, the
I/O master or an L2 outside rule 10 takes either, so no checker delivered
with the slice limits the time of a whole operation.

Coherence state
===============

The slice keeps two records per line. Both are visible through the backdoor
paths in `Verification access`_.

.. list-table:: SF entry (``nb_sf_entry_t``, 52 bits)
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``valid``
     - [51]
     - 1
     - Entry in use
   * - ``excl``
     - [50]
     - 1
     - X. One core holds the line and may hold it in E or M.
   * - ``nru``
     - [49]
     - 1
     - Recently used, for the SF victim choice
   * - ``presence``
     - [48:33]
     - 16
     - Bit c set when core c may hold the line
   * - ``tag``
     - [32:0]
     - 33
     - Address bits [47:15]

.. list-table:: LLC entry (``nb_llc_entry_t``, 45 bits)
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``valid``
     - [44]
     - 1
     - Way in use
   * - ``dirty``
     - [43]
     - 1
     - The LLC copy is newer than memory
   * - ``cls``
     - [42:40]
     - 3
     - Reuse class, C0 to C4
   * - ``part``
     - [39:36]
     - 4
     - Partition ID of the line
   * - ``rrpv``
     - [35:34]
     - 2
     - SRRIP re-reference prediction value
   * - ``tag``
     - [33:0]
     - 34
     - Address bits [47:14]

An invalid entry has every field zero. The L2 holders of a line are called
holders, and the holders other than the requesting core are its others. When
X is set, the one holder is the owner.

Every operation on a line takes effect at one point, when it passes the tag
pipeline and writes the final SF and LLC state of its transaction. Snoops,
memory reads and data movement then complete under the operation's tracker,
and every later operation on the same line waits until the tracker retires.
The order in which operations on a line take effect is the line's coherence
order.

These invariants hold at every cycle. The Murphi models check 1 to 4 in
every state they reach (3 in the message model only). The formal proofs and
their simulation assertions check 1 and 2 in the forms that the formal proofs
page states. ``top_r2_sf_victim_busy`` and ``top_r3_llc_victim_busy`` aim at
5.

1. Every L2 that holds a line is in the line's presence vector, or a
   back-invalidation of the line is in progress. Presence may list a core that
   does not hold the line, for example while its data is still on the way.
2. At most one operation per line is in progress. Others wait and take effect
   in arrival order.
3. When X is set, presence has exactly one bit set and the LLC copy, if there
   is one, is clean.
4. At most one dirty copy of a line exists among an L2 in M, a dirty LLC copy
   and data held by a tracker, apart from writes already handed to the memory
   port.
5. No LLC way or SF way that belongs to an operation in progress is chosen as
   a victim or touched by a set/way, flush, reclaim or scrub operation.

Flows
=====

The tables give, for each request and each state of the line when the request
takes effect, the snoops sent, where the data comes from, the answer, and the
SF, LLC and memory results. The requesting core is c. "LLC hit" means a valid
LLC way with a matching tag. "Read hit" means that a read's data came from the
LLC, which is also when DAT ``c4`` is set.

Reads
-----

.. list-table:: ReadShared from core c
   :header-rows: 1
   :widths: 20 12 18 14 16 12 8

   * - SF state
     - LLC
     - Snoops and data
     - Answer
     - SF after
     - LLC after
     - Memory
   * - No others
     - miss
     - memory
     - DAT E
     - {c}, X
     - no change
     - no change
   * - No others
     - hit, clean
     - LLC
     - DAT E, ``c4``
     - {c}, X
     - RRPV 0, C4
     - no change
   * - No others
     - hit, dirty
     - LLC
     - DAT M, ``c4``
     - {c}, X
     - RRPV 0, C4, clean
     - no change
   * - Others, X clear
     - miss
     - memory
     - DAT S
     - add c
     - no change
     - no change
   * - Others, X clear
     - hit
     - LLC
     - DAT S, ``c4``
     - add c
     - RRPV 0, C4
     - no change
   * - Owner o
     - any
     - SnpShared to o, o's data (memory if o answers without data)
     - DAT S after the answer
     - {o, c}, X clear
     - copy invalidated
     - o's data if dirty

.. list-table:: ReadUnique from core c
   :header-rows: 1
   :widths: 20 12 18 14 16 12 8

   * - SF state
     - LLC
     - Snoops and data
     - Answer
     - SF after
     - LLC after
     - Memory
   * - No others
     - miss
     - memory
     - DAT E
     - {c}, X
     - no change
     - no change
   * - No others
     - hit, clean
     - LLC
     - DAT E, ``c4``
     - {c}, X
     - RRPV 0, C4
     - no change
   * - No others
     - hit, dirty
     - LLC
     - DAT M, ``c4``
     - {c}, X
     - RRPV 0, C4, clean
     - no change
   * - Others, X clear
     - miss
     - SnpInvalidate to every other, memory
     - DAT E after every answer
     - {c}, X
     - no change
     - no change
   * - Others, X clear
     - hit
     - SnpInvalidate to every other, LLC
     - DAT E (clean) or M (dirty), ``c4``, after every answer
     - {c}, X
     - RRPV 0, C4, clean
     - no change
   * - Owner o
     - any
     - SnpInvalidate to o, o's data (memory if o answers without data)
     - DAT E (clean data) or M (dirty data) after the answer
     - {c}, X
     - unchanged
     - no change

.. list-table:: Upgrade from core c
   :header-rows: 1
   :widths: 20 12 18 14 16 12 8

   * - SF state
     - LLC
     - Snoops and data
     - Answer
     - SF after
     - LLC after
     - Memory
   * - c in presence, no others
     - any
     - none
     - RSP UpgradeGrant, ``dirty`` = LLC copy dirty
     - {c}, X
     - clean
     - no change
   * - c in presence, others
     - any
     - SnpInvalidate to every other
     - RSP UpgradeGrant after every answer, ``dirty`` as above
     - {c}, X
     - clean
     - no change
   * - c not in presence
     - any
     - handled exactly as a ReadUnique from c
     - DAT E or M
     - {c}, X
     - as ReadUnique
     - no change

The "LLC after" entries apply to the hit way. A read that takes effect on a
line with no SF entry also allocates one (see `Snoop filter entries`_).

A few points about the read tables:

* Every DAT answer and every UpgradeGrant in these tables needs a CompAck,
  and the line stays blocked until it arrives.
* A DAT for a read without snoops can go as soon as its data is there. A DAT
  or UpgradeGrant that follows snoops waits for every answer.
* When an owner answers a SnpShared with ``final_shared`` clear, it was
  evicting the line. The slice then removes it from presence before the read
  retires (a cleanup pass), and frees the entry if presence becomes empty.
  Nothing is sent for this.
* Data in an answer from a core that was not the owner is discarded.
* An owner's dirty data for a ReadShared goes to memory. The requesting core
  gets S. The LLC copy is invalidated because memory will be newer.
* Under ReadUnique with an owner, the LLC copy is clean and left as it is. No
  reader uses it while X is set, because every reader asks the owner first.
* The read retires when its CompAck has arrived, its cleanup pass is done and
  any memory write it started has sent its last W beat.

Snoop filter entries
--------------------

An operation that adds a core to presence on a line with no SF entry takes a
way of the line's SF set in the same pass. The way is chosen as follows.

1. Ways that belong to an operation in progress are skipped.
2. The lowest-numbered invalid way is taken.
3. Otherwise the first way whose ``nru`` bit is clear, searching from the
   bank's rotating pointer upward and wrapping from 11 to 0. The pointer then
   moves to the way after the victim (11 wraps to 0).
4. Otherwise (every remaining way has ``nru`` set) the first remaining way from
   the pointer, and the pointer moves as in step 3.
5. If every way is skipped, the operation waits and tries again after a
   tracker retires.

Each bank has its own pointer, zero after reset. The new entry is written with
``nru`` set. A ReadShared, ReadUnique or Upgrade that finds an SF entry also
sets its ``nru`` bit. I/O reads do not. When
setting an ``nru`` bit would leave all twelve bits of the set at one, every
other bit of the set is cleared instead. Other updates leave ``nru`` bits
alone.

When the victim way was valid, its line is back-invalidated.

Back-invalidation
-----------------

The victim entry is overwritten by the new line in the same pass, and a WBB
becomes the tracker for the victim line. It sends SnpInvalidate to every core
in the victim's presence and collects the answers. Clean data is dropped.
Dirty data is placed as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Dirty data goes to
   * - LLC hit on the victim line
     - The LLC copy, in place, dirty set. Class and RRPV are unchanged.
   * - LLC miss, an allowed invalid way exists
     - That way (the lowest-numbered), with the partition ID of the request
       that caused the back-invalidation, class C2, RRPV 3, dirty. Allowed
       means in the partition's mask, not in use by another operation, and the
       partition below its occupancy limit.
   * - LLC miss otherwise
     - Memory
   * - Started by maintenance (range clean-invalidate or full flush), or
       taken while a full flush runs
     - Memory, and the LLC copy, if any, is invalidated

Back-invalidation answers are not evictions. They do not touch the learning
counters, and sample sets treat them like other sets. An allocation they make
counts in ``NB_CLASS_ALLOCS(2)`` like any other allocation.

WriteBack and EvictNotice
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Result
   * - c not in presence (or no SF entry)
     - Stale. The message is dropped with its data. WbAck is sent. Nothing is
       counted.
   * - c in presence
     - c is removed from presence and X is cleared. The entry is freed when
       presence becomes empty. The LLC is updated by the allocation and bypass
       table. WbAck is sent.

WbAck is sent only after the message has taken effect, never at acceptance,
because the L2 must still answer crossing snoops from its eviction buffer.
WbAck echoes the message's ``core`` and ``txn`` with ``trk`` and ``dirty``
zero.

Replacement and learning
========================

Replacement
-----------

Every LLC way holds a 2-bit RRPV (SRRIP). A read hit by a core (a ReadShared,
a ReadUnique, or an Upgrade handled as a read, whose data comes from the LLC)
sets the way's RRPV to 0 and its class to C4. A live allocation inserts at
RRPV 2 and a dead one at 3. A stash inserts at 0.

To allocate a line of partition p into a set, the slice chooses a victim as
follows.

1. The allowed ways are the ways set in p's way mask that do not belong to an
   operation in progress.
2. If p's live occupancy is below its limit, the candidates are all allowed
   ways. The lowest-numbered invalid candidate is taken if there is one, and
   no RRPV changes.
3. If p's occupancy is at or above its limit, the candidates are the allowed
   ways that hold a valid line of p. Invalid ways are not candidates.
4. Among valid candidates, let m be the largest RRPV. The victim is the
   lowest-numbered candidate with RRPV m. In the same row write, every
   candidate's RRPV is raised by 3 - m, and then the new line is written into
   the victim way at its insertion RRPV.
5. If there is no candidate and some way of p's mask belongs to an operation
   in progress, the allocation waits and tries again after a tracker retires.
   If there is no candidate otherwise, the line bypasses the LLC.

A dirty victim is written to memory. A clean victim is dropped. L2 copies of
the victim line are not touched, since the LLC is not inclusive.

For example, take a set whose ways 0 to 3 are allowed and valid with RRPVs
1, 2, 0, 2, and p below its limit. Then m is 2, the victim is way 1, and the
row is written with RRPVs 2, (new line), 1, 3 for a live insertion.

Sample sets
-----------

An LLC set is a sample set when its set-index bits [7:2] equal
{bits[1:0], bits[1:0], bits[1:0]}. In address bits, [13:8] must equal [7:6]
repeated three times. This picks four sets in every 256, one per bank, at both
sizes: 32 sample sets at full size and 4 at the pnr size. For example, set
0x055 (binary 0101_0101) is a sample set of bank 1, and at full size so is
set 0x155.

Sample sets always run plain SRRIP. They ignore the ``dead`` flag of every
message, so a dead WriteBack is handled there as a live one and a dead
EvictNotice leaves the RRPV alone. Everything else (victim choice, partitions,
occupancy, flush rules) is the same as in other sets.

Learning counters
-----------------

For each core c the slice keeps these counters, all zero after reset:

* L_c(k) for k = 0 to 3, 8 bits, saturating at 255
* E_c(k) for k = 0 to 4, 8 bits, saturating at 255
* a 7-bit count of c's sample evictions, wrapping from 127 to 0

They change only on these events, at the point where the operation takes
effect. At most one event happens per cycle.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Counters of core c
   * - A non-stale WriteBack or EvictNotice from c, class k (0 to 4), to a
       sample set
     - E_c(k) + 1 and the sample eviction count + 1
   * - A read hit by c in a sample set on a way whose stored class is k
       (0 to 3), before the hit sets it to C4
     - L_c(k) + 1

A read hit on a C4 way, a stale message, a back-invalidation answer, an
atomic and an I/O access change no counter.

Verdict
-------

When an event makes c's sample eviction count wrap from 127 to 0, the slice
does the following in order:

1. It applies the event's increments.
2. It computes the verdict of core c from those values.
3. It halves every counter of core c (a shift right by one). The sample
   eviction count is already 0.
4. It writes the four bits of core c into the 64-bit vector and publishes the
   whole vector with a one-cycle pulse on ``slice_l2_verdict_valid``.

The vector on ``slice_l2_verdict`` changes only in the cycle of a pulse and
holds its value between pulses. Bits of other cores keep their values. The
vector is zero after reset (every class live), and no pulse follows reset.
The pulse comes at most 8 cycles after the WbAck of the eviction that caused
it is first presented on RSP (``slice_l2_rsp_valid`` high).

Bit 4c + k of the vector is set when class k of core c is dead, for k = 0 to
3. C4 is never dead and has no bit. Class k is dead when

    E_c(k) != 0 and (L_c(k) << n) < E_c(k)

with the shift done without losing bits. In static mode n is
``NB_LEARN_CTRL.STATIC_N`` (0 to 8). In dynamic mode n comes from the sample
hit rate rounded to a power of two:

    S = E_c(0) + E_c(1) + E_c(2) + E_c(3) + E_c(4)

    n = msb(S) - msb(E_c(4)) when E_c(4) != 0, else n = 8

where msb(x) is the bit position of the leading one (msb(1) = 0). Every
sample eviction adds one to one E counter, and the counters halve after every
128th, so S is below 256 at every verdict and n ranges from 0 to 7 while
E_c(4) is not zero. With E_c(4) = 0, n = 8 makes a class dead only when it saw
evictions and no hits. Note that no n above 8 could change a verdict, because
no E counter exceeds 255.

A worked example in dynamic mode. Before the 128th sample eviction of core 3,
E = (40, 30, 20, 10, 27) for classes 0 to 4 and L = (0, 3, 10, 2). The 128th
eviction is of class 4, so E_3(4) becomes 28. Then S = 128, msb(S) = 7,
msb(28) = 4 and n = 3. Class 0 is dead (0 < 40), class 1 is dead (24 < 30),
class 2 is live (80 >= 20) and class 3 is live (16 >= 10). Bits 12 and 13 of
the vector are set, bits 14 and 15 clear. The counters become
E = (20, 15, 10, 5, 14) and L = (0, 1, 5, 1).

Allocation and bypass
=====================

This table applies to non-stale WriteBacks and EvictNotices, once the sender
has been removed from presence. "Dead" is the message's ``dead`` flag, taken
as clear in a sample set. p is the message's ``part``.

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 62

   * - Message
     - LLC
     - Dead
     - Action
   * - WriteBack
     - hit
     - no
     - Data written in place. ``dirty`` is OR-ed into the way. Class taken
       from the message. RRPV and partition unchanged.
   * - WriteBack
     - hit
     - yes
     - As above, and RRPV set to 3
   * - EvictNotice
     - hit
     - no
     - Nothing
   * - EvictNotice
     - hit
     - yes
     - RRPV set to 3 (the dead hint)
   * - EvictNotice
     - miss
     - any
     - Nothing. This covers a dead hint for a line already victimized.
   * - WriteBack
     - miss
     - no
     - Allocate by the victim choice above, with the message's class, dirty
       flag and partition, at RRPV 2. Without a candidate the line bypasses:
       dirty data goes to memory and clean data is dropped.
   * - WriteBack, dirty
     - miss
     - yes
     - Allocate only into an allowed invalid way (the lowest-numbered) while
       p is below its limit, at RRPV 3. Otherwise the data goes to memory.
   * - WriteBack, clean
     - miss
     - yes
     - Dropped

Other sources of LLC data use the same victim choice.

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - Source
     - LLC hit
     - LLC miss
   * - Atomic result
     - Written in place, dirty set, class and RRPV unchanged
     - Allocated with the REQ's partition, class C3, RRPV 2, dirty. Without
       a candidate it goes to memory.
   * - I/O write with stash hint
     - Written in place, dirty set, class C4, RRPV 0
     - Allocated with the AWUSER partition, class C4, RRPV 0, dirty. Without
       a candidate it goes to memory.
   * - I/O write without stash hint
     - Written in place, dirty set, class and RRPV unchanged
     - Written to memory
   * - Back-invalidation dirty data
     - See `Back-invalidation`_
     - See `Back-invalidation`_

While a full flush runs, no dirty data stays in the LLC. A dirty WriteBack,
dirty back-invalidation data, an atomic result and an I/O write are written to
memory, and the LLC copy of the line, if any, is invalidated. Clean messages
follow the tables above, so a clean line can still allocate.

Partitions
==========

Every line in the LLC carries one of 16 partition IDs. The ID comes with the
data that allocates the line: ``part`` of a WriteBack, of the REQ of an atomic
or of the REQ that caused a back-invalidation, and ``AWUSER[4:1]`` of a stash.
Each partition has three registers (see `Partition registers`_):

* a 16-bit way mask, bit w set when the partition may allocate into way w
* an occupancy limit in lines
* a read-only live occupancy, the number of valid LLC lines of the partition

Masks and limits act only on the victim choice. Hits, updates in place, dead
hints and maintenance ignore them. A partition whose mask is zero does not
allocate.

The occupancy of p goes up by one when a line of p is allocated into an
invalid way or replaces a line of another partition, whose occupancy goes down
by one. It goes down by one whenever a valid line of p is invalidated, with
one exception. A tag double-bit error invalidates the way without a decrement,
because the partition ID is unreadable. Such a count stays high until the
next reclaim walk or full flush, each of which recounts every partition. After
either, the occupancy equals the number of valid lines of the partition.

Two allocations cannot both take the last line under a limit. The occupancy
test and update happen at the point where each allocation takes effect, one
operation at a time.

Changing masks and limits
-------------------------

A register write applies to every allocation that takes effect after the APB
access completes. At the ports this means that a request accepted after the
APB write completes obeys the new values, and one accepted before may obey
either.

A write that clears any bit of a mask, or lowers a limit, also starts a
reclaim walk. The walk visits way 0 of every LLC set from set 0 up, then way 1
of every set, and so on to way 15. It counts, for each partition, the lines it
has kept so far, starting from zero. The reclaim rule is decided on that count
and never on the live occupancy. For every valid line of a partition whose
reclaim was pending when the walk started, the walk cleans and invalidates the
line (dirty data to memory) when

* the way is outside the partition's mask, or
* the walk has already kept as many lines of the partition as its limit.

Otherwise the line is kept and counted. When no other operation changes the
partition's lines meanwhile, it therefore ends the walk with exactly
min(n, limit) lines, where n is the number of its lines inside its mask,
whatever its occupancy read before the walk. The lines kept are the
first ones in walk order. When the walk is done the occupancy is replaced by
the count.

For example, partition 7 holds one line in way 0 of each of the sets 180 to
187, and a tag double-bit error has invalidated the line of set 183, so the
occupancy still reads 8. Lowering the limit to 7 starts a walk that keeps all
seven lines and leaves the occupancy at 7. Lowering it to 5 instead keeps the
lines of sets 180, 181, 182, 184 and 185 and reclaims those of 186 and 187.

Traffic keeps running during the walk and obeys the new values. A line that
enters or leaves a slot the walk has already visited changes the walk's count
at once. A line in a slot not yet visited is judged when the walk reaches it.
A write that triggers a reclaim while a walk runs makes another walk follow
the current one.

A way that belongs to an operation in progress is judged like any other when
the walk would keep its line, and the line is kept and counted. When the walk
would clean the line, the way is left alone, is not counted, and is deferred.
The walk comes back to its deferred ways after it has visited the last slot,
or earlier when its queue of eight deferred ways could fill, and judges each
as if it reached the slot for the first time at that moment. Until then a
change in a deferred slot does not touch the count. A way is deferred only
when its line is outside the mask or the partition has already reached its
limit. When no other operation changes the partition's lines, both still hold
when the walk comes back, so the count rule and the choice of the first lines
in walk order above are unchanged. The flush walks defer busy LLC ways and SF
sets in the same way (see `Full flush`_).

``NB_STATUS.RECLAIM_BUSY`` is set from the triggering write until the last
pending walk is done. ``NB_STATUS.RECLAIM_DONE`` and the reclaim interrupt are
set when a walk finishes with nothing pending and every memory write it caused
has its B response. From then on every line of the reclaimed partitions lies
inside its mask, and the occupancy is at or below its limit.

A narrowing write can meet the end of a walk. When its APB access completes at
the clock edge at which the walk would set the interrupt status bit, or
earlier, the write is pending for that walk. The bit is not set, and the next
walk follows. When the access completes at a later edge, the walk has already
set the bit and ``RECLAIM_DONE``. The write then clears ``RECLAIM_DONE`` and
starts a new walk, and the interrupt status bit stays set until software
clears it. ``RECLAIM_DONE`` never reads 1 together with ``RECLAIM_BUSY``.

Atomics
=======

An atomic is a REQ with ``op`` = ``NB_REQ_ATOMIC``. It works on the naturally
aligned 32-bit (``amo_dword`` = 0) or 64-bit (``amo_dword`` = 1) word at
``addr``, little-endian, with the operations of ``nb_amo_op_e``. It is done in
the slice, not in an L2.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - What happens
   * - Check
     - An address that is not a multiple of the size gets RSP
       ``NB_RSP_ERROR`` and has no other effect (no log, no snoop). A
       reserved ``amo_op`` gets RSP ``NB_RSP_ERROR`` and is logged as a
       protocol error, also when its address is misaligned.
   * - Snoops
     - SnpInvalidate to every core in presence, the requester included
   * - SF
     - The entry is freed
   * - Old line
     - The owner's data if it answers with data, else the LLC copy on a hit,
       else memory
   * - Result
     - After every answer, the ALU writes the new value into the line
   * - Answer
     - One DAT flit, ``op`` ``NB_DAT_ATOMIC``, ``state`` I, ``c4`` 0,
       ``last`` 1, the old value in ``data[63:0]`` (zero-extended for 32
       bits). No CompAck.
   * - Placement
     - By the atomic row of the allocation and bypass tables, and the flush
       rule

When the beat that holds the word is poisoned (as read, or by a damaged
mark), the DAT flit has ``poison`` set, the ALU does not change the line, and
the line is placed as read with its poison.

For example, a 32-bit ``NB_AMO_ADD`` at address 0x1000_0044 with operand 5 on
a line whose bytes 0x44 to 0x47 hold 0xFFFF_FFFE stores 0x0000_0003 there and
returns ``data[63:0]`` = 0x0000_0000_FFFF_FFFE.

Memory port
===========

The AXI4 master reads and writes whole lines.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Value
   * - Burst
     - One line per burst: ``len`` 1, ``size`` 5, INCR, address line aligned,
       ``cache`` 4'b0011, ``prot`` 3'b000. Write strobes all ones.
   * - ARID
     - The MSHR number, 0 to 47. Each MSHR has at most one read outstanding.
   * - AWID
     - The index of the write-pending table entry, 0 to 47
   * - Outstanding reads
     - ARs accepted and not yet answered with their last R beat, at most
       ``NB_MEM_CAPS.READ_CAP`` (reset 48)
   * - Outstanding writes
     - AWs accepted and not yet answered with B, at most
       ``NB_MEM_CAPS.WRITE_CAP`` (reset 48)
   * - Same line
     - An AR or AW for a line whose write is outstanding (AW accepted, B not
       yet received) waits for that B. So at most one write per line is
       outstanding, and no read overtakes a write of its line. A write is not
       ordered against an earlier read of its line, because the slice never
       writes a line while a read of it is outstanding.
   * - Write order
     - Writes of one line are issued in the line's coherence order
   * - W beats
     - Sent in the order of their AWs, two per burst, ``wlast`` on the second.
       The slice presents a burst's W beats from the cycle it presents the
       AW and never waits for AWREADY, so the memory may wait for WVALID
       before it asserts AWREADY. A memory must accept W beats before,
       with or after their AW.
   * - Responses
     - R and B may return in any order across IDs, and R beats of different
       IDs may interleave
   * - Poison
     - ``wuser`` is the poison of each W beat. ``ruser`` set, or ``rresp``
       other than OKAY, poisons that R beat.
   * - ``rready``, ``bready``
     - May be low for a bounded time, never waiting for an AR, AW or W
       transfer

An ``rresp`` other than OKAY counts one AXI read error per beat. A ``bresp``
other than OKAY counts one AXI write error. The written data is then lost,
and the slice does not retry. Both raise their interrupt status bit.

A tracker may free its data buffer once its last W beat is sent, because the
write-pending table keeps the ordering from then on. Memory itself is assumed
to return the last written data for a line read after that write's B.

I/O port
========

The AXI4 slave takes coherent reads and writes from I/O masters. Every access
is split into line operations, and each line operation uses one MSHR, within
``NB_MSHR_CAPS.IO_CAP``.

Bursts
------

Only INCR bursts with ``size`` 0 to 5 are served. The first beat's address is
``addr``. Beat i (i >= 1) has address (``addr`` rounded down to a multiple of
2^size) + i x 2^size. A beat covers the 32-byte window that contains its
address, and byte j of the data bus is byte j of that window. A write beat
writes the bytes of its window whose ``wstrb`` bits are set. Consecutive
beats that fall into one 64-byte line form one line operation. A burst that
crosses a 4 KiB boundary is handled as addressed.

The line operations of a burst take effect in beat order, because the slice
starts a line operation only once the one before it in its burst has taken
effect. A write line operation that snoops no core, and either writes the
whole line or merges with an LLC hit, takes effect when it enters the tag
pipeline. One that snoops, or merges with a memory read, takes effect once
its last snoop answer and its merge data are in and the line has been placed
in the LLC or handed to the memory port. A read line operation takes effect
when it enters the tag pipeline, or at its snoop answer when it snoops. For
example, when one burst writes lines A and B and core 0 answers the snoop
for A late, no core or I/O read returns the new B before core 0's answer has
arrived. When a stash writes the last byte of A and the first bytes of B
into a partition with room for one line, A takes that line and B goes to
memory, whichever merge read memory answers first. A line that took effect
on entry has no allocation order against the later lines of its burst, so
when a stash burst brings more whole lines than its partition has room for,
which of them allocate is free.

A WRAP or FIXED burst, the reserved burst type or a ``size`` above 5 is an
I/O error. For a write, every W beat is accepted and discarded and B carries
SLVERR. For a read, ``len`` + 1 beats of zero data return with SLVERR,
``ruser`` 0. The I/O error count and interrupt status bit are set, and
nothing else happens.

The slave accepts W beats only for bursts whose AW it has accepted. It may
hold any ready low.

A read keeps its line operation, one of the ``IO_CAP`` in flight, until its
data has been read from the line buffer into the R queue, which holds up to
four beats. When ``rready`` stays low the queue fills, the next read keeps
its line operation, and reads soon hold every slot. A master that holds
``rready`` low until its own writes complete can therefore stop its writes as
well. The I/O master must take R beats without waiting for the progress of
its writes.

Writes
------

A write line operation invalidates every L2 copy and then places the line.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - What happens
   * - Snoops
     - SnpInvalidate to every core in presence. The SF entry is freed.
   * - Merge
     - When the burst does not write all 64 bytes of the line, the other
       bytes come from the owner's data if it answered with data, else the LLC
       copy on a hit, else a memory read
   * - Poison
     - A beat whose 32 bytes are all written carries no poison. A partly
       written beat keeps the old beat's poison, and so does a beat not
       written at all.
   * - Placement
     - By the I/O rows of the allocation and bypass tables, and the flush
       rule. ``AWUSER[0]`` is the stash hint and ``AWUSER[4:1]`` the
       partition.

B (OKAY) is sent once every line operation of the burst has every snoop
answer and its data in place, in the LLC or handed to the memory port. Writes
with one AWID become visible in order. A line operation of a later burst with
the same AWID takes effect only after every line operation of the earlier
burst has taken effect, and B responses for one ID come in AW order. The
order between different AWIDs is free.

A stash therefore lands as a C4 line at RRPV 0, and the next core read of the
line hits, while every old holder has been invalidated.

Reads
-----

An I/O read is a coherent read-once that does not allocate.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - SF state
     - Snoops and data
     - SF after
     - LLC after
     - Memory
   * - Owner o
     - SnpShared to o, o's data (memory if none)
     - X clear, o kept unless it answered ``final_shared`` clear
     - Copy invalidated
     - o's data if dirty
   * - Otherwise
     - LLC copy on a hit, else memory
     - unchanged
     - unchanged (no RRPV or class change)
     - none

Each R beat returns the whole 32-byte window of its address, with ``ruser``
the poison of that beat and ``rresp`` OKAY. R beats of one burst are
consecutive and do not interleave with another burst. Bursts with one ARID
return in AR order, and the order across ARIDs is free.

There is no order between the read and write channels. A read whose AR is
accepted after the B of a write to the same bytes returns the written data.
Each line operation is atomic for its line, so a core or I/O read sees all or
none of the bytes that one write line operation writes.

Maintenance
===========

Software starts one maintenance command at a time by writing
``NB_MAINT_CMD``. Range commands use ``NB_MAINT_START_*`` and
``NB_MAINT_END_*`` (line addresses, both inclusive). Set/way commands use
``NB_MAINT_SETWAY``. A command written while ``NB_STATUS.MAINT_BUSY`` or
``NB_STATUS.FLUSH_BUSY`` is set, or with a reserved opcode, or a set/way
command with a set index not below ``LLC_SETS``, is rejected. It then only
sets ``NB_STATUS.MAINT_REJECTED``, which stays set until the next accepted
command. An accepted command of any kind, a full flush included, clears
``MAINT_REJECTED`` and ``MAINT_DONE``. Range commands and the full flush do
not read ``NB_MAINT_SETWAY``. A command takes its operands when it is
accepted, so writes to ``NB_MAINT_START_*``, ``NB_MAINT_END_*`` and
``NB_MAINT_SETWAY`` while it runs apply to the next command.
A range whose end is below its start has no line operation and ends with
its drain alone (see `Writes a job waits for`_).

Range commands are coherent and act on every line address in the range. The
hash outside the slice sends most addresses to other slices, so software
issues a range to every slice, and here the other slices' lines simply miss.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Command, line state
     - Snoops
     - Data
     - SF and LLC after
   * - Clean, owner o
     - SnpShared to o
     - o's dirty data to memory
     - X clear, o kept unless it answered ``final_shared`` clear. The LLC
       copy is invalidated when o's data was dirty.
   * - Clean, no owner
     - none
     - A dirty LLC copy is written to memory
     - LLC copy marked clean
   * - Clean-invalidate
     - SnpInvalidate to every core in presence
     - Dirty data (owner's or LLC copy) to memory
     - SF entry freed, LLC copy invalidated
   * - Set/way clean
     - none (LLC only)
     - A dirty line is written to memory
     - Line marked clean. SF untouched.
   * - Set/way clean-invalidate
     - none (LLC only)
     - A dirty line is written to memory
     - Way invalidated. SF untouched.

A set/way command on a way that belongs to an operation in progress waits for
it. A command ends when every line operation has taken effect and every memory
write planned before its drain has its B response (see `Writes a job waits
for`_). Then ``NB_STATUS.MAINT_DONE`` and its interrupt status bit are set.
``MAINT_DONE`` is cleared when the next command is accepted.

A reclaim walk and a command share one engine. A command accepted while a
walk runs starts after it, and a walk triggered while a command runs starts
after the command. ``MAINT_BUSY`` reads 1 from the command's acceptance.

Full flush
----------

A full flush cleans and invalidates the whole slice under traffic.

1. The LLC walk visits the slots in the order of the reclaim walk: way 0 of
   every LLC set from set 0 up, then way 1 of every set, and so on to way 15.
   A valid dirty line is written to memory. Every valid line is invalidated.
2. The SF walk then visits the SF sets from set 0 up. Each valid entry of a
   set is back-invalidated (SnpInvalidate to every core in presence), its
   dirty data goes to memory, and the entry is freed. The order of the
   entries within one SF set is free.
3. A way or SF set that belongs to an operation in progress is skipped and
   deferred as in the reclaim walk. The walk comes back to it after its last
   slot or SF set, or earlier when its queue of eight deferred slots could
   fill.

Software can see the order, for example in which lines a read during the
flush still finds in the LLC.

While the flush runs (from acceptance until ``FLUSH_DONE``), the flush rule of
`Allocation and bypass`_ applies to all traffic. The walks also clear the
damaged mark of every row they visit and recount every partition's occupancy.
Maintenance has a guaranteed share of the tag pipeline, one slot in sixteen,
so a flush finishes under full traffic.

``NB_STATUS.FLUSH_DONE`` and the flush interrupt status bit are set when both
walks are complete and every memory write planned before the flush's drain
has its B response (see `Writes a job waits for`_). At that point every line
that was dirty in the LLC or in an L2 when the flush started is in memory,
unless a newer write replaced it. If traffic stopped before the flush
started, memory then holds the last written value of every line, and the LLC
and SF are empty.

Writes a job waits for
----------------------

A range command, a set/way command, a full flush and a reclaim walk end with a
drain, which starts after the job's last pass has taken effect. The drain
covers every memory write that is planned when it starts, and the job's done
bit is set once each of them has its B response. A write is planned from the
point where the operation that causes it takes effect until its B. The
covered writes therefore include:

* the writes of the job's own passes;
* the writes of every other operation that took effect before the drain
  started, such as a dirty WriteBack under the flush rule, a dirty LLC
  victim, a bypassed WriteBack, an atomic result or an I/O write;
* dirty back-invalidation data whose snoop answer has not yet arrived when
  the drain starts, for example the data that a core read's SF victim moves
  out of an L2 while a flush runs;
* writes that have no AW yet, because they wait for ``WRITE_CAP`` or for the
  B of an earlier write of their line.

Writes of operations that take effect after the drain has started are not
covered, even under the flush rule, and may still wait for their B when the
done bit is set. To cover the writes whose data is still on its way, the
drain waits until every operation in progress at its start has finished. A
core that delays a snoop answer or a CompAck, or an I/O master that holds
``rready`` low, therefore delays the done bit as well.

For example, with ``WRITE_CAP`` at 1 and every B sent 400 cycles after its
AW, eight dirty WriteBacks that take effect during the SF walk of a flush
queue at the memory port behind one another. ``FLUSH_DONE`` rises only after
the eighth B, some 3,200 cycles after the walks end.

A test can check the rule at the ports in these forms:

* Every memory write of an operation that was answered (WbAck, DAT, or B on
  the I/O port) before the command was accepted has its B before the done
  bit is set.
* After ``FLUSH_DONE``, memory holds, for every line that was dirty in the
  LLC or in an L2 when the flush was accepted, that data or newer data.
* After ``MAINT_DONE`` of a range command, memory holds the same for every
  line of the range.

Scrubber
--------

When ``NB_SCRUB_CTRL.ENABLE`` is set, the scrubber walks the LLC sets and
ways in order and wraps around. For each valid way that does not belong to an
operation in progress it reads both data beats. It corrects a single-bit error
in place and rewrites a double-bit error with the poison pattern, counting and
logging both as any read does. The tag and SF rows read by the scrub are
checked and corrected like those of any other operation. Invalid ways are
skipped, so the uninitialized data arrays are not read. A valid way that
belongs to an operation in progress is skipped too, and the next scrub
operation comes back to it before the walk goes on. The scrubber holds one
such way at a time, and another busy way found meanwhile waits for the next
round. A scrub operation
starts at most once every ``NB_SCRUB_CTRL.INTERVAL`` cycles, and later under
traffic. The scrubber has no other visible effect.

Where operations meet
=====================

Operations on one line take effect one at a time, in arrival order at the
tag pipeline. That order is free between operations that arrive on different
channels or from different cores. The outcome is always the outcome of the
tables above applied in some such order. The table lists the meetings that
tests must cover and what they may see.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting
     - Outcome
   * - Two cores request one line
     - Order free. The second is served by the tables from the state the
       first left, after the first has retired. For example, c's ReadUnique
       and d's ReadShared. Either c gets E and d's ReadShared then snoops c
       with SnpShared and both end in S, or d gets E and c's ReadUnique then
       invalidates d.
   * - WriteBack or EvictNotice from c crossing a snoop to c
     - Order free. If the eviction takes effect first, c leaves presence and
       is not snooped. If the snoop comes first, c answers from its eviction
       buffer (data if it held E or M, ``final_shared`` clear), the snooping
       operation uses that data, c leaves presence (by the pass or by a
       cleanup pass), and the eviction then finds c not in presence. It is
       dropped as stale and gets its WbAck.
   * - EvictNotice or WriteBack crossing a back-invalidation
     - Order free. If the eviction comes first, it is handled normally. If
       the back-invalidation comes first, c answers its SnpInvalidate from
       the eviction buffer, the dirty data is placed by the back-invalidation
       rules, and the eviction then finds no SF entry and is dropped as stale
       with its WbAck.
   * - Upgrade from c racing an invalidation (ReadUnique, atomic, I/O write
       or clean-invalidate of the same line)
     - Order free. If the Upgrade comes first, c gets UpgradeGrant and the
       other operation waits for c's CompAck, then finds c as owner and takes
       its data. If the invalidation comes first, c answers SnpInvalidate
       without data, and its Upgrade then finds c not in presence and is
       answered like a ReadUnique, with DAT.
   * - Atomic racing an Upgrade
     - As the row above. An atomic that comes first frees the SF entry, so
       the Upgrade gets DAT holding the atomic's result.
   * - Upgrades from two sharers c and d of one line
     - Order free. The first, say c's, invalidates d and gets UpgradeGrant.
       d answers SnpInvalidate without data, and its Upgrade then finds d not
       in presence and is answered like a ReadUnique, with DAT (E or M)
       holding c's data after c's CompAck.
   * - Stash to a line that core o holds in M
     - o gets SnpInvalidate and answers with dirty data. A partial write is
       merged into that data. The line is allocated (or updated in place) as
       dirty C4 at RRPV 0, or goes to memory without a candidate. o holds
       nothing afterwards. The next ReadShared from a core with no other
       holder hits and is granted M with ``c4`` set.
   * - A read misses on a line whose dirty data sits in a WBB (on its way to
       memory or into the LLC)
     - The read returns the written-back data, not older data from memory.
       Its grant and ``c4`` are those of the tables after the write-back took
       effect.
   * - A dead hint for a line already victimized
     - The EvictNotice misses in the LLC and does nothing but its SF update
       and WbAck
   * - A halving in the same cycle as an increment
     - The increment is applied first, then the verdict is computed, then the
       counters are halved (see `Verdict`_)
   * - Two allocations for the last line under a partition's limit
     - Order free. The first takes the line. The second must replace a line
       of its own partition or bypass.
   * - A mask or limit write while allocations are in flight
     - Requests accepted after the APB write completes obey the new values.
       Earlier ones obey either.
   * - A verdict published while evictions are in flight
     - The slice acts on each message's ``dead`` flag, whichever verdict the
       L2 used
   * - A set/way command, flush, reclaim or scrub on a way that an operation
       in progress owns
     - The maintenance step waits and acts on the way after the operation
       retires
   * - A memory read and write of one line
     - They do not overlap at the AXI master (see `Memory port`_)
   * - Two I/O writes with one AWID, or two I/O reads with one ARID
     - In order. With different IDs, order free.
   * - A core read and an I/O write line operation on one line
     - Order free. The read sees all or none of the write's bytes in that
       line.
   * - A read in a set with a damaged mark, while the mark is cleared
     - Order free. A read that takes effect after the clear completes is not
       poisoned by the mark.
   * - A WriteBack and a full flush
     - A dirty WriteBack that takes effect while the flush runs goes to
       memory, and its B comes before ``FLUSH_DONE`` when it took effect
       before the flush's drain started (see `Writes a job waits for`_). One
       that took effect before the flush is cleaned by the LLC walk.

Errors
======

Codes
-----

Data is protected per 64-bit word by a Hsiao (72,64) SECDED code. LLC tag
entries (45 bits) and SF entries (52 bits) are each protected by a 7-bit
Hsiao code. All three codes are built the same way, so that a testbench can
compute them.

For r check bits, list every r-bit value of odd weight 3 or more, sorted by
weight and then by value, smallest first. Data bit i uses the i-th value of
that list (from 0) as its column. Check bit j is the XOR of every data bit
whose column has bit j set. For r = 8 the columns of data bits 0 to 55 are
the 56 weight-3 values (0x07, 0x0B, 0x0D, 0x0E, 0x13, ...) and data bits 56 to
63 take the eight smallest weight-5 values (0x1F, 0x2F, 0x37, 0x3B, 0x3D,
0x3E, 0x4F, 0x57). For r = 7 the first 35 columns are the weight-3 values and
the next ones the weight-5 values.

On a read, the syndrome is the stored check bits XOR the check bits computed
from the stored data.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Syndrome
     - Meaning
   * - zero
     - No error
   * - the column of data bit i
     - Single-bit error in data bit i, corrected
   * - one bit set
     - Single-bit error in that check bit, data correct
   * - 8'h7F, data words only
     - Poison pattern. The word is poisoned, and this is not an error.
   * - anything else
     - Uncorrectable (double-bit) error

A poisoned beat is stored with check bits equal to the computed check bits
XOR 8'h7F in every one of its four words. A beat reads as poisoned when any of
its words shows the poison pattern or an uncorrectable error.

Poison
------

Poison marks data that must not be used. It is carried per 32-byte beat by
WB, SNPRSP and DAT ``poison``, by ``wuser`` and ``ruser`` on the memory port,
and by ``ruser`` on the I/O port, and stored in the data arrays with the
poison pattern. The slice never clears poison on its own, except when an I/O
write overwrites all 32 bytes of a beat.

Damaged marks
-------------

Every LLC tag row (one LLC set) and every SF row (one SF set) holds a damaged
mark, stored as three copies and read by majority. A double-bit error in one
way of the row sets the mark. While the mark is set, a read in that set that
misses in the damaged array and gets no data from an owner returns its data
poisoned. In detail:

* With a damaged LLC set, an operation that misses in the LLC and takes its
  data from memory gets that data poisoned, because the invalidated way may
  have held the only dirty copy.
* With a damaged SF set, an operation on a line with no SF entry, which
  therefore has no owner, gets its data (from the LLC or memory) poisoned,
  because an L2 may hold the line in M unrecorded.

This covers ReadShared, ReadUnique, an Upgrade handled as a read, atomics,
I/O reads and the old data merged into a partial I/O write. Software clears
every mark with ``NB_DAMAGE_CTRL.CLEAR`` after it has recovered, and a full
flush clears the marks of the rows it walks. Reset clears them all.

Error table
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Error
     - Seen at the ports
     - Registers
   * - Data single-bit, on any read or scrub
     - Corrected data. The corrected word is written back before the bank
       serves another access to that row, so one injected error is counted
       once.
     - ``NB_ERR_DATA_CE`` + 1 per word. First-error record.
   * - Data double-bit
     - The beat is returned poisoned and then rewritten with the poison
       pattern, so it is counted once. The slice carries on.
     - ``NB_ERR_DATA_UE`` + 1 per word. First-error record. IRQ ``DATA_UE``.
   * - Poison pattern on read
     - Beat returned poisoned
     - None
   * - LLC tag or SF single-bit, in a row read by any operation
     - None. The way is corrected and the row rewritten by that operation.
     - ``NB_ERR_TAG_CE`` or ``NB_ERR_SF_CE`` + 1 per way. First-error
       record.
   * - LLC tag double-bit
     - The way is treated as invalid and written back invalid. Its data,
       dirty or not, is lost. The set gets a damaged mark, so later misses in
       it return poison. Occupancy is not decremented.
     - ``NB_ERR_TAG_UE`` + 1 per way. First-error record (no address).
       Damaged-mark status. IRQ ``TAG_UE``.
   * - SF double-bit
     - The entry is treated as invalid and written back invalid, so the L2
       copies it tracked are no longer known (coherence loss for that line).
       The SF set gets a damaged mark.
     - ``NB_ERR_SF_UE`` + 1 per way. First-error record (no address).
       Damaged-mark status. IRQ ``SF_UE``.
   * - AXI read error (``rresp`` not OKAY)
     - That beat is poisoned wherever it goes
     - ``NB_ERR_AXI_READ`` + 1 per beat. First-error record. IRQ
       ``AXI_READ``.
   * - AXI write error (``bresp`` not OKAY)
     - None. The data written is lost.
     - ``NB_ERR_AXI_WRITE`` + 1. First-error record. IRQ ``AXI_WRITE``.
   * - REQ without a credit
     - Accepted and dropped. No answer, no credit.
     - ``NB_ERR_PROTOCOL`` + 1. First-error record. IRQ ``PROTOCOL``.
   * - REQ with a reserved ``op``, or atomic with a reserved ``amo_op``
     - RSP ``NB_RSP_ERROR``. Credit returned. No other effect.
     - ``NB_ERR_PROTOCOL`` + 1. First-error record. IRQ ``PROTOCOL``.
   * - WB with ``cls`` 5 to 7
     - WbAck. No other effect, so dirty data is lost and presence is kept.
     - ``NB_ERR_PROTOCOL`` + 1. First-error record. IRQ ``PROTOCOL``.
   * - WB or SNPRSP whose ``last`` disagrees with its ``op`` or
       ``has_data``
     - The flit count follows ``op`` or ``has_data`` of the first flit, and
       the message is otherwise handled normally
     - ``NB_ERR_PROTOCOL`` + 1. First-error record (no address
       for a SNPRSP). IRQ ``PROTOCOL``.
   * - SNPRSP for a ``trk`` that expects no answer from that core
     - All its flits are dropped
     - ``NB_ERR_PROTOCOL`` + 1. First-error record (no address).
       IRQ ``PROTOCOL``.
   * - ACK for a ``trk`` that expects no CompAck from that core
     - Dropped
     - ``NB_ERR_PROTOCOL`` + 1. First-error record (no address).
       IRQ ``PROTOCOL``.
   * - Misaligned atomic
     - RSP ``NB_RSP_ERROR``. Credit returned.
     - None
   * - I/O WRAP, FIXED or reserved burst, or ``size`` above 5
     - SLVERR (see `I/O port`_)
     - ``NB_ERR_IO`` + 1 per burst. First-error record. IRQ ``IO``.

Every error of the table is counted, also when several happen in one cycle
or in consecutive cycles, and errors of one kind in one cycle all add to its
counter. Counters saturate at 0xFFFF_FFFF. For example, a REQ taken without a
credit in the cycle in which a WB flit with a wrong ``last`` is taken adds 2
to ``NB_ERR_PROTOCOL``. A FIXED AW and a FIXED AR taken in one cycle, and
another FIXED AR taken in the next, add 3 to ``NB_ERR_IO``.

The first-error record captures the first error of any kind after reset or
after ``NB_ERR_CTRL.CLEAR_FIRST``. When two errors happen in one cycle, the
one with the lower kind code is recorded. Of two errors of one kind in one
cycle, either may be recorded. An error happens in the cycle in which the
register block takes it, which is a few cycles after the transfer or array
read that shows it, and not the same number of cycles for every source (in
an idle slice, 1 cycle after a FIXED AR, 2 after an unexpected CompAck, 3
after an R or B error beat and 6 after a REQ with a reserved ``amo_op``). So
of two errors whose transfers are fewer than eight cycles apart, software
must expect either one in the record. A corrupted damaged-mark copy is outvoted and
is not an error.

An error taken in the cycle in which ``CLEAR_COUNTS`` completes is not
counted, and one taken in the cycle in which ``CLEAR_FIRST`` completes is not
recorded. A W1C of ``NB_IRQ_STATUS`` leaves set the bit of an event of that
cycle.

Registers
=========

The registers sit on APB with a 12-bit byte address. Every register is 32
bits wide and word aligned. ``slice_apb_pready`` is high in every access
phase once the slice is out of reset, so accesses have no wait states, and
``slice_apb_prdata`` is valid in the access phase. Registers work during the
initialization walk. A read in the learning and statistics blocks (0x100 to
0x1FF and 0x600 to 0x6FF) returns the values held during the setup phase.
It does not see a counter update made at the end of the setup phase or later.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Access
     - Rule
   * - Unmapped address, or ``paddr[1:0]`` not zero
     - A read returns 0, a write is ignored, and both answer
       ``slice_apb_pslverr`` high
   * - RO
     - Writes are ignored without an error
   * - RW
     - ``pstrb`` selects the bytes written
   * - WO (command) and W1C
     - A write acts only through the bytes whose ``pstrb`` bit is set. WO
       registers read 0.
   * - Reserved bits
     - Read 0, writes ignored
   * - Clamped fields
     - A write outside the stated range stores the nearest value in range,
       and reads return the stored value

A write takes effect for every operation that takes effect after the APB
access completes. The map has one block of 256 bytes per function, and the
space from 0x700 to 0xFFF is unmapped.

.. list-table:: Register blocks
   :header-rows: 1
   :widths: 20 80

   * - Range
     - Block
   * - 0x000 to 0x0FF
     - General (identification, configuration, status, interrupts)
   * - 0x100 to 0x1FF
     - Learning control, verdict, per-class statistics
   * - 0x200 to 0x2FF
     - Error log and damaged marks
   * - 0x300 to 0x3FF
     - Resource caps and scrubber
   * - 0x400 to 0x4FF
     - Maintenance commands
   * - 0x500 to 0x5FF
     - Partitions
   * - 0x600 to 0x6FF
     - Learning counters per core

General block
-------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``NB_ID``
     - RO
     - 0x4E42_4C43
     - [31:0] identification ("NBLC")
   * - 0x004
     - ``NB_VERSION``
     - RO
     - 0x0001_0000
     - [31:16] major 1, [15:0] minor 0
   * - 0x008
     - ``NB_CONFIG0``
     - RO
     - see fields
     - [15:0] LLC sets (``LLC_SETS``), [23:16] LLC ways (16), [31:24] SF
       ways (12)
   * - 0x00C
     - ``NB_CONFIG1``
     - RO
     - see fields
     - [15:0] SF sets (2 x ``LLC_SETS``), [23:16] MSHRs (48), [31:24] WBBs
       (32)
   * - 0x010
     - ``NB_STATUS``
     - RO
     - 0
     - See the status bits below
   * - 0x014
     - ``NB_IRQ_STATUS``
     - W1C
     - 0
     - Interrupt status, one bit per event below. An event sets its bit
       whatever the enable.
   * - 0x018
     - ``NB_IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``NB_IRQ_STATUS``. ``slice_irq`` is high while
       ``NB_IRQ_STATUS & NB_IRQ_ENABLE`` is non-zero. It has no flop of its
       own, so it follows a status bit or an enable bit in the cycle after
       the event or the APB write that changes it.

.. list-table:: ``NB_STATUS`` bits
   :header-rows: 1
   :widths: 10 24 66

   * - Bit
     - Name
     - Meaning
   * - 0
     - ``INIT_DONE``
     - The initialization walk has ended
   * - 1
     - ``FLUSH_BUSY``
     - A full flush is accepted and not done, also while it waits for a
       reclaim walk
   * - 2
     - ``FLUSH_DONE``
     - The last full flush is done. Cleared when a flush is accepted.
   * - 3
     - ``RECLAIM_BUSY``
     - A reclaim walk is running or pending
   * - 4
     - ``RECLAIM_DONE``
     - The last reclaim walk is done. Cleared when a walk is triggered.
   * - 5
     - ``MAINT_BUSY``
     - A range or set/way command is accepted and not done
   * - 6
     - ``MAINT_DONE``
     - The last range or set/way command is done. Cleared when a command is
       accepted.
   * - 7
     - ``MAINT_REJECTED``
     - A command was rejected since the last accepted one

.. list-table:: ``NB_IRQ_STATUS`` and ``NB_IRQ_ENABLE`` bits
   :header-rows: 1
   :widths: 10 24 66

   * - Bit
     - Name
     - Event
   * - 0
     - ``DATA_UE``
     - Data double-bit error
   * - 1
     - ``TAG_UE``
     - LLC tag double-bit error
   * - 2
     - ``SF_UE``
     - SF double-bit error
   * - 3
     - ``AXI_READ``
     - AXI read error on the memory port
   * - 4
     - ``AXI_WRITE``
     - AXI write error on the memory port
   * - 5
     - ``PROTOCOL``
     - Upstream protocol error
   * - 6
     - ``IO``
     - Unsupported burst on the I/O port
   * - 8
     - ``MAINT_DONE``
     - A range or set/way command is done
   * - 9
     - ``FLUSH_DONE``
     - A full flush is done
   * - 10
     - ``RECLAIM_DONE``
     - A reclaim walk is done with nothing pending

Learning block
--------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x100
     - ``NB_LEARN_CTRL``
     - RW
     - 0x0000_0030
     - [0] ``STATIC``: 0 dynamic threshold, 1 static. [7:4] ``STATIC_N``,
       0 to 8, clamped.
   * - 0x104
     - ``NB_VERDICT_LO``
     - RO
     - 0
     - Verdict vector bits [31:0], equal to ``slice_l2_verdict`` in every
       cycle
   * - 0x108
     - ``NB_VERDICT_HI``
     - RO
     - 0
     - Verdict vector bits [63:32], equal to ``slice_l2_verdict`` in every
       cycle
   * - 0x10C
     - ``NB_VERDICT_COUNT``
     - RO
     - 0
     - Number of verdict pulses, wrapping
   * - 0x110
     - ``NB_STATS_CTRL``
     - WO
     - reads 0
     - [0] ``CLEAR``: writing 1 zeroes every per-class statistic
   * - 0x140 + 0x10 k
     - ``NB_CLASS_HITS(k)``
     - RO
     - 0
     - Read hits on ways whose stored class was k, in all sets
   * - 0x144 + 0x10 k
     - ``NB_CLASS_ALLOCS(k)``
     - RO
     - 0
     - LLC allocations of class k, from any source
   * - 0x148 + 0x10 k
     - ``NB_CLASS_BYPASSES(k)``
     - RO
     - 0
     - Non-stale WriteBacks of class k whose data was not stored in the LLC
       (sent to memory or dropped)
   * - 0x14C + 0x10 k
     - ``NB_CLASS_DEAD_HINTS(k)``
     - RO
     - 0
     - Non-stale WriteBacks and EvictNotices of class k with ``dead`` set,
       in sets other than sample sets

k runs from 0 to 4, so the statistics fill 0x140 to 0x18F. They are 32-bit
counters that wrap.

Error block
-----------

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 10 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200
     - ``NB_ERR_DATA_CE``
     - RO
     - 0
     - Data words corrected
   * - 0x204
     - ``NB_ERR_DATA_UE``
     - RO
     - 0
     - Data words with a double-bit error
   * - 0x208
     - ``NB_ERR_TAG_CE``
     - RO
     - 0
     - LLC tag ways corrected
   * - 0x20C
     - ``NB_ERR_TAG_UE``
     - RO
     - 0
     - LLC tag ways with a double-bit error
   * - 0x210
     - ``NB_ERR_SF_CE``
     - RO
     - 0
     - SF ways corrected
   * - 0x214
     - ``NB_ERR_SF_UE``
     - RO
     - 0
     - SF ways with a double-bit error
   * - 0x218
     - ``NB_ERR_AXI_READ``
     - RO
     - 0
     - R beats with ``rresp`` not OKAY
   * - 0x21C
     - ``NB_ERR_AXI_WRITE``
     - RO
     - 0
     - B responses not OKAY
   * - 0x220
     - ``NB_ERR_PROTOCOL``
     - RO
     - 0
     - Upstream protocol errors
   * - 0x224
     - ``NB_ERR_IO``
     - RO
     - 0
     - I/O bursts answered with SLVERR
   * - 0x230
     - ``NB_ERR_CTRL``
     - WO
     - reads 0
     - [0] ``CLEAR_FIRST``: forget the first-error record. [1]
       ``CLEAR_COUNTS``: zero 0x200 to 0x224.
   * - 0x234
     - ``NB_ERR_FIRST_INFO``
     - RO
     - 0
     - [3:0] ``KIND``, [7:4] ``WAY``, [9:8] ``BANK``, [19:10] ``ROW``, [30]
       ``ADDR_VALID``, [31] ``VALID``
   * - 0x238
     - ``NB_ERR_FIRST_ADDR_LO``
     - RO
     - 0
     - [31:6] address bits [31:6], [5:0] zero
   * - 0x23C
     - ``NB_ERR_FIRST_ADDR_HI``
     - RO
     - 0
     - [15:0] address bits [47:32]
   * - 0x240
     - ``NB_DAMAGE_STATUS``
     - RO
     - 0
     - [0] ``LLC_MARKED`` and [1] ``SF_MARKED``: a mark of that array was set
       since reset or the last ``CLEAR`` write. [2] ``CLEAR_BUSY``: a clear
       is running.
   * - 0x244
     - ``NB_DAMAGE_COUNT``
     - RO
     - 0
     - [15:0] LLC rows and [31:16] SF rows whose mark went from clear to set
       since reset or the last ``CLEAR`` write, saturating
   * - 0x248
     - ``NB_DAMAGE_CTRL``
     - WO
     - reads 0
     - [0] ``CLEAR``: zero ``NB_DAMAGE_STATUS[1:0]`` and ``NB_DAMAGE_COUNT``,
       and start a walk that clears every damaged mark

The ``CLEAR`` write zeroes ``NB_DAMAGE_STATUS[1:0]`` and ``NB_DAMAGE_COUNT``
in the cycle it completes. A mark set in that same cycle is counted after
the zeroing. The walk then runs while ``CLEAR_BUSY`` reads 1, and every mark
set while it runs is reported. A mark set in a row the walk has already
visited stays set in the array, and one set in a row the walk has not yet
reached is cleared by the walk but stays counted. A clear takes effect for
reads that take effect after ``CLEAR_BUSY`` returns to 0, except in rows
marked again behind the walk. A ``CLEAR`` write while a clear runs zeroes the
status again and starts another walk after the running one. A full flush
clears marks but leaves ``NB_DAMAGE_STATUS`` and ``NB_DAMAGE_COUNT`` alone.

.. list-table:: First-error kinds (``nb_err_kind_e``) and the fields they fill
   :header-rows: 1
   :widths: 10 22 68

   * - Kind
     - Name
     - Fields
   * - 0
     - Data CE
     - ``BANK``, ``ROW`` (LLC set index >> 2), ``WAY``, line address
   * - 1
     - Data UE
     - As kind 0
   * - 2
     - Tag CE
     - ``BANK``, ``ROW`` (LLC set index >> 2), ``WAY``. No address.
   * - 3
     - Tag UE
     - As kind 2
   * - 4
     - SF CE
     - ``BANK``, ``ROW`` (SF set index >> 2), ``WAY``. No address.
   * - 5
     - SF UE
     - As kind 4
   * - 6
     - AXI read
     - Line address of the burst
   * - 7
     - AXI write
     - Line address of the burst
   * - 8
     - Protocol
     - Line address for a REQ or WB message, none for SNPRSP or ACK
   * - 9
     - I/O
     - Start address of the burst, bits [47:6]

Fields a kind does not fill read 0, and ``ADDR_VALID`` tells whether the
address registers hold an address.

The line address of a data error is that of the line held in the way when the
bank read it. The pass that queues a read takes the way's tag from the tag row
it has just read and corrected, and this includes scrub passes, so an error
found by the scrubber logs the full line address just like one found by a core
read. A victim read logs the victim's address, not that of the line replacing
it. For example, a single-bit error in line 0x12_3456_7880 (bank 2, LLC set
0x0E2 at the pnr size) reads back as ``KIND`` 0, ``BANK`` 2, ``ROW`` 0x38,
its way, ``ADDR_VALID`` 1, ``NB_ERR_FIRST_ADDR_LO`` 0x3456_7880 and
``NB_ERR_FIRST_ADDR_HI`` 0x0012.

Resource block
--------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x300
     - ``NB_MEM_CAPS``
     - RW
     - 0x0000_3030
     - [5:0] ``READ_CAP`` and [13:8] ``WRITE_CAP``: outstanding AXI reads
       and writes, 1 to 48, clamped
   * - 0x304
     - ``NB_MSHR_CAPS``
     - RW
     - 0x0000_0408
     - [5:0] ``IO_CAP``: MSHRs for I/O line operations, 1 to 32, clamped.
       [13:8] ``MAINT_CAP``: MSHRs for maintenance line operations, 1 to 32,
       clamped.
   * - 0x308
     - ``NB_SCRUB_CTRL``
     - RW
     - 0x0400_0000
     - [0] ``ENABLE``. [31:16] ``INTERVAL``: cycles between scrub
       operations, 16 to 65535, clamped.

Sixteen MSHRs are reserved, one per core. The I/O and maintenance caps limit
how many of the other 32 each of those sources may hold.

Maintenance block
-----------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x400
     - ``NB_MAINT_CMD``
     - WO
     - reads 0
     - [2:0] ``OP``: 1 range clean, 2 range clean-invalidate, 3 set/way
       clean, 4 set/way clean-invalidate, 5 full flush. 0, 6 and 7 are
       reserved and rejected.
   * - 0x404
     - ``NB_MAINT_START_LO``
     - RW
     - 0
     - [31:6] start address bits [31:6]. [5:0] read 0.
   * - 0x408
     - ``NB_MAINT_START_HI``
     - RW
     - 0
     - [15:0] start address bits [47:32]
   * - 0x40C
     - ``NB_MAINT_END_LO``
     - RW
     - 0
     - [31:6] end address bits [31:6]. [5:0] read 0.
   * - 0x410
     - ``NB_MAINT_END_HI``
     - RW
     - 0
     - [15:0] end address bits [47:32]
   * - 0x414
     - ``NB_MAINT_SETWAY``
     - RW
     - 0
     - [10:0] ``SET``: LLC set index. [19:16] ``WAY``.

Status and done bits are in ``NB_STATUS``.

Partition registers
-------------------

Partition p (0 to 15) has its registers at 0x500 + 0x10 p. The word at
0x50C + 0x10 p is unmapped.

.. list-table::
   :header-rows: 1
   :widths: 14 26 8 12 40

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x500 + 0x10 p
     - ``NB_PART_WAYMASK(p)``
     - RW
     - 0x0000_FFFF
     - [15:0] way mask
   * - 0x504 + 0x10 p
     - ``NB_PART_LIMIT(p)``
     - RW
     - 0x0000_FFFF
     - [15:0] occupancy limit in lines
   * - 0x508 + 0x10 p
     - ``NB_PART_OCCUPANCY(p)``
     - RO
     - 0
     - [15:0] live occupancy in lines

Learning counters
-----------------

Core c (0 to 15) has its counters at 0x600 + 0x10 c. They are read-only, so
that a test can compare them with the reference model. The word at
0x60C + 0x10 c is unmapped.

.. list-table::
   :header-rows: 1
   :widths: 14 24 8 8 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x600 + 0x10 c
     - ``NB_LEARN_L(c)``
     - RO
     - 0
     - [7:0] L_c(0), [15:8] L_c(1), [23:16] L_c(2), [31:24] L_c(3)
   * - 0x604 + 0x10 c
     - ``NB_LEARN_E(c)``
     - RO
     - 0
     - [7:0] E_c(0), [15:8] E_c(1), [23:16] E_c(2), [31:24] E_c(3)
   * - 0x608 + 0x10 c
     - ``NB_LEARN_E4(c)``
     - RO
     - 0
     - [7:0] E_c(4), [14:8] sample eviction count

Performance targets
===================

These are the requirements' figures. Each is measured by the named test
under ``make test``, and the measured values are in the README.

.. list-table::
   :header-rows: 1
   :widths: 46 28 26

   * - Target
     - Condition
     - Test
   * - At most 12 cycles from the REQ transfer to the first DAT beat on
       ``slice_l2_dat_valid``
     - LLC hit, slice otherwise idle, DAT ready high
     - ``top_hit_latency``
   * - At least 90% of one line every two cycles on DAT
     - Random ReadShared hits over all four banks from all cores, DAT ready
       high
     - ``top_hit_bandwidth``
   * - AXI R channel busy (``rvalid`` and ``rready`` high) at least 85% of
       cycles
     - Read-miss stream, and store-miss stream with dirty evictions, against
       a memory with 60-cycle latency
     - ``top_r11_mem_bandwidth``
   * - Total read hits (DAT lines with ``c4`` set) within 2% of the
       reference model replayed one transfer at a time in port handshake
       order (use case 2)
     - Sixteen cores under full traffic, measured twice. Private lines: every
       core draws at random from 3,072 lines, so two cores seldom meet on a
       line. Shared lines: every core draws from one pool of 448 lines in
       sixteen LLC sets and 200 lines in other sets, beside I/O bursts
     - ``top_policy_hits`` (private lines), ``top_policy_hits_shared``
       (shared lines)

Verification access
===================

A testbench may read and write the tag, SF and data arrays through hierarchy
paths, to inject errors and to check state. The RAM wrappers ``nb_ram_sp``
and ``nb_ram_1r1w`` have the simulation functions ``bd_read(row)`` and
``bd_write(row, value)``. A backdoor write should be made while no operation
uses the row.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Array
     - Instance (bank b = address bits [7:6])
     - Row and layout
   * - LLC tags
     - ``nb_llc_slice.u_tag_pipe.g_bank[b].u_llc_ram``
     - Row = LLC set index >> 2. Way w is bits [52w+51 : 52w] =
       {check[6:0], ``nb_llc_entry_t``}. Bits [834:832] are the three
       copies of the damaged mark.
   * - SF
     - ``nb_llc_slice.u_tag_pipe.g_bank[b].u_sf_ram``
     - Row = SF set index >> 2. Way w is bits [59w+58 : 59w] =
       {check[6:0], ``nb_sf_entry_t``}. Bits [710:708] are the three copies
       of the damaged mark.
   * - Data
     - ``nb_llc_slice.u_data_array.g_bank[b].u_data_ram``
     - Row = {LLC set index >> 2, way, beat}. Bits [255:0] are the beat's
       data and [287:256] its check bits. Byte k of the check bits (bits
       [256+8k+7 : 256+8k]) covers data word k (bits [64k+63 : 64k]).

The check bits are those of `Codes`_. At full size an LLC tag row index has 9
bits, an SF row index 10 bits and a data row index 14 bits (9 + 4 + 1). At
the pnr size they have 6, 7 and 11 bits.

An example at full size. Address 0x0000_1234_5678 has line address
0x48D159, bank 1, LLC set 0x159, SF set 0x159, LLC tag 0x48D1 and SF tag
0x2468. Its LLC tag ways sit in ``g_bank[1].u_llc_ram`` row 0x56 and its SF
ways in ``g_bank[1].u_sf_ram`` row 0x56. If the line is in LLC way 3, beat 1
of its data is in ``g_bank[1].u_data_ram`` row {0x56, 4'd3, 1'b1} = 0xAC7. To
inject a single-bit error into data word 2 of that beat, a test reads the
row, flips one bit in [191:128] and writes the row back.
