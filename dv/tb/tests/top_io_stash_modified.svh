// Partial stashes, each merged with the line's newest data from a different
// place: an L2 that holds the line in M, a dirty LLC copy, and memory. Each
// lands as a dirty C4 line at RRPV 0 with no SF entry, in the stash's
// partition unless it updated an LLC copy in place, and the next read hits
// with M granted.

task automatic stash_partial_check(input nb_addr_t address, input int reader,
                                   input logic [63:0] word0, input logic [7:0] payload[$],
                                   input nb_part_t part, input string what);
  nb_llc_entry_t entry;
  nb_sf_entry_t sf_entry;
  int way;
  exchange_t exchange;
  logic [63:0] value;
  logic poison;
  longint start;

  tb_check(llc_entry_of(address, entry, way), {what, ": stashed line not in the LLC"});
  tb_check(entry.dirty && entry.cls == NB_CLASS_C4 && entry.rrpv == 2'd0 && entry.part == part,
           $sformatf("%s: entry dirty %0d class %0d RRPV %0d partition %0d", what, entry.dirty,
                     entry.cls, entry.rrpv, entry.part));
  tb_check(!sf_entry_of(address, sf_entry), {what, ": SF entry left after the stash"});
  start = cycle;
  l2_load(reader, address, value, poison);
  tb_check(value == word0 && !poison, $sformatf("%s: word 0 reads %h, expected %h", what, value,
                                                word0));
  exchange = last_exchange(reader, address, start);
  tb_check(exchange.dat >= 0 && dat_log[exchange.dat].msg.c4 &&
               dat_log[exchange.dat].msg.state == NB_MESI_M,
           {what, ": the read after the stash was not a hit granted M"});
  load_expect(reader, address + 8, payload_word(payload, 0), {what, ": first stashed word"});
  load_expect(reader, address + 16, payload_word(payload, 8), {what, ": second stashed word"});
endtask

task automatic top_io_stash_modified();
  nb_addr_t line_m;
  nb_addr_t line_llc;
  nb_addr_t line_memory;
  logic [7:0] payload[$];
  logic [63:0] owner_word;
  longint start;
  int answer;

  wait_init();
  payload_fill(payload, 16, 8'h90, 8'd1);

  // Owner in M, answering late
  line_m = llc_line(120, 1, 15);
  owner_word = store_value(6, 1, line_m);
  l2_store(6, line_m, owner_word);
  wait_quiet();
  l2_set_snoop_delay(6, 100, 150);
  start = cycle;
  io_write_checked(line_m + 8, payload, 1'b1, 4'd6, 8'd1, "stash into an M line");
  answer = -1;
  foreach (snprsp_log[i])
  if (answer < 0 && longint'(snprsp_log[i].cycle) >= start && snprsp_log[i].msg.core == 4'd6)
    answer = i;
  tb_check(answer >= 0 && snprsp_log[answer].msg.has_data && snprsp_log[answer].msg.dirty,
           "the owner did not answer the stash's snoop with dirty data");
  tb_check(snoop_targets(line_of(line_m), start, cycle + 1) == 16'h0040,
           "the stash snooped cores other than the owner");
  l2_set_snoop_delay(6, 0, 0);
  stash_partial_check(line_m, 7, owner_word, payload, 4'd6, "stash into an M line");

  // Dirty LLC copy, no L2 holder
  line_llc = llc_line(121, 1, 15);
  owner_word = store_value(6, 2, line_llc);
  l2_store(6, line_llc, owner_word);
  evict_wait(6, line_llc);
  wait_quiet();
  io_write_checked(line_llc + 8, payload, 1'b1, 4'd6, 8'd2, "stash into a dirty LLC line");
  // An update in place keeps the line's partition
  stash_partial_check(line_llc, 8, owner_word, payload, 4'd0, "stash into a dirty LLC line");

  // Nowhere but memory
  line_memory = llc_line(122, 1, 15);
  owner_word = memory_word(line_memory);
  io_write_checked(line_memory + 8, payload, 1'b1, 4'd6, 8'd3, "stash into a line in memory");
  stash_partial_check(line_memory, 9, owner_word, payload, 4'd6, "stash into a line in memory");
  wait_quiet();
endtask

`NB_TOP_TEST(top_io_stash_modified)
