`verilator_config
// Each waiver names its reason.
// A unit lint sees only the part of the shared package that the unit uses.
lint_off -rule UNUSEDPARAM -file "*nb_pkg.sv"
// Checkers take whole messages and look at a few fields of them.
lint_off -rule UNUSEDSIGNAL -file "*nb_data_array_chk.sv"
lint_off -rule UNUSEDSIGNAL -file "*nb_line_buf_chk.sv"
// The bound assertions sample rst_n in disable iff, while the design uses
// it only as an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*nb_data_array.sv" -match "*rst_n*"
lint_off -rule SYNCASYNCNET -file "*nb_line_buf.sv" -match "*rst_n*"
// The staged RAM's group size shapes only the synthesized tiling, so the
// simulation model does not read it.
lint_off -rule UNUSEDPARAM -file "*nb_ram_sp_staged.sv" -match "*GROUP_ROWS*"
