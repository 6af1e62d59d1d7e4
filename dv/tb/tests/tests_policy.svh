// Top-level tests: replacement, learning and bypass
