// Hsiao (72,64) SECDED for the data arrays, with the poison pattern

package nb_ecc_pkg;

  localparam int unsigned NB_ECC_DATA_W = 64;
  localparam int unsigned NB_ECC_CHECK_W = 8;
  localparam int unsigned NB_ECC_WORDS = 4;
  localparam int unsigned NB_ECC_BEAT_DATA_W = NB_ECC_WORDS * NB_ECC_DATA_W;
  localparam int unsigned NB_ECC_BEAT_CHECK_W = NB_ECC_WORDS * NB_ECC_CHECK_W;
  localparam int unsigned NB_ECC_BEAT_W = NB_ECC_BEAT_DATA_W + NB_ECC_BEAT_CHECK_W;
  localparam int unsigned NB_ECC_WORD_CNT_W = $clog2(NB_ECC_WORDS + 1);

  typedef logic [NB_ECC_DATA_W-1:0] nb_ecc_word_t;
  typedef logic [NB_ECC_CHECK_W-1:0] nb_ecc_check_t;
  typedef logic [NB_ECC_WORD_CNT_W-1:0] nb_ecc_word_cnt_t;

  // Parity-check rows over the data bits. The column of data bit i is the
  // i-th odd value of weight 3 or more, by weight and then by value: the 56
  // weight-3 values, then 8'h1f, 8'h2f, 8'h37, 8'h3b, 8'h3d, 8'h3e, 8'h4f and
  // 8'h57. Check bit r is the parity of row r. Generated table.
  localparam logic [NB_ECC_DATA_W-1:0] NB_ECC_ROWS[NB_ECC_CHECK_W] = '{
      64'hdf04225844b12cb7,
      64'hef0844a88952555b,
      64'hf710893112649a6d,
      64'h7b2111c22388e38e,
      64'hbd421e043c0f03f0,
      64'h3e83e007c00ffc00,
      64'hc0fc0007fff00000,
      64'h00fffff800000000
  };

  // Poison. Every word of a poisoned beat is stored with its check bits
  // XOR-ed with 8'h7f. That syndrome has weight 7, which no column and no
  // check bit has, so a clean poisoned word is never taken for a correctable
  // or a double error. A single-bit error on top of it gives an even
  // syndrome, which reads as a double error, and the beat stays poisoned.
  localparam nb_ecc_check_t NB_ECC_POISON = 8'h7f;

  typedef struct packed {
    nb_ecc_word_t  data;
    logic          ce;
    logic          ce_data;
    logic          de;
    logic          poison;
    nb_ecc_check_t syndrome;
  } nb_ecc_word_result_t;

  // A beat is poisoned when any word carries the pattern or has a double
  // error. The check bits are the ones to write back: fresh bits for the
  // output data, with the poison pattern when the beat is poisoned.
  typedef struct packed {
    logic [NB_ECC_BEAT_DATA_W-1:0]  data;
    logic [NB_ECC_BEAT_CHECK_W-1:0] check;
    logic                           poison;
    nb_ecc_word_cnt_t               ce_words;
    nb_ecc_word_cnt_t               de_words;
  } nb_ecc_beat_result_t;

  function automatic nb_ecc_check_t nb_ecc_column(logic [$clog2(NB_ECC_DATA_W)-1:0] bit_index);
    nb_ecc_check_t column;
    for (int r = 0; r < NB_ECC_CHECK_W; r++) begin
      column[r] = NB_ECC_ROWS[r][bit_index];
    end
    return column;
  endfunction

  function automatic nb_ecc_check_t nb_ecc_encode(nb_ecc_word_t data);
    nb_ecc_check_t check;
    for (int r = 0; r < NB_ECC_CHECK_W; r++) begin
      check[r] = ^(data & NB_ECC_ROWS[r]);
    end
    return check;
  endfunction

  function automatic nb_ecc_word_result_t nb_ecc_decode(nb_ecc_word_t data, nb_ecc_check_t check);
    nb_ecc_word_result_t result;
    nb_ecc_check_t syndrome;
    logic check_bit_hit;

    syndrome = check ^ nb_ecc_encode(data);

    check_bit_hit = 1'b0;
    for (int r = 0; r < NB_ECC_CHECK_W; r++) begin
      if (syndrome == nb_ecc_check_t'(1 << r)) begin
        check_bit_hit = 1'b1;
      end
    end

    result.data = data;
    result.ce_data = 1'b0;
    for (int d = 0; d < NB_ECC_DATA_W; d++) begin
      if (syndrome == nb_ecc_column($clog2(NB_ECC_DATA_W)'(d))) begin
        result.data[d] = ~data[d];
        result.ce_data = 1'b1;
      end
    end

    result.syndrome = syndrome;
    result.poison = syndrome == NB_ECC_POISON;
    result.ce = result.ce_data || check_bit_hit;
    result.de = (syndrome != '0) && !result.ce && !result.poison;
    return result;
  endfunction

  // One beat: four words, check byte k covering word k
  function automatic logic [NB_ECC_BEAT_W-1:0] nb_ecc_encode_beat(logic [NB_ECC_BEAT_DATA_W-1:0] data, logic poison);
    logic [NB_ECC_BEAT_CHECK_W-1:0] check;
    for (int w = 0; w < NB_ECC_WORDS; w++) begin
      check[w*NB_ECC_CHECK_W+:NB_ECC_CHECK_W] = nb_ecc_encode(data[w*NB_ECC_DATA_W+:NB_ECC_DATA_W]) ^
          (poison ? NB_ECC_POISON : '0);
    end
    return {check, data};
  endfunction

  function automatic nb_ecc_beat_result_t nb_ecc_decode_beat(logic [NB_ECC_BEAT_W-1:0] row);
    nb_ecc_beat_result_t result;
    nb_ecc_word_result_t word[NB_ECC_WORDS];
    nb_ecc_check_t stored[NB_ECC_WORDS];
    nb_ecc_check_t fresh[NB_ECC_WORDS];
    logic any_poison;

    any_poison = 1'b0;
    result.ce_words = '0;
    result.de_words = '0;
    for (int w = 0; w < NB_ECC_WORDS; w++) begin
      stored[w] = row[NB_ECC_BEAT_DATA_W+w*NB_ECC_CHECK_W+:NB_ECC_CHECK_W];
      word[w]   = nb_ecc_decode(row[w*NB_ECC_DATA_W+:NB_ECC_DATA_W], stored[w]);
      // Check bits of the output word without re-encoding it: a corrected
      // data bit leaves the stored bits right, otherwise the syndrome is
      // taken out.
      fresh[w]  = word[w].ce_data ? stored[w] : stored[w] ^ word[w].syndrome;
      any_poison |= word[w].poison || word[w].de;
      result.ce_words += nb_ecc_word_cnt_t'(word[w].ce);
      result.de_words += nb_ecc_word_cnt_t'(word[w].de);
    end

    result.poison = any_poison;
    for (int w = 0; w < NB_ECC_WORDS; w++) begin
      result.data[w*NB_ECC_DATA_W+:NB_ECC_DATA_W] = word[w].data;
      result.check[w*NB_ECC_CHECK_W+:NB_ECC_CHECK_W] = fresh[w] ^ (any_poison ? NB_ECC_POISON : '0);
    end
    return result;
  endfunction

endpackage
