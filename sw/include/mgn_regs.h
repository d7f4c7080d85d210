/* Mindelo-GNSS baseband: register, descriptor and report layout for firmware */
#ifndef MGN_REGS_H
#define MGN_REGS_H

#include <stdint.h>

/* unit windows, offsets from the block base */
#define MGN_WIN_CTL  0x0000u
#define MGN_WIN_FE   0x1000u
#define MGN_WIN_SNAP 0x2000u
#define MGN_WIN_CGEN 0x3000u
#define MGN_WIN_WIPE 0x4000u
#define MGN_WIN_FFT  0x5000u
#define MGN_WIN_DET  0x6000u
#define MGN_WIN_PK   0x7000u
#define MGN_WIN_ICM  0x8000u
#define MGN_WIN_GPC  0x9000u
#define MGN_WIN_TRK  0xA000u
#define MGN_WIN_LPA  0xB000u

/* control registers */
#define MGN_CTL_ID           0x000u
#define MGN_CTL_VERSION      0x004u
#define MGN_CTL_IRQ_STATUS   0x008u
#define MGN_CTL_IRQ_ENABLE   0x00Cu
#define MGN_CTL_QUEUE_STATUS 0x010u
#define MGN_CTL_PUSH         0x014u
#define MGN_CTL_PUSH_RESULT  0x018u
#define MGN_CTL_LAST_SEQ     0x01Cu
#define MGN_CTL_ABORT        0x020u
#define MGN_CTL_ABORT_FLUSH  0x024u
#define MGN_CTL_RUNNING_SEQ  0x028u
#define MGN_CTL_RING_BASE    0x02Cu
#define MGN_CTL_RING_SIZE    0x030u
#define MGN_CTL_RING_WR      0x034u
#define MGN_CTL_RING_RD      0x038u
#define MGN_CTL_HELD_STATUS  0x03Cu
#define MGN_CTL_HELD_SEQ     0x040u
#define MGN_CTL_HELD_ACK     0x044u
#define MGN_CTL_AXI_ERR      0x048u
#define MGN_CTL_DESC(w)      (0x100u + 4u * (uint32_t)(w))
#define MGN_CTL_HELD_WORD(k) (0x200u + 4u * (uint32_t)(k))

#define MGN_CTL_ID_VALUE 0x4D474E31u

/* VERSION */
#define MGN_VERSION_MAJOR(v) (((v) >> 16) & 0xFFFFu)
#define MGN_VERSION_MINOR(v) ((v) & 0xFFFFu)

/* IRQ_STATUS and IRQ_ENABLE bits */
#define MGN_IRQ_REPORT      (1u << 0)
#define MGN_IRQ_REFUSED     (1u << 1)
#define MGN_IRQ_AXI_ERR     (1u << 2)
#define MGN_IRQ_HELD        (1u << 3)
#define MGN_IRQ_GAP_A       (1u << 4)
#define MGN_IRQ_GAP_B       (1u << 5)
#define MGN_IRQ_OVF         (1u << 6)
#define MGN_IRQ_SNAP        (1u << 7)
#define MGN_IRQ_HIST        (1u << 8)
#define MGN_IRQ_QUEUE_EMPTY (1u << 9)
#define MGN_IRQ_ICM         (1u << 10)
#define MGN_IRQ_TRK         (1u << 11)
#define MGN_IRQ_LPA         (1u << 12)
#define MGN_IRQ_ALL         0x1FFFu

/* QUEUE_STATUS */
#define MGN_QUEUE_COUNT(v)   ((v) & 0x1Fu)
#define MGN_QUEUE_RUNNING    (1u << 8)
#define MGN_QUEUE_SEQ_VALID  (1u << 9)

/* PUSH, HELD_ACK */
#define MGN_PUSH_GO  1u
#define MGN_HELD_ACK 1u

/* PUSH_RESULT */
#define MGN_PUSH_REASON(v)  ((v) & 0xFFu)
#define MGN_PUSH_ACCEPTED   (1u << 8)

/* RING_SIZE, RING_WR, RING_RD */
#define MGN_RING_LOG2_MASK  0xFu
#define MGN_RING_INDEX_MASK 0xFFFFu
#define MGN_RING_ENTRY_BYTES 256u

/* HELD_STATUS */
#define MGN_HELD_VALID 1u

