// Top-level tests: coverage closure

`include "top_learn_halving_random.svh"
