// The register map after reset: every register reads its reset value, every
// writable field takes a written value (clamped where the map says so) and
// honours the byte strobes, read-only registers ignore writes, and every
// unmapped or misaligned address answers PSLVERR with a read of zero.

int register_mismatches = 0;

// Every mismatch is printed, so one run lists them all
function automatic void reg_expect(input bit condition, input string what);
  if (condition) return;
  register_mismatches++;
  $display("register mismatch: %s", what);
endfunction

task automatic top_registers();
  nb_ref_features_pkg::reg_def_t regs[$];
  logic [31:0] value;
  logic slverr;
  int mapped;
  int unmapped;

  wait_init();
  nb_ref_features_pkg::reg_map(LLC_SETS, regs);

  // Reset values
  foreach (regs[i]) begin
    u_apb.apb_access(1'b0, regs[i].address, 32'd0, 4'd0, value, slverr);
    reg_expect(!slverr, $sformatf("%s (%h) answered PSLVERR on a read", regs[i].name,
                                regs[i].address));
    reg_expect(value == regs[i].reset_value, $sformatf("%s (%h) reads %h after reset, expected %h",
                                                     regs[i].name, regs[i].address, value,
                                                     regs[i].reset_value));
  end

  // Writable fields: ones, zeros, one byte at a time, then the reset value
  foreach (regs[i]) begin
    nb_ref_features_pkg::reg_def_t r;
    logic [31:0] expected;
    r = regs[i];
    case (r.access)
      nb_ref_features_pkg::REG_RW: begin
        for (int k = 0; k < 3; k++) begin
          logic [31:0] pattern;
          pattern = k == 0 ? 32'hFFFF_FFFF : (k == 1 ? 32'h0 : 32'hA5A5_5A5A);
          u_apb.apb_access(1'b1, r.address, pattern, 4'hF, value, slverr);
          reg_expect(!slverr, $sformatf("%s answered PSLVERR on a write", r.name));
          u_apb.apb_access(1'b0, r.address, 32'd0, 4'd0, value, slverr);
          expected = nb_ref_features_pkg::reg_after_write(r, pattern);
          reg_expect(value == expected, $sformatf("%s: wrote %h, read %h, expected %h", r.name,
                                                pattern, value, expected));
        end
        // Byte strobes: write ones through one byte over a zero value
        u_apb.apb_access(1'b1, r.address, 32'h0, 4'hF, value, slverr);
        for (int lane = 0; lane < 4; lane++) begin
          logic [31:0] previous;
          u_apb.apb_access(1'b0, r.address, 32'd0, 4'd0, previous, slverr);
          u_apb.apb_access(1'b1, r.address, 32'hFFFF_FFFF, 4'(1 << lane), value, slverr);
          u_apb.apb_access(1'b0, r.address, 32'd0, 4'd0, value, slverr);
          expected = nb_ref_features_pkg::reg_after_write(
              r, (previous & ~(32'hFF << (8 * lane))) | (32'hFF << (8 * lane)));
          reg_expect(value == expected, $sformatf("%s: strobe %b gave %h, expected %h", r.name,
                                                4'(1 << lane), value, expected));
        end
        u_apb.apb_access(1'b1, r.address, r.reset_value, 4'hF, value, slverr);
        u_apb.apb_access(1'b0, r.address, 32'd0, 4'd0, value, slverr);
        reg_expect(value == r.reset_value, $sformatf("%s does not return to its reset value", r.name));
      end
      nb_ref_features_pkg::REG_RO: begin
        // Status, configuration and counters ignore writes without an error
        u_apb.apb_access(1'b1, r.address, ~r.reset_value, 4'hF, value, slverr);
        reg_expect(!slverr, $sformatf("%s answered PSLVERR on a write to a read-only register",
                                    r.name));
        u_apb.apb_access(1'b0, r.address, 32'd0, 4'd0, value, slverr);
        reg_expect(value == r.reset_value, $sformatf("%s changed to %h on a write", r.name, value));
      end
      nb_ref_features_pkg::REG_W1C: begin
        u_apb.apb_access(1'b1, r.address, 32'hFFFF_FFFF, 4'hF, value, slverr);
        u_apb.apb_access(1'b0, r.address, 32'd0, 4'd0, value, slverr);
        reg_expect(!slverr && value == 32'd0, $sformatf("%s reads %h after a write of ones", r.name,
                                                      value));
      end
      default: begin
        // Commands with no effect on an idle, empty slice: clears, and a
        // maintenance write with a reserved opcode, which is rejected
        if (r.address == NB_MAINT_CMD) begin
          u_apb.apb_access(1'b1, r.address, 32'h0000_0007, 4'hF, value, slverr);
          reg_expect(!slverr, "NB_MAINT_CMD answered PSLVERR");
          reg_read(NB_STATUS, value);
          reg_expect(value[STATUS_MAINT_REJECTED], "a reserved maintenance opcode was not rejected");
        end else begin
          u_apb.apb_access(1'b1, r.address, 32'h0000_0001, 4'hF, value, slverr);
          reg_expect(!slverr, $sformatf("%s answered PSLVERR on a write", r.name));
        end
        u_apb.apb_access(1'b0, r.address, 32'd0, 4'd0, value, slverr);
        reg_expect(!slverr && value == 32'd0, $sformatf("write-only %s reads %h", r.name, value));
      end
    endcase
  end

  // Every other word answers PSLVERR, reads zero and ignores writes
  mapped = 0;
  unmapped = 0;
  for (int address = 0; address < 4096; address += 4) begin
    if (nb_ref_features_pkg::reg_index(regs, 12'(address)) >= 0) begin
      mapped++;
      continue;
    end
    unmapped++;
    u_apb.apb_access(1'b1, 12'(address), 32'hFFFF_FFFF, 4'hF, value, slverr);
    reg_expect(slverr, $sformatf("write to unmapped address %h answered no PSLVERR", address));
    u_apb.apb_access(1'b0, 12'(address), 32'd0, 4'd0, value, slverr);
    reg_expect(slverr && value == 32'd0, $sformatf(
             "read of unmapped address %h gave %h, PSLVERR %0d", address, value, slverr));
  end

  // Misaligned addresses of mapped registers
  u_apb.check_alignment = 1'b0;
  for (int offset = 1; offset < 4; offset++) begin
    u_apb.apb_access(1'b0, 12'(12'h000 + offset), 32'd0, 4'd0, value, slverr);
    reg_expect(slverr && value == 32'd0, $sformatf("misaligned read at %h gave %h, PSLVERR %0d",
                                                 offset, value, slverr));
    u_apb.apb_access(1'b1, 12'(12'h018 + offset), 32'hFFFF_FFFF, 4'hF, value, slverr);
    reg_expect(slverr, $sformatf("misaligned write at %h answered no PSLVERR", 12'h018 + offset));
  end
  u_apb.check_alignment = 1'b1;

  // Nothing above may have changed a register
  foreach (regs[i]) begin
    if (regs[i].address == NB_STATUS || regs[i].address == NB_IRQ_STATUS) continue;
    reg_read(regs[i].address, value);
    reg_expect(value == regs[i].reset_value, $sformatf(
             "%s reads %h after the unmapped and misaligned accesses, expected %h", regs[i].name,
             value, regs[i].reset_value));
  end
  $display("registers: %0d mapped and %0d unmapped words checked", mapped, unmapped);
  reg_expect(mapped == regs.size(), "register map and address sweep disagree");
  if (register_mismatches != 0)
    tb_fail($sformatf("%0d register mismatches, the first printed above", register_mismatches));
endtask

`NB_TOP_TEST(top_registers)
