// CSR byte offsets and fields
// Each module includes all of these and uses a subset
/* verilator lint_off UNUSEDPARAM */
localparam [11:0] TAD_CSR_ID          = 12'h000;
localparam [11:0] TAD_CSR_BUILD       = 12'h004;
localparam [11:0] TAD_CSR_CTRL        = 12'h008;
localparam [11:0] TAD_CSR_STATUS      = 12'h00C;
localparam [11:0] TAD_CSR_RING_BASE_LO = 12'h010;
localparam [11:0] TAD_CSR_RING_BASE_HI = 12'h014;
localparam [11:0] TAD_CSR_RING_SIZE   = 12'h018;
localparam [11:0] TAD_CSR_RING_HEAD   = 12'h01C;
localparam [11:0] TAD_CSR_RING_TAIL   = 12'h020;
localparam [11:0] TAD_CSR_IRQ_STATUS  = 12'h024;
localparam [11:0] TAD_CSR_IRQ_ENABLE  = 12'h028;
localparam [11:0] TAD_CSR_LAST_JOB    = 12'h02C;
localparam [11:0] TAD_CSR_ERR_INFO    = 12'h030;
localparam [11:0] TAD_CSR_ERR_ADDR_LO = 12'h034;
localparam [11:0] TAD_CSR_ERR_ADDR_HI = 12'h038;
localparam [11:0] TAD_CSR_ERR_DETAIL  = 12'h03C;
localparam [11:0] TAD_CSR_ALARM       = 12'h040;
localparam [11:0] TAD_CSR_LAST_CAUSE  = 12'h044;
localparam [11:0] TAD_CSR_SELFTEST_FIRED = 12'h048;
localparam [11:0] TAD_CSR_INJ_CTRL    = 12'h050;
localparam [11:0] TAD_CSR_INJ_ADDR    = 12'h054;
localparam [11:0] TAD_CSR_SCRUB_CTRL  = 12'h058;
localparam [11:0] TAD_CSR_SCRUB_ROW   = 12'h05C;
localparam [11:0] TAD_CSR_SCRUB_SWEEPS = 12'h060;
localparam [11:0] TAD_CSR_SCRUB_UE    = 12'h064;
localparam [11:0] TAD_CSR_CNT_BASE    = 12'h100;

localparam [31:0] TAD_ID_VALUE        = 32'h5441_4430;

// CTRL
localparam TAD_CTRL_ENABLE   = 0;
localparam TAD_CTRL_ABORT    = 1;
localparam TAD_CTRL_RESUME   = 2;
localparam TAD_CTRL_SKIP     = 3;
localparam TAD_CTRL_SELFTEST = 4;
localparam TAD_CTRL_CNTCLR   = 5;

// STATUS
localparam TAD_STAT_IDLE     = 0;
localparam TAD_STAT_BUSY     = 1;
localparam TAD_STAT_HALTED   = 2;
localparam TAD_STAT_FATAL    = 3;
localparam TAD_STAT_FILLED   = 4;
localparam TAD_STAT_STDONE   = 5;
localparam TAD_STAT_STPASS   = 6;
localparam TAD_STAT_ABORTING = 7;
localparam TAD_STAT_DRAINED  = 8;

// IRQ_STATUS and IRQ_ENABLE
localparam TAD_IRQ_DONE      = 0;
localparam TAD_IRQ_ERROR     = 1;
localparam TAD_IRQ_ALARM_CE  = 2;
localparam TAD_IRQ_ALARM_UE  = 3;
localparam TAD_IRQ_FATAL     = 4;
localparam TAD_IRQ_STDONE    = 5;
localparam TAD_IRQ_SCRUB_UE  = 6;
localparam TAD_IRQ_BITS      = 7;

// ERR_INFO
localparam TAD_ERRI_CAUSE_LSB = 0;   // [4:0]
localparam TAD_ERRI_VALID     = 8;
localparam TAD_ERRI_OVERFLOW  = 9;
localparam TAD_ERRI_INDEX_LSB = 16;  // [31:16]

