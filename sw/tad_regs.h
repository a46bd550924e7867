/* Tadcaster-NPU register map, descriptor layout and codes */
#ifndef TAD_REGS_H
#define TAD_REGS_H

#include <stdint.h>

/* CSR byte offsets */
#define TAD_CSR_ID           0x000u
#define TAD_CSR_BUILD        0x004u
#define TAD_CSR_CTRL         0x008u
#define TAD_CSR_STATUS       0x00Cu
#define TAD_CSR_RING_BASE_LO 0x010u
#define TAD_CSR_RING_BASE_HI 0x014u
#define TAD_CSR_RING_SIZE    0x018u
#define TAD_CSR_RING_HEAD    0x01Cu
#define TAD_CSR_RING_TAIL    0x020u
#define TAD_CSR_IRQ_STATUS   0x024u
#define TAD_CSR_IRQ_ENABLE   0x028u
#define TAD_CSR_LAST_JOB     0x02Cu
#define TAD_CSR_ERR_INFO     0x030u
#define TAD_CSR_ERR_ADDR_LO  0x034u
#define TAD_CSR_ERR_ADDR_HI  0x038u
#define TAD_CSR_ERR_DETAIL   0x03Cu
#define TAD_CSR_ALARM        0x040u
#define TAD_CSR_LAST_CAUSE   0x044u
#define TAD_CSR_SELFTEST_FIRED 0x048u
#define TAD_CSR_INJ_CTRL     0x050u
#define TAD_CSR_INJ_ADDR     0x054u
#define TAD_CSR_SCRUB_CTRL   0x058u
#define TAD_CSR_SCRUB_ROW    0x05Cu
#define TAD_CSR_SCRUB_SWEEPS 0x060u
#define TAD_CSR_SCRUB_UE     0x064u
#define TAD_CSR_CNT_BASE     0x100u

/* Counter words, read the low word first */
#define TAD_CSR_CNT_LO(index) (TAD_CSR_CNT_BASE + 8u * (index))
#define TAD_CSR_CNT_HI(index) (TAD_CSR_CNT_BASE + 8u * (index) + 4u)

#define TAD_ID_VALUE 0x54414430u

/* BUILD */
#define TAD_BUILD_CHANNELS_LSB 0
#define TAD_BUILD_CHANNELS_MASK 0x000000FFu
#define TAD_BUILD_SPM_KIB_LSB 8
#define TAD_BUILD_SPM_KIB_MASK 0x00FFFF00u
#define TAD_BUILD_STAGE_LAT_LSB 24
#define TAD_BUILD_STAGE_LAT_MASK 0x0F000000u
#define TAD_BUILD_SCRUB 28
#define TAD_BUILD_SCRUB_MASK (1u << TAD_BUILD_SCRUB)
#define TAD_BUILD_LARGE 0x18020020u
#define TAD_BUILD_SMALL 0x18008010u

/* CTRL, bit positions and masks */
#define TAD_CTRL_ENABLE   0
#define TAD_CTRL_ABORT    1
#define TAD_CTRL_RESUME   2
#define TAD_CTRL_SKIP     3
#define TAD_CTRL_SELFTEST 4
#define TAD_CTRL_CNTCLR   5
#define TAD_CTRL_ENABLE_MASK   (1u << TAD_CTRL_ENABLE)
#define TAD_CTRL_ABORT_MASK    (1u << TAD_CTRL_ABORT)
#define TAD_CTRL_RESUME_MASK   (1u << TAD_CTRL_RESUME)
#define TAD_CTRL_SKIP_MASK     (1u << TAD_CTRL_SKIP)
#define TAD_CTRL_SELFTEST_MASK (1u << TAD_CTRL_SELFTEST)
#define TAD_CTRL_CNTCLR_MASK   (1u << TAD_CTRL_CNTCLR)

