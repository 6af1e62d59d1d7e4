// Partition 3 limited to two lines in ways 0 to 3 of one set: allocations
// beyond the limit replace the partition's own lines, and a narrowed mask is
// enforced on resident lines by the reclaim walk.

// Valid LLC lines of a partition, over every row, and how many lie outside a mask
task automatic count_part_lines(input int part, input logic [15:0] mask, output int lines,
                                output int outside);
  lines   = 0;
  outside = 0;
  for (int bank = 0; bank < NB_BANKS; bank++) begin
    for (int row = 0; row < LLC_SETS / NB_BANKS; row++) begin
      llc_row_t value;
      value = llc_row_read(bank, row);
      for (int way = 0; way < NB_LLC_WAYS; way++) begin
        nb_llc_entry_t entry;
        entry = nb_llc_entry_t'(value[way*LLC_WAY_BITS+:NB_LLC_ENTRY_W]);
        if (entry.valid && entry.part == nb_part_t'(part)) begin
          lines++;
          if (!mask[way]) outside++;
        end
      end
    end
  end
endtask

task automatic top_part_smoke();
  localparam int Part = 3;
  localparam int Lines = 6;
  nb_addr_t address[Lines];
  logic [63:0] stored[Lines];
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] irq;
  int lines;
  int outside;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");

  // Reset values and the unmapped fourth word
  reg_read(NB_PART_BASE + 12'(16 * Part), value);
  tb_check(value == 32'h0000_FFFF, $sformatf("way mask reset value %h", value));
  reg_read(NB_PART_BASE + 12'(16 * Part + 4), value);
  tb_check(value == 32'h0000_FFFF, $sformatf("limit reset value %h", value));

  set_partition(Part, 16'h000F, 16'd2);
  wait_reclaim();
  u_l2.l2_set_partition(0, nb_part_t'(Part));

  // Six dirty lines of one set, each written back after its store
  for (int i = 0; i < Lines; i++) begin
    address[i] = llc_line(9, 40 + i);
    stored[i]  = store_value(0, i, address[i]);
    l2_store(0, address[i], stored[i]);
    evict_wait(0, address[i]);
    wait_quiet();
    count_part_lines(Part, 16'h000F, lines, outside);
    tb_check(lines == ((i < 2) ? i + 1 : 2),
             $sformatf("after write-back %0d the partition holds %0d lines", i, lines));
    tb_check(outside == 0, $sformatf("after write-back %0d a line lies outside the mask", i));
    reg_read(NB_PART_BASE + 12'(16 * Part + 8), value);
    tb_check(value == 32'(lines),
             $sformatf("occupancy register %0d with %0d lines resident", value, lines));
  end

  // The two newest lines are resident, the older ones went to memory
  tb_check(llc_way_of(address[Lines-1]) >= 0, "newest line not in the LLC");
  for (int i = 0; i < Lines - 2; i++) begin
    tb_check(llc_way_of(address[i]) < 0, $sformatf("line %0d still in the LLC", i));
    tb_check(u_mem.mem_read_word(address[i]) == stored[i],
             $sformatf("replaced dirty line %0d not in memory", i));
  end

  // Narrow the mask to way 0: the walk must move the partition into it
  reg_write(NB_IRQ_STATUS, 32'(1) << 10);
  set_partition(Part, 16'h0001, 16'd2);
  reg_read(NB_STATUS, status);
  tb_check(status[STATUS_RECLAIM_BUSY] || status[STATUS_RECLAIM_DONE],
           $sformatf("mask write started no reclaim walk: NB_STATUS %h", status));
  wait_reclaim();
  reg_read(NB_STATUS, status);
  tb_check(status[STATUS_RECLAIM_DONE] && !status[STATUS_RECLAIM_BUSY],
           $sformatf("NB_STATUS %h after the reclaim walk", status));
  reg_read(NB_IRQ_STATUS, irq);
  tb_check(irq[10], "no RECLAIM_DONE interrupt status");
  count_part_lines(Part, 16'h0001, lines, outside);
  tb_check(outside == 0, $sformatf("%0d lines outside the new mask after the walk", outside));
  reg_read(NB_PART_BASE + 12'(16 * Part + 8), value);
  tb_check(value == 32'(lines), $sformatf("occupancy %0d with %0d lines resident", value, lines));

  // Nothing was lost
  for (int i = 0; i < Lines; i++) begin
    load_expect(1, address[i], stored[i], $sformatf("line %0d after the walk", i));
  end
  wait_quiet();

  // A tag double-bit error drops a line without a decrement, and the next
  // reclaim walk recounts
  begin
    logic [63:0] loaded;
    logic poison;
    int lines_before;
    u_l2.l2_set_poison_allowed(1'b1);
    count_part_lines(Part, 16'hFFFF, lines_before, outside);
    tb_check(lines_before > 0, "no partition line left for the tag error");
    for (int i = 0; i < Lines; i++) begin
      if (llc_way_of(address[i]) >= 0) begin
        inject_llc_tag_ue(address[i]);
        l2_load(2, address[i], loaded, poison);
        break;
      end
    end
    wait_quiet();
    count_part_lines(Part, 16'hFFFF, lines, outside);
    tb_check(lines == lines_before - 1, $sformatf("%0d lines after the tag error, %0d before", lines,
                                            lines_before));
    reg_read(NB_PART_BASE + 12'(16 * Part + 8), value);
    tb_check(value == 32'(lines_before), $sformatf("occupancy %0d after a tag error, expected %0d",
                                             value, lines_before));
    set_partition(Part, 16'h0001, 16'd1);
    wait_reclaim();
    count_part_lines(Part, 16'hFFFF, lines, outside);
    reg_read(NB_PART_BASE + 12'(16 * Part + 8), value);
    tb_check(value == 32'(lines), $sformatf("occupancy %0d after the recount, %0d lines", value,
                                            lines));

    // Clearing the damaged marks
    reg_write(NB_DAMAGE_CTRL, 32'd1);
    do reg_read(NB_DAMAGE_STATUS, value); while (value[2]);
    tb_check(value[1:0] == 2'b00, $sformatf("NB_DAMAGE_STATUS %h after the clear", value));
    u_l2.l2_set_poison_allowed(1'b0);
    load_expect(3, llc_line(9, 90), memory_word(llc_line(9, 90)), "miss after the mark clear");
  end
  u_l2.l2_set_partition(0, '0);
  wait_quiet();
endtask

`NB_TOP_TEST(top_part_smoke)
