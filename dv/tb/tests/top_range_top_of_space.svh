// Range clean commands at the top of the address space. A range that ends
// one line below the last line address completes, and one that ends at the
// last line address must complete as well. The walk's line counter is probed
// in nb_maint to report whether it wrapped past the end.

task automatic range_top_command(input logic [47:0] first, input logic [47:0] last,
                                 input string what, output bit done, output bit wrapped);
  localparam logic [NB_APB_ADDR_W-1:0] StartLo = 12'h404;
  localparam logic [NB_APB_ADDR_W-1:0] StartHi = 12'h408;
  localparam logic [NB_APB_ADDR_W-1:0] EndLo = 12'h40C;
  localparam logic [NB_APB_ADDR_W-1:0] EndHi = 12'h410;
  localparam logic [2:0] RangeClean = 3'd1;
  logic [31:0] status;
  longint start;

  reg_write(StartLo, first[31:0]);
  reg_write(StartHi, 32'(first[47:32]));
  reg_write(EndLo, last[31:0]);
  reg_write(EndHi, 32'(last[47:32]));
  reg_write(NB_MAINT_CMD, 32'(RangeClean));
  start = cycle;
  reg_read(NB_STATUS, status);
  tb_check(!status[STATUS_MAINT_REJECTED], $sformatf("%s: command rejected", what));

  done    = 1'b0;
  wrapped = 1'b0;
  while (!done && cycle - start < 4000) begin
    wait_cycles(8);
`ifdef NB_SLICE_BACKDOOR
    if (u_dut.u_maint.cursor_q < line_of(nb_addr_t'(first))) wrapped = 1'b1;
`endif
    reg_read(NB_STATUS, status);
    done = status[STATUS_MAINT_DONE];
  end
  $display("%s: %s after %0d cycles, line counter %s", what, done ? "done" : "still busy",
           cycle - start, wrapped ? "wrapped to the bottom of the space" : "did not wrap");
endtask

// The engine must be free again: MAINT_BUSY clear and the next command taken
task automatic range_top_idle(input string what);
  logic [31:0] status;
  reg_read(NB_STATUS, status);
  tb_check(!status[STATUS_MAINT_BUSY], $sformatf("%s: MAINT_BUSY still set, NB_STATUS %h", what,
                                                 status));
endtask

// Set/way clean and clean-invalidate of the last way of the last set, which
// holds a dirty line, then one more command
task automatic range_top_last_way();
  nb_addr_t lines[$];
  logic [63:0] values[$];
  nb_addr_t target;
  logic [63:0] value;
  int last_set;
  int last_way;

  last_set = LLC_SETS - 1;
  last_way = NB_LLC_WAYS - 1;
  setway_fill_dirty(last_set, last_way, 29, lines, values);
  target = '0;
  value  = '0;
  foreach (lines[index]) begin
    if (llc_way_of(lines[index]) == last_way) begin
      target = lines[index];
      value  = values[index];
    end
  end
  tb_check(value != '0, $sformatf("setup: no dirty line in way %0d of set %0d", last_way,
                                  last_set));

  setway_clean(last_set, last_way, "set/way clean of the last set and way");
  range_top_idle("set/way clean of the last set and way");
  tb_check(memory_word(target) == value, $sformatf(
           "set/way clean of the last set and way: memory holds %h, expected %h",
           memory_word(target), value));

  reg_write(NB_MAINT_SETWAY, (32'(last_way) << 16) | 32'(last_set));
  maint_command(MAINT_SETWAY_CLEAN_INVALIDATE, "set/way clean-invalidate of the last set and way");
  range_top_idle("set/way clean-invalidate of the last set and way");
  tb_check(llc_way_of(target) < 0, "set/way clean-invalidate left the line in the last way");

  // A later command is taken and completes
  maint_range(lines[0], lines[0]);
  maint_command(3'd1, "range clean after the commands at the top");
  range_top_idle("range clean after the commands at the top");
endtask

task automatic top_range_top_of_space();
  bit done;
  bit wrapped;

  wait_init();
  if (!BACKDOOR) tb_fail("the line counter probe needs the slice's RTL (define NB_SLICE_BACKDOOR)");

  range_top_command(48'hFFFF_FFFF_FF40, 48'hFFFF_FFFF_FF80, "range ending below the last line",
                    done, wrapped);
  tb_check(done && !wrapped, "the range ending below the last line did not complete");

  range_top_command(48'hFFFF_FFFF_FF80, 48'hFFFF_FFFF_FFC0, "range ending at the last line",
                    done, wrapped);
  tb_check(done, $sformatf(
           "a two-line range ending at the last line address never completed (line counter %s)",
           wrapped ? "wrapped" : "did not wrap"));

  // A range of exactly the last line
  range_top_command(48'hFFFF_FFFF_FFC0, 48'hFFFF_FFFF_FFC0, "one-line range at the last line",
                    done, wrapped);
  tb_check(done, $sformatf("a one-line range at the last line address never completed (line counter %s)",
                           wrapped ? "wrapped" : "did not wrap"));
  range_top_idle("one-line range at the last line");

  range_top_last_way();
endtask

`NB_TOP_TEST(top_range_top_of_space)
