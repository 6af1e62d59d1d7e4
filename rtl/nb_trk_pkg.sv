// Local types and helpers of the tracker file

package nb_trk_pkg;

  import nb_pkg::*;

  // Completion reports from the line buffer, one per array
  localparam int unsigned NB_LB_ARRAYS = 3;

  typedef logic [NB_TRACKERS-1:0] nb_trk_vec_t;
  typedef logic [NB_MSHRS-1:0] nb_mshr_vec_t;
  typedef logic [NB_WBBS-1:0] nb_wbb_vec_t;

  // Record fields that only an MSHR keeps in flops. The rest of an MSHR's
  // payload is in the request store and the operand store.
  typedef struct packed {
    logic     of_core;
    logic     amo_beat;
    nb_core_t cleanup_core;
  } nb_trk_mshr_view_t;

  // Record fields that only a WBB keeps
  typedef struct packed {
    nb_part_t  part;
    nb_class_e cls;
    logic      dead;
    logic      dirty;
    logic      maint;
  } nb_trk_wbb_view_t;

  // Row of the request store, one per MSHR
  typedef struct packed {
    nb_part_t part;
    logic     stash;
    logic     maint_inval;
    logic     amo_reserved;
    logic     amo_misaligned;
  } nb_trk_req_t;

  // Tracker IDs whose bit b is set, one mask per ID bit
  function automatic logic [NB_TRK_W-1:0][NB_TRACKERS-1:0] nb_trk_id_masks();
    logic [NB_TRK_W-1:0][NB_TRACKERS-1:0] masks;
    for (int b = 0; b < NB_TRK_W; b++) begin
      for (int t = 0; t < NB_TRACKERS; t++) masks[b][t] = ((t >> b) & 1) == 1;
    end
    return masks;
  endfunction

  localparam logic [NB_TRK_W-1:0][NB_TRACKERS-1:0] NB_TRK_ID_MASKS = nb_trk_id_masks();

  // One-hot decode of a tracker ID, built from two partial decodes
  function automatic nb_trk_vec_t nb_trk_decode(logic valid, nb_trk_t id);
    localparam int unsigned Groups = (NB_TRACKERS + 7) / 8;
    logic [  Groups-1:0] high;
    logic [         7:0] low;
    logic [Groups*8-1:0] vec;
    for (int h = 0; h < Groups; h++) high[h] = valid && (id[NB_TRK_W-1:3] == 4'(h));
    for (int l = 0; l < 8; l++) low[l] = (id[2:0] == 3'(l));
    for (int h = 0; h < Groups; h++) vec[h*8+:8] = low & {8{high[h]}};
    return nb_trk_vec_t'(vec);
  endfunction

  // Index of a one-hot tracker vector, one OR tree per bit
  function automatic nb_trk_t nb_trk_encode(nb_trk_vec_t onehot);
    nb_trk_t id;
    for (int b = 0; b < NB_TRK_W; b++) id[b] = |(onehot & NB_TRK_ID_MASKS[b]);
    return id;
  endfunction

  function automatic logic [NB_CORE_W-1:0] nb_core_encode(nb_core_mask_t onehot);
    logic          [NB_CORE_W-1:0] core;
    nb_core_mask_t                 column;
    for (int b = 0; b < NB_CORE_W; b++) begin
      for (int c = 0; c < NB_CORES; c++) column[c] = onehot[c] && ((c >> b) & 1) == 1;
      core[b] = |column;
    end
    return core;
  endfunction

  function automatic nb_core_mask_t nb_core_decode(logic valid, nb_core_t core);
    nb_core_mask_t mask;
    for (int c = 0; c < NB_CORES; c++) mask[c] = valid && (core == NB_CORE_W'(c));
    return mask;
  endfunction

endpackage