/* STATUS */
#define TAD_STAT_IDLE     0
#define TAD_STAT_BUSY     1
#define TAD_STAT_HALTED   2
#define TAD_STAT_FATAL    3
#define TAD_STAT_FILLED   4
#define TAD_STAT_STDONE   5
#define TAD_STAT_STPASS   6
#define TAD_STAT_ABORTING 7
#define TAD_STAT_DRAINED  8
#define TAD_STAT_IDLE_MASK     (1u << TAD_STAT_IDLE)
#define TAD_STAT_BUSY_MASK     (1u << TAD_STAT_BUSY)
#define TAD_STAT_HALTED_MASK   (1u << TAD_STAT_HALTED)
#define TAD_STAT_FATAL_MASK    (1u << TAD_STAT_FATAL)
#define TAD_STAT_FILLED_MASK   (1u << TAD_STAT_FILLED)
#define TAD_STAT_STDONE_MASK   (1u << TAD_STAT_STDONE)
#define TAD_STAT_STPASS_MASK   (1u << TAD_STAT_STPASS)
#define TAD_STAT_ABORTING_MASK (1u << TAD_STAT_ABORTING)
#define TAD_STAT_DRAINED_MASK  (1u << TAD_STAT_DRAINED)
/* Zero-fill done and the start-up self-test passed */
#define TAD_STAT_READY_MASK    0x00000070u

/* Ring registers */
#define TAD_RING_BASE_LO_MASK 0xFFFFFF80u
#define TAD_RING_BASE_HI_MASK 0x000000FFu
#define TAD_RING_INDEX_MASK   0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define TAD_IRQ_DONE     0
#define TAD_IRQ_ERROR    1
#define TAD_IRQ_ALARM_CE 2
#define TAD_IRQ_ALARM_UE 3
#define TAD_IRQ_FATAL    4
#define TAD_IRQ_STDONE   5
#define TAD_IRQ_SCRUB_UE 6
#define TAD_IRQ_BITS     7
#define TAD_IRQ_DONE_MASK     (1u << TAD_IRQ_DONE)
#define TAD_IRQ_ERROR_MASK    (1u << TAD_IRQ_ERROR)
#define TAD_IRQ_ALARM_CE_MASK (1u << TAD_IRQ_ALARM_CE)
#define TAD_IRQ_ALARM_UE_MASK (1u << TAD_IRQ_ALARM_UE)
#define TAD_IRQ_FATAL_MASK    (1u << TAD_IRQ_FATAL)
#define TAD_IRQ_STDONE_MASK   (1u << TAD_IRQ_STDONE)
#define TAD_IRQ_SCRUB_UE_MASK (1u << TAD_IRQ_SCRUB_UE)

/* LAST_JOB and LAST_CAUSE */
#define TAD_LAST_JOB_INDEX_LSB  0
#define TAD_LAST_JOB_INDEX_MASK 0x0000FFFFu
#define TAD_LAST_JOB_TAG_LSB    16
#define TAD_LAST_JOB_TAG_MASK   0xFFFF0000u
#define TAD_LAST_CAUSE_MASK     0x0000001Fu

/* ERR_INFO */
#define TAD_ERRI_CAUSE_LSB  0
#define TAD_ERRI_VALID      8
#define TAD_ERRI_OVERFLOW   9
#define TAD_ERRI_INDEX_LSB  16
#define TAD_ERRI_CAUSE_MASK    0x0000001Fu
#define TAD_ERRI_VALID_MASK    (1u << TAD_ERRI_VALID)
#define TAD_ERRI_OVERFLOW_MASK (1u << TAD_ERRI_OVERFLOW)
#define TAD_ERRI_INDEX_MASK    0xFFFF0000u
#define TAD_ERR_ADDR_HI_MASK   0x000000FFu
#define TAD_ERR_DETAIL_MASK    0x000000FFu

/* Word addresses in ERR_ADDR, INJ_ADDR and SCRUB_UE */
#define TAD_SPM_ADDR_WORD_LSB     3
#define TAD_ACC_ADDR_ROW_LSB      0
#define TAD_ACC_ADDR_ROW_MASK     0x000000FFu
#define TAD_ACC_ADDR_CHANNEL_LSB  8
#define TAD_ACC_ADDR_CHANNEL_MASK 0x0000FF00u
/* ERR_DETAIL of an accumulator word that missed its last write */
#define TAD_ERR_DETAIL_ACC_STALE  0x38u

