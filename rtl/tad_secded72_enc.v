// (72,64) SECDED encoder, data in code bits 63:0 and check bits in 71:64
module tad_secded72_enc (
    tad_secded_data,
    tad_secded_enc_code
);

  `include "tad_secded72.vh"

  input wire [TAD_SECDED72_DATA-1:0] tad_secded_data;
  output wire [TAD_SECDED72_CODE-1:0] tad_secded_enc_code;

  wire [TAD_SECDED72_CHECK-1:0] tad_secded_enc_check;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < TAD_SECDED72_CHECK; row = row + 1) begin : g_row
      wire [TAD_SECDED72_DATA-1:0] tad_secded_enc_cover;
      for (col = 0; col < TAD_SECDED72_DATA; col = col + 1) begin : g_col
        assign tad_secded_enc_cover[col] = TAD_SECDED72_COLS[8*col+row];
      end
      assign tad_secded_enc_check[row] = ^(tad_secded_data & tad_secded_enc_cover);
    end
  endgenerate

  assign tad_secded_enc_code = {tad_secded_enc_check, tad_secded_data};

endmodule
