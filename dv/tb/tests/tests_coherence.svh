// Top-level tests: coherence races, hazards and random traffic
