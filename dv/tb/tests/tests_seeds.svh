// Top-level tests: mixed random traffic

`include "feature_helpers.svh"
`include "top_random_mix.svh"
