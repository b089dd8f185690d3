/* Tundra-CE register map, byte offsets from the block's APB base */
#ifndef TCE_REGS_H
#define TCE_REGS_H

#include <stdint.h>

/* Offsets */
#define TCE_ID                 0x000u
#define TCE_VERSION            0x004u
#define TCE_CTRL               0x008u
#define TCE_STATUS             0x00Cu
#define TCE_CFG0               0x010u
#define TCE_CFG1               0x014u
#define TCE_CFG2               0x018u
#define TCE_SIGMA2_FLOOR       0x01Cu
#define TCE_IDLE_LIMIT         0x020u
#define TCE_COVER              0x024u
#define TCE_CFG3               0x028u
#define TCE_IRQ_STATUS         0x030u
#define TCE_IRQ_ENABLE         0x034u
#define TCE_LAST_CAUSE         0x038u
#define TCE_SEQ                0x03Cu

#define TCE_CNT_STREAMS        0x040u
#define TCE_CNT_TONE_GAP       0x044u
#define TCE_CNT_TONE_DUP       0x048u
#define TCE_CNT_EARLY_LAST     0x04Cu
#define TCE_CNT_MISSING_LAST   0x050u
#define TCE_CNT_TRUNCATED      0x054u
#define TCE_CNT_NO_BANK        0x058u
#define TCE_CNT_STRAY          0x05Cu
#define TCE_CNT_SAT            0x060u
#define TCE_CNT_ERASED         0x064u
#define TCE_CNT_EXCISED        0x068u
#define TCE_CNT_LOW_CONF       0x06Cu
#define TCE_CNT_OUT_SAT        0x070u
#define TCE_CNT_PACKETS        0x074u

#define TCE_TONE_MAP_BASE      0x100u
#define TCE_TONE_MAP_WORDS     16u
#define TCE_TONE_MAP(w)        (TCE_TONE_MAP_BASE + 4u * (uint32_t)(w))
#define TCE_TRAINING_BASE      0x200u
#define TCE_TRAINING_WORDS     32u
#define TCE_TRAINING(w)        (TCE_TRAINING_BASE + 4u * (uint32_t)(w))

/* Reset values, zero for every register and table word not listed */
#define TCE_ID_VALUE           0x54434531u
#define TCE_VERSION_VALUE      0x00010000u
#define TCE_CFG0_RESET         0x00023330u
#define TCE_CFG1_RESET         0x00000100u
#define TCE_CFG2_RESET         0x00180600u
#define TCE_SIGMA2_FLOOR_RESET 0x00000000u
#define TCE_IDLE_LIMIT_RESET   0x00000000u
#define TCE_COVER_RESET        0x00006CA0u
#define TCE_CFG3_RESET         0x0000000Cu

/* VERSION */
#define TCE_VERSION_MINOR_SHIFT 0u
#define TCE_VERSION_MINOR_MASK  0x0000FFFFu
#define TCE_VERSION_MAJOR_SHIFT 16u
#define TCE_VERSION_MAJOR_MASK  0xFFFF0000u

/* CTRL, write one to act, reads zero */
#define TCE_CTRL_APPLY          (1u << 0)
#define TCE_CTRL_CLEAR_COUNTERS (1u << 1)

/* STATUS */
#define TCE_STATUS_BANK_SHIFT(b) (3u * (uint32_t)(b))
#define TCE_STATUS_BANK_MASK(b)  (0x7u << TCE_STATUS_BANK_SHIFT(b))

/* Bank states */
#define TCE_BANK_FREE          0u
#define TCE_BANK_INGEST        1u
#define TCE_BANK_QUEUED        2u
#define TCE_BANK_PROCESS       3u
#define TCE_BANK_READY         4u
#define TCE_BANK_DRAIN         5u

/* CFG0 */
#define TCE_CFG0_N_LOG_SHIFT     0u
#define TCE_CFG0_N_LOG_MASK      0x00000003u
#define TCE_CFG0_CP_EIGHTH_SHIFT 2u
#define TCE_CFG0_CP_EIGHTH_MASK  0x00000004u
#define TCE_CFG0_NRX_M1_SHIFT    4u
#define TCE_CFG0_NRX_M1_MASK     0x00000030u
#define TCE_CFG0_NSS_M1_SHIFT    8u
#define TCE_CFG0_NSS_M1_MASK     0x00000300u
#define TCE_CFG0_NSYM_M1_SHIFT   12u
#define TCE_CFG0_NSYM_M1_MASK    0x00003000u
#define TCE_CFG0_NITER_M1_SHIFT  16u
#define TCE_CFG0_NITER_M1_MASK   0x00030000u