/* ALARM, write one to clear */
#define TAD_ALM_CE        0
#define TAD_ALM_UE        1
#define TAD_ALM_ECC_CE    8
#define TAD_ALM_ECC_UE    9
#define TAD_ALM_RESIDUE   10
#define TAD_ALM_TRANSPORT 11
#define TAD_ALM_LOCKSTEP  12
#define TAD_ALM_SELFTEST  13
#define TAD_ALM_WATCHDOG  14
#define TAD_ALM_SCRUB_UE  15
#define TAD_ALM_BITS      16
#define TAD_ALM_CE_MASK        (1u << TAD_ALM_CE)
#define TAD_ALM_UE_MASK        (1u << TAD_ALM_UE)
#define TAD_ALM_ECC_CE_MASK    (1u << TAD_ALM_ECC_CE)
#define TAD_ALM_ECC_UE_MASK    (1u << TAD_ALM_ECC_UE)
#define TAD_ALM_RESIDUE_MASK   (1u << TAD_ALM_RESIDUE)
#define TAD_ALM_TRANSPORT_MASK (1u << TAD_ALM_TRANSPORT)
#define TAD_ALM_LOCKSTEP_MASK  (1u << TAD_ALM_LOCKSTEP)
#define TAD_ALM_SELFTEST_MASK  (1u << TAD_ALM_SELFTEST)
#define TAD_ALM_WATCHDOG_MASK  (1u << TAD_ALM_WATCHDOG)
#define TAD_ALM_SCRUB_UE_MASK  (1u << TAD_ALM_SCRUB_UE)

/* SELFTEST_FIRED: a checker the self-test made fire */
#define TAD_ST_ARRAY_INT  0
#define TAD_ST_ACC        1
#define TAD_ST_PPU        2
#define TAD_ST_ARRAY_FP   3
#define TAD_ST_DMA_RD     4
#define TAD_ST_DMA_WR     5
#define TAD_ST_LOCK_CMD   6
#define TAD_ST_LOCK_DMA   7
#define TAD_ST_ELEM       8
#define TAD_ST_BITS       9
/* Checkers reached in this release; a pass needs every one of them */
#define TAD_ST_REACHED    0x1FFu

/* INJ_CTRL */
#define TAD_INJ_ARM      0
#define TAD_INJ_TARGET   1
#define TAD_INJ_DOUBLE   2
#define TAD_INJ_BIT0_LSB 8
#define TAD_INJ_BIT1_LSB 16
#define TAD_INJ_ARM_MASK    (1u << TAD_INJ_ARM)
#define TAD_INJ_TARGET_MASK (1u << TAD_INJ_TARGET)
#define TAD_INJ_DOUBLE_MASK (1u << TAD_INJ_DOUBLE)
#define TAD_INJ_BIT0_MASK   0x00007F00u
#define TAD_INJ_BIT1_MASK   0x007F0000u

/* SCRUB_CTRL, SCRUB_ROW and SCRUB_UE */
#define TAD_SCRUB_ENABLE       0
#define TAD_SCRUB_INTERVAL_LSB 16
#define TAD_SCRUB_ROW_LSB      0
#define TAD_SCRUB_UE_ADDR_LSB  0
#define TAD_SCRUB_UE_FULL      30
#define TAD_SCRUB_UE_VALID     31
#define TAD_SCRUB_ENABLE_MASK   (1u << TAD_SCRUB_ENABLE)
#define TAD_SCRUB_INTERVAL_MASK 0xFFFF0000u
#define TAD_SCRUB_ROW_MASK      0x0000FFFFu
#define TAD_SCRUB_UE_ADDR_MASK  0x0007FFFFu
#define TAD_SCRUB_UE_FULL_MASK  (1u << TAD_SCRUB_UE_FULL)
#define TAD_SCRUB_UE_VALID_MASK (1u << TAD_SCRUB_UE_VALID)
/* Fewest cycles between two scrub reads, whatever INTERVAL says */
#define TAD_SCRUB_TURN          4
#define TAD_SCRUB_INTERVAL_BITS 16
/* Words the table of reported uncorrectable words holds */
#define TAD_SCRUB_UE_ENTRIES    8

