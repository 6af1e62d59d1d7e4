// Instance of the learning unit and its counter read port

  nb_learn u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_lrn_evt_valid_p5(pipe_lrn_evt_valid_p5),
      .pipe_lrn_evt_p5      (pipe_lrn_evt_p5),
      .reg_lrn_static       (reg_lrn_static),
      .reg_lrn_static_n     (reg_lrn_static_n),
      .reg_lrn_core         (reg_lrn_core),
      .lrn_reg_learn_l      (lrn_reg_learn_l),
      .lrn_reg_learn_e      (lrn_reg_learn_e),
      .lrn_reg_learn_e4     (lrn_reg_learn_e4),
      .lrn_l2_verdict_valid (lrn_l2_verdict_valid),
      .lrn_l2_verdict       (lrn_l2_verdict)
  );

  // Counters of the core on reg_lrn_core, as the register layout gives them
  function automatic core_counters_t dut_counters();
    core_counters_t counters;
    for (int k = 0; k < LIVE_CLASSES; k++) begin
      counters.l[k] = lrn_reg_learn_l[8*k+:8];
      counters.e[k] = lrn_reg_learn_e[8*k+:8];
    end
    counters.e[4]  = lrn_reg_learn_e4[7:0];
    counters.count = lrn_reg_learn_e4[14:8];
    return counters;
  endfunction
