// (39,32) SECDED decoder, extended Hamming code. The row address and the
// expected pass generation are unfolded from the check and parity bits before
// the syndrome.
module tad_secded39_dec #(
    parameter ADDR_BITS = 8
) (
    tad_secded39_dec_code,
    tad_secded39_dec_addr,
    tad_secded39_dec_generation,
    tad_secded39_dec_data,
    tad_secded39_dec_syn,
    tad_secded39_dec_ce,
    tad_secded39_dec_ue
);

  localparam DATA_BITS = 32;
  localparam CHECK_BITS = 6;
  localparam CODE_BITS = DATA_BITS + CHECK_BITS + 1;
  localparam [CHECK_BITS-1:0] LAST_POSITION = 6'd38;
  localparam [63:0] FOLD = 64'h66_65_63_30_28_24_22_21;
  localparam [CHECK_BITS:0] GENERATION_FOLD = 7'h78;

  input wire [CODE_BITS-1:0] tad_secded39_dec_code;
  input wire [ADDR_BITS-1:0] tad_secded39_dec_addr;
  input wire tad_secded39_dec_generation;
  output wire [DATA_BITS-1:0] tad_secded39_dec_data;
  output wire [CHECK_BITS:0] tad_secded39_dec_syn;
  output wire tad_secded39_dec_ce;
  output wire tad_secded39_dec_ue;

  // same data bit placement as the encoder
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

  reg [CHECK_BITS:0] tad_secded39_dec_fold;
  wire [CODE_BITS-1:0] tad_secded39_dec_plain;
  wire [DATA_BITS-1:0] tad_secded39_dec_raw;
  wire [CHECK_BITS-1:0] tad_secded39_dec_check;
  wire [CHECK_BITS-1:0] tad_secded39_dec_position;
  wire tad_secded39_dec_parity;
  wire tad_secded39_dec_single;

  // address and generation unfold
  integer a;

  always @(*) begin
    tad_secded39_dec_fold = GENERATION_FOLD & {(CHECK_BITS + 1) {tad_secded39_dec_generation}};
    for (a = 0; a < ADDR_BITS; a = a + 1) begin
      if (tad_secded39_dec_addr[a]) begin
        tad_secded39_dec_fold = tad_secded39_dec_fold ^ FOLD[8*a+:CHECK_BITS+1];
      end
    end
  end

  assign tad_secded39_dec_plain = tad_secded39_dec_code ^ {tad_secded39_dec_fold, {DATA_BITS{1'b0}}};
  assign tad_secded39_dec_raw = tad_secded39_dec_plain[DATA_BITS-1:0];
  assign tad_secded39_dec_check = tad_secded39_dec_plain[DATA_BITS+CHECK_BITS-1:DATA_BITS];

  // syndrome
  genvar j;
  generate
    for (j = 0; j < CHECK_BITS; j = j + 1) begin : g_syn
      localparam [DATA_BITS-1:0] MASK = check_mask(j);
      assign tad_secded39_dec_position[j] = tad_secded39_dec_check[j] ^ (^(tad_secded39_dec_raw & MASK));
    end
  endgenerate

  assign tad_secded39_dec_parity = ^tad_secded39_dec_plain;
  assign tad_secded39_dec_syn = {tad_secded39_dec_parity, tad_secded39_dec_position};

  // An odd error count with a position past the last code bit cannot be a
  // single flip, so it is reported as uncorrectable.
  assign tad_secded39_dec_single = tad_secded39_dec_parity && (tad_secded39_dec_position <= LAST_POSITION);
  assign tad_secded39_dec_ce = tad_secded39_dec_single;
  assign tad_secded39_dec_ue = (tad_secded39_dec_syn != {(CHECK_BITS + 1) {1'b0}}) && !tad_secded39_dec_single;

  // correction
  genvar i;
  generate
    for (i = 0; i < DATA_BITS; i = i + 1) begin : g_fix
      localparam [CHECK_BITS-1:0] POSITION = data_position(i);
      assign tad_secded39_dec_data[i] = tad_secded39_dec_raw[i]
          ^ (tad_secded39_dec_single && (tad_secded39_dec_position == POSITION));
    end
  endgenerate

endmodule