/* AXI_ERR */
#define MGN_AXI_ERR_REPORT (1u << 0)
#define MGN_AXI_ERR_DUMP   (1u << 1)
#define MGN_AXI_ERR_SLVERR (1u << 2)
#define MGN_AXI_ERR_DECERR (1u << 3)

/* push refusal codes, PUSH_RESULT.REASON */
#define MGN_REF_NONE        0u
#define MGN_REF_FULL        1u
#define MGN_REF_LOG2N       2u
#define MGN_REF_CELLS       3u
#define MGN_REF_BINS        4u
#define MGN_REF_PLANES      5u
#define MGN_REF_PASSES      6u
#define MGN_REF_PREFILT     7u
#define MGN_REF_WINDOW      8u
#define MGN_REF_RATE        9u
#define MGN_REF_DETECTOR    10u
#define MGN_REF_UNSUPPORTED 11u
#define MGN_REF_GEN         12u
#define MGN_REF_ROT         13u
#define MGN_REF_DUMP_ADDR   14u
#define MGN_REF_BRANCHES    15u
#define MGN_REF_CANDS       16u
#define MGN_REF_OVERLAY     17u
#define MGN_REF_SEG_DETECTOR 18u
#define MGN_REF_CODE_PLANES 19u
#define MGN_REF_SLOT_KEEP   20u
#define MGN_REF_MEM_RATE    21u
#define MGN_REF_MEM_RANGE   22u
#define MGN_REF_MEM_OVL     23u
#define MGN_REF_BOC_RATE    24u

/* job status codes, report word 0 */
#define MGN_ST_OK      0u
#define MGN_ST_ABORTED 1u
#define MGN_ST_LAPPED  2u
#define MGN_ST_NODATA  3u
#define MGN_ST_GAP     4u
#define MGN_ST_CONFIG  5u

/* descriptor word indexes */
#define MGN_DESC_WORDS     32u
#define MGN_DW_CTRL        0u
#define MGN_DW_GRID        1u
#define MGN_DW_ROT         2u
#define MGN_DW_PASS        3u
#define MGN_DW_WINDOW      4u
#define MGN_DW_TICK_LO     5u
#define MGN_DW_TICK_HI     6u
#define MGN_DW_SPP_LO      7u
#define MGN_DW_SPP_HI      8u
#define MGN_DW_POINT_RATE  9u
#define MGN_DW_CARR_FREQ   10u
#define MGN_DW_CARR_RATE   11u
#define MGN_DW_CARR_PHASE  12u
#define MGN_DW_SUB_FREQ    13u
#define MGN_DW_ROT_FREQ    14u
#define MGN_DW_CODE_SLIP   15u
#define MGN_DW_GEN_CTRL    16u
#define MGN_DW_GEN_LEN     17u
#define MGN_DW_G1_TAPS     18u
#define MGN_DW_G1_INIT     19u
#define MGN_DW_G2_TAPS     20u
#define MGN_DW_G2_INIT     21u
#define MGN_DW_G1_RESET    22u
#define MGN_DW_OVERLAY     23u
#define MGN_DW_CHIP_RATE   24u
#define MGN_DW_CODE_PHASE  25u
#define MGN_DW_SCALE       26u
#define MGN_DW_DET_SCALE   27u
#define MGN_DW_THRESH      28u
#define MGN_DW_DUMP_ADDR   29u
#define MGN_DW_EXCL        30u
#define MGN_DW_SUB_SLIP    31u

/* field helper: value v placed in a field of width w at bit lsb */
#define MGN_FIELD(v, lsb, w) ((((uint32_t)(v)) & ((1u << (w)) - 1u)) << (lsb))
#define MGN_GET(word, lsb, w) ((((uint32_t)(word)) >> (lsb)) & ((1u << (w)) - 1u))

/* CTRL */
#define MGN_CTRL_STREAM(v)   MGN_FIELD(v, 0, 1)
#define MGN_CTRL_BAND(v)     MGN_FIELD(v, 1, 2)
#define MGN_CTRL_RATE(v)     MGN_FIELD(v, 3, 2)
#define MGN_CTRL_DETECTOR(v) MGN_FIELD(v, 5, 3)
#define MGN_CTRL_DUMP        (1u << 8)
#define MGN_CTRL_EXCISE      (1u << 9)
#define MGN_CTRL_SEGMENT     (1u << 10)
#define MGN_CTRL_PCDD_REAL   (1u << 11)
#define MGN_CTRL_LOG2N(v)    MGN_FIELD(v, 12, 4)
#define MGN_CTRL_SEGMENTS(v) MGN_FIELD(v, 16, 8)
#define MGN_CTRL_TAG(v)      MGN_FIELD(v, 24, 8)

