// Top-level tests: replacement, learning and bypass

`include "policy_helpers.svh"
`include "top_policy_exact.svh"
`include "top_policy_hits.svh"
`include "top_policy_hits_shared.svh"
`include "top_policy_dead_hint.svh"
`include "top_policy_saturation.svh"
`include "top_policy_verdict_128.svh"
