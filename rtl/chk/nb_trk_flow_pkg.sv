// Flows of the decision table as the stages of one tracker's life

package nb_trk_flow_pkg;

  import nb_pkg::*;

  typedef enum logic [3:0] {
    NB_STAGE_NONE,
    NB_STAGE_FIRST,
    NB_STAGE_SNOOPS,
    NB_STAGE_MEM_READ,
    NB_STAGE_MODIFY,
    NB_STAGE_DAT_ACK,
    NB_STAGE_RSP,
    NB_STAGE_RSP_ACK,
    NB_STAGE_MEM_WRITE,
    NB_STAGE_OWED,
    NB_STAGE_HIT_ACK,
    NB_STAGE_LATER,
    NB_STAGE_PINNED,
    NB_STAGE_RETIRE
  } nb_stage_e;

  localparam int unsigned NB_STAGES = 14;
  localparam int unsigned NB_FLOWS = 24;
  localparam int unsigned NB_FLOW_LEN = 10;

  typedef nb_stage_e nb_flow_t[NB_FLOW_LEN];
  typedef nb_flow_t nb_flow_table_t[NB_FLOWS];

  // Each flow lists its stages in their longest order. A later pass (cleanup
  // or data pass) replaces the plan, so the stages after it belong to the
  // plan it brings. A cleanup pass always goes before a data pass.
  localparam nb_flow_table_t NB_FLOW_TABLE = '{
    // ReadShared hit: DAT from the bank, CompAck
    '{NB_STAGE_FIRST, NB_STAGE_HIT_ACK, NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // ReadUnique miss: snoops, memory read, DAT
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_MEM_READ, NB_STAGE_DAT_ACK, NB_STAGE_RETIRE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // ReadShared from an owner that answers without data, then a cleanup pass
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_MEM_READ, NB_STAGE_DAT_ACK, NB_STAGE_LATER,
      NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // ReadShared from a dirty owner: DAT, write to memory, cleanup pass
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_DAT_ACK, NB_STAGE_MEM_WRITE, NB_STAGE_LATER,
      NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Read that forwards from a WBB
    '{NB_STAGE_FIRST, NB_STAGE_MEM_READ, NB_STAGE_DAT_ACK, NB_STAGE_RETIRE, NB_STAGE_NONE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Upgrade
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_RSP_ACK, NB_STAGE_RETIRE, NB_STAGE_NONE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Atomic whose owner answers without data, the longest
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_MEM_READ, NB_STAGE_MODIFY, NB_STAGE_DAT_ACK,
      NB_STAGE_LATER, NB_STAGE_MEM_WRITE, NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Atomic that hits the LLC and allocates by its data pass
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_OWED, NB_STAGE_MODIFY, NB_STAGE_DAT_ACK,
      NB_STAGE_LATER, NB_STAGE_OWED, NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE},
    // I/O write from memory
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_MEM_READ, NB_STAGE_MODIFY, NB_STAGE_LATER,
      NB_STAGE_MEM_WRITE, NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Misaligned atomic
    '{NB_STAGE_FIRST, NB_STAGE_RSP, NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // I/O read from a dirty owner, with a cleanup pass
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_OWED, NB_STAGE_MEM_WRITE, NB_STAGE_LATER,
      NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Maintenance line operation with a dirty answer
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_LATER, NB_STAGE_MEM_WRITE, NB_STAGE_RETIRE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Maintenance line operation that writes an LLC copy to memory
    '{NB_STAGE_FIRST, NB_STAGE_OWED, NB_STAGE_MEM_WRITE, NB_STAGE_RETIRE, NB_STAGE_NONE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // WriteBack: data in, WbAck, write to memory, pinned by a forwarding read
    '{NB_STAGE_OWED, NB_STAGE_FIRST, NB_STAGE_RSP, NB_STAGE_MEM_WRITE, NB_STAGE_PINNED,
      NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // EvictNotice
    '{NB_STAGE_FIRST, NB_STAGE_RSP, NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Dirty LLC victim, pinned by a forwarding read
    '{NB_STAGE_OWED, NB_STAGE_MEM_WRITE, NB_STAGE_PINNED, NB_STAGE_RETIRE, NB_STAGE_NONE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Back-invalidation with dirty data, to memory, pinned
    '{NB_STAGE_SNOOPS, NB_STAGE_LATER, NB_STAGE_MEM_WRITE, NB_STAGE_PINNED, NB_STAGE_RETIRE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Back-invalidation with dirty data, into the LLC
    '{NB_STAGE_SNOOPS, NB_STAGE_LATER, NB_STAGE_OWED, NB_STAGE_RETIRE, NB_STAGE_NONE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Atomic or I/O write gathered from memory, placed in the LLC by its data pass
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_MEM_READ, NB_STAGE_MODIFY, NB_STAGE_DAT_ACK,
      NB_STAGE_LATER, NB_STAGE_OWED, NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Atomic or I/O write that hits the LLC, written to memory by its data pass
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_OWED, NB_STAGE_MODIFY, NB_STAGE_DAT_ACK,
      NB_STAGE_LATER, NB_STAGE_MEM_WRITE, NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE},
    // I/O read from an owner that answers without data, with a cleanup pass
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_MEM_READ, NB_STAGE_OWED, NB_STAGE_LATER,
      NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // WriteBack into the LLC, pinned by a forwarding read
    '{NB_STAGE_OWED, NB_STAGE_FIRST, NB_STAGE_RSP, NB_STAGE_OWED, NB_STAGE_PINNED,
      NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Back-invalidation with dirty data, into the LLC, pinned
    '{NB_STAGE_SNOOPS, NB_STAGE_LATER, NB_STAGE_OWED, NB_STAGE_PINNED, NB_STAGE_RETIRE,
      NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE},
    // Range clean whose owner answers dirty from its eviction buffer: cleanup
    // pass, then the data pass to memory
    '{NB_STAGE_FIRST, NB_STAGE_SNOOPS, NB_STAGE_LATER, NB_STAGE_LATER, NB_STAGE_MEM_WRITE,
      NB_STAGE_RETIRE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE, NB_STAGE_NONE}
  };

  // Longest flow at the given price of each stage
  typedef int unsigned nb_stage_price_t[NB_STAGES];

  function automatic int unsigned nb_flow_max(nb_stage_price_t price);
    int unsigned longest;
    longest = 0;
    for (int f = 0; f < NB_FLOWS; f++) begin
      int unsigned sum;
      sum = 0;
      for (int s = 0; s < NB_FLOW_LEN; s++) sum += price[NB_FLOW_TABLE[f][s]];
      if (sum > longest) longest = sum;
    end
    return longest;
  endfunction

  // Stages a life has entered, counted up to three, before [0] and after [1]
  // its first later pass. The number of later passes is kept in the LATER
  // slot of the first half.
  typedef logic [1:0][NB_STAGES-1:0][1:0] nb_life_t;
  typedef nb_life_t [NB_FLOWS-1:0] nb_life_table_t;

  function automatic nb_life_t nb_life_add(nb_life_t life, logic after, nb_stage_e stage);
    nb_life_t next;
    next = life;
    if (life[after][stage] != 2'd3) next[after][stage] = life[after][stage] + 2'd1;
    return next;
  endfunction

  function automatic nb_life_table_t nb_flow_lives();
    nb_life_table_t lives;
    for (int f = 0; f < NB_FLOWS; f++) begin
      logic after;
      lives[f] = '0;
      after    = 1'b0;
      for (int s = 0; s < NB_FLOW_LEN; s++) begin
        if (NB_FLOW_TABLE[f][s] == NB_STAGE_LATER) begin
          lives[f] = nb_life_add(lives[f], 1'b0, NB_STAGE_LATER);
          after    = 1'b1;
        end else if (NB_FLOW_TABLE[f][s] != NB_STAGE_NONE &&
                     NB_FLOW_TABLE[f][s] != NB_STAGE_RETIRE) begin
          lives[f] = nb_life_add(lives[f], after, NB_FLOW_TABLE[f][s]);
        end
      end
    end
    return lives;
  endfunction

  localparam nb_life_table_t NB_FLOW_LIVES = nb_flow_lives();

  // A life fits a flow when it has entered no stage more often than the flow,
  // on the same side of the later pass
  function automatic logic nb_life_fits(nb_life_t life);
    logic fits;
    fits = 1'b0;
    for (int f = 0; f < NB_FLOWS; f++) begin
      logic inside_flow;
      inside_flow = 1'b1;
      for (int half = 0; half < 2; half++) begin
        for (int k = 0; k < NB_STAGES; k++) begin
          if (life[half][k] > NB_FLOW_LIVES[f][half][k]) inside_flow = 1'b0;
        end
      end
      if (inside_flow) fits = 1'b1;
    end
    return fits;
  endfunction

  // One cycle of a tracker's record. Work loaded in the cycle of a new plan
  // still belongs to the plan before it.
  function automatic nb_life_t nb_life_step(
      nb_life_t     life,
      logic         planned,
      logic         fresh,
      logic         wb_data,
      logic         pass_plan,
      logic         made,
      // Only the fields that start a stage are read
      /* verilator lint_off UNUSEDSIGNAL */
      nb_trk_plan_t plan,
      /* verilator lint_on UNUSEDSIGNAL */
      logic         read_load,
      logic         modify_load,
      logic         dat_load,
      logic         rsp_load,
      logic         rsp_upgrade,
      logic         wr_load,
      logic         pin
  );
    nb_life_t next;
    logic     after;
    next  = life;
    after = life[0][NB_STAGE_LATER] != 2'd0;

    // Work loaded into the slots and the modify step
    if (read_load) next = nb_life_add(next, after, NB_STAGE_MEM_READ);
    if (modify_load) next = nb_life_add(next, after, NB_STAGE_MODIFY);
    if (dat_load) next = nb_life_add(next, after, NB_STAGE_DAT_ACK);
    if (rsp_load) next = nb_life_add(next, after, rsp_upgrade ? NB_STAGE_RSP_ACK : NB_STAGE_RSP);
    if (wr_load) next = nb_life_add(next, after, NB_STAGE_MEM_WRITE);
    if (pin) next = nb_life_add(next, after, NB_STAGE_PINNED);

    // Plans
    if (pass_plan) begin
      if (planned) begin
        next  = nb_life_add(next, 1'b0, NB_STAGE_LATER);
        after = 1'b1;
      end else begin
        next = nb_life_add(next, 1'b0, NB_STAGE_FIRST);
      end
    end
    if (pass_plan || made) begin
      if (plan.snoop_targets != '0) next = nb_life_add(next, after, NB_STAGE_SNOOPS);
      if (plan.bank_read) next = nb_life_add(next, after, NB_STAGE_OWED);
      if (plan.bank_write) next = nb_life_add(next, after, NB_STAGE_OWED);
      if (plan.io_read) next = nb_life_add(next, after, NB_STAGE_OWED);
      if (plan.dat_by_hit) next = nb_life_add(next, after, NB_STAGE_HIT_ACK);
    end

    if (fresh) begin
      next = '0;
      if (wb_data) next = nb_life_add(next, 1'b0, NB_STAGE_OWED);
    end
    return next;
  endfunction

endpackage
