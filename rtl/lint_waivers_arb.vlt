`verilator_config
// The arbiter follows the tag port writes itself; the pipe's flag is read only by its bound checker.
lint_off -rule UNUSEDSIGNAL -file "*/nb_issue_arb.sv" -match "*pipe_arb_port_busy*"
