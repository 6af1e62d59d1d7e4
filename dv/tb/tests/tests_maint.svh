// Top-level tests: atomics, maintenance, scrubber, errors and registers

// Directed tests of the partition and maintenance units
`include "top_part_smoke.svh"
`include "top_flush_smoke.svh"
`include "top_maint_smoke.svh"
`include "top_scrub_smoke.svh"
`include "top_flush_traffic.svh"
