// Self-test tile command: one pixel, 1x1 kernel, 64 INT8 channels in two
// passes, operands and output in the top 4 KiB of the scratchpad
// Each module includes all of these and uses a subset
/* verilator lint_off UNUSEDPARAM */
localparam [19:0] TAD_ST_REGION      = TAD_SPM_BYTES - 4096;
localparam [19:0] TAD_ST_A_BASE      = TAD_ST_REGION;
localparam [19:0] TAD_ST_C_BASE      = TAD_ST_REGION + 64;
localparam [19:0] TAD_ST_B_BASE      = TAD_ST_REGION + 1024;
localparam [19:0] TAD_ST_PARAM_ADDR  = TAD_ST_REGION + 3072;
localparam [19:0] TAD_ST_A_STRIDE    = 20'd64;
localparam [19:0] TAD_ST_B_CH_STRIDE = 20'd64;
localparam [19:0] TAD_ST_C_STRIDE    = 20'd32;
localparam [15:0] TAD_ST_IN_C        = 16'd64;
localparam [11:0] TAD_ST_CHUNKS      = 12'd2;
localparam [TAD_CH_BITS:0] TAD_ST_NVALID = TAD_CHANNELS;
localparam [15:0] TAD_ST_PASSES      = 16'd2;

// Lane rows: one pass over one chunk, taps at 32 bytes per channel, and the
// element-wise B operand in the second chunk of A
localparam [19:0] TAD_ST_EW_B_BASE      = TAD_ST_A_BASE + 20'd32;
localparam [19:0] TAD_ST_LANE_CH_STRIDE = 20'd32;
localparam [15:0] TAD_ST_LANE_IN_C      = 16'd32;
localparam [11:0] TAD_ST_LANE_CHUNKS    = 12'd1;
localparam [15:0] TAD_ST_LANE_PASSES    = 16'd1;

// Element-wise constants of the lane steps. The pair takes the maximum, and
// three more B commands on the same A row subtract, take the minimum and multiply.
localparam [15:0] TAD_ST_EW_SCALE = 16'd1;
localparam [7:0] TAD_ST_EW_ZERO   = 8'd0;
localparam [5:0] TAD_ST_EW_SHIFT  = 6'd0;

// Sequence timing, in cycles. The wait at the start of a requested run
// outlasts the flight of a row issued before it and the discard window of
// tad_ppu, which both start before the job that the run follows has ended.
localparam TAD_ST_LIMIT = 2048;
localparam TAD_ST_SETTLE = 8;
localparam TAD_ST_CLEAR = TAD_PASS_SPACING + TAD_ST_SETTLE + 1;

// Element lane checks, one all-lane pulse each
localparam TAD_ST_ELEM_WORD        = 0;
localparam TAD_ST_ELEM_BYTE        = 1;
localparam TAD_ST_ELEM_WEIGHT      = 2;
localparam TAD_ST_ELEM_WEIGHT_WORD = 3;
localparam TAD_ST_ELEM_SEED        = 4;
localparam TAD_ST_ELEM_PROD        = 5;
localparam TAD_ST_ELEM_DIFF        = 6;
localparam TAD_ST_ELEM_SUM         = 7;
localparam TAD_ST_ELEM_CHECKS      = 8;

// Expected all-channel pulses: every stage column on both passes, and the
// accumulator capture of both passes
localparam TAD_ST_COLUMN_PULSES = 2 * TAD_STAGES;
localparam TAD_ST_ACC_PULSES = 2;
/* verilator lint_on UNUSEDPARAM */
