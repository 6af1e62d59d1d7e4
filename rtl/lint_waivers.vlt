`verilator_config
// Each waiver names its reason.
// Decode helpers take a whole line address and use only their field.
lint_off -rule UNUSEDSIGNAL -file "*/nb_pkg.sv"
// Package constants are shared; each unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
// Broadcast P1 result: the ingress reads only the outcome, source and core.
lint_off -rule UNUSEDSIGNAL -file "*/nb_ingress.sv" -match "*pipe_all_p1_result*"
// Broadcast P1 result: the arbiter reads only the outcome and the operation.
lint_off -rule UNUSEDSIGNAL -file "*/nb_issue_arb.sv" -match "*pipe_all_p1_result*"
// I/O write data enters the line buffer through the modify step, so the buffer's own I/O write port is idle.
lint_off -rule UNUSEDSIGNAL -file "*/nb_llc_slice.sv" -match "*lb_io_wr_ready*"
// The reset synchronizer clears asynchronously and releases through its flops.
lint_off -rule SYNCASYNCNET -file "*/nb_rst_sync.sv"
