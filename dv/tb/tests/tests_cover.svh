// Top-level tests: coverage closure

`include "top_learn_halving_random.svh"
`include "top_maint_setway_clean.svh"
`include "top_upgrade_grant_dirty.svh"
`include "top_learn_shift_limit.svh"
`include "top_policy_dead_messages.svh"
