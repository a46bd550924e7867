// (72,64) Hsiao check matrix, generated: byte i is the column of data bit i.
// Each module includes all of these and uses a subset
/* verilator lint_off UNUSEDPARAM */
// The 56 weight-3 columns come first, then the eight rotations of 8'h1f, so
// every check bit covers 26 data bits. Check bit j has the column 1 << j.
localparam [511:0] TAD_SECDED72_COLS = 512'h8fc7e3f1f87c3e1fe0d0b070c8a868985838c4a4649454348c4c2c1cc2a2629252328a4a2a1a864626160ec1a16191513189492919854525150d834323130b07;
localparam TAD_SECDED72_DATA  = 64;
localparam TAD_SECDED72_CHECK = 8;
localparam TAD_SECDED72_CODE  = 72;

// Address fold: byte i is XORed into the check bits when word-address bit i
// is set. Every fold column has even weight and bit 7 set, so a wrong address
// leaves an even nonzero syndrome, which no single-bit column matches.
localparam TAD_SECDED72_ADDR  = 16;
localparam [127:0] TAD_SECDED72_FOLD = 128'hacaaa9a6a5a39c9a999695938e8d8b87;
/* verilator lint_on UNUSEDPARAM */