/* CFG1, OUT_SCALE is a signed 6-bit field */
#define TCE_CFG1_PRECURSOR_SHIFT 0u
#define TCE_CFG1_PRECURSOR_MASK  0x000000FFu
#define TCE_CFG1_LMIN_SHIFT      8u
#define TCE_CFG1_LMIN_MASK       0x0000FF00u
#define TCE_CFG1_OUT_SCALE_SHIFT 16u
#define TCE_CFG1_OUT_SCALE_MASK  0x003F0000u

/* A CFG1 write outside these limits gets PSLVERR and changes nothing */
#define TCE_PRECURSOR_MAX      128u
#define TCE_LMIN_MIN           1u
#define TCE_LMIN_MAX           128u

/* CFG2, BETA has 8 fraction bits */
#define TCE_CFG2_BETA_SHIFT       0u
#define TCE_CFG2_BETA_MASK        0x0000FFFFu
#define TCE_CFG2_LONG_RATIO_SHIFT 16u
#define TCE_CFG2_LONG_RATIO_MASK  0x00FF0000u

/* CFG3, jammed-tone detector threshold, 0 disables it */
#define TCE_CFG3_GAMMA_SHIFT      0u
#define TCE_CFG3_GAMMA_MASK       0x000000FFu

/* Unsigned floating values (SIGMA2_FLOOR and the noise variances of
 * header beat 1): mantissa * 2^exponent, with the mantissa zero or in
 * [0x8000, 0xFFFF] and a signed exponent. */
#define TCE_FLOAT_MANT_SHIFT   0u
#define TCE_FLOAT_MANT_MASK    0x0000FFFFu
#define TCE_FLOAT_EXP_SHIFT    16u
#define TCE_FLOAT_EXP_MASK     0x00FF0000u
#define TCE_FLOAT_MAX          0x007FFFFFu

/* IDLE_LIMIT, zero disables */
#define TCE_IDLE_LIMIT_SHIFT   0u
#define TCE_IDLE_LIMIT_MASK    0x0000FFFFu

/* COVER, bit set means C[s][n] = -1 */
#define TCE_COVER_BIT(s, n)    (1u << (4u * (uint32_t)(s) + (uint32_t)(n)))

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define TCE_IRQ_DONE           (1u << 0)
#define TCE_IRQ_ABORT          (1u << 1)
#define TCE_IRQ_DROP           (1u << 2)
#define TCE_IRQ_LOW_CONF       (1u << 3)
#define TCE_IRQ_STRAY          (1u << 4)
#define TCE_IRQ_ALL            0x0000001Fu

/* LAST_CAUSE and SEQ */
#define TCE_LAST_CAUSE_MASK    0x00000007u
#define TCE_SEQ_MASK           0x0000FFFFu

/* Cause codes */
#define TCE_CAUSE_NONE         0u
#define TCE_CAUSE_STREAMS      1u
#define TCE_CAUSE_TONE_GAP     2u
#define TCE_CAUSE_TONE_DUP     3u
#define TCE_CAUSE_EARLY_LAST   4u
#define TCE_CAUSE_MISSING_LAST 5u
#define TCE_CAUSE_TRUNCATED    6u
#define TCE_CAUSE_NO_BANK      7u

/* Training quadrants, the symbol on a tone is j^q */
#define TCE_QUADRANT_1         0u
#define TCE_QUADRANT_J         1u
#define TCE_QUADRANT_MINUS_1   2u
#define TCE_QUADRANT_MINUS_J   3u

/* Output TUSER */
#define TCE_TUSER_HEADER       (1u << 0)
#define TCE_TUSER_BEAT_SHIFT   1u
#define TCE_TUSER_BEAT_MASK    0x000Eu
#define TCE_TUSER_TONE_SHIFT   4u
#define TCE_TUSER_TONE_MASK    0x1FF0u

/* Header beats */
#define TCE_HEADER_BEATS       6u

/* Header beat 0, lane 0 (TDATA bits 31:0) */
#define TCE_HEADER0_SEQ_SHIFT       0u
#define TCE_HEADER0_SEQ_MASK        0x0000FFFFu
#define TCE_HEADER0_N_LOG_SHIFT     16u
#define TCE_HEADER0_N_LOG_MASK      0x00030000u
#define TCE_HEADER0_CP_EIGHTH_SHIFT 18u
#define TCE_HEADER0_CP_EIGHTH_MASK  0x00040000u
#define TCE_HEADER0_NRX_M1_SHIFT    19u
#define TCE_HEADER0_NRX_M1_MASK     0x00180000u
#define TCE_HEADER0_NSS_M1_SHIFT    21u
#define TCE_HEADER0_NSS_M1_MASK     0x00600000u
#define TCE_HEADER0_NSYM_M1_SHIFT   23u
#define TCE_HEADER0_NSYM_M1_MASK    0x01800000u
#define TCE_HEADER0_NITER_M1_SHIFT  25u
#define TCE_HEADER0_NITER_M1_MASK   0x06000000u

