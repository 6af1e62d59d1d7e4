`verilator_config
// Each waiver names its reason.
// Status outputs of the shared FIFO that a given instance does not need are left open.
lint_off -rule PINCONNECTEMPTY -file "*/nb_egress.sv" -match "*full*"
lint_off -rule PINCONNECTEMPTY -file "*/nb_egress.sv" -match "*count*"
// Read data follows every grant by one cycle, so the beat FIFO pushes on its own copy of the grant. The checker compares the two.
lint_off -rule UNUSEDSIGNAL -file "*/nb_egress.sv" -match "*lb_egr_rdata_valid*"
// The checkers use the reset both as the asynchronous clear of their shadow state and in disable iff.
lint_off -rule SYNCASYNCNET -file "*/nb_egress.sv" -match "*rst_n*"
