// Top-level tests: atomics, maintenance, scrubber, errors and registers

`include "top_amo_smoke.svh"
`include "top_amo_random.svh"
`include "top_amo_race_smoke.svh"
