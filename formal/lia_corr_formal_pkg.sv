package lia_corr_formal_pkg;
  import lia_corr_pkg::*;

  typedef lct_t [2*SEGMENTS_PER_BX-1:0] lct_candidates_t;

  // best two by quality, the earlier candidate first on a tie
  function automatic lct_word_t best_two(lct_candidates_t candidate);
    lct_word_t word;
    logic [2:0] first;
    logic [2:0] second;
    first = 3'd7;
    for (int i = 0; i < 2 * SEGMENTS_PER_BX; i++) begin
      if (candidate[i].valid && (first == 3'd7 || candidate[i].quality > candidate[first].quality))
      begin
        first = 3'(i);
      end
    end
    second = 3'd7;
    for (int i = 0; i < 2 * SEGMENTS_PER_BX; i++) begin
      if (3'(i) != first && candidate[i].valid
          && (second == 3'd7 || candidate[i].quality > candidate[second].quality)) begin
        second = 3'(i);
      end
    end
    word = '0;
    if (first != 3'd7) begin
      word.lct0 = candidate[first];
    end
    if (second != 3'd7) begin
      word.lct1 = candidate[second];
    end
    return word;
  endfunction

endpackage
