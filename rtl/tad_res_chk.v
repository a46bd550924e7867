// Transport residue check of one operand word, and the residues of its elements.
// We build the word's residue from its nibble residues and compare it with the
// carried one. The same nibble residues give the residue of every element of
// the configured format, which the stage predictors take instead of building
// their own. Element j of INT4 sits in bits [2j+1:2j], and element i of INT8
// in bits [4i+1:4i] with bits [4i+3:4i+2] zero.
module tad_res_chk (
    tad_res_chk_word,
    tad_res_chk_res,
    tad_res_chk_int4,
    tad_res_chk_signed,
    tad_res_chk_mismatch,
    tad_res_chk_elem_res
);

  localparam TAD_RES_CHK_NIBBLES = 8;
  localparam TAD_RES_CHK_BYTES = 4;

  input wire [31:0] tad_res_chk_word;
  input wire [1:0] tad_res_chk_res;
  input wire tad_res_chk_int4;
  input wire tad_res_chk_signed;
  output wire tad_res_chk_mismatch;
  output wire [2*TAD_RES_CHK_NIBBLES-1:0] tad_res_chk_elem_res;

  // Mod-3 sum of two codes, 3 read as 0
  function automatic [1:0] tad_res_chk_add;
    input [1:0] x;
    input [1:0] y;
    reg [2:0] total;
    begin
      total = {1'b0, x} + {1'b0, y};
      tad_res_chk_add = (total >= 3'd6) ? total[1:0] - 2'd2
                      : (total >= 3'd3) ? total[1:0] - 2'd3
                      : total[1:0];
    end
  endfunction

  // Nibble and byte residues
  // 4, 16 and 256 are all 1 mod 3, so each level is the sum of the one below
  reg [1:0] tad_res_chk_nib[0:TAD_RES_CHK_NIBBLES-1];
  reg [1:0] tad_res_chk_byte[0:TAD_RES_CHK_BYTES-1];
  reg [1:0] tad_res_chk_gen;
  reg [1:0] tad_res_chk_elem4[0:TAD_RES_CHK_NIBBLES-1];
  reg [1:0] tad_res_chk_elem8[0:TAD_RES_CHK_BYTES-1];
  reg [2*TAD_RES_CHK_NIBBLES-1:0] tad_res_chk_elem;
  integer i;

  always @(*) begin
    for (i = 0; i < TAD_RES_CHK_NIBBLES; i = i + 1) begin
      tad_res_chk_nib[i] = tad_res_chk_add(tad_res_chk_word[4*i+:2], tad_res_chk_word[4*i+2+:2]);
    end
    for (i = 0; i < TAD_RES_CHK_BYTES; i = i + 1) begin
      tad_res_chk_byte[i] = tad_res_chk_add(tad_res_chk_nib[2*i], tad_res_chk_nib[2*i+1]);
    end
    tad_res_chk_gen = tad_res_chk_add(
      tad_res_chk_add(
        tad_res_chk_byte[0], tad_res_chk_byte[1]
      ),
      tad_res_chk_add(
        tad_res_chk_byte[2], tad_res_chk_byte[3])
    );

    // Element residues
    // A signed element weighs its sign bit at -2^n instead of 2^n, which is
    // one less mod 3, so we add 2 when the sign bit is set
    for (i = 0; i < TAD_RES_CHK_NIBBLES; i = i + 1) begin
      tad_res_chk_elem4[i] =
          tad_res_chk_add(tad_res_chk_nib[i], {tad_res_chk_signed & tad_res_chk_word[4*i+3], 1'b0});
    end
    for (i = 0; i < TAD_RES_CHK_BYTES; i = i + 1) begin
      tad_res_chk_elem8[i] = tad_res_chk_add(tad_res_chk_byte[i],
                                             {tad_res_chk_signed & tad_res_chk_word[8*i+7], 1'b0});
      tad_res_chk_elem[4*i+:2] = tad_res_chk_int4 ? tad_res_chk_elem4[2*i] : tad_res_chk_elem8[i];
      tad_res_chk_elem[4*i+2+:2] = tad_res_chk_int4 ? tad_res_chk_elem4[2*i+1] : 2'd0;
    end
  end

  // The sums never yield 3, so a carried code 3 always mismatches
  assign tad_res_chk_mismatch = (tad_res_chk_gen != tad_res_chk_res);
  assign tad_res_chk_elem_res = tad_res_chk_elem;

endmodule
