// Top-level tests: atomics, maintenance, scrubber, errors and registers
