// Snoop answers with data beside a WB stream without gaps, then beside a busy
// memory R channel. u_accept_chk fails the run on a late beat, and each
// phase must show SNPRSP beats held while the other stream moved.

localparam int ACCEPT_WRITERS = 8;
localparam int ACCEPT_WRITER_LINES = 48;
localparam int ACCEPT_BOUND = 8;

bit     accept_stop = 1'b0;
bit     accept_counting = 1'b0;
longint accept_wb_flits = 0;
longint accept_writer_flits = 0;
longint accept_wb_run = 0;
longint accept_wb_longest_run = 0;
longint accept_reads = 0;
longint accept_pings = 0;
longint accept_snprsp_held = 0;
longint accept_held_r_valid = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    accept_wb_run = 0;
  end else if (accept_counting) begin
    if (l2_slice_wb_valid && slice_l2_wb_ready) begin
      accept_wb_flits++;
      accept_wb_run++;
      if (accept_wb_run > accept_wb_longest_run) accept_wb_longest_run = accept_wb_run;
      if (int'(l2_slice_wb_msg.core) < ACCEPT_WRITERS) accept_writer_flits++;
    end else begin
      accept_wb_run = 0;
    end
    if (l2_slice_snprsp_valid && !slice_l2_snprsp_ready) begin
      accept_snprsp_held++;
      if (mem_slice_rvalid) accept_held_r_valid++;
    end
  end
end

function automatic nb_addr_t accept_address(int region, int index);
  return nb_addr_t'(region) << 36 | nb_addr_t'(index) << NB_LINE_OFFSET_W;
endfunction

function automatic void accept_counts_clear();
  accept_wb_flits = 0;
  accept_writer_flits = 0;
  accept_wb_run = 0;
  accept_wb_longest_run = 0;
  accept_reads = 0;
  accept_pings = 0;
  accept_snprsp_held = 0;
  accept_held_r_valid = 0;
endfunction

// Snoop answers with data from the last phase's part of snprsp_log
function automatic int accept_data_answers(longint start, longint stop);
  int count;
  count = 0;
  foreach (snprsp_log[i])
  if (longint'(snprsp_log[i].cycle) >= start && longint'(snprsp_log[i].cycle) <= stop &&
        snprsp_log[i].msg.has_data && snprsp_log[i].msg.last)
    count++;
  return count;
endfunction

// Each core stores its lines, so it holds them in M
task automatic accept_fill(input int core, input int region, input int base, input int lines,
                           input int threads);
  for (int thread = 0; thread < threads; thread++) begin
    fork
      automatic int first = thread;
      for (int index = first; index < lines; index += threads) begin
        nb_addr_t address;
        address = accept_address(region, base + index);
        l2_store(core, address, store_value(core, 1, address));
      end
    join_none
  end
  wait fork;
endtask

// Two cores store in turn to the same lines. Every store after the first
// round is a ReadUnique of a line the other core holds in M, so it draws a
// SnpInvalidate answered with two data beats.
task automatic accept_ping_pong(input int first_core, input int region, input int base,
                                input int lines, input int threads, input int max_rounds);
  for (int thread = 0; thread < threads; thread++) begin
    fork
      automatic int first = thread;
      for (int round = 0; round < max_rounds && (round == 0 || !accept_stop); round++) begin
        int core;
        core = round % 2 == 0 ? first_core + 1 : first_core;
        for (int index = first; index < lines; index += threads) begin
          nb_addr_t address;
          address = accept_address(region, base + index);
          l2_store(core, address, store_value(core, round + 2, address));
          accept_pings++;
        end
      end
    join_none
  end
  wait fork;
endtask

task automatic accept_hot_fill(input int holder, input int sets[$], input int region);
  foreach (sets[i]) begin
    fork
      automatic int set = sets[i];
      for (int tag = 0; tag < NB_SF_WAYS; tag++) begin
        nb_addr_t address;
        address = sf_line(set, tag, region);
        l2_store(holder, address, store_value(holder, 1, address));
      end
    join_none
  end
  wait fork;
endtask

// With the twelve ways of each hot SF set taken, every fresh line the reader
// reads needs an SF victim, and its back-invalidation is answered with data,
// because every holder of those sets holds E or M.
task automatic accept_hot_reads(input int reader, input int sets[$], input int reads,
                                input int region);
  foreach (sets[i]) begin
    fork
      automatic int set = sets[i];
      begin
        for (int tag = 12; tag < 12 + reads && !accept_stop; tag++) begin
          nb_addr_t address;
          logic [63:0] value;
          logic poison;
          address = sf_line(set, tag, region);
          l2_load(reader, address, value, poison);
          accept_reads++;
          if (value !== memory_word(address) || poison)
            tb_fail($sformatf("core %0d read %h at %h (poison %0d), expected %h", reader, value,
                              address, poison, memory_word(address)));
        end
      end
    join_none
  end
  wait fork;
endtask

// Every read is of a line nobody has written, so memory's own value returns
task automatic accept_read_stream(input int core, input int stream, input int streams,
                                  input int region);
  for (int index = stream; !accept_stop; index += streams) begin
    nb_addr_t address;
    logic [63:0] value;
    logic poison;
    address = accept_address(region, index);
    l2_load(core, address, value, poison);
    accept_reads++;
    if (value !== memory_word(address) || poison)
      tb_fail($sformatf("core %0d read %h at %h (poison %0d), expected %h", core, value, address,
                        poison, memory_word(address)));
  end
endtask

task automatic accept_writers_evict();
  for (int core = 0; core < ACCEPT_WRITERS; core++) begin
    for (int line = 0; line < ACCEPT_WRITER_LINES; line++) begin
      fork
        automatic int writer = core;
        automatic nb_addr_t address = accept_address(40, 64 * writer + line);
        l2_evict(writer, address);
      join_none
    end
  end
  wait fork;
endtask

task automatic accept_stream_end(output longint stream_end);
  longint start;
  start = cycle;
  while (accept_writer_flits < longint'(2 * ACCEPT_WRITERS * ACCEPT_WRITER_LINES)) begin
    @(posedge clk);
    if (cycle - start > 40000)
      tb_fail($sformatf("writers' WB stream not done: %0d flits of %0d", accept_writer_flits,
                        2 * ACCEPT_WRITERS * ACCEPT_WRITER_LINES));
  end
  stream_end  = cycle;
  accept_stop = 1'b1;
endtask

task automatic accept_window(input int cycles);
  wait_cycles(cycles);
  accept_stop = 1'b1;
endtask

task automatic top_snprsp_accept_bound();
  int hot_sets_a[$];
  int hot_sets_b[$];
  int window;
  int latency_min;
  int latency_max;
  int r_gap;
  int readers;
  int streams;
  longint start;
  longint stream_end;
  longint stop;
  longint wb_before;
  longint r_before;
  longint wb_contention[2];
  longint r_contention[2];
  int longest[2];
  real r_busy;

  wait_init();
  window = 3000;
  void'($value$plusargs("window=%d", window));
  l2_set_capacity(64);
  l2_set_backpressure(0, 0, 0);
  for (int core = 0; core < NB_CORES; core++) l2_set_snoop_delay(core, 0, 3);
  u_mem.mem_set_read_latency(30, 90);
  // No writer or pair line falls in these SF sets
  hot_sets_a = '{316, 317};
  hot_sets_b = '{318, 319};

  // Phase 1 setup: writers hold their lines in M, the first core of each
  // pair holds the pair's lines, and the holders fill the hot SF sets
  fork
    for (int core = 0; core < ACCEPT_WRITERS; core++) begin
      fork
        automatic int writer = core;
        accept_fill(writer, 40, 64 * writer, ACCEPT_WRITER_LINES, 4);
      join_none
    end
    accept_fill(8, 41, 0, 16, 4);
    accept_fill(10, 41, 64, 16, 4);
    accept_hot_fill(12, hot_sets_a, 44);
    accept_hot_fill(13, hot_sets_b, 44);
  join
  wait fork;
  wait_quiet();

  // Phase 1: every writer evicts all its lines at once, which keeps a WB
  // flit on the channel in nearly every cycle, while the pairs and the hot
  // reads draw snoop answers with data
  accept_counts_clear();
  accept_stop = 1'b0;
  accept_counting = 1'b1;
  u_accept_chk.window_begin();
  wb_before = u_accept_chk.contention_wb_cycles;
  r_before = u_accept_chk.contention_r_cycles;
  start = cycle;
  fork
    accept_writers_evict();
    accept_stream_end(stream_end);
    accept_ping_pong(8, 41, 0, 16, 4, 1000);
    accept_ping_pong(10, 41, 64, 16, 4, 1000);
    accept_hot_reads(14, hot_sets_a, 24, 44);
    accept_hot_reads(15, hot_sets_b, 24, 44);
  join
  stop = cycle;
  accept_counting = 1'b0;
  wb_contention[0] = u_accept_chk.contention_wb_cycles - wb_before;
  r_contention[0] = u_accept_chk.contention_r_cycles - r_before;
  longest[0] = u_accept_chk.snprsp_window_longest;
  $display(
      "phase 1: WB %0d flits in the %0d cycles of the writers' stream (%0.1f%%), longest run %0d; %0d stores between pairs, %0d hot reads, %0d snoop answers with data",
      accept_wb_flits, stream_end - start,
      100.0 * real'(accept_wb_flits) / real'(stream_end - start), accept_wb_longest_run,
      accept_pings, accept_reads, accept_data_answers(start, stop));
  $display("phase 1: contention cycles WB %0d R %0d, longest SNPRSP wait %0d cycles",
           wb_contention[0], r_contention[0], longest[0]);
  l2_flush_all();
  wait_quiet();

  // Phase 2 setup: three pairs hold their lines
  accept_counts_clear();
  fork
    accept_fill(10, 43, 0, 16, 4);
    accept_fill(12, 43, 64, 16, 4);
    accept_fill(14, 43, 128, 16, 4);
  join
  wait_quiet();

  // Phase 2: read-miss streams keep the memory R channel busy while the
  // pairs' ReadUniques gather snoop data
  latency_min = 30;
  latency_max = 90;
  r_gap = 50;
  readers = 10;
  streams = 4;
  void'($value$plusargs("latency_min=%d", latency_min));
  void'($value$plusargs("latency_max=%d", latency_max));
  void'($value$plusargs("r_gap=%d", r_gap));
  void'($value$plusargs("readers=%d", readers));
  void'($value$plusargs("streams=%d", streams));
  u_mem.mem_set_read_latency(latency_min, latency_max);
  u_mem.mem_set_backpressure(0, 0, 0, r_gap, 0);
  accept_stop = 1'b0;
  accept_counting = 1'b1;
  u_accept_chk.window_begin();
  wb_before = u_accept_chk.contention_wb_cycles;
  r_before = u_accept_chk.contention_r_cycles;
  start = cycle;
  fork
    for (int core = 0; core < readers; core++) begin
      for (int stream = 0; stream < streams; stream++) begin
        fork
          automatic int reader = core;
          automatic int number = streams * core + stream;
          accept_read_stream(reader, number, readers * streams, 42);
        join_none
      end
    end
    accept_ping_pong(10, 43, 0, 16, 4, 1000);
    accept_ping_pong(12, 43, 64, 16, 4, 1000);
    accept_ping_pong(14, 43, 128, 16, 4, 1000);
    begin
      wait_cycles(300);
      u_mem.mem_window_begin();
      accept_window(window);
      r_busy = u_mem.mem_window_busy();
    end
  join
  wait fork;
  stop = cycle;
  accept_counting = 1'b0;
  u_mem.mem_set_backpressure(0, 0, 0, 0, 0);
  wb_contention[1] = u_accept_chk.contention_wb_cycles - wb_before;
  r_contention[1] = u_accept_chk.contention_r_cycles - r_before;
  longest[1] = u_accept_chk.snprsp_window_longest;
  $display(
      "phase 2: R channel busy %0.1f%% over %0d cycles; %0d reads, %0d stores between pairs, %0d snoop answers with data, %0d WB flits",
      100.0 * r_busy, window, accept_reads, accept_pings, accept_data_answers(start, stop),
      accept_wb_flits);
  $display("phase 2: contention cycles WB %0d R %0d, longest SNPRSP wait %0d cycles",
           wb_contention[1], r_contention[1], longest[1]);
  $display("phase 2: SNPRSP held %0d cycles, %0d of them with an R beat presented",
           accept_snprsp_held, accept_held_r_valid);
  l2_flush_all();
  wait_quiet();

  $display("acceptance: %s", u_accept_chk.summary());
  tb_check(wb_contention[0] > 0,
           "phase 1: no SNPRSP beat was held in a cycle in which a WB flit was taken");
  tb_check(r_contention[1] > 0,
           "phase 2: no SNPRSP beat was held in a cycle in which an AXI R beat was taken");
  tb_check(u_accept_chk.snprsp_longest_wait <= ACCEPT_BOUND, $sformatf(
           "an SNPRSP beat waited %0d cycles, bound %0d", u_accept_chk.snprsp_longest_wait,
           ACCEPT_BOUND));
  tb_check(u_accept_chk.ack_longest_wait == 0, $sformatf(
           "a CompAck waited %0d cycles", u_accept_chk.ack_longest_wait));
endtask

`NB_TOP_TEST(top_snprsp_accept_bound)
