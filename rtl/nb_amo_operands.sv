// Operand store of the modify step: an atomic's operation and operands by MSHR
//
// The arbiter hands us the operand row of every MSHR it takes, and we write it
// into the register-file array one cycle later, because the write enable is a
// late P0 result from another unit. The modify slot's load reads the row of
// the MSHR it takes, and the array's output is registered at the end of the
// following cycle, which is the cycle of the MSHR's beat read at the
// earliest. ALU stage 1 then takes the operands from that register.

module nb_amo_operands
  import nb_pkg::*;
  import nb_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation
    input logic                         arb_mod_alloc_p0,
    input logic         [NB_MSHR_W-1:0] arb_mod_alloc_id_p0,
    input nb_amo_args_t                 arb_mod_args_p0,

    // Slot load, one MSHR at most
    input  nb_io_mshr_vec_t load,
    output nb_amo_args_t    operands
);

  localparam int unsigned ArgsW = $bits(nb_amo_args_t);
  localparam int unsigned IndexW = $clog2(NB_MSHRS);

  // Write, one cycle after the allocation
  logic                      write_q;
  logic         [IndexW-1:0] write_id_q;
  nb_amo_args_t              write_args_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= arb_mod_alloc_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_mod_alloc_p0) begin
      write_id_q   <= IndexW'(arb_mod_alloc_id_p0);
      write_args_q <= arb_mod_args_p0;
    end
  end

  // Read address of the loading MSHR
  logic              read_en;
  logic [IndexW-1:0] read_id;

  always_comb begin
    logic [NB_MSHRS-1:0] column;
    for (int b = 0; b < IndexW; b++) begin
      for (int m = 0; m < NB_MSHRS; m++) column[m] = load[m] && ((m >> b) & 1) == 1;
      read_id[b] = |column;
    end
  end

  assign read_en = |load;

  logic [ArgsW-1:0] read_data;

  nb_ram_1r1w #(
      .DEPTH(NB_MSHRS),
      .WIDTH(ArgsW)
  ) u_ram (
      .clk  (clk),
      .re   (read_en),
      .raddr(read_id),
      .rdata(read_data),
      .we   (write_q),
      .waddr(write_id_q),
      .wdata(write_args_q)
  );

  // The array's read register holds its row until the next load, so this
  // register may load every cycle
  always_ff @(posedge clk) begin
    operands <= nb_amo_args_t'(read_data);
  end

endmodule
