// Top-level tests: coherence races, hazards and random traffic

`include "coh_common.svh"
`include "top_mem_write_chain_order.svh"
`include "top_repass_after_insert.svh"
`include "top_fwd_stale_wbb.svh"
`include "top_cross_victim_retry.svh"
`include "top_victim_ahead_of_waiter.svh"
`include "top_evict_cross_backinval.svh"
`include "top_miss_on_dirty_wbb.svh"
`include "top_two_core_races.svh"
`include "top_random_hot.svh"
`include "top_reset_points.svh"
