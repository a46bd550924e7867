// (72,64) SECDED encoder, data in code bits 63:0 and check bits in 71:64,
// with the word address folded into the check bits
module tad_secded72_enc #(
    parameter ADDR_BITS = 16
) (
    tad_secded_data,
    tad_secded_addr,
    tad_secded_enc_code
);

  `include "tad_secded72.vh"

  input wire [TAD_SECDED72_DATA-1:0] tad_secded_data;
  input wire [ADDR_BITS-1:0] tad_secded_addr;
  output wire [TAD_SECDED72_CODE-1:0] tad_secded_enc_code;

  wire [TAD_SECDED72_CHECK-1:0] tad_secded_enc_check;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < TAD_SECDED72_CHECK; row = row + 1) begin : g_row
      wire [TAD_SECDED72_DATA-1:0] tad_secded_enc_cover;
      wire [ADDR_BITS-1:0] tad_secded_enc_fold;
      for (col = 0; col < TAD_SECDED72_DATA; col = col + 1) begin : g_col
        assign tad_secded_enc_cover[col] = TAD_SECDED72_COLS[8*col+row];
      end
      for (col = 0; col < ADDR_BITS; col = col + 1) begin : g_fold
        assign tad_secded_enc_fold[col] = TAD_SECDED72_FOLD[8*col+row];
      end
      assign tad_secded_enc_check[row] = ^(tad_secded_data & tad_secded_enc_cover)
                                       ^ (^(tad_secded_addr & tad_secded_enc_fold));
    end
  endgenerate

  assign tad_secded_enc_code = {tad_secded_enc_check, tad_secded_data};

endmodule
