// AXI4 master driving the slice's I/O slave port

module nb_io_bfm
  import nb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AW
    output logic                          io_slice_awvalid,
    input  logic                          slice_io_awready,
    output logic     [    NB_IO_ID_W-1:0] io_slice_awid,
    output nb_addr_t                      io_slice_awaddr,
    output logic     [               7:0] io_slice_awlen,
    output logic     [               2:0] io_slice_awsize,
    output logic     [               1:0] io_slice_awburst,
    output logic     [NB_IO_AWUSER_W-1:0] io_slice_awuser,

    // W
    output logic                     io_slice_wvalid,
    input  logic                     slice_io_wready,
    output nb_data_t                 io_slice_wdata,
    output logic     [NB_STRB_W-1:0] io_slice_wstrb,
    output logic                     io_slice_wlast,

    // B
    input  logic                  slice_io_bvalid,
    output logic                  io_slice_bready,
    input  logic [NB_IO_ID_W-1:0] slice_io_bid,
    input  logic [           1:0] slice_io_bresp,

    // AR
    output logic                      io_slice_arvalid,
    input  logic                      slice_io_arready,
    output logic     [NB_IO_ID_W-1:0] io_slice_arid,
    output nb_addr_t                  io_slice_araddr,
    output logic     [           7:0] io_slice_arlen,
    output logic     [           2:0] io_slice_arsize,
    output logic     [           1:0] io_slice_arburst,

    // R
    input  logic                      slice_io_rvalid,
    output logic                      io_slice_rready,
    input  logic     [NB_IO_ID_W-1:0] slice_io_rid,
    input  nb_data_t                  slice_io_rdata,
    input  logic     [           1:0] slice_io_rresp,
    input  logic                      slice_io_rlast,
    input  logic                      slice_io_ruser
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned BEAT_BYTES = NB_DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);

  typedef struct packed {
    logic [31:0]               ticket;
    logic [NB_IO_ID_W-1:0]     id;
    nb_addr_t                  addr;
    logic [7:0]                len;
    logic [2:0]                size;
    logic [1:0]                burst;
    logic [NB_IO_AWUSER_W-1:0] user;
  } address_req_t;

  typedef struct packed {
    logic [31:0]          burst_seq;
    nb_data_t             data;
    logic [NB_STRB_W-1:0] strb;
    logic                 last;
  } write_beat_t;

  typedef struct packed {
    logic [31:0]           ticket;
    logic [NB_IO_ID_W-1:0] id;
    logic [31:0]           burst_seq;
    logic [8:0]            beats;
    logic [8:0]            received;
  } outstanding_t;

  // Knobs
  int aw_gap_pct = 0;
  int w_gap_pct = 0;
  int ar_gap_pct = 0;
  int b_stall_pct = 0;
  int r_stall_pct = 0;
  logic [63:0] rng_state = 64'h2545_F491_4F6C_DD1D;

  int errors = 0;
  string first_error = "";

  // Queues and completions
  address_req_t aw_queue[$];
  address_req_t ar_queue[$];
  write_beat_t w_queue[$];
  outstanding_t write_wait[$];
  outstanding_t read_wait[$];
  int next_ticket = 1;
  int aw_posted = 0;
  int aw_accepted = 0;
  int w_bursts_sent = 0;
  bit write_done[int];
  logic [1:0] write_resp[int];
  bit read_done[int];
  logic [1:0] read_resp[int];
  logic read_poison[longint];
  nb_data_t read_data[longint];
  logic aw_busy = 1'b0;
  logic ar_busy = 1'b0;
  logic w_busy = 1'b0;
  longint aw_handshakes = 0;
  longint ar_handshakes = 0;
  longint b_handshakes = 0;
  longint r_handshakes = 0;

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic bit chance(int pct);
    return int'(rand32() % 32'd100) < pct;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    $display("[%0t] nb_io_bfm: ERROR: %s", $time, msg);
  endfunction

  function automatic void io_seed(int seed);
    rng_state = 64'h2545_F491_4F6C_DD1D ^ {32'(seed) * 32'h9E37_79B9, 32'(seed)};
    if (rng_state == 0) rng_state = 64'h1;
  endfunction

  function automatic void io_set_backpressure(int aw_pct, int w_pct, int ar_pct, int b_pct,
                                              int r_pct);
    aw_gap_pct  = aw_pct;
    w_gap_pct   = w_pct;
    ar_gap_pct  = ar_pct;
    b_stall_pct = b_pct;
    r_stall_pct = r_pct;
  endfunction

  function automatic bit io_idle();
    return aw_queue.size() == 0 && ar_queue.size() == 0 && w_queue.size() == 0 &&
        write_wait.size() == 0 && read_wait.size() == 0;
  endfunction

  // Burst geometry: INCR starts at the beat holding addr, WRAP and FIXED
  // take whole beats from an aligned address.
  function automatic int burst_beats(nb_addr_t address, int bytes, logic [1:0] burst);
    if (burst == BURST_INCR)
      return (int'(address[BEAT_SHIFT-1:0]) + bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    return (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic nb_addr_t beat_address(nb_addr_t address, int beats, logic [1:0] burst,
                                            int beat);
    nb_addr_t base;
    nb_addr_t span;
    base = {address[NB_ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)};
    if (burst == BURST_FIXED) return base;
    if (burst == BURST_INCR) return base + nb_addr_t'(beat * BEAT_BYTES);
    span = nb_addr_t'(beats * BEAT_BYTES);
    return (base & ~(span - 1)) | ((base + nb_addr_t'(beat * BEAT_BYTES)) & (span - 1));
  endfunction

  function automatic void check_burst(string kind, nb_addr_t address, int bytes, logic [1:0] burst,
                                      int beats);
    if (bytes <= 0) fail($sformatf("%s of %0d bytes", kind, bytes));
    if (beats > 256) fail($sformatf("%s of %0d beats", kind, beats));
    if (burst == BURST_INCR && (address >> 12) != ((address + nb_addr_t'(bytes) - 1) >> 12))
      fail($sformatf("%s at %h of %0d bytes crosses 4 KiB", kind, address, bytes));
    if (burst == BURST_WRAP && !(beats inside {2, 4, 8, 16}))
      fail($sformatf("%s WRAP of %0d beats", kind, beats));
    if (burst != BURST_INCR && (address[BEAT_SHIFT-1:0] != '0 || bytes % BEAT_BYTES != 0))
      fail($sformatf("%s %0d burst needs whole aligned beats", kind, burst));
  endfunction

  // Write: queue AW and W, return a ticket
  task automatic io_write_post(input nb_addr_t address, input int bytes, input logic [7:0] data[$],
                               input bit stash, input nb_part_t part,
                               input logic [NB_IO_ID_W-1:0] id, input logic [1:0] burst,
                               output int ticket);
    io_write_post_sized(address, bytes, data, stash, part, id, burst, BEAT_SHIFT, ticket);
  endtask

  // The same with beats of 2^size bytes. Narrow beats are built for INCR only.
  task automatic io_write_post_sized(input nb_addr_t address, input int bytes,
                                     input logic [7:0] data[$], input bit stash,
                                     input nb_part_t part, input logic [NB_IO_ID_W-1:0] id,
                                     input logic [1:0] burst, input int size, output int ticket);
    address_req_t request;
    outstanding_t wait_entry;
    int beats;
    int unit;
    nb_addr_t aligned;
    unit = 1 << size;
    aligned = address & ~nb_addr_t'(unit - 1);
    if (size == BEAT_SHIFT) beats = burst_beats(address, bytes, burst);
    else beats = (int'(address - aligned) + bytes + unit - 1) / unit;
    if (size > BEAT_SHIFT || (size != BEAT_SHIFT && burst != BURST_INCR))
      fail($sformatf("write of beat size %0d with burst %0d", size, burst));
    check_burst("write", address, bytes, burst, beats);
    if (data.size() < bytes) fail($sformatf("write of %0d bytes given %0d", bytes, data.size()));
    ticket = next_ticket++;
    request.ticket = 32'(ticket);
    request.id = id;
    request.addr = address;
    request.len = 8'(beats - 1);
    request.size = 3'(size);
    request.burst = burst;
    request.user = {part, stash};
    for (int beat = 0; beat < beats; beat++) begin
      write_beat_t entry;
      nb_addr_t container;
      container = aligned + nb_addr_t'(beat * unit);
      entry.burst_seq = 32'(aw_posted);
      entry.data = '0;
      entry.strb = '0;
      entry.last = beat == beats - 1;
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        int offset;
        nb_addr_t lane_address;
        lane_address = {container[NB_ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(lane)};
        if (burst != BURST_INCR) offset = beat * BEAT_BYTES + lane;
        else if (lane_address < container || lane_address >= container + nb_addr_t'(unit))
          offset = -1;
        else offset = int'(lane_address - address);
        if (offset >= 0 && offset < bytes) begin
          entry.data[8*lane+:8] = data[offset];
          entry.strb[lane] = 1'b1;
        end
      end
      w_queue.push_back(entry);
    end
    wait_entry.ticket = 32'(ticket);
    wait_entry.id = id;
    wait_entry.burst_seq = 32'(aw_posted);
    wait_entry.beats = 9'(beats);
    wait_entry.received = '0;
    write_wait.push_back(wait_entry);
    aw_queue.push_back(request);
    aw_posted++;
  endtask

  task automatic io_write_wait(input int ticket, output logic [1:0] resp);
    while (!write_done.exists(ticket)) @(posedge clk);
    resp = write_resp[ticket];
    write_done.delete(ticket);
    write_resp.delete(ticket);
  endtask

  task automatic io_write(input nb_addr_t address, input int bytes, input logic [7:0] data[$],
                          input bit stash, input nb_part_t part, input logic [NB_IO_ID_W-1:0] id,
                          input logic [1:0] burst, output logic [1:0] resp);
    int ticket;
    io_write_post(address, bytes, data, stash, part, id, burst, ticket);
    io_write_wait(ticket, resp);
  endtask

  // Read
  task automatic io_read_post(input nb_addr_t address, input int bytes,
                              input logic [NB_IO_ID_W-1:0] id, input logic [1:0] burst,
                              output int ticket);
    address_req_t request;
    outstanding_t wait_entry;
    int beats;
    beats = burst_beats(address, bytes, burst);
    check_burst("read", address, bytes, burst, beats);
    ticket = next_ticket++;
    request.ticket = 32'(ticket);
    request.id = id;
    request.addr = address;
    request.len = 8'(beats - 1);
    request.size = 3'(BEAT_SHIFT);
    request.burst = burst;
    request.user = '0;
    wait_entry.ticket = 32'(ticket);
    wait_entry.id = id;
    wait_entry.burst_seq = '0;
    wait_entry.beats = 9'(beats);
    wait_entry.received = '0;
    read_wait.push_back(wait_entry);
    ar_queue.push_back(request);
  endtask

  // Returns the requested bytes, the worst RRESP and the OR of RUSER over
  // the beats that carry them.
  task automatic io_read_wait(input int ticket, input nb_addr_t address, input int bytes,
                              input logic [1:0] burst, output logic [7:0] data[$],
                              output logic [1:0] resp, output logic poison);
    int beats;
    while (!read_done.exists(ticket)) @(posedge clk);
    beats = burst_beats(address, bytes, burst);
    data.delete();
    poison = 1'b0;
    for (int offset = 0; offset < bytes; offset++) begin
      int position;
      int beat;
      longint key;
      position = (burst == BURST_INCR) ? offset + int'(address[BEAT_SHIFT-1:0]) : offset;
      beat = position / BEAT_BYTES;
      key = longint'(ticket) * 512 + longint'(beat);
      data.push_back(read_data[key][8*(position%BEAT_BYTES)+:8]);
      poison |= read_poison[key];
    end
    resp = read_resp[ticket];
    for (int beat = 0; beat < beats; beat++) begin
      read_data.delete(longint'(ticket) * 512 + longint'(beat));
      read_poison.delete(longint'(ticket) * 512 + longint'(beat));
    end
    read_done.delete(ticket);
    read_resp.delete(ticket);
  endtask

  task automatic io_read(input nb_addr_t address, input int bytes, input logic [NB_IO_ID_W-1:0] id,
                         input logic [1:0] burst, output logic [7:0] data[$],
                         output logic [1:0] resp, output logic poison);
    int ticket;
    io_read_post(address, bytes, id, burst, ticket);
    io_read_wait(ticket, address, bytes, burst, data, resp, poison);
  endtask

  function automatic logic [1:0] worse(logic [1:0] first, logic [1:0] second);
    return (second > first) ? second : first;
  endfunction

  // Channel engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      ar_queue.delete();
      w_queue.delete();
      write_wait.delete();
      read_wait.delete();
      aw_posted = 0;
      aw_accepted = 0;
      w_bursts_sent = 0;
      aw_busy = 1'b0;
      ar_busy = 1'b0;
      w_busy = 1'b0;
      io_slice_awvalid <= 1'b0;
      io_slice_wvalid <= 1'b0;
      io_slice_arvalid <= 1'b0;
      io_slice_bready <= 1'b0;
      io_slice_rready <= 1'b0;
      io_slice_awid <= '0;
      io_slice_awaddr <= '0;
      io_slice_awlen <= '0;
      io_slice_awsize <= '0;
      io_slice_awburst <= '0;
      io_slice_awuser <= '0;
      io_slice_wdata <= '0;
      io_slice_wstrb <= '0;
      io_slice_wlast <= 1'b0;
      io_slice_arid <= '0;
      io_slice_araddr <= '0;
      io_slice_arlen <= '0;
      io_slice_arsize <= '0;
      io_slice_arburst <= '0;
    end else begin
      // Handshakes of this cycle
      if (io_slice_awvalid && slice_io_awready) begin
        void'(aw_queue.pop_front());
        aw_accepted++;
        aw_handshakes++;
        aw_busy = 1'b0;
      end
      if (io_slice_arvalid && slice_io_arready) begin
        void'(ar_queue.pop_front());
        ar_handshakes++;
        ar_busy = 1'b0;
      end
      if (io_slice_wvalid && slice_io_wready) begin
        write_beat_t beat;
        beat = w_queue.pop_front();
        if (beat.last) w_bursts_sent++;
        w_busy = 1'b0;
      end
      if (slice_io_bvalid && io_slice_bready) begin
        int index;
        index = -1;
        foreach (write_wait[i]) begin
          if (index < 0 && write_wait[i].id == slice_io_bid) index = i;
        end
        b_handshakes++;
        if (index < 0) begin
          fail($sformatf("B for id %0d with no write outstanding", slice_io_bid));
        end else if (int'(write_wait[index].burst_seq) >= w_bursts_sent ||
                     int'(write_wait[index].burst_seq) >= aw_accepted) begin
          fail($sformatf("B for id %0d before its address and data were sent", slice_io_bid));
        end else begin
          write_done[int'(write_wait[index].ticket)] = 1'b1;
          write_resp[int'(write_wait[index].ticket)] = slice_io_bresp;
          write_wait.delete(index);
        end
      end
      if (slice_io_rvalid && io_slice_rready) begin
        int index;
        index = -1;
        foreach (read_wait[i]) begin
          if (index < 0 && read_wait[i].id == slice_io_rid) index = i;
        end
        r_handshakes++;
        if (index < 0) begin
          fail($sformatf("R for id %0d with no read outstanding", slice_io_rid));
        end else begin
          int ticket;
          int beat;
          longint key;
          ticket = int'(read_wait[index].ticket);
          beat = int'(read_wait[index].received);
          key = longint'(ticket) * 512 + longint'(beat);
          read_data[key] = slice_io_rdata;
          read_poison[key] = slice_io_ruser;
          read_resp[ticket] = (beat == 0) ? slice_io_rresp :
              worse(read_resp[ticket], slice_io_rresp);
          read_wait[index].received++;
          if (slice_io_rlast != (read_wait[index].received == read_wait[index].beats))
            fail($sformatf(
                 "RLAST %0d on beat %0d of %0d for id %0d",
                 slice_io_rlast,
                 beat + 1,
                 read_wait[index].beats,
                 slice_io_rid
                 ));
          if (read_wait[index].received == read_wait[index].beats) begin
            read_done[ticket] = 1'b1;
            read_wait.delete(index);
          end
        end
      end

      // Present the next transfer on each channel
      if (!aw_busy && aw_queue.size() > 0 && !chance(aw_gap_pct)) begin
        io_slice_awid <= aw_queue[0].id;
        io_slice_awaddr <= aw_queue[0].addr;
        io_slice_awlen <= aw_queue[0].len;
        io_slice_awsize <= aw_queue[0].size;
        io_slice_awburst <= aw_queue[0].burst;
        io_slice_awuser <= aw_queue[0].user;
        aw_busy = 1'b1;
      end
      io_slice_awvalid <= aw_busy;

      // W beats follow their own burst's AW
      if (!w_busy && w_queue.size() > 0 && int'(w_queue[0].burst_seq) < aw_accepted && !chance(
              w_gap_pct
          )) begin
        io_slice_wdata <= w_queue[0].data;
        io_slice_wstrb <= w_queue[0].strb;
        io_slice_wlast <= w_queue[0].last;
        w_busy = 1'b1;
      end
      io_slice_wvalid <= w_busy;

      if (!ar_busy && ar_queue.size() > 0 && !chance(ar_gap_pct)) begin
        io_slice_arid <= ar_queue[0].id;
        io_slice_araddr <= ar_queue[0].addr;
        io_slice_arlen <= ar_queue[0].len;
        io_slice_arsize <= 3'(BEAT_SHIFT);
        io_slice_arburst <= ar_queue[0].burst;
        ar_busy = 1'b1;
      end
      io_slice_arvalid <= ar_busy;

      io_slice_bready  <= !chance(b_stall_pct);
      io_slice_rready  <= !chance(r_stall_pct);
    end
  end

  // The slave's responses hold until accepted
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    slice_io_bvalid && !io_slice_bready |=> slice_io_bvalid && $stable(
      {slice_io_bid, slice_io_bresp}
  ))
  else fail("B dropped or changed before its handshake");

  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    slice_io_rvalid && !io_slice_rready |=> slice_io_rvalid && $stable(
      {slice_io_rid, slice_io_rdata, slice_io_rresp, slice_io_rlast, slice_io_ruser}
  ))
  else fail("R dropped or changed before its handshake");

  // Our own requests hold as well
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    io_slice_awvalid && !slice_io_awready |=> io_slice_awvalid && $stable(
      {io_slice_awid, io_slice_awaddr, io_slice_awlen, io_slice_awburst, io_slice_awuser}
  ))
  else fail("master changed AW before its handshake");

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    io_slice_wvalid && !slice_io_wready |=> io_slice_wvalid && $stable(
      {io_slice_wdata, io_slice_wstrb, io_slice_wlast}
  ))
  else fail("master changed W before its handshake");

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    io_slice_arvalid && !slice_io_arready |=> io_slice_arvalid && $stable(
      {io_slice_arid, io_slice_araddr, io_slice_arlen, io_slice_arburst}
  ))
  else fail("master changed AR before its handshake");

endmodule
