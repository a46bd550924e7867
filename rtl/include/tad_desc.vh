// Descriptor layout: 32 little-endian 32-bit words, word w at byte 4w.
// Each module includes all of these and uses a subset
/* verilator lint_off UNUSEDPARAM */
// Bit positions below are within the 1024-bit descriptor (bit 32w + b).
localparam TAD_DESC_BYTES = 128;
localparam TAD_DESC_BITS  = 1024;

// Word 0: job
localparam TAD_D_OPCODE_LSB   = 0;    // [7:0]
localparam TAD_D_IRQ_BIT      = 8;    // interrupt on completion
localparam TAD_D_TAG_LSB      = 16;   // [31:16] software tag

// Word 1: formats and activation
localparam TAD_D_AFMT_LSB     = 32;   // [3:0]
localparam TAD_D_BFMT_LSB     = 36;   // [7:4]
localparam TAD_D_OFMT_LSB     = 40;   // [11:8]
localparam TAD_D_ASIGNED_BIT  = 44;
localparam TAD_D_BSIGNED_BIT  = 45;
localparam TAD_D_OSIGNED_BIT  = 46;
localparam TAD_D_FSAT_BIT     = 47;   // saturate float conversion
localparam TAD_D_ACT_LSB      = 48;   // [17:16]
localparam TAD_D_EWOP_LSB     = 52;   // [22:20]

// Words 2-7: tensor addresses (40 bits, bit 8 of the high word: resident)
localparam TAD_D_AADDR_LSB    = 64;
localparam TAD_D_ARES_BIT     = 104;
localparam TAD_D_BADDR_LSB    = 128;
localparam TAD_D_BRES_BIT     = 168;
localparam TAD_D_CADDR_LSB    = 192;
localparam TAD_D_CRES_BIT     = 232;

// Words 8-10: shape
localparam TAD_D_INH_LSB      = 256;  // [15:0]
localparam TAD_D_INW_LSB      = 272;  // [31:16]
localparam TAD_D_INC_LSB      = 288;  // [15:0]
localparam TAD_D_OUTC_LSB     = 304;  // [31:16]
localparam TAD_D_OUTH_LSB     = 320;  // [15:0]
localparam TAD_D_OUTW_LSB     = 336;  // [31:16]

// Word 11: kernel, stride, dilation, top and left padding (4 bits each)
localparam TAD_D_KH_LSB       = 352;
localparam TAD_D_KW_LSB       = 356;
localparam TAD_D_SH_LSB       = 360;
localparam TAD_D_SW_LSB       = 364;
localparam TAD_D_DH_LSB       = 368;
localparam TAD_D_DW_LSB       = 372;
localparam TAD_D_PT_LSB       = 376;
localparam TAD_D_PL_LSB       = 380;

// Word 12: bottom and right padding, pad value, tile rows
localparam TAD_D_PB_LSB       = 384;  // [3:0]
localparam TAD_D_PR_LSB       = 388;  // [7:4]
localparam TAD_D_PADV_LSB     = 392;  // [15:8]
localparam TAD_D_TILE_LSB     = 400;  // [24:16] output rows per tile (GEMM: pixels)

// Words 13-16: strides in bytes (COPY: source line, source plane,
// destination line, destination plane)
localparam TAD_D_APIX_LSB     = 416;
localparam TAD_D_ALINE_LSB    = 448;
localparam TAD_D_CPIX_LSB     = 480;
localparam TAD_D_CLINE_LSB    = 512;

// Words 17-22: staging regions in the scratchpad (base, bytes per slot)
localparam TAD_D_ASTG_LSB     = 544;  // [19:0]
localparam TAD_D_ASLOT_LSB    = 576;  // [19:0]
localparam TAD_D_BSTG_LSB     = 608;
localparam TAD_D_BSLOT_LSB    = 640;
localparam TAD_D_CSTG_LSB     = 672;
localparam TAD_D_CSLOT_LSB    = 704;

// Word 23: output zero point and clamp bounds
localparam TAD_D_OZP_LSB      = 736;  // [7:0]
localparam TAD_D_CMIN_LSB     = 752;  // [23:16]
localparam TAD_D_CMAX_LSB     = 760;  // [31:24]

// Words 24-25: element-wise sources
localparam TAD_D_EWSA_LSB     = 768;  // [15:0] scale of A
localparam TAD_D_EWSB_LSB     = 784;  // [31:16] scale of B
localparam TAD_D_EWZA_LSB     = 800;  // [7:0] zero point of A
localparam TAD_D_EWZB_LSB     = 808;  // [15:8] zero point of B
localparam TAD_D_EWSH_LSB     = 816;  // [23:16] shift

// Words 26-27: COPY shape
localparam TAD_D_CPYLEN_LSB   = 832;  // [23:0] bytes per line
localparam TAD_D_CPYLINES_LSB = 864;  // [15:0]
localparam TAD_D_CPYPLANES_LSB = 880; // [31:16]

// Word 28: K passes per B run (0: the whole K of a group in one run)
localparam TAD_D_BRUN_LSB     = 896;  // [15:0]
/* verilator lint_on UNUSEDPARAM */
