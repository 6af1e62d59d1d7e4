// Top-level tests of the maintenance walks

`include "feature_helpers.svh"
`include "top_walk_idle_flush.svh"
`include "top_walk_revisit.svh"
`include "top_walk_scrub_revisit.svh"
`include "top_walk_sf_defer.svh"
`include "top_walk_llc_defer.svh"
