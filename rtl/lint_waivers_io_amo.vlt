`verilator_config
// Each waiver names its reason.
// FIFO fill and count outputs are not needed where room is held ahead.
lint_off -rule PINCONNECTEMPTY -file "*/nb_amo_modify.sv"
lint_off -rule PINCONNECTEMPTY -file "*/nb_io_rd.sv"
// Line buffer read data arrives a fixed cycle after the grant, so its valid is not needed.
lint_off -rule UNUSEDSIGNAL -file "*/nb_amo_modify.sv" -match "*lb_alu_rdata_valid*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_io_rd.sv" -match "*lb_io_rdata_valid*"
// Request and burst records are kept whole; each stage reads the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*/nb_amo_modify.sv" -match "*read_req_q*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_amo_alu.sv" -match "*s2_args_q*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_io_wr.sv" -match "*cur*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_io_rd.sv" -match "*split*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_io_rd.sv" -match "*cur*"
// The last beat's line is kept, not its offset.
lint_off -rule UNUSEDSIGNAL -file "*/nb_io_rd.sv" -match "*ar_last_addr*"
// Broadcast P1 result and P4 plan: the issue unit reads the outcome, source and retry flag.
lint_off -rule UNUSEDSIGNAL -file "*/nb_io_issue.sv" -match "*pipe_all_p1_result*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_io_issue.sv" -match "*pipe_trk_upd_plan_p4*"
// Modify and I/O requests come only from MSHRs; the WBB half of the vectors is always zero.
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers.sv" -match "*want_mod*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers.sv" -match "*io_ready*"
// Decode helpers take a whole field and use part of it.
lint_off -rule UNUSEDSIGNAL -file "*/nb_io_pkg.sv"
