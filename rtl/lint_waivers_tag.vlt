`verilator_config
// Tag pipeline waivers, each with its reason.
// Row index helpers take a whole line address and use only the index bits.
lint_off -rule UNUSEDSIGNAL -file "*/nb_tag_pipe.sv" -match "*'line'*"
// The decision table reads the fields of the operation and tracker record it
// needs; atomic operands, offsets and set/way fields belong to other flows.
lint_off -rule UNUSEDSIGNAL -file "*/nb_decide.sv" -match "*'op'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_decide.sv" -match "*'rec'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_decide_special.sv" -match "*'op'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_decide_special.sv" -match "*'rec'*"
// The special rows read only the hit, victim and ownership fields of the look.
lint_off -rule UNUSEDSIGNAL -file "*/nb_decide_special.sv" -match "*'look'*"
// Whole entries are selected by way and only some of their fields are read.
lint_off -rule UNUSEDSIGNAL -file "*/nb_decide.sv" -match "*_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_decide_special.sv" -match "*_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_tag_lookup.sv" -match "*'sf_entry'*"
// The checker reads only the fields its properties need.
lint_off -rule UNUSEDSIGNAL -file "*/chk/nb_tag_pipe_chk.sv"
// Assertions are disabled by the reset, which the design also uses asynchronously.
lint_off -rule SYNCASYNCNET -file "*/nb_tag_pipe.sv" -match "*'rst_n'*"
