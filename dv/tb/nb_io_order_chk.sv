// Order of I/O write line operations, checked against the trackers' own state

module nb_io_order_chk
  import nb_pkg::*;
  import nb_io_pkg::*;
  import nb_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slave port handshakes
    input logic                  aw_valid,
    input logic                  aw_ready,
    input logic [NB_IO_ID_W-1:0] aw_id,
    input nb_addr_t              aw_addr,
    input logic [           7:0] aw_len,
    input logic [           2:0] aw_size,
    input logic                  w_valid,
    input logic                  w_ready,
    input logic                  b_valid,
    input logic                  b_ready,
    input logic [NB_IO_ID_W-1:0] b_id,

    // Slot takes and bindings inside the I/O port
    input logic                     slot_take,
    input nb_io_slot_t              slot_id,
    input logic [NB_IO_BURST_W-1:0] slot_burst,
    input logic                     bind_valid,
    input nb_io_slot_t              bind_slot,
    input nb_trk_t                  bind_mshr,
    input logic                     bind_read,

    // Tracker file state
    input nb_trk_vec_t   trk_busy,
    input nb_trk_vec_t   trk_release,
    input nb_core_mask_t trk_snoop_wait[NB_TRACKERS],
    input nb_trk_vec_t   trk_snoop_busy,
    input nb_trk_vec_t   trk_read_need,
    input nb_trk_vec_t   trk_modify_need
);

  typedef struct {
    bit                    valid;
    int                    serial;
    logic [NB_IO_ID_W-1:0] id;
    nb_addr_t              addr;
    logic [2:0]            size;
    int                    beats;
    int                    beats_taken;
    int                    lines_taken;
  } burst_t;

  typedef struct {
    bit                    valid;
    int                    serial;
    logic [NB_IO_ID_W-1:0] id;
    int                    line_index;
    nb_line_addr_t         line;
  } line_op_t;

  // Results for the tests
  int     violations = 0;
  string  first_violation = "";
  longint write_binds = 0;
  longint binds_behind_live = 0;

  // The slave frees a burst entry when it loads B, before the B handshake,
  // so one more burst than its table holds can be open at the port
  localparam int Open = 2 * NB_IO_BURSTS;

  burst_t   burst    [Open];
  line_op_t slot_op  [NB_IO_SLOTS];
  line_op_t mshr_op  [NB_MSHRS];
  bit       mshr_slow[NB_MSHRS];
  int       aw_count;
  int       w_burst;

  function automatic void note(input string what);
    violations++;
    if (violations == 1) first_violation = what;
    $display("[%0t] nb_io_order_chk: ERROR: %s", $time, what);
  endfunction

  function automatic string op_text(input line_op_t op, input int mshr);
    return $sformatf("burst %0d (AWID %h) line %0d (%h) in MSHR %0d",
                     op.serial, op.id, op.line_index, op.line, mshr);
  endfunction

  function automatic string state_text(input int mshr);
    return $sformatf("snp_wait %h snp_busy %0d rd_need %0d mod_need %0d",
                     trk_snoop_wait[mshr], trk_snoop_busy[mshr], trk_read_need[mshr],
                     trk_modify_need[mshr]);
  endfunction

  // Beat i >= 1 sits at the size-aligned start address plus i beats
  function automatic nb_line_addr_t beat_line(input burst_t record);
    nb_addr_t address;
    nb_addr_t aligned;
    aligned = record.addr & ~((nb_addr_t'(1) << record.size) - 1'b1);
    if (record.beats_taken == 0) address = record.addr;
    else address = aligned + (nb_addr_t'(record.beats_taken) << record.size);
    return address[NB_ADDR_W-1:NB_LINE_OFFSET_W];
  endfunction

  function automatic void clear_all();
    foreach (burst[entry]) burst[entry].valid = 1'b0;
    foreach (slot_op[slot]) slot_op[slot].valid = 1'b0;
    foreach (mshr_op[mshr]) mshr_op[mshr].valid = 1'b0;
    foreach (mshr_slow[mshr]) mshr_slow[mshr] = 1'b0;
    aw_count = 0;
    w_burst  = 0;
  endfunction

  initial clear_all();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_all();
    end else begin
      int entry;

      // A released tracker no longer holds an I/O line. A line that has
      // snooped or read memory since its binding takes effect only once its
      // modify step is done too, and any other line on entry.
      for (int mshr = 0; mshr < NB_MSHRS; mshr++) begin
        if (trk_release[mshr]) mshr_op[mshr].valid = 1'b0;
        if (mshr_op[mshr].valid &&
            (trk_snoop_wait[mshr] != '0 || trk_snoop_busy[mshr] || trk_read_need[mshr]))
          mshr_slow[mshr] = 1'b1;
      end

      // Binding of a write line to its MSHR
      if (bind_valid && !bind_read) begin
        line_op_t op;
        int       mshr;
        bit       behind_live;
        op          = slot_op[bind_slot];
        mshr        = int'(bind_mshr);
        behind_live = 1'b0;
        write_binds++;
        if (!op.valid) begin
          note($sformatf("MSHR %0d bound to write slot %0d, which holds no line", mshr, bind_slot));
        end else begin
          for (int other = 0; other < NB_MSHRS; other++) begin
            line_op_t earlier;
            bit       same_burst;
            bit       same_id;
            earlier    = mshr_op[other];
            same_burst = earlier.serial == op.serial && earlier.line_index < op.line_index;
            same_id    = earlier.serial < op.serial && earlier.id == op.id;
            if (other != mshr && earlier.valid && trk_busy[other] && (same_burst || same_id)) begin
              behind_live = 1'b1;
              if (trk_snoop_wait[other] != '0 || trk_snoop_busy[other] ||
                  trk_read_need[other] || (mshr_slow[other] && trk_modify_need[other]))
                note($sformatf(
                     "%s bound while %s has not taken effect (%s)",
                     op_text(op, mshr),
                     op_text(earlier, other),
                     state_text(other)));
            end
          end
          mshr_op[mshr]   = op;
          mshr_slow[mshr] = 1'b0;
        end
        slot_op[bind_slot].valid = 1'b0;
        if (behind_live) binds_behind_live++;
      end

      // AW, in order of acceptance
      if (aw_valid && aw_ready) begin
        entry = aw_count % Open;
        if (burst[entry].valid)
          note($sformatf("AW of burst %0d accepted with %0d write bursts open", aw_count, Open));
        burst[entry] = '{
            valid: 1'b1,
            serial: aw_count,
            id: aw_id,
            addr: aw_addr,
            size: aw_size,
            beats: int'(aw_len) + 1,
            beats_taken: 0,
            lines_taken: 0
        };
        aw_count++;
      end

      // W beats fill bursts in AW order, and a line ends at a slot take
      if (w_valid && w_ready) begin
        entry = w_burst % Open;
        if (!burst[entry].valid || burst[entry].serial != w_burst) begin
          note($sformatf("W beat accepted for burst %0d before its AW", w_burst));
        end else begin
          if (slot_take) begin
            if (int'(slot_burst) != w_burst % NB_IO_BURSTS)
              note($sformatf("line %0d of burst %0d took a slot for burst entry %0d, not %0d",
                             burst[entry].lines_taken, w_burst, slot_burst,
                             w_burst % NB_IO_BURSTS));
            slot_op[slot_id] = '{
                valid: 1'b1,
                serial: w_burst,
                id: burst[entry].id,
                line_index: burst[entry].lines_taken,
                line: beat_line(burst[entry])
            };
            burst[entry].lines_taken++;
          end
          burst[entry].beats_taken++;
          if (burst[entry].beats_taken == burst[entry].beats) w_burst++;
        end
      end else if (slot_take) begin
        note($sformatf("write slot %0d taken without a W beat", slot_id));
      end

      // B ends the oldest open burst of its ID
      if (b_valid && b_ready) begin
        bit found;
        found = 1'b0;
        for (int age = 0; age < Open && !found; age++) begin
          int serial;
          serial = aw_count - Open + age;
          entry  = (serial + Open) % Open;
          if (serial >= 0 && burst[entry].valid && burst[entry].serial == serial &&
              burst[entry].id == b_id) begin
            burst[entry].valid = 1'b0;
            found = 1'b1;
          end
        end
        if (!found) note($sformatf("B for AWID %h with no open burst of that ID", b_id));
      end
    end
  end

  final
    $display(
        "I/O write order: %0d write binds, %0d behind a live earlier line, %0d violations",
        write_binds,
        binds_behind_live,
        violations
    );

endmodule