#define MGN_STREAM_A 0u
#define MGN_STREAM_B 1u
#define MGN_BAND_L1  0u
#define MGN_BAND_L2  1u
#define MGN_BAND_L5  2u
#define MGN_RATE_2M  0u
#define MGN_RATE_4M  1u
#define MGN_RATE_20M 2u
#define MGN_DET_COH   0u
#define MGN_DET_PCND  1u
#define MGN_DET_PCDD  2u
#define MGN_DET_GPCDD 3u
#define MGN_DET_MCDD  4u

/* GRID */
#define MGN_GRID_NROT(v)   MGN_FIELD(v, 0, 8)
#define MGN_GRID_NSUB(v)   MGN_FIELD(v, 8, 4)
#define MGN_GRID_PLANES(v) MGN_FIELD(v, 16, 7)
#define MGN_GRID_CODE_PLANES (1u << 23)
#define MGN_GRID_HOFF(v)   MGN_FIELD(v, 24, 8)

/* ROT, two signed 16-bit fields */
#define MGN_ROT_FIRST(v) MGN_FIELD(v, 0, 16)
#define MGN_ROT_STEP(v)  MGN_FIELD(v, 16, 16)

/* PASS */
#define MGN_PASS_COUNT(v) MGN_FIELD(v, 0, 16)
#define MGN_PASS_P(v)     MGN_FIELD(v, 16, 5)
#define MGN_PASS_GPC_M(v) MGN_FIELD(v, 24, 5)

/* THRESH */
#define MGN_THRESH_PSNR(v)   MGN_FIELD(v, 0, 16)
#define MGN_THRESH_CAND_N(v) MGN_FIELD(v, 16, 7)
#define MGN_THRESH_CAND_SRC  (1u << 23)

/* WINDOW */
#define MGN_WIN_START(v) MGN_FIELD(v, 0, 16)
#define MGN_WIN_LEN(v)   MGN_FIELD(v, 16, 16)

/* GEN_CTRL */
#define MGN_GEN_MODE(v)    MGN_FIELD(v, 0, 2)
#define MGN_GEN_G1_LEN(v)  MGN_FIELD(v, 4, 5)
#define MGN_GEN_G2_LEN(v)  MGN_FIELD(v, 9, 5)
#define MGN_GEN_OVL_LEN(v) MGN_FIELD(v, 14, 5)
#define MGN_GEN_OVL_EN     (1u << 19)
#define MGN_GEN_SLOT_KEEP(v) MGN_FIELD(v, 20, 2)
#define MGN_GEN_OVL_MEM    (1u << 22)
#define MGN_GEN_BOC_K(v)   MGN_FIELD(v, 24, 4)
#define MGN_GEN_BOC_COS    (1u << 28)

#define MGN_SLOT_KEEP_ALL 0u
#define MGN_SLOT_KEEP_CM  1u
#define MGN_SLOT_KEEP_CL  2u

#define MGN_GEN_GOLD   0u
#define MGN_GEN_SINGLE 1u
#define MGN_GEN_CMCL   2u
#define MGN_GEN_MEM    3u

/* code memory: chip i of a memory code is bit (i mod 32) of word MEM_BASE + i / 32;
   in GEN_MODE 3, G1_TAPS holds MEM_BASE, G2_TAPS OVL_BASE and G1_RESET OVL_MLEN */
#define MGN_CMEM_WORDS     8192u
#define MGN_CMEM_OVL_MAX   2048u
#define MGN_MEM_BASE(v)    MGN_FIELD(v, 0, 13)
#define MGN_OVL_BASE(v)    MGN_FIELD(v, 0, 13)
#define MGN_OVL_MLEN(v)    MGN_FIELD(v, 0, 12)

/* SCALE */
#define MGN_SCALE_FWD(v) MGN_FIELD(v, 0, 16)
#define MGN_SCALE_INV(v) MGN_FIELD(v, 16, 16)

