// (72,64) SECDED decoder. Every column of the check matrix has odd weight,
// so a single-bit error gives an odd syndrome that matches one column and an
// even nonzero syndrome flags a double error. An odd syndrome that matches no
// column comes from three or more flipped bits and is flagged as uncorrectable.
// The word address is folded into the syndrome, so a word read from another
// address gives an even syndrome and is flagged as a double error. The
// corrected code keeps the stored, folded check bits for the write-back.
module tad_secded72_dec #(
    parameter ADDR_BITS = 16
) (
    tad_secded_code,
    tad_secded_addr,
    tad_secded_dec_data,
    tad_secded_dec_code,
    tad_secded_dec_syn,
    tad_secded_dec_single,
    tad_secded_dec_double
);

  `include "tad_secded72.vh"

  input wire [TAD_SECDED72_CODE-1:0] tad_secded_code;
  input wire [ADDR_BITS-1:0] tad_secded_addr;
  output wire [TAD_SECDED72_DATA-1:0] tad_secded_dec_data;
  output wire [TAD_SECDED72_CODE-1:0] tad_secded_dec_code;
  output wire [TAD_SECDED72_CHECK-1:0] tad_secded_dec_syn;
  output wire tad_secded_dec_single;
  output wire tad_secded_dec_double;

  wire [TAD_SECDED72_CODE-1:0] tad_secded_dec_flip;

  // Syndrome
  genvar row;
  genvar bit_index;
  generate
    for (row = 0; row < TAD_SECDED72_CHECK; row = row + 1) begin : g_row
      wire [TAD_SECDED72_DATA-1:0] tad_secded_dec_cover;
      wire [ADDR_BITS-1:0] tad_secded_dec_fold;
      for (bit_index = 0; bit_index < TAD_SECDED72_DATA; bit_index = bit_index + 1) begin : g_col
        assign tad_secded_dec_cover[bit_index] = TAD_SECDED72_COLS[8*bit_index+row];
      end
      for (bit_index = 0; bit_index < ADDR_BITS; bit_index = bit_index + 1) begin : g_fold
        assign tad_secded_dec_fold[bit_index] = TAD_SECDED72_FOLD[8*bit_index+row];
      end
      assign tad_secded_dec_syn[row] = ^(tad_secded_code[TAD_SECDED72_DATA-1:0] & tad_secded_dec_cover)
                                     ^ (^(tad_secded_addr & tad_secded_dec_fold))
                                     ^ tad_secded_code[TAD_SECDED72_DATA+row];
    end
  endgenerate

  // Bit locator
  generate
    for (bit_index = 0; bit_index < TAD_SECDED72_DATA; bit_index = bit_index + 1) begin : g_data
      assign tad_secded_dec_flip[bit_index] =
          (tad_secded_dec_syn == TAD_SECDED72_COLS[8*bit_index+:8]);
    end
    for (bit_index = 0; bit_index < TAD_SECDED72_CHECK; bit_index = bit_index + 1) begin : g_check
      assign tad_secded_dec_flip[TAD_SECDED72_DATA+bit_index] =
          (tad_secded_dec_syn == (8'd1 << bit_index));
    end
  endgenerate

  // Correction and flags
  assign tad_secded_dec_code   = tad_secded_code ^ tad_secded_dec_flip;
  assign tad_secded_dec_data   = tad_secded_dec_code[TAD_SECDED72_DATA-1:0];
  assign tad_secded_dec_single = |tad_secded_dec_flip;
  assign tad_secded_dec_double = (|tad_secded_dec_syn) & ~tad_secded_dec_single;

endmodule
