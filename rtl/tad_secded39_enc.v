// (39,32) SECDED encoder, extended Hamming code with the row address and the
// pass generation folded into the check and parity bits
module tad_secded39_enc #(
    parameter ADDR_BITS = 8
) (
    tad_secded39_enc_data,
    tad_secded39_enc_addr,
    tad_secded39_enc_generation,
    tad_secded39_enc_code
);

  localparam DATA_BITS = 32;
  localparam CHECK_BITS = 6;

  // Fold column of each address bit over {parity, check[5:0]}, and one more
  // for the generation. Every column has even weight and check bit 5 set, so
  // a wrong row or a stale generation keeps the parity even with a nonzero
  // position and decodes as uncorrectable.
  localparam [63:0] FOLD = 64'h66_65_63_30_28_24_22_21;
  localparam [CHECK_BITS:0] GENERATION_FOLD = 7'h78;

  input wire [DATA_BITS-1:0] tad_secded39_enc_data;
  input wire [ADDR_BITS-1:0] tad_secded39_enc_addr;
  input wire tad_secded39_enc_generation;
  output wire [DATA_BITS+CHECK_BITS:0] tad_secded39_enc_code;

  // Data bit i sits at the i-th Hamming position that is not a power of
  // two (3, 5, 6, 7, 9 ...), so check j covers the data bits whose position
  // has bit j set.
  function [CHECK_BITS-1:0] data_position;
    input integer data_bit;
    integer position;
    integer count;
    begin
      data_position = {CHECK_BITS{1'b0}};
      count = 0;
      for (position = 3; position < 39; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (count == data_bit) begin
            data_position = position[CHECK_BITS-1:0];
          end
          count = count + 1;
        end
      end
    end
  endfunction

  function [DATA_BITS-1:0] check_mask;
    input [2:0] check;
    integer bit_index;
    reg [CHECK_BITS-1:0] position;
    begin
      for (bit_index = 0; bit_index < DATA_BITS; bit_index = bit_index + 1) begin
        position = data_position(bit_index);
        check_mask[bit_index] = position[check];
      end
    end
  endfunction

  wire [CHECK_BITS-1:0] tad_secded39_enc_check;
  reg [CHECK_BITS:0] tad_secded39_enc_fold;
  integer a;

  always @(*) begin
    tad_secded39_enc_fold = GENERATION_FOLD & {(CHECK_BITS + 1) {tad_secded39_enc_generation}};
    for (a = 0; a < ADDR_BITS; a = a + 1) begin
      if (tad_secded39_enc_addr[a]) begin
        tad_secded39_enc_fold = tad_secded39_enc_fold ^ FOLD[8*a+:CHECK_BITS+1];
      end
    end
  end

  genvar j;
  generate
    for (j = 0; j < CHECK_BITS; j = j + 1) begin : g_check
      localparam [DATA_BITS-1:0] MASK = check_mask(j);
      assign tad_secded39_enc_check[j] = ^(tad_secded39_enc_data & MASK);
    end
  endgenerate

  // overall parity on top
  assign tad_secded39_enc_code = {
    ^{tad_secded39_enc_check, tad_secded39_enc_data}, tad_secded39_enc_check, tad_secded39_enc_data
  } ^ {tad_secded39_enc_fold, {DATA_BITS{1'b0}}};

endmodule
