// (39,32) SECDED encoder, extended Hamming code
module tad_secded39_enc (
    tad_secded39_enc_data,
    tad_secded39_enc_code
);

  localparam DATA_BITS = 32;
  localparam CHECK_BITS = 6;

  input wire [DATA_BITS-1:0] tad_secded39_enc_data;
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
  };

endmodule