/* default schedules: every forward stage halved, inverse stages 3 to 0 halved */
#define MGN_SCALE_INV_DEFAULT 0x000Fu
#define MGN_SCALE_DEFAULT(log2n) \
  (MGN_SCALE_FWD((1u << (log2n)) - 1u) | MGN_SCALE_INV(MGN_SCALE_INV_DEFAULT))

/* DET_SCALE, signed exponents */
#define MGN_DET_REF_EXP(v)    MGN_FIELD(v, 0, 8)
#define MGN_DET_PREV_EXP(v)   MGN_FIELD(v, 8, 6)
#define MGN_DET_STAT_SHIFT(v) MGN_FIELD(v, 16, 6)
#define MGN_DET_SEG_EXP(v)    MGN_FIELD(v, 24, 8)

/* EXCL */
#define MGN_EXCL_POINTS(v) MGN_FIELD(v, 0, 13)
#define MGN_EXCL_BINS(v)   MGN_FIELD(v, 16, 8)

/* push limits */
#define MGN_LOG2N_MIN     8u
#define MGN_LOG2N_MAX     13u
#define MGN_NROT_MAX      128u
#define MGN_NSUB_MAX      8u
#define MGN_BINS_MAX      128u
#define MGN_PLANES_MAX    20u
#define MGN_PLANES_CODE_MAX 75u
#define MGN_PASSES_MAX    2000u
#define MGN_PREFILT_MAX   20u
#define MGN_CELLS_MAX     32768u
#define MGN_CELLS_SEG_MAX 16384u
#define MGN_GEN_LEN_MAX   27u
#define MGN_OVL_LEN_MAX   20u
#define MGN_QUEUE_DEPTH   16u

/* report record: 32 words of 64 bits */
#define MGN_RPT_WORDS 32u
#define MGN_RPT_PEAKS 8u

/* word 0 */
#define MGN_RPT0_SEQ(w)      ((uint32_t)(w))
#define MGN_RPT0_TAG(w)      ((uint32_t)((w) >> 32) & 0xFFu)
#define MGN_RPT0_STATUS(w)   ((uint32_t)((w) >> 40) & 0xFFu)
#define MGN_RPT0_DECISION    (1ull << 48)
#define MGN_RPT0_FFT_SAT     (1ull << 49)
#define MGN_RPT0_GRID_SAT    (1ull << 50)
#define MGN_RPT0_DUMP_ERR    (1ull << 51)

/* word 1 */
#define MGN_RPT1_REF_TICK(w)    ((w) & 0xFFFFFFFFFFFFull)
#define MGN_RPT1_PASSES_DONE(w) ((uint32_t)((w) >> 48) & 0xFFFFu)

/* word 2 */
#define MGN_RPT2_PSNR(w)        ((int16_t)((w) & 0xFFFFu))
#define MGN_RPT2_PEAKS(w)       ((uint32_t)((w) >> 16) & 0xFu)
#define MGN_RPT2_NOISE_CELLS(w) ((uint32_t)((w) >> 32))

/* words 3 to 6 */
#define MGN_RPT_NOISE_SUM      3u
#define MGN_RPT_NOISE_SUMSQ_LO 4u
#define MGN_RPT_NOISE_SUMSQ_HI 5u
#define MGN_RPT_SAT_COUNTS     6u
#define MGN_RPT6_FFT_SAT_COUNT(w)  ((uint32_t)(w))
#define MGN_RPT6_GRID_SAT_COUNT(w) ((uint32_t)((w) >> 32))

/* peaks: word 8 + i, carriers: word 16 + i */
#define MGN_RPT_PEAK(i)          (8u + (i))
#define MGN_RPT_PEAK_CARRIER(i)  (16u + (i))
#define MGN_PEAK_VALUE(w)        ((uint32_t)(w))
#define MGN_PEAK_POINT(w)        ((uint32_t)((w) >> 32) & 0x1FFFu)
#define MGN_PEAK_BIN(w)          ((uint32_t)((w) >> 48) & 0x7Fu)
#define MGN_PEAK_PLANE(w)        ((uint32_t)((w) >> 56) & 0x7Fu)
#define MGN_PEAK_VALID           (1ull << 63)
#define MGN_PEAK_CARRIER(w)      ((uint32_t)(w))

/* unit windows: generated by sw/gen_unit_regs.py from doc/regs, do not edit */

