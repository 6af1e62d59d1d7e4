// Types of the I/O port, the modify step and the atomic ALU

package nb_io_pkg;

  import nb_pkg::*;

  // I/O line operations hold one slot each. The slot count bounds IO_CAP.
  localparam int unsigned NB_IO_SLOTS = 32;
  localparam int unsigned NB_IO_SLOT_W = 5;
  localparam int unsigned NB_IO_BURSTS = 4;
  localparam int unsigned NB_IO_BURST_W = 2;
  localparam int unsigned NB_LINE_BYTES = 64;
  localparam int unsigned NB_AMO_ALU_STAGES = 3;

  localparam logic [1:0] NB_AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] NB_AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] NB_AXI_RESP_SLVERR = 2'b10;

  typedef logic [NB_IO_SLOT_W-1:0] nb_io_slot_t;
  typedef logic [NB_IO_SLOTS-1:0] nb_io_slot_vec_t;
  typedef logic [NB_MSHRS-1:0] nb_io_mshr_vec_t;

  // Written bytes of one I/O write line, kept per slot until the merge
  typedef struct packed {
    logic [NB_BEATS-1:0][NB_STRB_W-1:0] strb;
    logic [NB_BEATS-1:0][NB_DATA_W-1:0] data;
  } nb_io_wline_t;

  // One line operation offered to the issue arbiter
  typedef struct packed {
    nb_pipe_opcode_e op;
    nb_line_addr_t   line;
    nb_part_t        part;
    logic            stash;
    logic            full;
    nb_io_slot_t     slot;
  } nb_io_op_t;

  // An I/O record has no L2 transaction, so its txn field carries the slot
  // and whether the write covers the whole line
  function automatic nb_txn_t nb_io_txn(logic full, nb_io_slot_t slot);
    return {full, slot};
  endfunction

  function automatic nb_io_slot_t nb_io_txn_slot(nb_txn_t txn);
    return txn[NB_IO_SLOT_W-1:0];
  endfunction

  function automatic logic nb_io_txn_full(nb_txn_t txn);
    return txn[NB_TXN_W-1];
  endfunction

  // Work of the modify step for one MSHR
  typedef enum logic {
    NB_MOD_ATOMIC = 1'b0,
    NB_MOD_MERGE  = 1'b1
  } nb_mod_kind_e;

  typedef struct packed {
    nb_mod_kind_e kind;
    logic         full;
    logic         force_poison;
    logic         beat;
    nb_io_slot_t  slot;
  } nb_mod_ctl_t;

  // Operands of one atomic, as the ALU sees them
  typedef struct packed {
    nb_amo_op_e  op;
    logic        dword;
    logic [4:0]  offset;
    logic [63:0] operand;
    logic [63:0] compare;
  } nb_amo_args_t;

  // A misaligned atomic is answered with an error and does nothing else
  function automatic logic nb_amo_misaligned(logic dword, logic [NB_LINE_OFFSET_W-1:0] offset);
    return dword ? (offset[2:0] != 3'd0) : (offset[1:0] != 2'd0);
  endfunction

  function automatic logic nb_amo_reserved(nb_amo_op_e op);
    return op > NB_AMO_UMAX;
  endfunction

endpackage
