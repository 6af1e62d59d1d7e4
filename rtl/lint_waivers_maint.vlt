`verilator_config
// Each waiver names its reason.
// Broadcast P1 result: the engine and the scrubber read only the outcome and the operation.
lint_off -rule UNUSEDSIGNAL -file "*/nb_maint.sv" -match "*pipe_all_p1_result*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_scrub.sv" -match "*pipe_all_p1_result*"
// A line pass always takes an MSHR, whose ID fits the lower bits of a tracker ID.
lint_off -rule UNUSEDSIGNAL -file "*/nb_maint.sv" -match "*arb_trk_alloc_id_p0*"
// The engine only recognizes its own victim WBBs by the record's op and maint flag.
lint_off -rule UNUSEDSIGNAL -file "*/nb_maint.sv" -match "*pipe_trk_alloc_rec_p4*"
// WBB indices are taken from the low bits of the offset tracker ID.
lint_off -rule UNUSEDSIGNAL -file "*/nb_maint.sv" -match "*_wbb*"
// The reclaim test reads only the valid bit and the partition of the target way.
lint_off -rule UNUSEDSIGNAL -file "*/nb_tag_pipe.sv" -match "*p3_target*"
// The at-limit choice never takes an invalid way, so that output of its SRRIP is not needed.
lint_off -rule UNUSEDSIGNAL -file "*/nb_tag_lookup.sv" -match "*own_invalid*"
// P4 merges the at-limit victim into the look before the decision table sees it.
lint_off -rule UNUSEDSIGNAL -file "*/nb_decide.sv" -match "*look*"
// The scrubber reads only the busy bit and the set and way of its own reports.
lint_off -rule UNUSEDSIGNAL -file "*/nb_scrub.sv" -match "*pipe_scrub_p5*"