/* Header beat 0, lane 1 (TDATA bits 63:32) */
#define TCE_HEADER0_PRECURSOR_SHIFT 0u
#define TCE_HEADER0_PRECURSOR_MASK  0x000000FFu
#define TCE_HEADER0_LMIN_SHIFT      8u
#define TCE_HEADER0_LMIN_MASK       0x0000FF00u
#define TCE_HEADER0_SATURATED_SHIFT 16u
#define TCE_HEADER0_SATURATED_MASK  0xFFFF0000u

/* Header beat 0, lane 2 (TDATA bits 95:64) */
#define TCE_HEADER0_ERASED_SHIFT    0u
#define TCE_HEADER0_ERASED_MASK     0x0000FFFFu
#define TCE_HEADER0_USED_SHIFT      16u
#define TCE_HEADER0_USED_MASK       0x03FF0000u

/* Antenna lane of header beat 1 */
#define TCE_ANT_NOISE_MASK     0x00FFFFFFu
#define TCE_ANT_FLAGGED_SHIFT  24u
#define TCE_ANT_FLAGGED_MASK   0xFF000000u

/* Link record, one 32-bit lane of header beats 2 to 5 */
#define TCE_LINK_TAPS_SHIFT    0u
#define TCE_LINK_TAPS_MASK     0x000000FFu
#define TCE_LINK_NOISE_ONLY    (1u << 8)
#define TCE_LINK_LONG          (1u << 9)
#define TCE_LINK_EXCESS        (1u << 10)
#define TCE_LINK_NO_TONES      (1u << 11)
#define TCE_LINK_LOW_CONF_MASK 0x00000F00u
#define TCE_LINK_EXCISED_SHIFT 12u
#define TCE_LINK_EXCISED_MASK  0x003FF000u

/* Field helpers */
static inline uint32_t tce_field_get(uint32_t value, uint32_t mask, uint32_t shift)
{
    return (value & mask) >> shift;
}

static inline uint32_t tce_field_set(uint32_t value, uint32_t mask, uint32_t shift,
                                     uint32_t field)
{
    return (value & ~mask) | ((field << shift) & mask);
}

static inline uint32_t tce_cfg0(uint32_t n_log, uint32_t cp_eighth, uint32_t nrx,
                                uint32_t nss, uint32_t nsym, uint32_t niter)
{
    return ((n_log << TCE_CFG0_N_LOG_SHIFT) & TCE_CFG0_N_LOG_MASK)
         | ((cp_eighth << TCE_CFG0_CP_EIGHTH_SHIFT) & TCE_CFG0_CP_EIGHTH_MASK)
         | (((nrx - 1u) << TCE_CFG0_NRX_M1_SHIFT) & TCE_CFG0_NRX_M1_MASK)
         | (((nss - 1u) << TCE_CFG0_NSS_M1_SHIFT) & TCE_CFG0_NSS_M1_MASK)
         | (((nsym - 1u) << TCE_CFG0_NSYM_M1_SHIFT) & TCE_CFG0_NSYM_M1_MASK)
         | (((niter - 1u) << TCE_CFG0_NITER_M1_SHIFT) & TCE_CFG0_NITER_M1_MASK);
}

static inline uint32_t tce_cfg1(uint32_t precursor, uint32_t lmin, int32_t out_scale)
{
    return ((precursor << TCE_CFG1_PRECURSOR_SHIFT) & TCE_CFG1_PRECURSOR_MASK)
         | ((lmin << TCE_CFG1_LMIN_SHIFT) & TCE_CFG1_LMIN_MASK)
         | (((uint32_t)out_scale << TCE_CFG1_OUT_SCALE_SHIFT) & TCE_CFG1_OUT_SCALE_MASK);
}

static inline uint32_t tce_float(uint32_t mantissa, int32_t exponent)
{
    return ((mantissa << TCE_FLOAT_MANT_SHIFT) & TCE_FLOAT_MANT_MASK)
         | (((uint32_t)exponent << TCE_FLOAT_EXP_SHIFT) & TCE_FLOAT_EXP_MASK);
}

/* Tone map and training table positions of tone k */
static inline uint32_t tce_tone_map_word(uint32_t tone)
{
    return TCE_TONE_MAP(tone / 32u);
}

static inline uint32_t tce_tone_map_bit(uint32_t tone)
{
    return 1u << (tone % 32u);
}

static inline uint32_t tce_training_word(uint32_t tone)
{
    return TCE_TRAINING(tone / 16u);
}

static inline uint32_t tce_training_shift(uint32_t tone)
{
    return 2u * (tone % 16u);
}

#endif /* TCE_REGS_H */
