// Assertions for nb_mem_port

module nb_mem_port_chk
  import nb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        trk_mem_rd_valid,
    input logic        mem_trk_rd_ready,
    input nb_mem_req_t trk_mem_rd,
    input logic        mem_trk_rd_done_valid,
    input nb_trk_t     mem_trk_rd_done_id,
    input logic        trk_mem_wr_valid,
    input logic        mem_trk_wr_ready,
    input nb_mem_req_t trk_mem_wr,
    input logic        mem_trk_wr_done_valid,
    input nb_trk_t     mem_trk_wr_done_id,

    input logic      mem_lb_wr_valid,
    input logic      lb_mem_wr_ready,
    input nb_lb_wr_t mem_lb_wr,
    input logic      mem_lb_rd_valid,
    input logic      lb_mem_rd_ready,
    input nb_lb_rd_t mem_lb_rd,
    input logic      lb_mem_rdata_valid,

    input logic [5:0] reg_mem_rd_cap,
    input logic [5:0] reg_mem_wr_cap,
    input logic       mem_reg_err_valid[NB_MEM_ERR_SOURCES],

    input logic [NB_WPT_ENTRIES-1:0] mem_maint_wpt_valid,

    input logic                       slice_mem_awvalid,
    input logic                       mem_slice_awready,
    input logic     [NB_MEM_ID_W-1:0] slice_mem_awid,
    input nb_addr_t                   slice_mem_awaddr,
    input logic     [            7:0] slice_mem_awlen,
    input logic     [            2:0] slice_mem_awsize,
    input logic     [            1:0] slice_mem_awburst,
    input logic     [            3:0] slice_mem_awcache,
    input logic     [            2:0] slice_mem_awprot,
    input logic                       slice_mem_wvalid,
    input logic                       mem_slice_wready,
    input nb_data_t                   slice_mem_wdata,
    input logic     [  NB_STRB_W-1:0] slice_mem_wstrb,
    input logic                       slice_mem_wlast,
    input logic                       slice_mem_wuser,
    input logic                       mem_slice_bvalid,
    input logic                       slice_mem_bready,
    input logic     [NB_MEM_ID_W-1:0] mem_slice_bid,
    input logic     [            1:0] mem_slice_bresp,
    input logic                       slice_mem_arvalid,
    input logic                       mem_slice_arready,
    input logic     [NB_MEM_ID_W-1:0] slice_mem_arid,
    input nb_addr_t                   slice_mem_araddr,
    input logic     [            7:0] slice_mem_arlen,
    input logic     [            2:0] slice_mem_arsize,
    input logic     [            1:0] slice_mem_arburst,
    input logic     [            3:0] slice_mem_arcache,
    input logic     [            2:0] slice_mem_arprot,
    input logic                       mem_slice_rvalid,
    input logic                       slice_mem_rready,
    input logic     [NB_MEM_ID_W-1:0] mem_slice_rid,
    input nb_data_t                   mem_slice_rdata,
    input logic     [            1:0] mem_slice_rresp,
    input logic                       mem_slice_rlast,
    input logic                       mem_slice_ruser
);

  localparam int unsigned CapMax = NB_WPT_ENTRIES;
  localparam int unsigned IdSpace = 1 << NB_MEM_ID_W;

  typedef struct {
    nb_line_addr_t line;
    longint        seq;
    nb_trk_t       trk;
    logic          aw_shown;
    logic          aw_done;
    int            awid;
  } write_rec_t;

  logic ar_take;
  logic aw_show;
  logic aw_waiting_q;
  logic aw_take;
  logic w_take;
  logic r_take;
  logic b_take;
  logic rd_accept;
  logic wr_accept;

  assign ar_take   = slice_mem_arvalid && mem_slice_arready;
  assign aw_show   = slice_mem_awvalid && !aw_waiting_q;
  assign aw_take   = slice_mem_awvalid && mem_slice_awready;
  assign w_take    = slice_mem_wvalid && mem_slice_wready;
  assign r_take    = mem_slice_rvalid && slice_mem_rready;
  assign b_take    = mem_slice_bvalid && slice_mem_bready;
  assign rd_accept = trk_mem_rd_valid && mem_trk_rd_ready;
  assign wr_accept = trk_mem_wr_valid && mem_trk_wr_ready;

  function automatic int unsigned cap_of(logic [5:0] value);
    return (value == 6'd0 || 32'(value) > CapMax) ? CapMax : 32'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // AXI handshakes: valid held and payload stable until taken

  assert property (@(posedge clk) disable iff (!rst_n)
    slice_mem_arvalid && !mem_slice_arready |=> slice_mem_arvalid &&
      $stable(
      {slice_mem_arid, slice_mem_araddr, slice_mem_arlen, slice_mem_arsize,
               slice_mem_arburst, slice_mem_arcache, slice_mem_arprot}
  ))
  else $error("%m: AR dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    slice_mem_awvalid && !mem_slice_awready |=> slice_mem_awvalid &&
      $stable(
      {slice_mem_awid, slice_mem_awaddr, slice_mem_awlen, slice_mem_awsize,
               slice_mem_awburst, slice_mem_awcache, slice_mem_awprot}
  ))
  else $error("%m: AW dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    slice_mem_wvalid && !mem_slice_wready |=> slice_mem_wvalid &&
      $stable(
      {slice_mem_wdata, slice_mem_wstrb, slice_mem_wlast, slice_mem_wuser}
  ))
  else $error("%m: W dropped or changed before ready");

  // The memory side follows the same rules
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_slice_rvalid && !slice_mem_rready |=> mem_slice_rvalid &&
      $stable(
      {mem_slice_rid, mem_slice_rdata, mem_slice_rresp, mem_slice_rlast, mem_slice_ruser}
  ))
  else $error("%m: R dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_slice_bvalid && !slice_mem_bready |=> mem_slice_bvalid &&
      $stable(
      {mem_slice_bid, mem_slice_bresp}
  ))
  else $error("%m: B dropped or changed before ready");

  // Line-buffer ports
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_lb_wr_valid && !lb_mem_wr_ready |=> mem_lb_wr_valid && $stable(
      mem_lb_wr
  ))
  else $error("%m: line-buffer write dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_lb_rd_valid && !lb_mem_rd_ready |=> mem_lb_rd_valid && $stable(
      mem_lb_rd
  ))
  else $error("%m: line-buffer read dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) lb_mem_rdata_valid == $past(
      mem_lb_rd_valid && lb_mem_rd_ready
  ))
  else $error("%m: line-buffer read data not one cycle after the grant");

  // ---------------------------------------------------------------------------
  // One-line INCR bursts with fixed attributes

  assert property (@(posedge clk) disable iff (!rst_n)
    slice_mem_arvalid |-> slice_mem_arlen == 8'd1 && slice_mem_arsize == 3'd5 &&
      slice_mem_arburst == 2'b01 && slice_mem_arcache == 4'b0011 &&
      slice_mem_arprot == 3'b000 && slice_mem_araddr[NB_LINE_OFFSET_W-1:0] == '0 &&
      32'(slice_mem_arid) < NB_MSHRS)
  else $error("%m: AR is not a one-line INCR burst");

  assert property (@(posedge clk) disable iff (!rst_n)
    slice_mem_awvalid |-> slice_mem_awlen == 8'd1 && slice_mem_awsize == 3'd5 &&
      slice_mem_awburst == 2'b01 && slice_mem_awcache == 4'b0011 &&
      slice_mem_awprot == 3'b000 && slice_mem_awaddr[NB_LINE_OFFSET_W-1:0] == '0 &&
      32'(slice_mem_awid) < NB_WPT_ENTRIES)
  else $error("%m: AW is not a one-line INCR burst");

  assert property (@(posedge clk) disable iff (!rst_n) slice_mem_wvalid |-> slice_mem_wstrb == '1)
  else $error("%m: W strobes not full");

  // WLAST on every second beat
  logic w_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
    end else if (w_take) begin
      w_beat_q <= !w_beat_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    slice_mem_wvalid |-> slice_mem_wlast == w_beat_q)
  else $error("%m: WLAST not on the second beat");

  // ---------------------------------------------------------------------------
  // Shadow of requests, IDs and ordering

  longint        cycle_q;
  write_rec_t    writes_q         [       $];
  nb_trk_t       w_order_q        [       $];
  nb_trk_t       w_done_order_q   [       $];
  logic          rd_accepted_q    [NB_MSHRS];
  logic          rd_issued_q      [NB_MSHRS];
  longint        rd_seq_q         [NB_MSHRS];
  nb_line_addr_t rd_line_q        [NB_MSHRS];
  logic          r_open_q         [ IdSpace];
  logic          r_beat_q         [ IdSpace];
  logic          b_open_q         [ IdSpace];
  int            rd_outstanding_q;
  int            wr_outstanding_q;
  int            ar_cap_q;
  int            aw_cap_q;
  logic          lb_rd_beat_q;
  int            writes_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      writes_q.delete();
      w_order_q.delete();
      rd_outstanding_q <= 0;
      wr_outstanding_q <= 0;
      ar_cap_q         <= CapMax;
      aw_cap_q         <= CapMax;
      lb_rd_beat_q     <= 1'b0;
      aw_waiting_q     <= 1'b0;
      writes_open_q    <= 0;
      w_done_order_q.delete();
      for (int i = 0; i < NB_MSHRS; i++) begin
        rd_accepted_q[i] <= 1'b0;
        rd_issued_q[i]   <= 1'b0;
      end
      for (int i = 0; i < IdSpace; i++) begin
        r_open_q[i] <= 1'b0;
        r_beat_q[i] <= 1'b0;
        b_open_q[i] <= 1'b0;
      end
    end else begin
      automatic int rd_delta = 0;
      automatic int wr_delta = 0;
      cycle_q <= cycle_q + 1;
      writes_open_q <= writes_q.size();

      // The AR and AW registers load only in cycles where they are free, so
      // remember the cap in force then
      if (!slice_mem_arvalid || mem_slice_arready) begin
        ar_cap_q <= cap_of(reg_mem_rd_cap);
      end
      if (!slice_mem_awvalid || mem_slice_awready) begin
        aw_cap_q <= cap_of(reg_mem_wr_cap);
      end

      // Completions, ahead of new requests of the same tracker in this cycle
      if (mem_trk_rd_done_valid) begin
        automatic int trk = int'(mem_trk_rd_done_id);
        assert (trk < NB_MSHRS && rd_issued_q[trk])
        else $error("%m: read done for MSHR %0d that has no read", trk);
        if (trk < NB_MSHRS) begin
          rd_accepted_q[trk] <= 1'b0;
          rd_issued_q[trk]   <= 1'b0;
        end
      end
      if (mem_trk_wr_done_valid) begin
        assert (w_done_order_q.size() > 0 && w_done_order_q[0] == mem_trk_wr_done_id)
        else $error("%m: write done for tracker %0d out of W order", mem_trk_wr_done_id);
        if (w_done_order_q.size() > 0) begin
          void'(w_done_order_q.pop_front());
        end
      end

      // Tracker requests
      if (rd_accept) begin
        automatic int trk = int'(trk_mem_rd.trk);
        assert (trk < NB_MSHRS)
        else $error("%m: read for tracker %0d, not an MSHR", trk);
        if (trk < NB_MSHRS) begin
          assert (!rd_accepted_q[trk] || (mem_trk_rd_done_valid && int'(mem_trk_rd_done_id) == trk))
          else $error("%m: second read for MSHR %0d before its done", trk);
          rd_accepted_q[trk] <= 1'b1;
          rd_issued_q[trk]   <= 1'b0;
          rd_seq_q[trk]      <= cycle_q;
          rd_line_q[trk]     <= trk_mem_rd.line;
        end
      end
      if (wr_accept) begin
        writes_q.push_back('{line: trk_mem_wr.line, seq: cycle_q, trk: trk_mem_wr.trk,
                           aw_shown: 1'b0, aw_done: 1'b0, awid: -1});
      end

      // AR: a requested read, its ID free, no older write to its line without B
      if (ar_take) begin
        automatic int id = int'(slice_mem_arid);
        automatic nb_line_addr_t line = slice_mem_araddr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
        assert (id < NB_MSHRS && rd_accepted_q[id] && !rd_issued_q[id] && rd_line_q[id] == line)
        else $error("%m: AR id %0d line %h was not requested", id, line);
        assert (!r_open_q[id])
        else $error("%m: AR id %0d already outstanding", id);
        assert (rd_outstanding_q < ar_cap_q)
        else $error("%m: read cap %0d exceeded", ar_cap_q);
        foreach (writes_q[i]) begin
          if (writes_q[i].line == line && id < NB_MSHRS && writes_q[i].seq <= rd_seq_q[id]) begin
            assert (0)
            else
              $error(
                  "%m: AR of line %h overtakes the write accepted in cycle %0d",
                  line,
                  writes_q[i].seq
              );
          end
        end
        if (id < NB_MSHRS) begin
          rd_issued_q[id] <= 1'b1;
        end
        r_open_q[id] <= 1'b1;
        r_beat_q[id] <= 1'b0;
        rd_delta += 1;
      end

      // W order: a write's beats may follow as soon as its AW is shown, because
      // AXI lets the slave hold AWREADY until it sees WVALID
      aw_waiting_q <= slice_mem_awvalid && !mem_slice_awready;
      if (aw_show) begin
        automatic nb_line_addr_t line = slice_mem_awaddr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
        automatic int found = -1;
        foreach (writes_q[i]) begin
          if (found < 0 && writes_q[i].line == line && !writes_q[i].aw_shown) begin
            found = i;
          end
        end
        if (found >= 0) begin
          writes_q[found].aw_shown = 1'b1;
          w_order_q.push_back(writes_q[found].trk);
        end
      end

      // AW: the oldest write of its line, every older one of that line has its B
      if (aw_take) begin
        automatic int id = int'(slice_mem_awid);
        automatic nb_line_addr_t line = slice_mem_awaddr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
        automatic int found = -1;
        assert (!b_open_q[id])
        else $error("%m: AW id %0d already outstanding", id);
        assert (wr_outstanding_q < aw_cap_q)
        else $error("%m: write cap %0d exceeded", aw_cap_q);
        foreach (writes_q[i]) begin
          if (found < 0 && writes_q[i].line == line) begin
            assert (!writes_q[i].aw_done)
            else
              $error(
                  "%m: AW of line %h before the B of the write accepted in cycle %0d",
                  line,
                  writes_q[i].seq
              );
            if (!writes_q[i].aw_done) begin
              found = i;
            end
          end
        end
        assert (found >= 0)
        else $error("%m: AW of line %h that no tracker asked for", line);
        if (found >= 0) begin
          writes_q[found].aw_done = 1'b1;
          writes_q[found].awid    = id;
        end
        b_open_q[id] <= 1'b1;
        wr_delta += 1;
      end

      // W beats are read from the buffers in AW order
      if (mem_lb_rd_valid && lb_mem_rd_ready) begin
        assert (w_order_q.size() > 0 && mem_lb_rd.trk == w_order_q[0] && mem_lb_rd.beat == lb_rd_beat_q)
        else
          $error(
              "%m: W data read for tracker %0d beat %0d out of AW order",
              mem_lb_rd.trk,
              mem_lb_rd.beat
          );
        lb_rd_beat_q <= !lb_rd_beat_q;
        if (lb_rd_beat_q && w_order_q.size() > 0) begin
          w_done_order_q.push_back(w_order_q.pop_front());
        end
      end

      // R: only for an outstanding ID, RLAST on the second beat
      if (r_take) begin
        automatic int id = int'(mem_slice_rid);
        assert (r_open_q[id])
        else $error("%m: R for id %0d with no read outstanding", id);
        assert (mem_slice_rlast == r_beat_q[id])
        else $error("%m: RLAST wrong on id %0d", id);
        r_beat_q[id] <= !r_beat_q[id];
        if (r_beat_q[id]) begin
          r_open_q[id] <= 1'b0;
          rd_delta -= 1;
        end
      end

      // B: only for an outstanding ID
      if (b_take) begin
        automatic int id = int'(mem_slice_bid);
        automatic int found = -1;
        assert (b_open_q[id])
        else $error("%m: B for id %0d with no write outstanding", id);
        b_open_q[id] <= 1'b0;
        foreach (writes_q[i]) begin
          if (found < 0 && writes_q[i].aw_done && writes_q[i].awid == id) begin
            found = i;
          end
        end
        if (found >= 0) begin
          writes_q.delete(found);
          wr_delta -= 1;
        end
      end

      rd_outstanding_q <= rd_outstanding_q + rd_delta;
      wr_outstanding_q <= wr_outstanding_q + wr_delta;
    end
  end

  // BREADY is low only in the first cycle after reset. A failed B is logged
  // on its own line, so B never waits for the error log.
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> slice_mem_bready)
  else $error("%m: BREADY low after the first cycle out of reset");

  // Error lines. A failed B of an open write is logged on the write line
  // three cycles after its handshake, and nothing else is.
  localparam int unsigned ReadSource = 0;
  localparam int unsigned WriteSource = 1;

  logic       failed_b;
  logic [2:0] failed_b_q;

  assign failed_b = b_take && (mem_slice_bresp != 2'b00) && b_open_q[mem_slice_bid];

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_reg_err_valid[WriteSource] == failed_b_q[2])
  else
    $error("%m: write error line %0d, failed B %0d", mem_reg_err_valid[WriteSource], failed_b_q[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_b_q <= '0;
    end else begin
      failed_b_q <= {failed_b_q[1:0], failed_b};
    end
  end

  // A taken R beat of an open read may wait in the skid buffer before the
  // line buffer takes it, so we follow every beat to its line-buffer write.
  // A failed beat is logged on the read line two cycles after that write,
  // which is three cycles after its handshake when the line buffer is ready,
  // and nothing else is.
  typedef struct {
    int   id;
    logic beat;
    logic poison;
    logic failed;
  } r_rec_t;

  r_rec_t       r_beats_q         [$];
  logic         lb_write;
  logic         failed_lb_write;
  logic   [1:0] failed_lb_write_q;

  assign lb_write = mem_lb_wr_valid && lb_mem_wr_ready;
  assign failed_lb_write = lb_write && r_beats_q.size() > 0 && r_beats_q[0].failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beats_q.delete();
      failed_lb_write_q <= '0;
    end else begin
      failed_lb_write_q <= {failed_lb_write_q[0], failed_lb_write};

      if (lb_write) begin
        assert (r_beats_q.size() > 0)
        else $error("%m: line-buffer write for tracker %0d with no R beat taken", mem_lb_wr.trk);
        if (r_beats_q.size() > 0) begin
          assert (int'(mem_lb_wr.trk) == r_beats_q[0].id && mem_lb_wr.beat == r_beats_q[0].beat &&
                  mem_lb_wr.poison == r_beats_q[0].poison)
          else
            $error(
                "%m: line-buffer write tracker %0d beat %0d poison %0d, R beat id %0d beat %0d poison %0d",
                mem_lb_wr.trk,
                mem_lb_wr.beat,
                mem_lb_wr.poison,
                r_beats_q[0].id,
                r_beats_q[0].beat,
                r_beats_q[0].poison
            );
          void'(r_beats_q.pop_front());
        end
      end

      if (r_take && r_open_q[mem_slice_rid]) begin
        r_beats_q.push_back('{id: int'(mem_slice_rid), beat: r_beat_q[mem_slice_rid],
                            poison: mem_slice_ruser || (mem_slice_rresp != 2'b00),
                            failed: mem_slice_rresp != 2'b00});
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_reg_err_valid[ReadSource] == failed_lb_write_q[1])
  else
    $error(
        "%m: read error line %0d, failed R beat written two cycles ago %0d",
        mem_reg_err_valid[ReadSource],
        failed_lb_write_q[1]
    );

  // Entries in use as the maintenance drain sees them: one for every write
  // accepted two cycles ago and without a B two cycles ago, and one under
  // every AW shown and every B taken
  int entries_in_use;

  assign entries_in_use = $countones(mem_maint_wpt_valid);

  assert property (@(posedge clk) disable iff (!rst_n) entries_in_use == writes_open_q)
  else $error("%m: %0d table entries in use for %0d open writes", entries_in_use, writes_open_q);

  assert property (@(posedge clk) disable iff (!rst_n)
    slice_mem_awvalid |-> mem_maint_wpt_valid[slice_mem_awid])
  else $error("%m: AW id %0d shown for an entry not in use", slice_mem_awid);

  assert property (@(posedge clk) disable iff (!rst_n)
    b_take && b_open_q[mem_slice_bid] |-> mem_maint_wpt_valid[mem_slice_bid])
  else $error("%m: B id %0d taken for an entry not in use", mem_slice_bid);

  // Outstanding limits never beyond the table size
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_outstanding_q <= CapMax && wr_outstanding_q <= CapMax)
  else $error("%m: more than %0d AXI transactions outstanding", CapMax);

endmodule

bind nb_mem_port nb_mem_port_chk u_chk (.*);
