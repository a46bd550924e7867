// Bit mask of the valid nibbles of a 256-bit operand row
module tad_opf_rowmask (
    tad_opf_rowmask_nibbles,
    tad_opf_rowmask_bits
);

  `include "tad_defs.vh"

  input wire [6:0] tad_opf_rowmask_nibbles;
  output wire [TAD_ROW_BITS-1:0] tad_opf_rowmask_bits;

  genvar i;
  generate
    for (i = 0; i < TAD_ROW_BITS / 4; i = i + 1) begin : g_nibble
      assign tad_opf_rowmask_bits[4*i+:4] = {4{tad_opf_rowmask_nibbles > i}};
    end
  endgenerate

endmodule
