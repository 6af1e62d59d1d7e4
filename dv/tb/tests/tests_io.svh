// Top-level tests: partitions, I/O port and stash

`include "top_io_smoke.svh"
`include "top_io_random.svh"