/* Counter indices */
#define TAD_CNT_BUSY          0
#define TAD_CNT_ROWS          1
#define TAD_CNT_MAC_ACTIVE    2
#define TAD_CNT_STALL_A       3
#define TAD_CNT_STALL_B       4
#define TAD_CNT_STALL_PARAM   5
#define TAD_CNT_STALL_SPACING 6
#define TAD_CNT_STALL_CREDIT  7
#define TAD_CNT_DMA_RD_BYTES  8
#define TAD_CNT_DMA_WR_BYTES  9
#define TAD_CNT_JOBS          10
#define TAD_CNT_ECC_CE        11
#define TAD_CNT_ECC_UE        12
#define TAD_CNT_RESIDUE       13
#define TAD_CNT_TRANSPORT     14
#define TAD_CNT_LOCKSTEP      15
#define TAD_CNT_SCRUB_READS   16
#define TAD_CNT_SCRUB_CE      17
#define TAD_CNT_SCRUB_UE      18
#define TAD_CNT_NUM           19

/* Element formats */
#define TAD_FMT_INT4  0u
#define TAD_FMT_INT8  1u
#define TAD_FMT_E4M3  2u
#define TAD_FMT_E5M2  3u
#define TAD_FMT_BF16  4u
#define TAD_FMT_FP16  5u
#define TAD_FMT_INT32 6u
#define TAD_FMT_FP32  7u

/* Parameters of one output channel, in its group's parameter block */
#define TAD_PARAM_BYTES        8
#define TAD_PARAM_BIAS_OFFSET  0
#define TAD_PARAM_SCALE_OFFSET 4
#define TAD_PARAM_SHIFT_OFFSET 6

/* Job types */
#define TAD_OP_GEMM    0x01u
#define TAD_OP_CONV    0x02u
#define TAD_OP_DWCONV  0x03u
#define TAD_OP_ELTWISE 0x04u
#define TAD_OP_COPY    0x05u

/* Activation */
#define TAD_ACT_NONE  0u
#define TAD_ACT_RELU  1u
#define TAD_ACT_CLAMP 2u

/* Element-wise operations */
#define TAD_EW_ADD 0u
#define TAD_EW_SUB 1u
#define TAD_EW_MUL 2u
#define TAD_EW_MAX 3u
#define TAD_EW_MIN 4u

/* Error causes in LAST_CAUSE and ERR_INFO */
#define TAD_ERR_NONE        0u
#define TAD_ERR_OPCODE      1u
#define TAD_ERR_FORMAT      2u
#define TAD_ERR_ALIGN       3u
#define TAD_ERR_RANGE       4u
#define TAD_ERR_SHAPE       5u
#define TAD_ERR_UNSUPPORTED 6u
#define TAD_ERR_RD_SLVERR   7u
#define TAD_ERR_RD_DECERR   8u
#define TAD_ERR_WR_SLVERR   9u
#define TAD_ERR_WR_DECERR   10u
#define TAD_ERR_ECC_UE      11u
#define TAD_ERR_RESIDUE     12u
#define TAD_ERR_TRANSPORT   13u
#define TAD_ERR_LOCKSTEP    14u
#define TAD_ERR_ABORT       15u
#define TAD_ERR_DESC_RD     16u
#define TAD_ERR_WATCHDOG    17u

/*
 * Descriptor. 32 little-endian words. Each field has its bit position in
 * the whole descriptor (_LSB or _BIT, 32 * word + bit), its word, its shift
 * within the word and its mask in place. A 40-bit address has its low 32
 * bits in one word and bits 39:32 in bits 7:0 of the next, which has a word,
 * shift and mask (_HI_) but no position of its own.
 */
#define TAD_DESC_BYTES 128
#define TAD_DESC_BITS  1024
#define TAD_DESC_WORDS 32

typedef struct {
  uint32_t word[TAD_DESC_WORDS];
} tad_desc_t;

