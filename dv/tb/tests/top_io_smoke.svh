// I/O writes (full and partial, with and without stash, one to a line held
// in M), I/O reads (of an owned line and an unaligned burst over three
// lines), same-ID writes, and WRAP and FIXED bursts answered with SLVERR.

// Byte image of a line as memory holds it now
function automatic void io_line_image(input nb_addr_t line_address, output logic [7:0] image[64]);
  for (int word = 0; word < 8; word++) begin
    logic [63:0] value;
    value = memory_word(line_address + nb_addr_t'(8 * word));
    for (int b = 0; b < 8; b++) image[8*word+b] = value[8*b+:8];
  end
endfunction

function automatic logic [63:0] io_image_word(input logic [7:0] image[64], input int word);
  logic [63:0] value;
  for (int b = 0; b < 8; b++) value[8*b+:8] = image[8*word+b];
  return value;
endfunction

// Tells the scoreboard about a write before it is posted and after its B
function automatic int io_note_begin(input nb_addr_t address, input int bytes,
                                     input logic [7:0] data[$], input int line_index);
  logic [511:0] line_data;
  logic [63:0] strb;
  nb_addr_t line_address;
  line_address = {address[NB_ADDR_W-1:6], 6'd0} + nb_addr_t'(64 * line_index);
  line_data = '0;
  strb = '0;
  for (int offset = 0; offset < bytes; offset++) begin
    nb_addr_t byte_address;
    byte_address = address + nb_addr_t'(offset);
    if (byte_address[NB_ADDR_W-1:6] == line_address[NB_ADDR_W-1:6]) begin
      line_data[8*byte_address[5:0]+:8] = data[offset];
      strb[byte_address[5:0]] = 1'b1;
    end
  end
  return u_l2.u_sb.sb_io_write_begin(line_of(line_address), line_data, strb);
endfunction

task automatic io_write_noted(input nb_addr_t address, input int bytes, input logic [7:0] data[$],
                              input bit stash, input logic [NB_IO_ID_W-1:0] id,
                              output logic [1:0] resp);
  int lines;
  int notes[$];
  lines = int'((address + nb_addr_t'(bytes) - 1) >> 6) - int'(address >> 6) + 1;
  for (int index = 0; index < lines; index++) notes.push_back(io_note_begin(address, bytes, data,
                                                                            index));
  u_io.io_write(address, bytes, data, stash, 4'd0, id, 2'b01, resp);
  for (int index = 0; index < lines; index++)
    u_l2.u_sb.sb_io_write_end(line_of(address) + nb_line_addr_t'(index), notes[index]);
endtask

task automatic top_io_smoke();
  nb_addr_t memory_target;
  nb_addr_t hit_target;
  nb_addr_t stash_target;
  nb_addr_t owned_target;
  nb_addr_t read_target;
  nb_addr_t burst_target;
  logic [7:0] image[64];
  logic [7:0] payload[$];
  logic [7:0] seen[$];
  logic [1:0] resp;
  logic poison;
  logic [63:0] stored;
  logic [31:0] io_errors;
  longint start;
  exchange_t exchange;
  int tickets[2];

  wait_init();
  memory_target = llc_line(40, 5);
  hit_target    = llc_line(41, 5);
  stash_target  = llc_line(42, 5);
  owned_target  = llc_line(43, 5);
  read_target   = llc_line(44, 5);
  burst_target  = llc_line(45, 5);

  // Full line without stash, held nowhere: written to memory
  for (int i = 0; i < 64; i++) payload.push_back(8'(i * 5 + 1));
  start = cycle;
  io_write_noted(memory_target, 64, payload, 1'b0, 8'd1, resp);
  tb_check(resp == 2'b00, "full-line write not OKAY");
  tb_check(count_mem(1'b1, line_of(memory_target), start) == 1,
           "write without stash to an absent line did not go to memory once");
  for (int i = 0; i < 64; i++) image[i] = payload[i];
  load_expect(0, memory_target + 64'h18, io_image_word(image, 3), "read after memory write");

  // Partial write to a line in the LLC: merged in place
  stored = store_value(1, 1, hit_target);
  l2_store(1, hit_target, stored);
  l2_evict(1, hit_target);
  wait_quiet();
  io_line_image(hit_target, image);
  for (int b = 0; b < 8; b++) image[b] = stored[8*b+:8];
  payload.delete();
  for (int i = 0; i < 16; i++) payload.push_back(8'(8'hC0 + i));
  start = cycle;
  io_write_noted(hit_target + 64'h4, 16, payload, 1'b0, 8'd2, resp);
  tb_check(resp == 2'b00, "partial write not OKAY");
  tb_check(count_mem(1'b1, line_of(hit_target), start) == 0, "in-place update went to memory");
  for (int i = 0; i < 16; i++) image[4+i] = payload[i];
  load_expect(2, hit_target, io_image_word(image, 0), "partial write word 0");
  load_expect(2, hit_target + 64'h10, io_image_word(image, 2), "partial write word 2");

  // Stash of a full line: the next core read hits, dirty and C4
  payload.delete();
  for (int i = 0; i < 64; i++) payload.push_back(8'(8'h30 ^ i));
  io_write_noted(stash_target, 64, payload, 1'b1, 8'd3, resp);
  tb_check(resp == 2'b00, "stash not OKAY");
  for (int i = 0; i < 64; i++) image[i] = payload[i];
  start = cycle;
  load_expect(3, stash_target + 64'h38, io_image_word(image, 7), "read after stash");
  exchange = last_exchange(3, stash_target, start);
  tb_check(exchange.dat >= 0 && dat_log[exchange.dat].msg.c4, "stashed line did not hit");
  tb_check(dat_log[exchange.dat].msg.state == NB_MESI_M, "stashed line not granted M");

  // Partial stash to a line core 4 holds in M: merged with its data, core 4
  // invalidated, and the next read hits
  stored = store_value(4, 1, owned_target);
  l2_store(4, owned_target, stored);
  io_line_image(owned_target, image);
  for (int b = 0; b < 8; b++) image[b] = stored[8*b+:8];
  payload.delete();
  for (int i = 0; i < 4; i++) payload.push_back(8'(8'hE0 + i));
  start = cycle;
  io_write_noted(owned_target + 64'h2, 4, payload, 1'b1, 8'd4, resp);
  tb_check(resp == 2'b00, "stash to an M line not OKAY");
  tb_check(count_snoops(4, line_of(owned_target), start, cycle) == 1,
           "M holder not snooped once by the stash");
  for (int i = 0; i < 4; i++) image[2+i] = payload[i];
  start = cycle;
  load_expect(5, owned_target, io_image_word(image, 0), "read after stash to an M line");
  exchange = last_exchange(5, owned_target, start);
  tb_check(exchange.dat >= 0 && dat_log[exchange.dat].msg.c4 &&
           dat_log[exchange.dat].msg.state == NB_MESI_M,
           "read after stash to an M line did not hit with M");
  load_expect(4, owned_target, io_image_word(image, 0), "old holder re-reads merged data");

  // I/O read of a line core 6 holds in M: the owner is asked to share
  stored = store_value(6, 1, read_target);
  l2_store(6, read_target, stored);
  start = cycle;
  u_io.io_read(read_target, 64, 8'd7, 2'b01, seen, resp, poison);
  tb_check(resp == 2'b00 && !poison, "read of an owned line not OKAY or poisoned");
  tb_check(seen.size() == 64, "read of a line returned the wrong size");
  for (int b = 0; b < 8; b++)
    tb_check(seen[b] == stored[8*b+:8], $sformatf("owned read byte %0d is %h", b, seen[b]));
  tb_check(count_snoops(6, line_of(read_target), start, cycle) == 1, "owner not snooped once");
  wait_quiet();
  tb_check(count_mem(1'b1, line_of(read_target), start) == 1, "owner's dirty data not written");
  load_expect(6, read_target, stored, "owner keeps its data");

  // Unaligned read of 100 bytes over three lines after a write of them
  payload.delete();
  for (int i = 0; i < 100; i++) payload.push_back(8'(i + 8'h40));
  io_write_noted(burst_target + 64'h30, 100, payload, 1'b0, 8'd8, resp);
  tb_check(resp == 2'b00, "three-line write not OKAY");
  u_io.io_read(burst_target + 64'h30, 100, 8'd8, 2'b01, seen, resp, poison);
  tb_check(resp == 2'b00 && !poison, "three-line read not OKAY");
  for (int i = 0; i < 100; i++)
    if (seen[i] != payload[i]) tb_fail($sformatf("three-line read byte %0d is %h", i, seen[i]));

  // Same-ID writes to two lines, posted back to back
  payload.delete();
  for (int i = 0; i < 64; i++) payload.push_back(8'(i));
  u_io.io_write_post(memory_target, 64, payload, 1'b1, 4'd0, 8'd9, 2'b01, tickets[0]);
  u_io.io_write_post(stash_target, 64, payload, 1'b1, 4'd0, 8'd9, 2'b01, tickets[1]);
  u_io.io_write_wait(tickets[0], resp);
  tb_check(resp == 2'b00, "first same-ID write not OKAY");
  u_io.io_write_wait(tickets[1], resp);
  tb_check(resp == 2'b00, "second same-ID write not OKAY");
  u_l2.u_sb.sb_forget_line(line_of(memory_target));
  u_l2.u_sb.sb_forget_line(line_of(stash_target));

  // WRAP write and FIXED read: SLVERR, counted
  payload.delete();
  for (int i = 0; i < 64; i++) payload.push_back(8'hAA);
  start = cycle;
  u_io.io_write(burst_target, 64, payload, 1'b0, 4'd0, 8'd10, 2'b10, resp);
  tb_check(resp == 2'b10, "WRAP write not answered SLVERR");
  u_io.io_read(burst_target, 64, 8'd11, 2'b00, seen, resp, poison);
  tb_check(resp == 2'b10 && !poison, "FIXED read not answered SLVERR");
  foreach (seen[i]) if (seen[i] != 8'h00) tb_fail("FIXED read returned non-zero data");
  tb_check(count_mem(1'b1, line_of(burst_target), start) == 0, "error burst wrote memory");
  wait_cycles(10);
  reg_read(12'h224, io_errors);
  tb_check(io_errors == 32'd2, $sformatf("NB_ERR_IO is %0d after two error bursts", io_errors));
  wait_quiet();
endtask

`NB_TOP_TEST(top_io_smoke)
