`verilator_config
// Each waiver names its reason.
// The learning event is shared: the counters read the sample-set fields and
// the statistics read the rest.
lint_off -rule UNUSEDSIGNAL -file "*/nb_learn.sv" -match "*pipe_lrn_evt_p5*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_learn_regs.sv" -match "*pipe_lrn_evt_p5*"
// The learning registers have fields only in byte 0 of their writable words.
lint_off -rule UNUSEDSIGNAL -file "*/nb_learn_regs.sv" -match "*apb_slice_pwdata*"
lint_off -rule UNUSEDSIGNAL -file "*/nb_learn_regs.sv" -match "*apb_slice_pstrb*"