#define TAD_DESC_GET(desc, field) \
  (((desc)->word[field##_WORD] & field##_MASK) >> field##_SHIFT)
#define TAD_DESC_SET(desc, field, value)                               \
  ((desc)->word[field##_WORD] = ((desc)->word[field##_WORD] & ~field##_MASK) | \
                                (((uint32_t)(value) << field##_SHIFT) & field##_MASK))

/* Word 0: job */
#define TAD_D_OPCODE_LSB   0
#define TAD_D_OPCODE_WORD  0
#define TAD_D_OPCODE_SHIFT 0
#define TAD_D_OPCODE_MASK  0x000000FFu
#define TAD_D_IRQ_BIT      8
#define TAD_D_IRQ_WORD     0
#define TAD_D_IRQ_SHIFT    8
#define TAD_D_IRQ_MASK     0x00000100u
#define TAD_D_TAG_LSB      16
#define TAD_D_TAG_WORD     0
#define TAD_D_TAG_SHIFT    16
#define TAD_D_TAG_MASK     0xFFFF0000u

/* Word 1: formats and activation */
#define TAD_D_AFMT_LSB        32
#define TAD_D_AFMT_WORD       1
#define TAD_D_AFMT_SHIFT      0
#define TAD_D_AFMT_MASK       0x0000000Fu
#define TAD_D_BFMT_LSB        36
#define TAD_D_BFMT_WORD       1
#define TAD_D_BFMT_SHIFT      4
#define TAD_D_BFMT_MASK       0x000000F0u
#define TAD_D_OFMT_LSB        40
#define TAD_D_OFMT_WORD       1
#define TAD_D_OFMT_SHIFT      8
#define TAD_D_OFMT_MASK       0x00000F00u
#define TAD_D_ASIGNED_BIT     44
#define TAD_D_ASIGNED_WORD    1
#define TAD_D_ASIGNED_SHIFT   12
#define TAD_D_ASIGNED_MASK    0x00001000u
#define TAD_D_BSIGNED_BIT     45
#define TAD_D_BSIGNED_WORD    1
#define TAD_D_BSIGNED_SHIFT   13
#define TAD_D_BSIGNED_MASK    0x00002000u
#define TAD_D_OSIGNED_BIT     46
#define TAD_D_OSIGNED_WORD    1
#define TAD_D_OSIGNED_SHIFT   14
#define TAD_D_OSIGNED_MASK    0x00004000u
#define TAD_D_FSAT_BIT        47
#define TAD_D_FSAT_WORD       1
#define TAD_D_FSAT_SHIFT      15
#define TAD_D_FSAT_MASK       0x00008000u
#define TAD_D_ACT_LSB         48
#define TAD_D_ACT_WORD        1
#define TAD_D_ACT_SHIFT       16
#define TAD_D_ACT_MASK        0x00030000u
#define TAD_D_EWOP_LSB        52
#define TAD_D_EWOP_WORD       1
#define TAD_D_EWOP_SHIFT      20
#define TAD_D_EWOP_MASK       0x00700000u

/* Words 2-7: tensor addresses and resident bits */
#define TAD_D_AADDR_LSB       64
#define TAD_D_AADDR_WORD      2
#define TAD_D_AADDR_SHIFT     0
#define TAD_D_AADDR_MASK      0xFFFFFFFFu
#define TAD_D_AADDR_HI_WORD   3
#define TAD_D_AADDR_HI_SHIFT  0
#define TAD_D_AADDR_HI_MASK   0x000000FFu
#define TAD_D_ARES_BIT        104
#define TAD_D_ARES_WORD       3
#define TAD_D_ARES_SHIFT      8
#define TAD_D_ARES_MASK       0x00000100u
#define TAD_D_BADDR_LSB       128
#define TAD_D_BADDR_WORD      4
#define TAD_D_BADDR_SHIFT     0
#define TAD_D_BADDR_MASK      0xFFFFFFFFu
#define TAD_D_BADDR_HI_WORD   5
#define TAD_D_BADDR_HI_SHIFT  0
#define TAD_D_BADDR_HI_MASK   0x000000FFu
#define TAD_D_BRES_BIT        168
#define TAD_D_BRES_WORD       5
#define TAD_D_BRES_SHIFT      8
#define TAD_D_BRES_MASK       0x00000100u
#define TAD_D_CADDR_LSB       192
#define TAD_D_CADDR_WORD      6
#define TAD_D_CADDR_SHIFT     0
#define TAD_D_CADDR_MASK      0xFFFFFFFFu
#define TAD_D_CADDR_HI_WORD   7
#define TAD_D_CADDR_HI_SHIFT  0
#define TAD_D_CADDR_HI_MASK   0x000000FFu
#define TAD_D_CRES_BIT        232
#define TAD_D_CRES_WORD       7
#define TAD_D_CRES_SHIFT      8
#define TAD_D_CRES_MASK       0x00000100u

/* Words 8-10: shape */
#define TAD_D_INH_LSB         256
#define TAD_D_INH_WORD        8
#define TAD_D_INH_SHIFT       0
#define TAD_D_INH_MASK        0x0000FFFFu
#define TAD_D_INW_LSB         272
#define TAD_D_INW_WORD        8
#define TAD_D_INW_SHIFT       16
#define TAD_D_INW_MASK        0xFFFF0000u
#define TAD_D_INC_LSB         288
#define TAD_D_INC_WORD        9
#define TAD_D_INC_SHIFT       0
#define TAD_D_INC_MASK        0x0000FFFFu
#define TAD_D_OUTC_LSB        304
#define TAD_D_OUTC_WORD       9
#define TAD_D_OUTC_SHIFT      16
#define TAD_D_OUTC_MASK       0xFFFF0000u
#define TAD_D_OUTH_LSB        320
#define TAD_D_OUTH_WORD       10
#define TAD_D_OUTH_SHIFT      0
#define TAD_D_OUTH_MASK       0x0000FFFFu
#define TAD_D_OUTW_LSB        336
#define TAD_D_OUTW_WORD       10
#define TAD_D_OUTW_SHIFT      16
#define TAD_D_OUTW_MASK       0xFFFF0000u

/* Word 11: kernel, stride, dilation, top and left padding */
#define TAD_D_KH_LSB          352
#define TAD_D_KH_WORD         11
#define TAD_D_KH_SHIFT        0
#define TAD_D_KH_MASK         0x0000000Fu
#define TAD_D_KW_LSB          356
#define TAD_D_KW_WORD         11
#define TAD_D_KW_SHIFT        4
#define TAD_D_KW_MASK         0x000000F0u
#define TAD_D_SH_LSB          360
#define TAD_D_SH_WORD         11
#define TAD_D_SH_SHIFT        8
#define TAD_D_SH_MASK         0x00000F00u
#define TAD_D_SW_LSB          364
#define TAD_D_SW_WORD         11
#define TAD_D_SW_SHIFT        12
#define TAD_D_SW_MASK         0x0000F000u
#define TAD_D_DH_LSB          368
#define TAD_D_DH_WORD         11
#define TAD_D_DH_SHIFT        16
#define TAD_D_DH_MASK         0x000F0000u
#define TAD_D_DW_LSB          372
#define TAD_D_DW_WORD         11
#define TAD_D_DW_SHIFT        20
#define TAD_D_DW_MASK         0x00F00000u
#define TAD_D_PT_LSB          376
#define TAD_D_PT_WORD         11
#define TAD_D_PT_SHIFT        24
#define TAD_D_PT_MASK         0x0F000000u
#define TAD_D_PL_LSB          380
#define TAD_D_PL_WORD         11
#define TAD_D_PL_SHIFT        28
#define TAD_D_PL_MASK         0xF0000000u

/* Word 12: bottom and right padding, pad value, tile rows */
#define TAD_D_PB_LSB          384
#define TAD_D_PB_WORD         12
#define TAD_D_PB_SHIFT        0
#define TAD_D_PB_MASK         0x0000000Fu
#define TAD_D_PR_LSB          388
#define TAD_D_PR_WORD         12
#define TAD_D_PR_SHIFT        4
#define TAD_D_PR_MASK         0x000000F0u
#define TAD_D_PADV_LSB        392
#define TAD_D_PADV_WORD       12
#define TAD_D_PADV_SHIFT      8
#define TAD_D_PADV_MASK       0x0000FF00u
#define TAD_D_TILE_LSB        400
#define TAD_D_TILE_WORD       12
#define TAD_D_TILE_SHIFT      16
#define TAD_D_TILE_MASK       0x01FF0000u

/* Words 13-16: strides in bytes */
#define TAD_D_APIX_LSB        416
#define TAD_D_APIX_WORD       13
#define TAD_D_APIX_SHIFT      0
#define TAD_D_APIX_MASK       0xFFFFFFFFu
#define TAD_D_ALINE_LSB       448
#define TAD_D_ALINE_WORD      14
#define TAD_D_ALINE_SHIFT     0
#define TAD_D_ALINE_MASK      0xFFFFFFFFu
#define TAD_D_CPIX_LSB        480
#define TAD_D_CPIX_WORD       15
#define TAD_D_CPIX_SHIFT      0
#define TAD_D_CPIX_MASK       0xFFFFFFFFu
#define TAD_D_CLINE_LSB       512
#define TAD_D_CLINE_WORD      16
#define TAD_D_CLINE_SHIFT     0
#define TAD_D_CLINE_MASK      0xFFFFFFFFu

/* Words 17-22: staging regions in the scratchpad */
#define TAD_D_ASTG_LSB        544
#define TAD_D_ASTG_WORD       17
#define TAD_D_ASTG_SHIFT      0
#define TAD_D_ASTG_MASK       0x000FFFFFu
#define TAD_D_ASLOT_LSB       576
#define TAD_D_ASLOT_WORD      18
#define TAD_D_ASLOT_SHIFT     0
#define TAD_D_ASLOT_MASK      0x000FFFFFu
#define TAD_D_BSTG_LSB        608
#define TAD_D_BSTG_WORD       19
#define TAD_D_BSTG_SHIFT      0
#define TAD_D_BSTG_MASK       0x000FFFFFu
#define TAD_D_BSLOT_LSB       640
#define TAD_D_BSLOT_WORD      20
#define TAD_D_BSLOT_SHIFT     0
#define TAD_D_BSLOT_MASK      0x000FFFFFu
#define TAD_D_CSTG_LSB        672
#define TAD_D_CSTG_WORD       21
#define TAD_D_CSTG_SHIFT      0
#define TAD_D_CSTG_MASK       0x000FFFFFu
#define TAD_D_CSLOT_LSB       704
#define TAD_D_CSLOT_WORD      22
#define TAD_D_CSLOT_SHIFT     0
#define TAD_D_CSLOT_MASK      0x000FFFFFu

/* Word 23: output zero point and clamp bounds */
#define TAD_D_OZP_LSB         736
#define TAD_D_OZP_WORD        23
#define TAD_D_OZP_SHIFT       0
#define TAD_D_OZP_MASK        0x000000FFu
#define TAD_D_CMIN_LSB        752
#define TAD_D_CMIN_WORD       23
#define TAD_D_CMIN_SHIFT      16
#define TAD_D_CMIN_MASK       0x00FF0000u
#define TAD_D_CMAX_LSB        760
#define TAD_D_CMAX_WORD       23
#define TAD_D_CMAX_SHIFT      24
#define TAD_D_CMAX_MASK       0xFF000000u

/* Words 24-25: element-wise scales, zero points and shift */
#define TAD_D_EWSA_LSB        768
#define TAD_D_EWSA_WORD       24
#define TAD_D_EWSA_SHIFT      0
#define TAD_D_EWSA_MASK       0x0000FFFFu
#define TAD_D_EWSB_LSB        784
#define TAD_D_EWSB_WORD       24
#define TAD_D_EWSB_SHIFT      16
#define TAD_D_EWSB_MASK       0xFFFF0000u
#define TAD_D_EWZA_LSB        800
#define TAD_D_EWZA_WORD       25
#define TAD_D_EWZA_SHIFT      0
#define TAD_D_EWZA_MASK       0x000000FFu
#define TAD_D_EWZB_LSB        808
#define TAD_D_EWZB_WORD       25
#define TAD_D_EWZB_SHIFT      8
#define TAD_D_EWZB_MASK       0x0000FF00u
#define TAD_D_EWSH_LSB        816
#define TAD_D_EWSH_WORD       25
#define TAD_D_EWSH_SHIFT      16
#define TAD_D_EWSH_MASK       0x00FF0000u

/* Words 26-27: COPY shape */
#define TAD_D_CPYLEN_LSB      832
#define TAD_D_CPYLEN_WORD     26
#define TAD_D_CPYLEN_SHIFT    0
#define TAD_D_CPYLEN_MASK     0x00FFFFFFu
#define TAD_D_CPYLINES_LSB    864
#define TAD_D_CPYLINES_WORD   27
#define TAD_D_CPYLINES_SHIFT  0
#define TAD_D_CPYLINES_MASK   0x0000FFFFu
#define TAD_D_CPYPLANES_LSB   880
#define TAD_D_CPYPLANES_WORD  27
#define TAD_D_CPYPLANES_SHIFT 16
#define TAD_D_CPYPLANES_MASK  0xFFFF0000u

/* Word 28: K passes per B run, 0 for a whole channel group */
#define TAD_D_BRUN_LSB        896
#define TAD_D_BRUN_WORD       28
#define TAD_D_BRUN_SHIFT      0
#define TAD_D_BRUN_MASK       0x0000FFFFu

#endif /* TAD_REGS_H */
