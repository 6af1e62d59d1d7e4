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

The slice takes one parameter, `LLC_SETS`: 2048 for the full 2 MiB slice,
256 for the 256 KiB build used by layout and by the tests. The snoop filter
always has twice as many sets.

## Status

Features that work today, measured results and known issues are listed below.
A figure names the make target that produced it.

### Known issues

See the list at the end of this file.
