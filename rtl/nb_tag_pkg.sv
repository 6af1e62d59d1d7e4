// Types private to the tag pipeline and its two new output bundles

package nb_tag_pkg;

  import nb_pkg::*;

  localparam int unsigned NB_LLC_WAY_BITS = NB_ENTRY_CHECK_W + NB_LLC_ENTRY_W;
  localparam int unsigned NB_SF_WAY_BITS = NB_ENTRY_CHECK_W + NB_SF_ENTRY_W;
  localparam int unsigned NB_MARK_COPIES = 3;
  localparam int unsigned NB_LLC_ROW_BITS = NB_LLC_WAYS * NB_LLC_WAY_BITS + NB_MARK_COPIES;
  localparam int unsigned NB_SF_ROW_BITS = NB_SF_WAYS * NB_SF_WAY_BITS + NB_MARK_COPIES;

  typedef nb_llc_entry_t [NB_LLC_WAYS-1:0] nb_llc_row_t;
  typedef nb_sf_entry_t [NB_SF_WAYS-1:0] nb_sf_row_t;
  typedef logic [NB_LLC_WAYS-1:0] nb_llc_ways_t;
  typedef logic [NB_SF_WAYS-1:0] nb_sf_ways_t;
  typedef logic [NB_LLC_WAYS-1:0][NB_RRPV_W-1:0] nb_rrpv_row_t;

  // What P3 finds in the two rows
  typedef struct packed {
    logic          llc_hit;
    nb_llc_way_t   llc_way;
    logic          sf_hit;
    nb_sf_way_t    sf_way;
    nb_core_mask_t presence;
    logic          in_presence;
    nb_core_mask_t others;
    logic          owner;
    logic          llc_vic_found;
    logic          llc_vic_invalid;
    nb_llc_way_t   llc_vic_way;
    nb_llc_entry_t llc_vic_entry;
    logic          llc_vic_wait;
    nb_rrpv_row_t  llc_aged_rrpv;
    logic          llc_own_found;
    nb_llc_way_t   llc_own_way;
    nb_llc_entry_t llc_own_entry;
    logic          llc_own_wait;
    nb_rrpv_row_t  llc_own_aged_rrpv;
    logic          sf_vic_found;
    logic          sf_vic_invalid;
    nb_sf_way_t    sf_vic_way;
    logic          sf_vic_llc_hit;
    nb_llc_way_t   sf_vic_llc_way;
    logic sample;
  } nb_tag_look_t;

  // Per-pass error counts for the error counters and damaged-mark status
  typedef struct packed {
    logic [4:0] tag_ce;
    logic [4:0] tag_ue;
    logic [3:0] sf_ce;
    logic [3:0] sf_ue;
    logic       llc_mark_set;
    logic       sf_mark_set;
  } nb_tag_err_cnt_t;

  // One event per pass for the learning counters and class statistics
  typedef struct packed {
    logic         read_hit;
    logic         evict;
    logic         dead_hint;
    logic         bypass;
    logic         alloc;
    nb_core_t     core;
    nb_class_e    cls;
    nb_class_e    alloc_cls;
    logic sample;
  } nb_lrn_evt_t;

endpackage
