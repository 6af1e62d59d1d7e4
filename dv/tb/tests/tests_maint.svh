// Top-level tests: atomics, maintenance, scrubber, errors and registers

`include "final_flush_check.svh"
`include "top_r7_final_flush.svh"
`include "top_flush_under_traffic.svh"
`include "top_reclaim_mask_change.svh"
`include "top_maint_share.svh"
`include "top_uc5_error_injection.svh"
`include "top_registers.svh"
`include "top_r12_tag_ue_occupancy.svh"
`include "top_scrub_errors.svh"
`include "top_amo_smoke.svh"
`include "top_amo_random.svh"
`include "top_amo_race_smoke.svh"
