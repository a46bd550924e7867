// Shared widths, latencies and codes. Included inside a module body.
// Each module includes all of these and uses a subset
/* verilator lint_off UNUSEDPARAM */
// No include guard: every module needs its own copy of the localparams.
`include "tad_build.vh"

// Array
localparam TAD_STAGES      = 8;
localparam TAD_WORD_BITS   = 32;
localparam TAD_RES_BITS    = 2;
localparam TAD_ROW_BITS    = 256;
localparam TAD_ROW_BYTES   = 32;
localparam TAD_ROW_WORDS   = 8;
localparam TAD_CH_BITS     = $clog2(TAD_CHANNELS);

// Stage latency, every format
localparam TAD_L           = 8;

// Row timeline, in cycles after the issue cycle t of a row
localparam TAD_SEED_LAT    = 3;
localparam TAD_ARRAY_OUT   = TAD_SEED_LAT + TAD_STAGES * TAD_L;
localparam TAD_ACC_WR_LAT  = TAD_ARRAY_OUT + 2;
localparam TAD_PASS_SPACING = TAD_ARRAY_OUT + 4;
localparam TAD_PPU_LAT     = 6;
localparam TAD_PPU_OUT     = TAD_ARRAY_OUT + TAD_PPU_LAT;
localparam TAD_ELEM_LAT    = 7;
localparam TAD_ELEM_WR_LAT = TAD_SEED_LAT + TAD_ELEM_LAT;

// Accumulator buffer and output buffer
localparam TAD_ACC_ROWS    = 256;
localparam TAD_ACC_AW      = 8;
localparam TAD_ACC_CODE    = 39;
localparam TAD_OBUF_DEPTH  = 128;
localparam TAD_OBUF_AW     = 7;
localparam TAD_TILE_MAX    = 256;

// Scratchpad
localparam TAD_SPM_BANKS     = 16;
localparam TAD_SPM_PAIRS     = 8;
localparam TAD_SPM_ROWS      = TAD_SPM_BYTES / TAD_ROW_BYTES;
localparam TAD_SPM_ROW_AW    = $clog2(TAD_SPM_ROWS);
localparam TAD_SPM_BEAT_AW   = TAD_SPM_ROW_AW + 1;
localparam TAD_SPM_WORD_AW   = TAD_SPM_ROW_AW + 2;
localparam TAD_SPM_BYTE_AW   = TAD_SPM_ROW_AW + 5;
localparam TAD_SPM_DEPTH     = TAD_SPM_ROWS / TAD_SPM_PAIRS;
localparam TAD_SPM_CODE      = 72;
localparam TAD_SPM_RD_LAT    = 4;
localparam TAD_SPM_AGE_LIMIT = 8;
// Corrected write-back entries: one per read that can be in flight from its
// grant to its push (three ports, four cycles)
localparam TAD_SPM_CWB_ENTRIES = 12;

// Background scrub: fewest cycles between two reads, interval field width and
// entries of the table of reported uncorrectable words
localparam TAD_SCRUB_TURN          = 4;
localparam TAD_SCRUB_INTERVAL_BITS = 16;
localparam TAD_SCRUB_UE_ENTRIES    = 8;

// Addresses in descriptors and tile commands
localparam TAD_ADDR_BITS   = 40;
localparam TAD_SADDR_BITS  = 20;

// AXI
localparam TAD_AXI_AW         = 40;
localparam TAD_AXI_DW         = 128;
localparam TAD_AXI_IDW        = 4;
localparam TAD_AXI_MAX_BEATS  = 32;
localparam TAD_AXI_RD_OUTST   = 16;
localparam TAD_AXI_WR_OUTST   = 8;
localparam [3:0] TAD_ARID_DATA = 4'd0;
localparam [3:0] TAD_ARID_DESC = 4'd1;
localparam [3:0] TAD_AWID_DATA = 4'd0;
localparam [1:0] TAD_RESP_OKAY   = 2'd0;
localparam [1:0] TAD_RESP_SLVERR = 2'd2;
localparam [1:0] TAD_RESP_DECERR = 2'd3;

// Element formats
localparam [3:0] TAD_FMT_INT4  = 4'd0;
localparam [3:0] TAD_FMT_INT8  = 4'd1;
localparam [3:0] TAD_FMT_E4M3  = 4'd2;
localparam [3:0] TAD_FMT_E5M2  = 4'd3;
localparam [3:0] TAD_FMT_BF16  = 4'd4;
localparam [3:0] TAD_FMT_FP16  = 4'd5;
localparam [3:0] TAD_FMT_INT32 = 4'd6;
localparam [3:0] TAD_FMT_FP32  = 4'd7;

// Floating point
localparam TAD_FP_WINDOW          = 97;
localparam [31:0] TAD_FP32_QNAN   = 32'h7FC0_0000;
localparam [15:0] TAD_BF16_QNAN   = 16'h7FC0;
localparam [15:0] TAD_FP16_QNAN   = 16'h7E00;
localparam [7:0] TAD_E4M3_QNAN    = 8'h7F;
localparam [7:0] TAD_E5M2_QNAN    = 8'h7E;

// Stage bypass flags, bit positions of tad_mac_flags
localparam TAD_FLAG_ZERO = 0;
localparam TAD_FLAG_INF  = 1;
localparam TAD_FLAG_NAN  = 2;

// Job types
localparam [7:0] TAD_OP_GEMM    = 8'h01;
localparam [7:0] TAD_OP_CONV    = 8'h02;
localparam [7:0] TAD_OP_DWCONV  = 8'h03;
localparam [7:0] TAD_OP_ELTWISE = 8'h04;
localparam [7:0] TAD_OP_COPY    = 8'h05;

// Job modes
localparam [1:0] TAD_MODE_ARRAY = 2'd0;
localparam [1:0] TAD_MODE_DW    = 2'd1;
localparam [1:0] TAD_MODE_EW    = 2'd2;

// Activation
localparam [1:0] TAD_ACT_NONE  = 2'd0;
localparam [1:0] TAD_ACT_RELU  = 2'd1;
localparam [1:0] TAD_ACT_CLAMP = 2'd2;

// Element-wise operations
localparam [2:0] TAD_EW_ADD = 3'd0;
localparam [2:0] TAD_EW_SUB = 3'd1;
localparam [2:0] TAD_EW_MUL = 3'd2;
localparam [2:0] TAD_EW_MAX = 3'd3;
localparam [2:0] TAD_EW_MIN = 3'd4;

// Error causes
localparam [4:0] TAD_ERR_NONE        = 5'd0;
localparam [4:0] TAD_ERR_OPCODE      = 5'd1;
localparam [4:0] TAD_ERR_FORMAT      = 5'd2;
localparam [4:0] TAD_ERR_ALIGN       = 5'd3;
localparam [4:0] TAD_ERR_RANGE       = 5'd4;
localparam [4:0] TAD_ERR_SHAPE       = 5'd5;
localparam [4:0] TAD_ERR_UNSUPPORTED = 5'd6;
localparam [4:0] TAD_ERR_RD_SLVERR   = 5'd7;
localparam [4:0] TAD_ERR_RD_DECERR   = 5'd8;
localparam [4:0] TAD_ERR_WR_SLVERR   = 5'd9;
localparam [4:0] TAD_ERR_WR_DECERR   = 5'd10;
localparam [4:0] TAD_ERR_ECC_UE      = 5'd11;
localparam [4:0] TAD_ERR_RESIDUE     = 5'd12;
localparam [4:0] TAD_ERR_TRANSPORT   = 5'd13;
localparam [4:0] TAD_ERR_LOCKSTEP    = 5'd14;
localparam [4:0] TAD_ERR_ABORT       = 5'd15;
localparam [4:0] TAD_ERR_DESC_RD     = 5'd16;
localparam [4:0] TAD_ERR_WATCHDOG    = 5'd17;

// Safety
localparam TAD_ABORT_WATCHDOG = 4096;
localparam TAD_JOB_END_HOLD   = 16;
/* verilator lint_on UNUSEDPARAM */
