// Top-level tests: partitions, I/O port and stash

`include "feature_helpers.svh"
`include "top_uc4_partitions_stash.svh"
`include "top_r9_partition_change.svh"
`include "top_r5_io_same_id_order.svh"
`include "top_io_stash_modified.svh"
`include "top_io_stash_at_limit.svh"
`include "top_io_same_line_ids.svh"
`include "top_io_read_vs_read_unique.svh"
`include "top_amo_ops.svh"
`include "top_amo_upgrade_race.svh"
`include "top_io_smoke.svh"
`include "top_io_random.svh"