/* fe window */
#define MGN_FE_STATUS 0x000u
#define MGN_FE_OVF_COUNT 0x004u
#define MGN_FE_DROP_COUNT 0x008u
#define MGN_FE_TICK_LO 0x00Cu
#define MGN_FE_TICK_HI 0x010u
#define MGN_FE_A_CTRL 0x100u
#define MGN_FE_A_CTRL_RESET 0x00000001u
#define MGN_FE_A_IF_FREQ 0x104u
#define MGN_FE_A_DC_CTRL 0x108u
#define MGN_FE_A_DC_I 0x10Cu
#define MGN_FE_A_DC_Q 0x110u
#define MGN_FE_A_HIST_WIN 0x114u
#define MGN_FE_A_GAP_COUNT 0x118u
#define MGN_FE_A_MISS_COUNT 0x11Cu
#define MGN_FE_A_HIST_FILL 0x120u
#define MGN_FE_A_HIST_I(n) (0x140u + 4u * (uint32_t)(n))
#define MGN_FE_A_HIST_Q(n) (0x180u + 4u * (uint32_t)(n))
#define MGN_FE_B_CTRL 0x200u
#define MGN_FE_B_CTRL_RESET 0x00000001u
#define MGN_FE_B_IF_FREQ 0x204u
#define MGN_FE_B_DC_CTRL 0x208u
#define MGN_FE_B_DC_I 0x20Cu
#define MGN_FE_B_DC_Q 0x210u
#define MGN_FE_B_HIST_WIN 0x214u
#define MGN_FE_B_GAP_COUNT 0x218u
#define MGN_FE_B_MISS_COUNT 0x21Cu
#define MGN_FE_B_HIST_FILL 0x220u
#define MGN_FE_B_HIST_I(n) (0x240u + 4u * (uint32_t)(n))
#define MGN_FE_B_HIST_Q(n) (0x280u + 4u * (uint32_t)(n))

/* snap window */
#define MGN_SNAP_CTRL 0x000u
#define MGN_SNAP_THRESH 0x004u
#define MGN_SNAP_THRESH_RESET 0x00000010u
#define MGN_SNAP_STATUS 0x008u
#define MGN_SNAP_EVENTS 0x00Cu
#define MGN_SNAP_SESSION_TICK_LO 0x010u
#define MGN_SNAP_SESSION_TICK_HI 0x014u
#define MGN_SNAP_WRAP_TICK_LO 0x018u
#define MGN_SNAP_WRAP_TICK_HI 0x01Cu
#define MGN_SNAP_LAST_TICK_LO 0x020u
#define MGN_SNAP_LAST_TICK_HI 0x024u
#define MGN_SNAP_WR_PTR 0x028u
#define MGN_SNAP_RD0_STATUS 0x030u
#define MGN_SNAP_RD1_STATUS 0x034u
#define MGN_SNAP_RD1_TICK_LO 0x040u
#define MGN_SNAP_RD1_TICK_HI 0x044u
#define MGN_SNAP_RD1_LEN 0x048u
#define MGN_SNAP_RD1_CTRL 0x04Cu
#define MGN_SNAP_RD1_CMD 0x050u
#define MGN_SNAP_RD1_COUNT 0x054u
#define MGN_SNAP_RD1_SIG 0x058u

/* cgen window */
#define MGN_CGEN_STATUS 0x000u
#define MGN_CGEN_CHIP 0x004u
#define MGN_CGEN_G1_STATE 0x008u
#define MGN_CGEN_G2_STATE 0x00Cu
#define MGN_CGEN_L2C_SEL 0x010u
#define MGN_CGEN_PERIOD 0x014u
#define MGN_CGEN_MEM_ADDR 0x020u
#define MGN_CGEN_MEM_DATA 0x024u
#define MGN_CGEN_MEM_WAIT 0x028u

/* wipe window */
#define MGN_WIPE_STATUS 0x000u
#define MGN_WIPE_BLOCKS_FILLED 0x004u
#define MGN_WIPE_BLOCKS_TAKEN 0x008u
#define MGN_WIPE_SAT_COUNT 0x00Cu
#define MGN_WIPE_NCO_PHASE_LO 0x010u
#define MGN_WIPE_NCO_PHASE_HI 0x014u
#define MGN_WIPE_NCO_FREQ_LO 0x018u
#define MGN_WIPE_NCO_FREQ_HI 0x01Cu
#define MGN_WIPE_FILL_POS 0x020u
#define MGN_WIPE_WIN_TICK_LO 0x024u
#define MGN_WIPE_WIN_TICK_HI 0x028u
#define MGN_WIPE_WIN_LEN 0x02Cu
#define MGN_WIPE_LAST_EXP 0x030u

