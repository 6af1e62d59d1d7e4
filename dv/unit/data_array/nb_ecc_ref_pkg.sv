// Reference SECDED for the testbenches, built from the specification's rule

package nb_ecc_ref_pkg;

  localparam byte unsigned POISON = 8'h7f;

  typedef struct {
    logic [255:0] data;
    logic         poison;
    int unsigned  ce_words;
    int unsigned  ue_words;
  } ref_beat_t;

  typedef byte unsigned column_table_t[64];

  function automatic int unsigned weight(int unsigned value);
    int unsigned count = 0;
    for (int i = 0; i < 8; i++) begin
      count += (value >> i) & 1;
    end
    return count;
  endfunction

  // Odd values of weight 3 or more, by weight and then by value
  function automatic column_table_t build_columns();
    column_table_t table_out;
    int unsigned   n = 0;
    for (int unsigned w = 3; w <= 7; w += 2) begin
      for (int unsigned value = 0; value < 256; value++) begin
        if (weight(value) == w && n < 64) begin
          table_out[n] = byte'(value);
          n++;
        end
      end
    end
    return table_out;
  endfunction

  localparam column_table_t COLUMNS = build_columns();

  function automatic byte unsigned encode_word(logic [63:0] data);
    /* verilator no_inline_task */
    byte unsigned check = 0;
    for (int i = 0; i < 64; i++) begin
      if (data[i]) begin
        check ^= COLUMNS[i];
      end
    end
    return check;
  endfunction

  function automatic logic [287:0] encode_beat(logic [255:0] data, logic poison);
    /* verilator no_inline_task */
    logic [31:0] check;
    for (int w = 0; w < 4; w++) begin
      check[w*8+:8] = encode_word(data[w*64+:64]) ^ (poison ? POISON : 8'h00);
    end
    return {check, data};
  endfunction

  // Decode as the specification's syndrome table says
  function automatic ref_beat_t decode_beat(logic [287:0] row);
    /* verilator no_inline_task */
    ref_beat_t result;
    result.data = row[255:0];
    result.poison = 1'b0;
    result.ce_words = 0;
    result.ue_words = 0;
    for (int w = 0; w < 4; w++) begin
      byte unsigned syndrome;
      int hit;
      syndrome = row[256+w*8+:8] ^ encode_word(row[w*64+:64]);
      hit = -1;
      for (int i = 0; i < 64; i++) begin
        if (COLUMNS[i] == syndrome) hit = i;
      end
      if (syndrome == 0) begin
      end else if (hit >= 0) begin
        result.data[w*64+hit] = ~result.data[w*64+hit];
        result.ce_words++;
      end else if (weight(syndrome) == 1) begin
        result.ce_words++;
      end else if (syndrome == POISON) begin
        result.poison = 1'b1;
      end else begin
        result.poison = 1'b1;
        result.ue_words++;
      end
    end
    return result;
  endfunction

endpackage
