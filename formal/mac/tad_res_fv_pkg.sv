// Residue functions of the integer alarm lemmas
package tad_res_fv_pkg;

  // Mod-3 sum of two codes, 3 read as 0
  function automatic logic [1:0] residue_add(logic [1:0] x, logic [1:0] y);
    return 2'((3'(x) + 3'(y)) % 3'd3);
  endfunction

  // Residue of the low digits of a word, one base-4 digit at a time
  // A solver follows a sum through this chain digit by digit, which it does
  // not do through a weighted bit count, so every lemma of the alarm tasks is
  // stated on it.
  function automatic logic [1:0] digit_residue(logic [31:0] word, int digits);
    logic [1:0] total;
    total = '0;
    for (int k = 0; k < 16; k++) if (k < digits) total = residue_add(total, word[2*k+:2]);
    return total;
  endfunction

  // Residue of a signed 35-bit sum, as low word and signed top bits
  function automatic logic [1:0] wide_residue(logic [34:0] word);
    return residue_add(digit_residue(word[31:0], 16), 2'((int'($signed(word[34:32])) + 6) % 3));
  endfunction

  // The word is the sign extension of its low width bits
  function automatic logic fits(logic [34:0] word, int width);
    logic [34:0] top;
    top = 35'($signed(word) >>> (width - 1));
    return top == '0 || top == '1;
  endfunction

endpackage
