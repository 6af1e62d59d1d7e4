// Top-level tests: atomics, maintenance, scrubber, errors and registers

`include "top_amo_smoke.svh"
