// Types shared by the partition, maintenance and scrub units and the pipe

package nb_maint_pkg;

  import nb_pkg::*;

  typedef logic [NB_PARTS-1:0] nb_part_mask_t;
  typedef logic [NB_LLC_WAYS-1:0] nb_way_mask_t;
  typedef logic [15:0] nb_part_count_t;

  // Maintenance commands as written to NB_MAINT_CMD
  typedef enum logic [2:0] {
    NB_CMD_NONE              = 3'd0,
    NB_CMD_RANGE_CLEAN       = 3'd1,
    NB_CMD_RANGE_CLEAN_INVAL = 3'd2,
    NB_CMD_SETWAY_CLEAN      = 3'd3,
    NB_CMD_SETWAY_CLEAN_INVAL= 3'd4,
    NB_CMD_FULL_FLUSH        = 3'd5
  } nb_maint_cmd_e;

  typedef struct packed {
    nb_maint_cmd_e op;
    nb_line_addr_t start;
    nb_line_addr_t last;
    nb_llc_set_t   set;
    nb_llc_way_t   way;
  } nb_maint_cmd_t;

  // One candidate pass of the maintenance engine or the scrubber at P0
  typedef struct packed {
    nb_pipe_opcode_e op;
    nb_maint_kind_e  kind;
    nb_line_addr_t   line;
    nb_llc_way_t     way;
    logic            inval;
    logic            spare;
  } nb_maint_pass_t;

  // What P4 tells the engine about a set/way pass, or the scrubber about a
  // scrub pass. The index is the LLC set of a way pass or the SF set of a
  // probe.
  typedef struct packed {
    logic                              scrub;
    nb_maint_kind_e                    kind;
    logic                              busy;
    nb_sf_set_t                        index;
    nb_llc_way_t                       way;
    logic [NB_SF_WAYS-1:0]             sf_valid;
    logic [NB_SF_WAYS-1:0]             sf_busy;
    logic [NB_SF_WAYS-1:0][NB_LINE_ADDR_W-1:0] sf_line;
  } nb_maint_p4_t;

  // Ways an LLC walk found busy and will come back to
  localparam int unsigned NB_MAINT_DEFER = 8;

  typedef struct packed {
    logic        valid;
    nb_llc_way_t way;
    nb_llc_set_t set;
  } nb_maint_defer_t;

  typedef nb_maint_defer_t [NB_MAINT_DEFER-1:0] nb_maint_defer_list_t;

  // Occupancy change of one pass: at most one line enters and one leaves
  typedef struct packed {
    logic     inc;
    nb_part_t inc_part;
    logic     dec;
    nb_part_t dec_part;
  } nb_occ_evt_t;

endpackage
