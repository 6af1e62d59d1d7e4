// SECDED for LLC tag entries and SF entries: a 7-bit Hsiao code per way

package nb_entry_ecc;

  import nb_pkg::*;

  localparam int unsigned NB_ECC_DATA_W = NB_SF_ENTRY_W;
  localparam int unsigned NB_ECC_CHECK_W = NB_ENTRY_CHECK_W;

  typedef logic [NB_ECC_DATA_W-1:0] nb_ecc_data_t;
  typedef logic [NB_ECC_CHECK_W-1:0] nb_ecc_check_t;
  typedef nb_ecc_check_t [NB_ECC_DATA_W-1:0] nb_ecc_columns_t;
  typedef nb_ecc_data_t [NB_ECC_CHECK_W-1:0] nb_ecc_masks_t;

  // Odd-weight columns of weight 3 and up, by weight and then by value
  function automatic nb_ecc_columns_t nb_ecc_make_columns();
    nb_ecc_columns_t columns;
    int unsigned     next;
    columns = '0;
    next    = 0;
    for (int weight = 3; weight <= int'(NB_ECC_CHECK_W); weight += 2) begin
      for (int value = 0; value < (1 << NB_ECC_CHECK_W); value++) begin
        if (($countones(value) == weight) && (next < NB_ECC_DATA_W)) begin
          columns[next] = nb_ecc_check_t'(value);
          next++;
        end
      end
    end
    return columns;
  endfunction

  function automatic nb_ecc_masks_t nb_ecc_make_masks(nb_ecc_columns_t columns);
    nb_ecc_masks_t masks;
    for (int check = 0; check < int'(NB_ECC_CHECK_W); check++) begin
      for (int data = 0; data < int'(NB_ECC_DATA_W); data++) begin
        masks[check][data] = columns[data][check];
      end
    end
    return masks;
  endfunction

  localparam nb_ecc_columns_t NB_ECC_COLUMNS = nb_ecc_make_columns();
  localparam nb_ecc_masks_t NB_ECC_MASKS = nb_ecc_make_masks(NB_ECC_COLUMNS);

  function automatic nb_ecc_check_t nb_ecc_encode(nb_ecc_data_t data);
    nb_ecc_check_t check;
    for (int bit_index = 0; bit_index < int'(NB_ECC_CHECK_W); bit_index++) begin
      check[bit_index] = ^(data & NB_ECC_MASKS[bit_index]);
    end
    return check;
  endfunction

  function automatic nb_ecc_check_t nb_ecc_syndrome(nb_ecc_data_t data, nb_ecc_check_t check);
    return check ^ nb_ecc_encode(data);
  endfunction

  // Data bits at and above width are zero and never take a correction, so a
  // syndrome that names one of them is uncorrectable
  function automatic nb_ecc_data_t nb_ecc_flip(nb_ecc_check_t syndrome, int unsigned width);
    nb_ecc_data_t flip;
    for (int bit_index = 0; bit_index < int'(NB_ECC_DATA_W); bit_index++) begin
      flip[bit_index] = (bit_index < int'(width)) && (syndrome == NB_ECC_COLUMNS[bit_index]);
    end
    return flip;
  endfunction

  function automatic logic nb_ecc_check_bit_error(nb_ecc_check_t syndrome);
    return (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  endfunction

  // Entry helpers

  function automatic nb_ecc_check_t nb_llc_check(nb_llc_entry_t entry);
    return nb_ecc_encode(nb_ecc_data_t'(entry));
  endfunction

  function automatic nb_ecc_check_t nb_sf_check(nb_sf_entry_t entry);
    return nb_ecc_encode(nb_ecc_data_t'(entry));
  endfunction

endpackage
