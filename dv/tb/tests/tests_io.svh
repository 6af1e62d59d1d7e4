// Top-level tests: partitions, I/O port and stash
