// Atomics sent while a full flush runs, to lines dirty in the LLC, held in M
// by a core, clean in the LLC and in memory alone. An atomic whose result is
// placed while the flush rule is in force must write it to memory and leave
// no LLC copy, and FLUSH_DONE must wait for that write's B.

`include "feature_helpers.svh"
`include "amo_helpers.svh"

// Written by the threads of the test, one per atomic
bit amo_flush_placed[int];

task automatic top_amo_flush();
  localparam int ATOMICS = 16;
  nb_addr_t lines[ATOMICS];
  logic [63:0] expected_old[ATOMICS];
  logic [63:0] expected_word[ATOMICS];
  int placed_in_flush;
  int region;
  logic [31:0] status;
  logic [31:0] irq;

  wait_init();
  region = 25;
  u_mem.mem_set_write_latency(40, 120);
  u_mem.mem_set_reorder(1'b1);

  // Line states: dirty LLC copy, M in core 2, memory only, clean LLC copy
  for (int index = 0; index < ATOMICS; index++) begin
    logic [63:0] value;
    logic poison;
    lines[index] = llc_line(16 * index + 3, 1, region);
    case (index % 4)
      0: begin
        l2_store(1, lines[index], store_value(1, index, lines[index]));
        evict_wait(1, lines[index]);
      end
      1: l2_store(2, lines[index], store_value(2, index, lines[index]));
      3: begin
        l2_load(1, lines[index], value, poison);
        evict_wait(1, lines[index]);
      end
      default: ;
    endcase
  end
  wait_quiet();
  for (int index = 0; index < ATOMICS; index++) begin
    logic [63:0] word;
    word = (index % 4 <= 1) ? store_value(index % 4 == 0 ? 1 : 2, index, lines[index]) :
        memory_word(lines[index]);
    expected_old[index] = word;
    expected_word[index] = nb_ref_features_pkg::amo_new_value(nb_amo_op_e'(index % 7), 1'b1, word,
                                                              64'h0000_0100_0000_0011 * (index + 1),
                                                              word);
  end

  // Flush, and the atomics spread over it
  amo_p1_log.delete();
  amo_flush_placed.delete();
  amo_watch = 1'b1;
  reg_write(NB_IRQ_STATUS, 32'(1) << IRQ_FLUSH_DONE);
  reg_write(NB_MAINT_CMD, 32'(MAINT_FULL_FLUSH));
  reg_read(NB_STATUS, status);
  tb_check(!status[STATUS_MAINT_REJECTED] && (status[STATUS_FLUSH_BUSY] || status[STATUS_FLUSH_DONE]),
           $sformatf("full flush not started: NB_STATUS %h", status));
  for (int index = 0; index < ATOMICS; index++) begin
    fork
      automatic int atomic = index;
      begin
        logic [63:0] old_value;
        logic error;
        longint start;
        int first;
        int data;
        wait_cycles(150 * atomic);
        start = cycle;
        l2_atomic(4 + atomic % 8, lines[atomic], nb_amo_op_e'(atomic % 7), 1'b1,
                  64'h0000_0100_0000_0011 * (atomic + 1), expected_old[atomic], old_value, error);
        tb_check(!error && old_value == expected_old[atomic], $sformatf(
                 "atomic %0d returned %h (error %0d), expected %h", atomic, old_value, error,
                 expected_old[atomic]));

        // The data pass follows the answer
        atomic_passes(line_of(lines[atomic]), start, first, data);
        for (int waited = 0; data < 0; waited++) begin
          if (waited > 3000) tb_fail($sformatf("atomic %0d made no data pass", atomic));
          @(posedge clk);
          atomic_passes(line_of(lines[atomic]), start, first, data);
        end
        if (amo_p1_log[data].flush_active) begin
          amo_flush_placed[atomic] = 1'b1;
          wait_cycles(8);
          tb_check(llc_way_of(lines[atomic]) < 0, $sformatf(
                   "atomic %0d placed its result in the LLC under the flush rule", atomic));
        end
      end
    join_none
  end
  wait fork;

  // FLUSH_DONE only after every write's B, with every result in memory
  wait_status(STATUS_FLUSH_DONE, 5000, "full flush under atomics");
  tb_check(u_mem.mem_writes_outstanding() == 0, $sformatf(
           "FLUSH_DONE with %0d memory writes still waiting for B", u_mem.mem_writes_outstanding()));
  reg_read(NB_IRQ_STATUS, irq);
  tb_check(irq[IRQ_FLUSH_DONE], "flush done without its interrupt status bit");
  amo_watch = 1'b0;
  placed_in_flush = 0;
  for (int index = 0; index < ATOMICS; index++) begin
    if (!amo_flush_placed.exists(index)) continue;
    placed_in_flush++;
    tb_check(memory_word(lines[index]) == expected_word[index], $sformatf(
             "atomic %0d placed under the flush: memory holds %h, expected %h", index,
             memory_word(lines[index]), expected_word[index]));
  end
  $display("atomics placed while the flush rule was in force: %0d of %0d", placed_in_flush,
           ATOMICS);
  tb_check(placed_in_flush > 0, "no atomic was placed while the flush ran");

  wait_quiet();
  for (int index = 0; index < ATOMICS; index++)
    load_expect(12, lines[index], expected_word[index], $sformatf("atomic %0d result", index));
endtask

`NB_TOP_TEST(top_amo_flush)