/* fft window */
#define MGN_FFT_STATUS 0x000u
#define MGN_FFT_STATUS_RESET 0x00000001u
#define MGN_FFT_FWD_FRAMES 0x004u
#define MGN_FFT_INV_FRAMES 0x008u
#define MGN_FFT_EXPONENTS 0x00Cu
#define MGN_FFT_SAT_COUNT 0x010u
#define MGN_FFT_FRAME_SAT 0x014u
#define MGN_FFT_PASS_COUNT 0x018u
#define MGN_FFT_PASS_FIRST 0x01Cu
#define MGN_FFT_PASS_LAST 0x020u
#define MGN_FFT_PASS_MAX 0x024u

/* det window */
#define MGN_DET_STATUS 0x000u
#define MGN_DET_STATUS_RESET 0x00000001u
#define MGN_DET_LAST_FRAME 0x004u
#define MGN_DET_PASSES_DONE 0x008u
#define MGN_DET_SAT_COUNT 0x00Cu
#define MGN_DET_FRAMES 0x010u
#define MGN_DET_CELL_ADDR 0x014u
#define MGN_DET_CELL_RE 0x018u
#define MGN_DET_CELL_IM 0x01Cu
#define MGN_DET_CELL_PREV 0x020u

/* pk window */
#define MGN_PK_STATUS 0x000u
#define MGN_PK_STATUS_RESET 0x00000001u
#define MGN_PK_PSNR 0x004u
#define MGN_PK_PEAKS 0x008u
#define MGN_PK_RPT_IDX 0x00Cu
#define MGN_PK_RPT_LO 0x010u
#define MGN_PK_RPT_HI 0x014u

/* icm window */
#define MGN_ICM_CTRL 0x000u
#define MGN_ICM_STATUS 0x004u
#define MGN_ICM_IRQ_EN 0x008u
#define MGN_ICM_THRESH 0x00Cu
#define MGN_ICM_THRESH_RESET 0x04000000u
#define MGN_ICM_TONE_CFG 0x010u
#define MGN_ICM_TONE_CFG_RESET 0x00000201u
#define MGN_ICM_NOTCH_CFG 0x014u
#define MGN_ICM_NOTCH_CFG_RESET 0x000000C6u
#define MGN_ICM_EXC_CFG 0x018u
#define MGN_ICM_EXC_CFG_RESET 0x00100180u
#define MGN_ICM_SNAP_TICK_LO 0x01Cu
#define MGN_ICM_SNAP_TICK_HI 0x020u
#define MGN_ICM_CMD 0x024u
#define MGN_ICM_SWEEP_COUNT 0x028u
#define MGN_ICM_SWEEP_INFO 0x02Cu
#define MGN_ICM_A_TONE_FREQ(n) (0x100u + 16u * (uint32_t)(n))
#define MGN_ICM_A_TONE_POWER(n) (0x104u + 16u * (uint32_t)(n))
#define MGN_ICM_A_TONE_INFO(n) (0x108u + 16u * (uint32_t)(n))
#define MGN_ICM_A_NOTCH_FREQ(n) (0x10Cu + 16u * (uint32_t)(n))
#define MGN_ICM_B_TONE_FREQ(n) (0x140u + 16u * (uint32_t)(n))
#define MGN_ICM_B_TONE_POWER(n) (0x144u + 16u * (uint32_t)(n))
#define MGN_ICM_B_TONE_INFO(n) (0x148u + 16u * (uint32_t)(n))
#define MGN_ICM_B_NOTCH_FREQ(n) (0x14Cu + 16u * (uint32_t)(n))

/* gpc window */
#define MGN_GPC_STATUS 0x000u
#define MGN_GPC_STATUS_RESET 0x00000001u
#define MGN_GPC_CTRL 0x004u
#define MGN_GPC_STALLS 0x008u
#define MGN_GPC_TAPPED 0x00Cu
#define MGN_GPC_RES_SEL 0x010u
#define MGN_GPC_RES_INFO 0x014u
#define MGN_GPC_RES_STAT_LO 0x018u
#define MGN_GPC_RES_STAT_HI 0x01Cu
#define MGN_GPC_RES_NEXT_LO 0x020u
#define MGN_GPC_RES_NEXT_HI 0x024u
#define MGN_GPC_RES_CENTRE 0x028u
#define MGN_GPC_RES_LOWER 0x02Cu
#define MGN_GPC_RES_UPPER 0x030u
#define MGN_GPC_CAND(n) (0x100u + 4u * (uint32_t)(n))

