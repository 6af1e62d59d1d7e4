// Atomic form. Line B sits dirty in way 0 of a full LLC set at RRPV 3, so
// every allocation into the set takes it whenever its way is free. Core 5's
// atomic on B passes, and its DAT is held so that core 6's atomic links
// behind it. A stream of dirty write-backs (even rounds) or stashes (odd
// rounds) to other lines of the set then runs until core 6's atomic passes,
// and the DAT is let go at a swept point of the stream. In some round an
// allocation must take B between core 5's data pass and core 6's pass. The
// victim buffer of B then goes ahead of the waiting atomic, which must read
// core 5's result.

`include "feature_helpers.svh"

// Insertions ahead of one waiting tracker on a line
function automatic int insertions_ahead_of(nb_line_addr_t line, int waiter, longint after);
  int count;
  count = 0;
  foreach (coh_log[i])
  if (coh_log[i].kind == EV_INSERT_AHEAD && coh_log[i].line == line && coh_log[i].core == waiter &&
        coh_log[i].cycle >= after)
    count++;
  return count;
endfunction

// First pass that a tracker made on a line at or after a cycle, or -1
function automatic int pass_of(nb_line_addr_t line, int trk, longint after);
  foreach (coh_log[i])
  if (coh_log[i].kind == EV_PASS && coh_log[i].line == line && coh_log[i].trk == trk &&
        coh_log[i].cycle >= after)
    return i;
  return -1;
endfunction

task automatic top_amo_victim_ahead_of_waiter();
  int region;
  int rounds;
  int insertions;
  int victims;

  wait_init();
  region = 23;
  rounds = 16;
  void'($value$plusargs("rounds=%d", rounds));
  u_mem.mem_set_read_latency(20, 60);
  u_mem.mem_set_write_latency(100, 200);
  u_mem.mem_set_reorder(1'b1);
  insertions = 0;
  victims = 0;

  for (int round = 0; round < rounds; round++) begin
    nb_addr_t line_b;
    nb_addr_t stream[$];
    nb_llc_entry_t entry;
    logic [63:0] base;
    logic [63:0] first_operand;
    logic [63:0] second_operand;
    logic [63:0] first_old;
    logic [63:0] second_old;
    logic [63:0] value;
    logic poison;
    logic first_error;
    logic second_error;
    bit use_stash;
    bit released;
    io_posted_t stashes[$];
    longint start;
    longint stream_start;
    int set;
    int way;
    int link;
    int waiter;
    int spacing;
    int release_after;
    int sent;
    int round_insertions;

    set = 130 + round;
    use_stash = round % 2 == 1;
    spacing = 2 + round % 3;
    release_after = 3 * ((round / 2) % 8);
    line_b = llc_line(set, 1, region);
    base = store_value(0, round + 1, line_b);
    first_operand = 64'(5 + round);
    second_operand = 64'(1000 + round);

    // B dirty in way 0 at RRPV 3, from a dead write-back into the empty set
    force_verdict(all_dead());
    l2_store(0, line_b, base);
    evict_wait(0, line_b);
    release_verdict();
    for (int tag = 2; tag < 2 + NB_LLC_WAYS - 1; tag++) begin
      l2_load(0, llc_line(set, tag, region), value, poison);
      evict_wait(0, llc_line(set, tag, region));
    end
    wait_quiet();
    tb_check(llc_entry_of(line_b, entry, way), $sformatf("round %0d: B not in the LLC", round));
    tb_check(way == 0 && entry.rrpv == 2'd3 && entry.dirty, $sformatf(
             "round %0d: B in way %0d at RRPV %0d dirty %0d, expected way 0, RRPV 3, dirty",
             round, way, entry.rrpv, entry.dirty));
    for (int index = 0; index < NB_LLC_WAYS; index++)
      tb_check(llc_entry_at(set, index).valid, $sformatf(
               "round %0d: way %0d of set %0d is empty", round, index, set));

    // Lines for the stream, held dirty by cores 8 to 11 for write-backs
    for (int index = 0; index < 12; index++) begin
      nb_addr_t line;
      line = llc_line(set, 20 + index, region);
      stream.push_back(line);
      if (!use_stash) l2_store(8 + index % 4, line, store_value(8 + index % 4, round + 1, line));
    end
    wait_quiet();

    // Core 5's atomic passes and core 6's links behind it. A stream then
    // runs until the waiter passes, and the DAT hold ends part way.
    start = cycle;
    released = 1'b0;
    sent = 0;
    waiter = -1;
    hold_channel(CH_DAT, 1'b1);
    fork
      l2_atomic(5, line_b, NB_AMO_ADD, 1'b1, first_operand, 64'd0, first_old, first_error);
      begin
        wait_event(EV_PASS, line_b, start, 2000, "core 5's atomic pass");
        l2_atomic(6, line_b, NB_AMO_ADD, 1'b1, second_operand, 64'd0, second_old, second_error);
      end
      begin
        wait_event(EV_PASS, line_b, start, 2000, "core 5's atomic pass");
        wait_event(EV_LINK, line_b, start, 2000, "core 6's atomic link");
        link = coh_find(EV_LINK, line_of(line_b), start);
        waiter = coh_log[link].trk;
        stream_start = cycle;
        while (sent < stream.size() && pass_of(line_of(line_b), waiter, start) < 0) begin
          if (use_stash) begin
            logic [7:0] payload[$];
            io_posted_t posted;
            payload_fill(payload, 64, 8'(16 * round + sent), 8'd3);
            io_post(stream[sent], payload, 1'b1, 4'd0, 8'(sent), posted);
            stashes.push_back(posted);
          end else begin
            fork
              automatic int index = sent;
              l2_evict(8 + index % 4, stream[index]);
            join_none
          end
          sent++;
          wait_cycles(spacing);
          if (!released && cycle - stream_start >= release_after) begin
            hold_channel(CH_DAT, 1'b0);
            released = 1'b1;
          end
        end
        hold_channel(CH_DAT, 1'b0);
      end
    join

    // The stream drains
    foreach (stashes[i]) begin
      logic [1:0] resp;
      io_finish(stashes[i], resp);
      tb_check(resp == 2'b00, $sformatf("round %0d: stash %0d not OKAY", round, i));
    end
    wait_quiet();

    tb_check(!first_error && first_old == base, $sformatf(
             "round %0d: core 5's atomic returned %h (error %0d), expected %h", round, first_old,
             first_error, base));
    tb_check(!second_error && second_old == base + first_operand, $sformatf(
             "round %0d: core 6's atomic returned %h (error %0d), expected core 5's result %h",
             round, second_old, second_error, base + first_operand));
    load_expect(12 + round % 4, line_b, base + first_operand + second_operand,
                $sformatf("round %0d: B after both atomics", round));

    round_insertions = insertions_ahead_of(line_of(line_b), waiter, start);
    insertions += round_insertions;
    victims += coh_count_line(EV_VICTIM, line_of(line_b), start);
    $display("round %0d: %s stream, %0d sent, DAT released after %0d cycles, victims of B %0d, inserted ahead of the waiting atomic %0d",
             round, use_stash ? "stash" : "write-back", sent, release_after,
             coh_count_line(EV_VICTIM, line_of(line_b), start), round_insertions);
    l2_flush_all();
    wait_quiet();
  end

  coh_print_counts("top_amo_victim_ahead_of_waiter");
  $display("victims of B %0d, inserted ahead of a waiting atomic %0d", victims, insertions);
  tb_check(insertions > 0, "no victim of B was ever inserted ahead of a waiting atomic");
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_amo_victim_ahead_of_waiter)
