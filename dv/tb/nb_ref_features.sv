// Reference behaviour of atomics, I/O bursts, partitions and the register map

package nb_ref_features_pkg;
  import nb_pkg::*;

  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned WINDOW_BYTES = NB_DATA_W / 8;

  typedef logic [8*LINE_BYTES-1:0] line_bytes_t;
  typedef logic [LINE_BYTES-1:0] line_strb_t;

  // ---------------------------------------------------------------------------
  // Atomics
  // ---------------------------------------------------------------------------

  function automatic bit amo_misaligned(input nb_addr_t address, input logic dword);
    return dword ? address[2:0] != 3'd0 : address[1:0] != 2'd0;
  endfunction

  // New value of the word, zero-extended for 32 bits
  function automatic logic [63:0] amo_new_value(input nb_amo_op_e op, input logic dword,
                                                input logic [63:0] old, input logic [63:0] operand,
                                                input logic [63:0] compare);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] result;
    bit a_less_signed;
    bit a_less_unsigned;

    a = dword ? old : {32'd0, old[31:0]};
    b = dword ? operand : {32'd0, operand[31:0]};
    c = dword ? compare : {32'd0, compare[31:0]};
    if (dword) begin
      a_less_signed   = $signed(a) < $signed(b);
      a_less_unsigned = a < b;
    end else begin
      a_less_signed   = $signed(a[31:0]) < $signed(b[31:0]);
      a_less_unsigned = a[31:0] < b[31:0];
    end

    case (op)
      NB_AMO_ADD:  result = a + b;
      NB_AMO_SWAP: result = b;
      NB_AMO_CAS:  result = (a == c) ? b : a;
      NB_AMO_SMIN: result = a_less_signed ? a : b;
      NB_AMO_SMAX: result = a_less_signed ? b : a;
      NB_AMO_UMIN: result = a_less_unsigned ? a : b;
      default:     result = a_less_unsigned ? b : a;
    endcase
    return dword ? result : {32'd0, result[31:0]};
  endfunction

  // The aligned word at a byte address of a line, little-endian
  function automatic logic [63:0] line_word(input line_bytes_t line, input nb_addr_t address,
                                            input logic dword);
    int offset;
    offset = int'(address[5:0]);
    if (dword) return line[8*offset+:64];
    return {32'd0, line[8*offset+:32]};
  endfunction

  function automatic line_bytes_t amo_apply(input line_bytes_t line, input nb_addr_t address,
                                            input nb_amo_op_e op, input logic dword,
                                            input logic [63:0] operand,
                                            input logic [63:0] compare);
    logic [63:0] result;
    int offset;
    offset = int'(address[5:0]);
    result = amo_new_value(op, dword, line_word(line, address, dword), operand, compare);
    if (dword) line[8*offset+:64] = result;
    else line[8*offset+:32] = result[31:0];
    return line;
  endfunction

  // ---------------------------------------------------------------------------
  // I/O bursts
  // ---------------------------------------------------------------------------

  // One line operation of a burst: the bytes it writes and their values
  typedef struct {
    nb_line_addr_t line;
    line_bytes_t   data;
    line_strb_t    strb;
    int            first_beat;
    int            last_beat;
  } io_line_op_t;

  // Address of beat i of an INCR burst
  function automatic nb_addr_t io_beat_address(input nb_addr_t address, input int size,
                                               input int beat);
    nb_addr_t aligned;
    if (beat == 0) return address;
    aligned = address & ~((nb_addr_t'(1) << size) - 1);
    return aligned + (nb_addr_t'(beat) << size);
  endfunction

  // Splits an INCR write burst given as beats into its line operations. A
  // beat covers the 32-byte window that holds its address.
  function automatic void io_split_write(input nb_addr_t address, input int size,
                                         input nb_data_t beat_data[$],
                                         input logic [NB_STRB_W-1:0] beat_strb[$],
                                         output io_line_op_t ops[$]);
    ops.delete();
    foreach (beat_data[i]) begin
      nb_addr_t beat_address;
      nb_line_addr_t line;
      int window;
      beat_address = io_beat_address(address, size, i);
      line = beat_address[NB_ADDR_W-1:6];
      window = int'(beat_address[5]);
      if (ops.size() == 0 || ops[$].line != line) begin
        io_line_op_t op;
        op.line = line;
        op.data = '0;
        op.strb = '0;
        op.first_beat = i;
        op.last_beat = i;
        ops.push_back(op);
      end
      ops[$].last_beat = i;
      for (int lane = 0; lane < int'(WINDOW_BYTES); lane++) begin
        if (beat_strb[i][lane]) begin
          ops[$].data[8*(32*window+lane)+:8] = beat_data[i][8*lane+:8];
          ops[$].strb[32*window+lane] = 1'b1;
        end
      end
    end
  endfunction

  // Bytes of a byte-addressed payload as the BFM lays them out, one line op
  // per line the payload touches
  function automatic void io_payload_ops(input nb_addr_t address, input logic [7:0] payload[$],
                                         output io_line_op_t ops[$]);
    ops.delete();
    foreach (payload[i]) begin
      nb_addr_t byte_address;
      nb_line_addr_t line;
      byte_address = address + nb_addr_t'(i);
      line = byte_address[NB_ADDR_W-1:6];
      if (ops.size() == 0 || ops[$].line != line) begin
        io_line_op_t op;
        op.line = line;
        op.data = '0;
        op.strb = '0;
        op.first_beat = 0;
        op.last_beat = 0;
        ops.push_back(op);
      end
      ops[$].data[8*int'(byte_address[5:0])+:8] = payload[i];
      ops[$].strb[int'(byte_address[5:0])] = 1'b1;
    end
  endfunction

  function automatic line_bytes_t io_merge(input line_bytes_t old, input io_line_op_t op);
    for (int b = 0; b < int'(LINE_BYTES); b++) if (op.strb[b]) old[8*b+:8] = op.data[8*b+:8];
    return old;
  endfunction

  // A beat whose 32 bytes are all written loses its poison; any other keeps it
  function automatic logic [1:0] io_poison_after(input logic [1:0] old_poison,
                                                 input line_strb_t strb);
    logic [1:0] poison;
    poison = old_poison;
    if (&strb[31:0]) poison[0] = 1'b0;
    if (&strb[63:32]) poison[1] = 1'b0;
    return poison;
  endfunction

  // ---------------------------------------------------------------------------
  // Partitions
  // ---------------------------------------------------------------------------

  // Whether an allocation of a line of p may take a way under a mask and limit.
  // occupancy is p's count just before the allocation and victim_part the
  // partition of the line it replaced (-1 for an invalid way).
  function automatic bit part_allocation_legal(input int way, input int victim_part, input int p,
                                               input logic [15:0] mask, input int occupancy,
                                               input int limit);
    if (!mask[way]) return 1'b0;
    if (occupancy < limit) return 1'b1;
    return victim_part == p;
  endfunction

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  typedef enum int {
    REG_RO,
    REG_RW,
    REG_WO,
    REG_W1C
  } reg_access_e;

  // One register: reset value, the bits a write can change and, for clamped
  // fields, the range of each field
  typedef struct {
    logic [11:0] address;
    string       name;
    reg_access_e access;
    logic [31:0] reset_value;
    logic [31:0] writable;
    bit          volatile_value;
  } reg_def_t;

  function automatic reg_def_t reg_def(input logic [11:0] address, input string name,
                                       input reg_access_e access, input logic [31:0] reset_value,
                                       input logic [31:0] writable, input bit volatile_value = 1'b0);
    reg_def_t r;
    r.address = address;
    r.name = name;
    r.access = access;
    r.reset_value = reset_value;
    r.writable = writable;
    r.volatile_value = volatile_value;
    return r;
  endfunction

  // Every register of the map, with its value after reset and the end of the
  // initialization walk
  function automatic void reg_map(input int llc_sets, output reg_def_t regs[$]);
    regs.delete();
    regs.push_back(reg_def(12'h000, "NB_ID", REG_RO, 32'h4E42_4C43, '0));
    regs.push_back(reg_def(12'h004, "NB_VERSION", REG_RO, 32'h0001_0000, '0));
    regs.push_back(reg_def(12'h008, "NB_CONFIG0", REG_RO, {8'd12, 8'd16, 16'(llc_sets)}, '0));
    regs.push_back(reg_def(12'h00C, "NB_CONFIG1", REG_RO, {8'd32, 8'd48, 16'(2 * llc_sets)}, '0));
    regs.push_back(reg_def(12'h010, "NB_STATUS", REG_RO, 32'h0000_0001, '0));
    regs.push_back(reg_def(12'h014, "NB_IRQ_STATUS", REG_W1C, 32'h0, '0));
    regs.push_back(reg_def(12'h018, "NB_IRQ_ENABLE", REG_RW, 32'h0, 32'h0000_077F));

    regs.push_back(reg_def(12'h100, "NB_LEARN_CTRL", REG_RW, 32'h0000_0030, 32'h0000_00F1));
    regs.push_back(reg_def(12'h104, "NB_VERDICT_LO", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h108, "NB_VERDICT_HI", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h10C, "NB_VERDICT_COUNT", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h110, "NB_STATS_CTRL", REG_WO, 32'h0, '0));
    for (int k = 0; k < 5; k++) begin
      regs.push_back(reg_def(12'(12'h140 + 16 * k), $sformatf("NB_CLASS_HITS(%0d)", k), REG_RO,
                             32'h0, '0));
      regs.push_back(reg_def(12'(12'h144 + 16 * k), $sformatf("NB_CLASS_ALLOCS(%0d)", k), REG_RO,
                             32'h0, '0));
      regs.push_back(reg_def(12'(12'h148 + 16 * k), $sformatf("NB_CLASS_BYPASSES(%0d)", k),
                             REG_RO, 32'h0, '0));
      regs.push_back(reg_def(12'(12'h14C + 16 * k), $sformatf("NB_CLASS_DEAD_HINTS(%0d)", k),
                             REG_RO, 32'h0, '0));
    end

    regs.push_back(reg_def(12'h200, "NB_ERR_DATA_CE", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h204, "NB_ERR_DATA_UE", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h208, "NB_ERR_TAG_CE", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h20C, "NB_ERR_TAG_UE", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h210, "NB_ERR_SF_CE", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h214, "NB_ERR_SF_UE", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h218, "NB_ERR_AXI_READ", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h21C, "NB_ERR_AXI_WRITE", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h220, "NB_ERR_PROTOCOL", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h224, "NB_ERR_IO", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h230, "NB_ERR_CTRL", REG_WO, 32'h0, '0));
    regs.push_back(reg_def(12'h234, "NB_ERR_FIRST_INFO", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h238, "NB_ERR_FIRST_ADDR_LO", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h23C, "NB_ERR_FIRST_ADDR_HI", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h240, "NB_DAMAGE_STATUS", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h244, "NB_DAMAGE_COUNT", REG_RO, 32'h0, '0));
    regs.push_back(reg_def(12'h248, "NB_DAMAGE_CTRL", REG_WO, 32'h0, '0));

    regs.push_back(reg_def(12'h300, "NB_MEM_CAPS", REG_RW, 32'h0000_3030, 32'h0000_3F3F));
    regs.push_back(reg_def(12'h304, "NB_MSHR_CAPS", REG_RW, 32'h0000_0408, 32'h0000_3F3F));
    regs.push_back(reg_def(12'h308, "NB_SCRUB_CTRL", REG_RW, 32'h0400_0000, 32'hFFFF_0001));

    regs.push_back(reg_def(12'h400, "NB_MAINT_CMD", REG_WO, 32'h0, '0));
    regs.push_back(reg_def(12'h404, "NB_MAINT_START_LO", REG_RW, 32'h0, 32'hFFFF_FFC0));
    regs.push_back(reg_def(12'h408, "NB_MAINT_START_HI", REG_RW, 32'h0, 32'h0000_FFFF));
    regs.push_back(reg_def(12'h40C, "NB_MAINT_END_LO", REG_RW, 32'h0, 32'hFFFF_FFC0));
    regs.push_back(reg_def(12'h410, "NB_MAINT_END_HI", REG_RW, 32'h0, 32'h0000_FFFF));
    regs.push_back(reg_def(12'h414, "NB_MAINT_SETWAY", REG_RW, 32'h0, 32'h000F_07FF));

    for (int p = 0; p < NB_PARTS; p++) begin
      regs.push_back(reg_def(12'(12'h500 + 16 * p), $sformatf("NB_PART_WAYMASK(%0d)", p), REG_RW,
                             32'h0000_FFFF, 32'h0000_FFFF));
      regs.push_back(reg_def(12'(12'h504 + 16 * p), $sformatf("NB_PART_LIMIT(%0d)", p), REG_RW,
                             32'h0000_FFFF, 32'h0000_FFFF));
      regs.push_back(reg_def(12'(12'h508 + 16 * p), $sformatf("NB_PART_OCCUPANCY(%0d)", p), REG_RO,
                             32'h0, '0));
    end

    for (int c = 0; c < NB_CORES; c++) begin
      regs.push_back(reg_def(12'(12'h600 + 16 * c), $sformatf("NB_LEARN_L(%0d)", c), REG_RO, 32'h0,
                             '0));
      regs.push_back(reg_def(12'(12'h604 + 16 * c), $sformatf("NB_LEARN_E(%0d)", c), REG_RO, 32'h0,
                             '0));
      regs.push_back(reg_def(12'(12'h608 + 16 * c), $sformatf("NB_LEARN_E4(%0d)", c), REG_RO,
                             32'h0, '0));
    end
  endfunction

  function automatic int reg_index(input reg_def_t regs[$], input logic [11:0] address);
    foreach (regs[i]) if (regs[i].address == address) return i;
    return -1;
  endfunction

  function automatic logic [31:0] clamp_field(input logic [31:0] value, input int low_bit,
                                              input int width, input int low, input int high);
    int field;
    field = int'((value >> low_bit) & ((32'd1 << width) - 1));
    if (field < low) field = low;
    if (field > high) field = high;
    value &= ~(((32'd1 << width) - 1) << low_bit);
    return value | (32'(field) << low_bit);
  endfunction

  // Value a read returns after a full-strobe write to an RW register, with
  // the clamped fields of the map applied
  function automatic logic [31:0] reg_after_write(input reg_def_t r, input logic [31:0] data);
    logic [31:0] value;
    value = data & r.writable;
    case (r.address)
      12'h100: value = clamp_field(value, 4, 4, 0, 8);
      12'h300: begin
        value = clamp_field(value, 0, 6, 1, 48);
        value = clamp_field(value, 8, 6, 1, 48);
      end
      12'h304: begin
        value = clamp_field(value, 0, 6, 1, 32);
        value = clamp_field(value, 8, 6, 1, 32);
      end
      12'h308: value = clamp_field(value, 16, 16, 16, 65535);
      default: ;
    endcase
    return value;
  endfunction

endpackage
