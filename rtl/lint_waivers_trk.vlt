`verilator_config
// Tracker file waivers, each with its reason.
// Broadcast P1 result: the operation itself is known from P0, so only the outcome, tail and forwarding fields are read.
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers.sv" -match "*pipe_all_p1_result*"
// The line buffer already holds the poisoned beats of a failed read, so the tracker's work does not change.
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers.sv" -match "*mem_trk_rd_done_err*"
// State vectors read only by the bound checker nb_trackers_chk.
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers.sv" -match "*'spare'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers.sv" -match "*'in_pipe'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers.sv" -match "*'waiting'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers.sv" -match "*'pinned'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers.sv" -match "*'fwd_hold'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers.sv" -match "*'snoops_done'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers.sv" -match "*'data_ready'*"
// Slot IDs that the payload already carries.
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_complete.sv" -match "*'rd_id'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_complete.sv" -match "*'wr_id'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_complete.sv" -match "*'dat_id'*"
// WBBs never read memory, copy a line or send DAT, so those request bits stay zero for IDs 48 to 79.
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_complete.sv" -match "*'want_rd'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_complete.sv" -match "*'want_copy'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_complete.sv" -match "*'want_dat'*"
// The answer's tracker ID is decoded outside the table, and poison travels with the data in the line buffer.
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_table.sv" -match "*'answer_msg'*"
// The snoop engine takes the target masks straight from the P4 ports.
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_table.sv" -match "*'upd_plan'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_table.sv" -match "*'p4_plan'*"
// The checker samples reset in disable iff, apart from the design's asynchronous use.
lint_off -rule SYNCASYNCNET -file "*/nb_trackers.sv" -match "*rst_n*"
// The checker reads only the fields of broadcast structs that its properties need.
lint_off -rule UNUSEDSIGNAL -file "*/nb_trackers_chk.sv"
// Allocation records carry every field. The table keeps the view of its kind of tracker, and the request store takes the rest of an MSHR's.
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_table.sv" -match "*'arb_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_table.sv" -match "*'ing_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_table.sv" -match "*'p4_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_req_store.sv" -match "*'arb_trk_alloc_rec_p0'*"
// Only MSHRs are taken at P0, so the top bit of the tracker ID is always zero there.
lint_off -rule UNUSEDSIGNAL -file "*/nb_trk_req_store.sv" -match "*'arb_trk_alloc_id_p0'*"