// ALARM: summary bits and sources, write one to clear
localparam TAD_ALM_CE        = 0;
localparam TAD_ALM_UE        = 1;
localparam TAD_ALM_ECC_CE    = 8;
localparam TAD_ALM_ECC_UE    = 9;
localparam TAD_ALM_RESIDUE   = 10;
localparam TAD_ALM_TRANSPORT = 11;
localparam TAD_ALM_LOCKSTEP  = 12;
localparam TAD_ALM_SELFTEST  = 13;
localparam TAD_ALM_WATCHDOG  = 14;
localparam TAD_ALM_SCRUB_UE  = 15;
localparam TAD_ALM_BITS      = 16;

// SELFTEST_FIRED: one bit per checker the self-test drives
localparam TAD_ST_ARRAY_INT  = 0;
localparam TAD_ST_ACC        = 1;
localparam TAD_ST_PPU        = 2;
localparam TAD_ST_ARRAY_FP   = 3;
localparam TAD_ST_DMA_RD     = 4;
localparam TAD_ST_DMA_WR     = 5;
localparam TAD_ST_LOCK_CMD   = 6;
localparam TAD_ST_LOCK_DMA   = 7;
localparam TAD_ST_ELEM       = 8;
localparam TAD_ST_BITS       = 9;
// Checkers the sequence reaches in this release; the others read zero
localparam [TAD_ST_BITS-1:0] TAD_ST_REACHED = 9'b1_1111_1111;

// INJ_CTRL
localparam TAD_INJ_ARM        = 0;
localparam TAD_INJ_TARGET     = 1;   // 0 scratchpad, 1 accumulator
localparam TAD_INJ_DOUBLE     = 2;
localparam TAD_INJ_BIT0_LSB   = 8;   // [14:8]
localparam TAD_INJ_BIT1_LSB   = 16;  // [22:16]

// BUILD
localparam TAD_BUILD_SCRUB    = 28;

// SCRUB_CTRL, SCRUB_ROW and SCRUB_UE
localparam TAD_SCRUB_ENABLE       = 0;
localparam TAD_SCRUB_INTERVAL_LSB = 16;  // [31:16]
localparam TAD_SCRUB_ROW_LSB      = 0;   // [15:0]
localparam TAD_SCRUB_UE_ADDR_LSB  = 0;   // [18:0], byte address, bits 2:0 zero
localparam TAD_SCRUB_UE_FULL      = 30;
localparam TAD_SCRUB_UE_VALID     = 31;

// 64-bit counters at TAD_CSR_CNT_BASE + 8 * index
localparam TAD_CNT_BUSY       = 0;
localparam TAD_CNT_ROWS       = 1;
localparam TAD_CNT_MAC_ACTIVE = 2;
localparam TAD_CNT_STALL_A    = 3;
localparam TAD_CNT_STALL_B    = 4;
localparam TAD_CNT_STALL_PARAM = 5;
localparam TAD_CNT_STALL_SPACING = 6;
localparam TAD_CNT_STALL_CREDIT = 7;
localparam TAD_CNT_DMA_RD_BYTES = 8;
localparam TAD_CNT_DMA_WR_BYTES = 9;
localparam TAD_CNT_JOBS       = 10;
localparam TAD_CNT_ECC_CE     = 11;
localparam TAD_CNT_ECC_UE     = 12;
localparam TAD_CNT_RESIDUE    = 13;
localparam TAD_CNT_TRANSPORT  = 14;
localparam TAD_CNT_LOCKSTEP   = 15;
localparam TAD_CNT_SCRUB_READS = 16;
localparam TAD_CNT_SCRUB_CE   = 17;
localparam TAD_CNT_SCRUB_UE   = 18;
localparam TAD_CNT_NUM        = 19;
/* verilator lint_on UNUSEDPARAM */