/* trk window */
#define MGN_TRK_CTRL(n) (0x000u + 128u * (uint32_t)(n))
#define MGN_TRK_STATUS(n) (0x004u + 128u * (uint32_t)(n))
#define MGN_TRK_CARR_FREQ(n) (0x008u + 128u * (uint32_t)(n))
#define MGN_TRK_CODE_FREQ(n) (0x00Cu + 128u * (uint32_t)(n))
#define MGN_TRK_GEN_CTRL(n) (0x010u + 128u * (uint32_t)(n))
#define MGN_TRK_GEN_LEN(n) (0x014u + 128u * (uint32_t)(n))
#define MGN_TRK_G1_TAPS(n) (0x018u + 128u * (uint32_t)(n))
#define MGN_TRK_G1_INIT(n) (0x01Cu + 128u * (uint32_t)(n))
#define MGN_TRK_G2_TAPS(n) (0x020u + 128u * (uint32_t)(n))
#define MGN_TRK_G2_INIT(n) (0x024u + 128u * (uint32_t)(n))
#define MGN_TRK_G1_RESET(n) (0x028u + 128u * (uint32_t)(n))
#define MGN_TRK_OVERLAY(n) (0x02Cu + 128u * (uint32_t)(n))
#define MGN_TRK_EPOCH_STEPS(n) (0x030u + 128u * (uint32_t)(n))
#define MGN_TRK_SPACING(n) (0x034u + 128u * (uint32_t)(n))
#define MGN_TRK_DATA_BITS(n) (0x038u + 128u * (uint32_t)(n))
#define MGN_TRK_FREQ_TICK(n) (0x03Cu + 128u * (uint32_t)(n))
#define MGN_TRK_DUMP_SEQ(n) (0x040u + 128u * (uint32_t)(n))
#define MGN_TRK_DUMP_TICK_LO(n) (0x044u + 128u * (uint32_t)(n))
#define MGN_TRK_DUMP_TICK_HI(n) (0x048u + 128u * (uint32_t)(n))
#define MGN_TRK_VE_I(n) (0x04Cu + 128u * (uint32_t)(n))
#define MGN_TRK_VE_Q(n) (0x050u + 128u * (uint32_t)(n))
#define MGN_TRK_E_I(n) (0x054u + 128u * (uint32_t)(n))
#define MGN_TRK_E_Q(n) (0x058u + 128u * (uint32_t)(n))
#define MGN_TRK_P_I(n) (0x05Cu + 128u * (uint32_t)(n))
#define MGN_TRK_P_Q(n) (0x060u + 128u * (uint32_t)(n))
#define MGN_TRK_L_I(n) (0x064u + 128u * (uint32_t)(n))
#define MGN_TRK_L_Q(n) (0x068u + 128u * (uint32_t)(n))
#define MGN_TRK_VL_I(n) (0x06Cu + 128u * (uint32_t)(n))
#define MGN_TRK_VL_Q(n) (0x070u + 128u * (uint32_t)(n))
#define MGN_TRK_REFUSE(n) (0x074u + 128u * (uint32_t)(n))
#define MGN_TRK_JUMP_TICK(n) (0x078u + 128u * (uint32_t)(n))
#define MGN_TRK_IRQ_STATUS 0xC00u
#define MGN_TRK_IRQ_ENABLE 0xC04u
#define MGN_TRK_CMD 0xC08u
#define MGN_TRK_CMD_TICK_LO 0xC0Cu
#define MGN_TRK_CMD_TICK_HI 0xC10u
#define MGN_TRK_CMD_CHIP 0xC14u
#define MGN_TRK_CMD_CODE_PHASE 0xC18u
#define MGN_TRK_CMD_CARR_PHASE 0xC1Cu
#define MGN_TRK_RUNNING 0xC20u
#define MGN_TRK_DUMP_READY 0xC24u
#define MGN_TRK_EPOCH_TICK_LO 0xC28u
#define MGN_TRK_EPOCH_TICK_HI 0xC2Cu
#define MGN_TRK_LATCH_VALID 0xC30u
#define MGN_TRK_LATCH_CHIP(n) (0xC80u + 4u * (uint32_t)(n))
#define MGN_TRK_LATCH_CODE(n) (0xD00u + 4u * (uint32_t)(n))
#define MGN_TRK_LATCH_CYCLES(n) (0xD80u + 4u * (uint32_t)(n))
#define MGN_TRK_LATCH_CARR(n) (0xE00u + 4u * (uint32_t)(n))
#define MGN_TRK_LATCH_PERIOD(n) (0xE80u + 4u * (uint32_t)(n))

