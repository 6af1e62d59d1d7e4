// The four data banks, each with its RAM and its operation sequencer

module nb_data_array
  import nb_pkg::*;
  import nb_ecc_pkg::*;
#(
    parameter int unsigned LLC_SETS    = NB_LLC_SETS_FULL,
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Operations from P4
    input  logic         pipe_dat_req_valid_p4[       2],
    input  nb_bank_req_t pipe_dat_req_p4      [       2],
    output logic         dat_arb_credit_ret   [NB_BANKS],

    // Hit beats
    output logic        dat_egr_valid[NB_BANKS],
    output nb_dat_msg_t dat_egr_msg  [NB_BANKS],

    // Beats into line buffers
    output logic      dat_lb_fill_valid[NB_BANKS],
    output nb_lb_wr_t dat_lb_fill      [NB_BANKS],
    input  logic      lb_dat_fill_room [NB_BANKS],

    // Line buffer reads for writes
    output logic         dat_lb_rd_valid      [NB_BANKS],
    input  logic         lb_dat_rd_ready      [NB_BANKS],
    output nb_lb_rd_t    dat_lb_rd            [NB_BANKS],
    input  logic         lb_dat_rdata_valid   [NB_BANKS],
    input  nb_lb_rdata_t lb_dat_rdata         [NB_BANKS],
    output logic         dat_trk_wr_done_valid[NB_BANKS],
    output nb_trk_t      dat_trk_wr_done_id   [NB_BANKS],

    // Error events
    output logic             dat_reg_err_valid   [NB_BANKS],
    output nb_err_evt_t      dat_reg_err         [NB_BANKS],
    output nb_ecc_word_cnt_t dat_reg_err_ce_words[NB_BANKS],
    output nb_ecc_word_cnt_t dat_reg_err_ue_words[NB_BANKS]
);

  localparam int unsigned RAM_DEPTH = LLC_SETS * NB_LLC_WAYS * NB_BEATS / NB_BANKS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  for (genvar b = 0; b < NB_BANKS; b++) begin : g_bank
    logic                     bank_ram_en;
    logic                     bank_ram_we;
    logic [   RAM_ADDR_W-1:0] bank_ram_addr;
    logic [NB_ECC_BEAT_W-1:0] bank_ram_wdata;
    logic [NB_ECC_BEAT_W-1:0] ram_bank_rdata;

    nb_ram_sp_staged #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(NB_ECC_BEAT_W)
    ) u_data_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bank_ram_en),
        .we   (bank_ram_we),
        .addr (bank_ram_addr),
        .wdata(bank_ram_wdata),
        .rdata(ram_bank_rdata)
    );

    nb_data_bank #(
        .LLC_SETS   (LLC_SETS),
        .BANK       (b),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_bank (
        .clk                  (clk),
        .rst_n                (rst_n),
        .pipe_dat_req_valid_p4(pipe_dat_req_valid_p4),
        .pipe_dat_req_p4      (pipe_dat_req_p4),
        .dat_arb_credit_ret   (dat_arb_credit_ret[b]),
        .bank_ram_en          (bank_ram_en),
        .bank_ram_we          (bank_ram_we),
        .bank_ram_addr        (bank_ram_addr),
        .bank_ram_wdata       (bank_ram_wdata),
        .ram_bank_rdata       (ram_bank_rdata),
        .dat_egr_valid        (dat_egr_valid[b]),
        .dat_egr_msg          (dat_egr_msg[b]),
        .dat_lb_fill_valid    (dat_lb_fill_valid[b]),
        .dat_lb_fill          (dat_lb_fill[b]),
        .lb_dat_fill_room     (lb_dat_fill_room[b]),
        .dat_lb_rd_valid      (dat_lb_rd_valid[b]),
        .lb_dat_rd_ready      (lb_dat_rd_ready[b]),
        .dat_lb_rd            (dat_lb_rd[b]),
        .lb_dat_rdata_valid   (lb_dat_rdata_valid[b]),
        .lb_dat_rdata         (lb_dat_rdata[b]),
        .dat_trk_wr_done_valid(dat_trk_wr_done_valid[b]),
        .dat_trk_wr_done_id   (dat_trk_wr_done_id[b]),
        .dat_reg_err_valid    (dat_reg_err_valid[b]),
        .dat_reg_err          (dat_reg_err[b]),
        .dat_reg_err_ce_words (dat_reg_err_ce_words[b]),
        .dat_reg_err_ue_words (dat_reg_err_ue_words[b])
    );
  end

endmodule
