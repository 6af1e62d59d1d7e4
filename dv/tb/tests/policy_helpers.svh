// Helpers shared by the policy tests

// Four sample sets and four ordinary sets, one of each per bank at the pnr size
int policy_sample_sets[$] = '{'h00, 'h55, 'hAA, 'hFF};
int policy_plain_sets[$] = '{'h10, 'h21, 'h42, 'h83};

localparam logic [NB_APB_ADDR_W-1:0] NB_LEARN_CTRL = 12'h100;
localparam logic [NB_APB_ADDR_W-1:0] NB_VERDICT_LO = 12'h104;
localparam logic [NB_APB_ADDR_W-1:0] NB_VERDICT_HI = 12'h108;
localparam logic [NB_APB_ADDR_W-1:0] NB_VERDICT_COUNT = 12'h10C;
localparam logic [NB_APB_ADDR_W-1:0] NB_STATS_CTRL = 12'h110;
localparam logic [NB_APB_ADDR_W-1:0] NB_CLASS_STATS = 12'h140;
localparam logic [NB_APB_ADDR_W-1:0] NB_LEARN_COUNTERS = 12'h600;

int policy_register_reads = 0;

// The sample-set rule of the specification, in address bits
function automatic bit policy_is_sample(nb_addr_t address);
  return address[13:8] == {3{address[7:6]}};
endfunction

// A register write that the reference model mirrors
task automatic policy_reg_write(input logic [NB_APB_ADDR_W-1:0] address, input logic [31:0] value);
  reg_write(address, value);
  u_l2.u_ref.ref_reg_write(address, value);
endtask

// Reads one register and compares it with the reference model
task automatic policy_reg_check(input logic [NB_APB_ADDR_W-1:0] address, input string when);
  logic [31:0] seen;
  logic [31:0] wanted;
  bit known;
  reg_read(address, seen);
  wanted = u_l2.u_ref.ref_reg_predict(address, known);
  policy_register_reads++;
  if (!known) tb_fail($sformatf("reference model has no prediction for register %h", address));
  if (seen !== wanted)
    tb_fail($sformatf("%s: register %h reads %h, reference model %h", when, address, seen, wanted));
endtask

task automatic policy_check_core_counters(input int core, input string when);
  for (int offset = 0; offset < 12; offset += 4)
    policy_reg_check(NB_LEARN_COUNTERS + 12'(16 * core + offset), when);
endtask

task automatic policy_check_verdict_registers(input string when);
  policy_reg_check(NB_VERDICT_LO, when);
  policy_reg_check(NB_VERDICT_HI, when);
  policy_reg_check(NB_VERDICT_COUNT, when);
endtask

// Every register of the learning block and every core's counters
task automatic policy_check_all_registers(input string when);
  policy_reg_check(NB_LEARN_CTRL, when);
  policy_check_verdict_registers(when);
  for (int k = 0; k < NB_CLASSES; k++) begin
    for (int offset = 0; offset < 16; offset += 4)
      policy_reg_check(NB_CLASS_STATS + 12'(16 * k + offset), when);
  end
  for (int core = 0; core < NB_CORES; core++) policy_check_core_counters(core, when);
endtask

// Nothing in flight anywhere and no transfer for a few cycles. Every row
// write of the last operation is then done, and a verdict pulse, which
// trails its WbAck by at most 8 cycles, has been seen.
task automatic policy_settle();
  int waited;
  waited = 0;
  forever begin
    l2_wait_idle();
    if (u_mem.mem_idle() && cycle - last_progress >= 16) break;
    @(posedge clk);
    waited++;
    if (waited > 20000) tb_fail("the slice never went quiet");
  end
endtask

// Compares the LLC and SF rows of every set in the list with the model
task automatic policy_compare_sets(input int sets[$]);
  foreach (sets[i]) begin
    int bank;
    bank = sets[i] % NB_BANKS;
    u_l2.u_ref.ref_compare_rows(bank, (sets[i] % LLC_SETS) / NB_BANKS);
    u_l2.u_ref.ref_compare_rows(bank, (sets[i] % LLC_SETS + LLC_SETS) / NB_BANKS);
  end
endtask

// Turns the reference model on for one request in flight at a time, with
// learning, dead flags and partitions
task automatic policy_reference_on();
  u_l2.l2_set_reference(1'b1);
  u_l2.u_ref.ref_set_features(1'b1, 1'b1, 1'b1);
endtask

// Memory writes seen at the AXI master since a mark, against the model's count
function automatic int policy_memory_writes_since(int mark);
  return mem_aw_log.size() - mark;
endfunction