/* lpa window */
#define MGN_LPA_IRQ_STATUS 0x000u
#define MGN_LPA_IRQ_ENABLE 0x004u
#define MGN_LPA_OVERRIDE 0x008u
#define MGN_LPA_PL_CFG 0x00Cu
#define MGN_LPA_PL_CFG_RESET 0x10000800u
#define MGN_LPA_LOCK_CFG 0x010u
#define MGN_LPA_LOCK_CFG_RESET 0x00080503u
#define MGN_LPA_CN_CFG 0x014u
#define MGN_LPA_CN_CFG_RESET 0x1E002100u
#define MGN_LPA_LOCK_EVT 0x018u
#define MGN_LPA_LOSS_EVT 0x01Cu
#define MGN_LPA_CNLOSS_EVT 0x020u
#define MGN_LPA_BITSYNC_EVT 0x024u
#define MGN_LPA_DROP_COUNT 0x028u
#define MGN_LPA_STALE_COUNT 0x02Cu
#define MGN_LPA_GAP_COUNT 0x030u
#define MGN_LPA_DUMP_COUNT 0x034u
#define MGN_LPA_QUEUE 0x038u
#define MGN_LPA_CTRL 0x03Cu
#define MGN_LPA_EPOCH_CTRL 0x040u
#define MGN_LPA_EPOCH_PERIOD 0x044u
#define MGN_LPA_EPOCH_PERIOD_RESET 0x000007FEu
#define MGN_LPA_EPOCH_START_LO 0x048u
#define MGN_LPA_EPOCH_START_HI 0x04Cu
#define MGN_LPA_EPOCH_NEXT_LO 0x050u
#define MGN_LPA_EPOCH_NEXT_HI 0x054u
#define MGN_LPA_EPOCH_LAST_LO 0x058u
#define MGN_LPA_EPOCH_LAST_HI 0x05Cu
#define MGN_LPA_EPOCH_COUNT 0x060u
#define MGN_LPA_EPOCH_STATUS 0x064u
#define MGN_LPA_HO_CTRL 0x080u
#define MGN_LPA_HO_SEQ 0x084u
#define MGN_LPA_HO_MARGIN 0x088u
#define MGN_LPA_HO_MARGIN_RESET 0x000003E8u
#define MGN_LPA_HO_RATIO 0x08Cu
#define MGN_LPA_HO_RATIO_RESET 0x002A8E4Cu
#define MGN_LPA_HO_STATUS 0x090u
#define MGN_LPA_HO_TICK_LO 0x094u
#define MGN_LPA_HO_TICK_HI 0x098u
#define MGN_LPA_HO_CHIP 0x09Cu
#define MGN_LPA_HO_CODE_PHASE 0x0A0u
#define MGN_LPA_HO_CODE_FREQ 0x0A4u
#define MGN_LPA_HO_CARR_FREQ 0x0A8u
#define MGN_LPA_RPT_KEPT 0x0ACu
#define MGN_LPA_RPT_SEQ(n) (0x0B0u + 4u * (uint32_t)(n))
#define MGN_LPA_CARR_K(n) (0x100u + 4u * (uint32_t)(n))
#define MGN_LPA_CARR_F(n) (0x180u + 4u * (uint32_t)(n))
#define MGN_LPA_CODE_K(n) (0x200u + 4u * (uint32_t)(n))
#define MGN_LPA_CH_STATUS(n) (0x280u + 4u * (uint32_t)(n))
#define MGN_LPA_CH_LOCK(n) (0x300u + 4u * (uint32_t)(n))
#define MGN_LPA_SPM_CFG(n) (0x380u + 4u * (uint32_t)(n))
#define MGN_LPA_SPM_STATUS(n) (0x400u + 4u * (uint32_t)(n))

/* end of generated unit windows */

#endif
