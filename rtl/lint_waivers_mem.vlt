`verilator_config
// Each waiver names its reason.
// Status outputs of the shared FIFO that a given instance does not need are left open.
lint_off -rule PINCONNECTEMPTY -file "*/nb_mem_rd.sv" -match "*count*"
lint_off -rule PINCONNECTEMPTY -file "*/nb_mem_wr.sv" -match "*full*"
// Bursts are counted per ID, so RLAST is only compared against that count in the checker.
lint_off -rule UNUSEDSIGNAL -file "*/nb_mem_port.sv" -match "*mem_slice_rlast*"
// Read data follows every grant by one cycle, so the W FIFO pushes on its own copy of the grant. The checker compares the two.
lint_off -rule UNUSEDSIGNAL -file "*/nb_mem_wr.sv" -match "*lb_mem_rdata_valid*"
// The checker's shadow model edits its queues in place inside the clocked process.
lint_off -rule BLKSEQ -file "*/chk/nb_mem_port_chk.sv"
// The checkers use the reset both as the asynchronous clear of their shadow state and in disable iff.
lint_off -rule SYNCASYNCNET -file "*/nb_mem_port.sv" -match "*rst_n*"
