// Reset with both AXI ports busy, then an access presented on every port
// before the first cycle in which it may be taken: APB from the first cycle
// after the end of reset, the upstream channels and the I/O slave once the
// initialization walk has ended

typedef struct {
  longint      cycle;
  logic [31:0] value;
} status_poll_t;

task automatic top_reset_ports_first_cycle();
  logic [7:0] payload[$];
  logic [7:0] data[$];
  logic [1:0] resp;
  logic poison;
  logic [31:0] status;
  longint apb_done;
  longint wb_taken;
  longint snprsp_taken;
  longint ack_taken;
  longint start;
  int request;
  int ack;
  int region;
  int write_ticket;
  int read_ticket;
  nb_addr_t read_address;
  nb_addr_t stale_address;
  nb_addr_t write_address;
  nb_addr_t io_read_address;
  status_poll_t polls[$];

  wait_init();
  region = 9;
  raw_core_on = 1'b1;
  for (int i = 0; i < 64; i++) payload.push_back(8'(8'h3C ^ (5 * i)));
  read_address = llc_line(200, 0, region);
  stale_address = llc_line(201, 0, region);
  write_address = llc_line(202, 0, region);
  io_read_address = llc_line(203, 0, region);

  // An APB read started during reset waits and is answered in the first
  // cycle after the end of reset
  fork
    reset_with_axi_busy(region, payload, 6);
    begin
      wait (!rst_n);
      wait_cycles(2);
      reg_read(NB_STATUS, status);
      apb_done = cycle;
    end
  join
  spec_check(apb_done == reset_end_cycle + 1,
             $sformatf("APB read started in reset answered at cycle %0d, end of reset at %0d",
                       apb_done, reset_end_cycle));
  spec_check(!status[STATUS_INIT_DONE], $sformatf(
             "NB_STATUS %h in the first cycle after reset", status));
  tb_check(walk_running, "initialization walk over before the first accesses were presented");

  // Every port presents an access during the walk, and the registers are
  // polled until the walk has ended
  hold_clear();
  hold_counting = 1'b1;
  start = cycle;
  fork
    load_expect(0, read_address, memory_word(read_address), "read presented during the walk");
    begin
      nb_wb_msg_t flits[$];
      flits.push_back(raw_flit(NB_WB_EVICT_NOTICE, stale_address, 1'b0, NB_CLASS_C4, '0, 1'b1));
      flits[0].txn = raw_txn();
      raw_send_wb(flits, wb_taken);
      raw_wait_rsp(flits[0].txn, wb_taken, ack);
      spec_check(rsp_log[ack].msg.op == NB_RSP_WB_ACK,
                 "stale EvictNotice presented during the walk not answered with WbAck");
    end
    begin
      nb_snprsp_msg_t flits[$];
      nb_snprsp_msg_t flit;
      flit = '0;
      flit.core = raw_core;
      flit.trk = nb_trk_t'(3);
      flit.last = 1'b1;
      flits.push_back(flit);
      raw_send_snprsp(flits, snprsp_taken);
    end
    raw_send_ack(nb_trk_t'(4), ack_taken);
    begin
      u_io.io_write_post(write_address, 64, payload, 1'b0, 4'd0, 8'd9, 2'b01, write_ticket);
      u_io.io_write_wait(write_ticket, resp);
      spec_check(resp == 2'b00, $sformatf("I/O write presented during the walk: BRESP %0d", resp));
    end
    begin
      u_io.io_read_post(io_read_address, 64, 8'd10, 2'b01, read_ticket);
      u_io.io_read_wait(read_ticket, io_read_address, 64, 2'b01, data, resp, poison);
      spec_check(resp == 2'b00 && !poison, $sformatf(
                 "I/O read presented during the walk: RRESP %0d poison %0d", resp, poison));
      for (int i = 0; i < 64; i += 8) begin
        logic [63:0] word;
        word = payload_word(data, i);
        spec_check(word == memory_word(io_read_address + nb_addr_t'(i)), $sformatf(
                   "I/O read presented during the walk returned %h at byte %0d", word, i));
      end
    end
    begin
      int after;
      after = 0;
      while (after < 3) begin
        status_poll_t poll;
        reg_read(NB_STATUS, poll.value);
        poll.cycle = cycle;
        polls.push_back(poll);
        if (poll.value[STATUS_INIT_DONE]) after++;
      end
    end
  join

  // Each port was taken no earlier than the end of the walk, which the
  // testbench checks at every cycle, and REQ exactly then
  request = find_req(0, line_of(read_address), start);
  $display("walk ended at cycle %0d, %0d cycles after the end of reset", walk_done_cycle,
           walk_done_cycle - reset_end_cycle);
  $display("taken after the walk by: REQ %0d, WB %0d, SNPRSP %0d, ACK %0d, I/O AW %0d, W %0d, AR %0d cycles",
           request >= 0 ? longint'(req_log[request].cycle) - walk_done_cycle : -1,
           wb_taken - walk_done_cycle, snprsp_taken - walk_done_cycle,
           ack_taken - walk_done_cycle, port_first_io_aw - walk_done_cycle,
           port_first_io_w - walk_done_cycle, port_first_io_ar - walk_done_cycle);
  spec_check(request >= 0 && longint'(req_log[request].cycle) == walk_done_cycle, $sformatf(
             "REQ presented during the walk taken at cycle %0d, walk ended at %0d",
             request >= 0 ? req_log[request].cycle : 0, walk_done_cycle));
  tb_check(wb_taken >= walk_done_cycle && snprsp_taken >= walk_done_cycle &&
           ack_taken >= walk_done_cycle && port_first_io_aw >= walk_done_cycle &&
           port_first_io_w >= walk_done_cycle && port_first_io_ar >= walk_done_cycle,
           "a port took a transfer before the end of the walk");
  tb_check(hold_transfers[HOLD_ACK] >= 1, "the ACK presented during the walk was not held");
  $display("ACK during the walk: %s", hold_text(HOLD_ACK));

  // INIT_DONE reads 0 up to the cycle the readies rise and 1 from then on
  foreach (polls[i]) begin
    spec_check(polls[i].value[STATUS_INIT_DONE] == (polls[i].cycle >= walk_done_cycle),
               $sformatf("NB_STATUS %h read at cycle %0d, walk ended at %0d", polls[i].value,
                         polls[i].cycle, walk_done_cycle));
  end
  spec_check(walk_done_cycle - reset_end_cycle <= longint'(WALK_LIMIT), $sformatf(
             "walk took %0d cycles", walk_done_cycle - reset_end_cycle));

  // The unexpected snoop answer and CompAck were dropped and counted, the
  // stale notice was not an error
  error_count_expect(NB_ERR_PROTOCOL_REG, 2, "SNPRSP and ACK presented during the walk");
  first_error_line_expect(ERR_KIND_PROTOCOL, 1'b0, '0, "SNPRSP and ACK presented during the walk");

  // Memory kept what was written before the reset, and the I/O write of the
  // walk landed
  u_io.io_read(write_address, 64, 8'd9, 2'b01, data, resp, poison);
  spec_check(resp == 2'b00 && !poison && data == payload,
             "I/O read of the line written during the walk differs");
  for (int i = 0; i < 8; i++) begin
    nb_addr_t address;
    address = llc_line(180 + i, 1, region);
    load_expect(i, address, memory_word(address), "line written by I/O before the reset");
  end
  wait_quiet();
  spec_verdict();
endtask

`NB_TOP_TEST(top_reset_ports_first_cycle)
