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
* ``txn`` is the L2's own 6-bit transaction ID. The slice echoes it and never
  interprets it. An L2 may reuse a ``txn`` once the transaction is complete.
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
     - WriteBack: the data is newer than memory. Ignored on an EvictNotice.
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
     - UpgradeGrant only: the line is newer than memory, so the L2 takes it
       in M. Zero otherwise.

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
       than five WBBs are free. It never makes WB acceptance wait for an L2
       action other than SNPRSP and ACK transfers.
   * - SNPRSP, ACK
     - The slice may hold ready low for a bounded time, but acceptance never
       waits for any L2 action.
   * - SNP, RSP, DAT
     - The L2 may hold ready low. It must accept them whatever its own
       requests are waiting for (see `L2 obligations`_).
   * - Credit, verdict
     - No handshake. The L2 samples them on every cycle.

A REQ sent without a credit is accepted, dropped and counted as a protocol
error. It gets no answer and returns no credit.

The slice keeps two request entries per core, so one core's requests never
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
   never silently drops a line: every eviction sends a WB message.
9. An L2 is reset whenever the slice is.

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

These invariants hold at every cycle. The reference model, the Murphi models
and the formal proofs check them.

1. Every L2 that holds a line is in the line's presence vector, or a
   back-invalidation of the line is in progress. Presence may list a core that
   does not hold the line (its data may still be on the way), never the
   reverse.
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
     -
     -
   * - No others
     - hit, clean
     - LLC
     - DAT E, ``c4``
     - {c}, X
     - RRPV 0, C4
     -
   * - No others
     - hit, dirty
     - LLC
     - DAT M, ``c4``
     - {c}, X
     - RRPV 0, C4, clean
     -
   * - Others, X clear
     - miss
     - memory
     - DAT S
     - add c
     -
     -
   * - Others, X clear
     - hit
     - LLC
     - DAT S, ``c4``
     - add c
     - RRPV 0, C4
     -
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
     -
     -
   * - No others
     - hit, clean
     - LLC
     - DAT E, ``c4``
     - {c}, X
     - RRPV 0, C4
     -
   * - No others
     - hit, dirty
     - LLC
     - DAT M, ``c4``
     - {c}, X
     - RRPV 0, C4, clean
     -
   * - Others, X clear
     - miss
     - SnpInvalidate to every other, memory
     - DAT E after every answer
     - {c}, X
     -
     -
   * - Others, X clear
     - hit
     - SnpInvalidate to every other, LLC
     - DAT E (clean) or M (dirty), ``c4``, after every answer
     - {c}, X
     - RRPV 0, C4, clean
     -
   * - Owner o
     - any
     - SnpInvalidate to o, o's data (memory if o answers without data)
     - DAT E (clean data) or M (dirty data) after the answer
     - {c}, X
     - unchanged
     -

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
     -
   * - c in presence, others
     - any
     - SnpInvalidate to every other
     - RSP UpgradeGrant after every answer, ``dirty`` as above
     - {c}, X
     - clean
     -
   * - c not in presence
     - any
     - handled exactly as a ReadUnique from c
     - DAT E or M
     - {c}, X
     - as ReadUnique
     -

The "LLC after" entries apply to the hit way. A read that takes effect on a
line with no SF entry also allocates one (see `Snoop filter entries`_).

A few points about the read tables:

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
``nru`` set. A read that finds an SF entry also sets its ``nru`` bit. When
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
counters or the per-class statistics, and sample sets treat them the same
way.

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
it is sent on RSP.

Bit 4c + k of the vector is set when class k of core c is dead, for k = 0 to
3. C4 is never dead and has no bit. Class k is dead when

    E_c(k) != 0 and (L_c(k) << n) < E_c(k)

with the shift done without losing bits. In static mode n is
``NB_LEARN_CTRL.STATIC_N`` (0 to 8). In dynamic mode n comes from the sample
hit rate rounded to a power of two:

    S = E_c(0) + E_c(1) + E_c(2) + E_c(3) + E_c(4)

    n = msb(S) - msb(E_c(4)) when E_c(4) != 0, else n = 8

where msb(x) is the bit position of the leading one (msb(1) = 0). S is at
most 1275, so n ranges from 0 to 10. With E_c(4) = 0, n = 8 makes a class
dead only when it saw evictions and no hits.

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

Other sources of LLC data follow the same victim choice:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Source
     - LLC action
   * - Atomic result
     - Hit: written in place, dirty set, class and RRPV unchanged. Miss:
       allocated with the REQ's partition, class C3, RRPV 2, dirty. Without a
       candidate it goes to memory.
   * - I/O write with stash hint
     - Hit: written in place, dirty set, class C4, RRPV 0. Miss: allocated
       with the AWUSER partition, class C4, RRPV 0, dirty. Without a
       candidate it goes to memory.
   * - I/O write without stash hint
     - Hit: written in place, dirty set, class and RRPV unchanged. Miss:
       memory.
   * - Back-invalidation dirty data
     - See `Back-invalidation`_.

While a full flush runs, no dirty data stays in the LLC. A dirty WriteBack,
dirty back-invalidation data, an atomic result and an I/O write are written to
memory, and the LLC copy of the line, if any, is invalidated. Clean messages
follow the tables above, so a clean line can still allocate.
