// Registered allocation views of the MSHR and WBB pools
//
// Every view is computed from the pools as they will be after this cycle's
// takes and frees and then registered, so an allocator that reads a view
// never sees a tracker that was taken in the cycle before. Counts move by the
// events of the cycle rather than by a population count.

module nb_trk_alloc
  import nb_pkg::*;
  import nb_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // MSHR pool
    input nb_mshr_vec_t        mshr_busy,
    input nb_mshr_vec_t        mshr_take,
    input nb_mshr_vec_t        mshr_free,
    input logic          [1:0] mshr_free_count,
    input nb_mshr_vec_t        mshr_of_core,
    input nb_core_t            mshr_core      [NB_MSHRS],
    input nb_core_mask_t       take_core,

    // WBB pool
    input  nb_wbb_vec_t   wbb_busy,
    input  nb_wbb_vec_t   wbb_take,
    input  nb_wbb_vec_t   wbb_free,
    input  logic [1:0]    wbb_take_count,
    input  logic [1:0]    wbb_free_count,

    output logic          [6:0] mshr_free_cnt,
    output nb_core_mask_t       core_busy,
    output logic                ing_avail,
    output nb_trk_t             ing_id,
    output logic                spare_avail,
    output nb_trk_t             spare_id
);

  localparam int unsigned WbbCntW = $clog2(NB_WBBS + 1);
  localparam int unsigned WbbIdxW = $clog2(NB_WBBS);

  nb_mshr_vec_t                mshr_keep;
  nb_core_mask_t               core_busy_d;
  logic          [        6:0] mshr_cnt_d;
  nb_wbb_vec_t                 wbb_free_d;
  nb_wbb_vec_t                 wbb_free_rev;
  nb_wbb_vec_t                 lowest;
  nb_wbb_vec_t                 highest_rev;
  logic                        lowest_any;
  logic                        highest_any;
  logic          [WbbCntW-1:0] wbb_cnt_q;
  logic          [WbbCntW-1:0] wbb_cnt_d;
  logic          [WbbIdxW-1:0] lowest_index;
  logic          [WbbIdxW-1:0] highest_index;

  // MSHR count and per-core occupancy
  assign mshr_cnt_d = mshr_free_cnt - 7'(|mshr_take) + 7'(mshr_free_count);
  assign mshr_keep  = mshr_busy & ~mshr_free;

  // The MSHRs of core c are found from the bit planes of the core IDs
  nb_mshr_vec_t core_plane[NB_CORE_W];

  always_comb begin
    for (int m = 0; m < NB_MSHRS; m++) begin
      for (int j = 0; j < NB_CORE_W; j++) core_plane[j][m] = mshr_core[m][j];
    end
    for (int c = 0; c < NB_CORES; c++) begin
      nb_mshr_vec_t match;
      match = mshr_keep & mshr_of_core;
      for (int j = 0; j < NB_CORE_W; j++) begin
        match = match & (((c >> j) & 1) == 1 ? core_plane[j] : ~core_plane[j]);
      end
      core_busy_d[c] = (|match) || take_core[c];
    end
  end

  // WBB count, lowest and highest free after this cycle
  assign wbb_cnt_d  = wbb_cnt_q - WbbCntW'(wbb_take_count) + WbbCntW'(wbb_free_count);
  assign wbb_free_d = (~wbb_busy & ~wbb_take) | wbb_free;

  nb_trk_find_first #(
      .N(NB_WBBS)
  ) u_lowest (
      .bits (wbb_free_d),
      .first(lowest),
      .any  (lowest_any)
  );

  always_comb begin
    for (int w = 0; w < NB_WBBS; w++) wbb_free_rev[w] = wbb_free_d[NB_WBBS-1-w];
  end

  nb_trk_find_first #(
      .N(NB_WBBS)
  ) u_highest (
      .bits (wbb_free_rev),
      .first(highest_rev),
      .any  (highest_any)
  );

  // WBB index bit b is set for the WBBs in IndexMasks[b]
  function automatic logic [WbbIdxW-1:0][NB_WBBS-1:0] index_masks();
    logic [WbbIdxW-1:0][NB_WBBS-1:0] masks;
    for (int b = 0; b < WbbIdxW; b++) begin
      for (int w = 0; w < NB_WBBS; w++) masks[b][w] = ((w >> b) & 1) == 1;
    end
    return masks;
  endfunction

  localparam logic [WbbIdxW-1:0][NB_WBBS-1:0] IndexMasks = index_masks();

  always_comb begin
    nb_wbb_vec_t highest;
    for (int w = 0; w < NB_WBBS; w++) highest[w] = highest_rev[NB_WBBS-1-w];
    for (int b = 0; b < WbbIdxW; b++) begin
      lowest_index[b]  = |(lowest & IndexMasks[b]);
      highest_index[b] = |(highest & IndexMasks[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_free_cnt <= 7'(NB_MSHRS);
      core_busy     <= '0;
      wbb_cnt_q     <= WbbCntW'(NB_WBBS);
      ing_avail     <= 1'b1;
      ing_id        <= nb_trk_t'(NB_MSHRS);
      spare_avail   <= 1'b1;
      spare_id      <= nb_trk_t'(NB_TRACKERS - 1);
    end else begin
      mshr_free_cnt <= mshr_cnt_d;
      core_busy     <= core_busy_d;
      wbb_cnt_q     <= wbb_cnt_d;
      ing_avail     <= lowest_any && wbb_cnt_d > WbbCntW'(NB_WBB_RESERVE);
      ing_id        <= nb_trk_t'(NB_MSHRS) + nb_trk_t'(lowest_index);
      spare_avail   <= highest_any;
      spare_id      <= nb_trk_t'(NB_MSHRS) + nb_trk_t'(highest_index);
    end
  end

endmodule
