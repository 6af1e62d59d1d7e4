`verilator_config
// Each waiver names its reason.
// Decode helpers take a whole line address and use only their field.
lint_off -rule UNUSEDSIGNAL -file "*/nb_pkg.sv"
