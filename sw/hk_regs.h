/* Hakodate-DSM register map of the TX4, OSC1 and TX4D builds */
#ifndef HK_REGS_H
#define HK_REGS_H

#include <stdint.h>

/* Control and status */
#define HK_ID                 0x000u
#define HK_BUILD              0x004u
#define HK_CTRL               0x008u
#define HK_STATUS             0x00Cu
#define HK_IRQ_STATUS         0x010u
#define HK_IRQ_ENABLE         0x014u
#define HK_TIME_LO            0x018u
#define HK_TIME_HI            0x01Cu
#define HK_SYNC_LOAD_LO       0x020u
#define HK_SYNC_LOAD_HI       0x024u
#define HK_NCO_PHASE0         0x028u
#define HK_DITHER_SEED        0x02Cu
#define HK_MUTE_PATTERN       0x030u
#define HK_MARKER             0x034u

/* Command build and push */
#define HK_CMD_TIME_LO        0x040u
#define HK_CMD_TIME_HI        0x044u
#define HK_CMD_ARG0           0x048u
#define HK_CMD_ARG1           0x04Cu
#define HK_CMD_PUSH           0x050u

/* Event counters */
#define HK_CNT_CMD_LATE       0x080u
#define HK_CNT_CMD_ORDER      0x084u
#define HK_CNT_CMD_SPACING    0x088u
#define HK_CNT_CMD_FULL       0x08Cu
#define HK_CNT_SWAP_REJECT    0x090u
#define HK_CNT_CMD_FLUSH      0x094u
#define HK_CNT_ING_FLUSH      0x098u
#define HK_CNT_BURST_DROP     0x09Cu
#define HK_CNT_LATE           0x0A0u
#define HK_CNT_UNDERFLOW      0x0A4u
#define HK_CNT_OVERLOAD       0x0A8u
#define HK_CNT_SYNC_UNARMED   0x0ACu
#define HK_CNT_SYNC_LOAD      0x0B0u
#define HK_CNT_OSC_SLOT       0x0B4u  /* OSC1 only */
#define HK_CNT_CLAMP          0x0B4u  /* TX4D only */

/* Coefficient banks, b is 0 or 1 and i is 0 to 3 */
#define HK_BANK_BASE(b)       (0x100u + 0x40u * (uint32_t)(b))
#define HK_BANK_CFG(b)        (HK_BANK_BASE(b) + 0x00u)
#define HK_BANK_KC0(b)        (HK_BANK_BASE(b) + 0x04u)
#define HK_BANK_KC1(b)        (HK_BANK_BASE(b) + 0x08u)
#define HK_BANK_D(b, i)       (HK_BANK_BASE(b) + 0x0Cu + 4u * (uint32_t)(i))
#define HK_BANK_A(b, i)       (HK_BANK_BASE(b) + 0x1Cu + 4u * (uint32_t)(i))
#define HK_BANK_B(b, i)       (HK_BANK_BASE(b) + 0x2Cu + 4u * (uint32_t)(i))

/* Second center words of bank b, TX4 and TX4D (PSLVERR in OSC1) */
#define HK_BANK_KC_B_BASE(b)  (0x180u + 0x40u * (uint32_t)(b))
#define HK_BANK_KC2(b)        (HK_BANK_KC_B_BASE(b) + 0x00u)
#define HK_BANK_KC3(b)        (HK_BANK_KC_B_BASE(b) + 0x04u)

/* TX4D band B rows, 0x400 above the band A rows they mirror. Every other
 * address from 0x400 to 0xFFC completes with PSLVERR, also in TX4 and OSC1 */
#define HK_BAND_B_OFFSET      0x400u
#define HK_STATUS_B           0x40Cu  /* QUEUE_LEVEL field as in STATUS */
#define HK_NCO_PHASE0_B       0x428u
#define HK_CMD_B_TIME_LO      0x440u
#define HK_CMD_B_TIME_HI      0x444u
#define HK_CMD_B_ARG0         0x448u
#define HK_CMD_B_ARG1         0x44Cu
#define HK_CMD_B_PUSH         0x450u  /* HK_CMD_RETUNE or HK_CMD_GAIN */
#define HK_CNT_B_CMD_LATE     0x480u
#define HK_CNT_B_CMD_ORDER    0x484u
#define HK_CNT_B_CMD_SPACING  0x488u
#define HK_CNT_B_CMD_FULL     0x48Cu
#define HK_CNT_B_CMD_FLUSH    0x494u
#define HK_CNT_B_ING_FLUSH    0x498u
#define HK_CNT_B_BURST_DROP   0x49Cu
#define HK_CNT_B_LATE         0x4A0u
#define HK_CNT_B_UNDERFLOW    0x4A4u

/* Observation channels, c is 0 or 1 */
#define HK_OBS_BASE(c)        (0x200u + 0x40u * (uint32_t)(c))
#define HK_OBS_CTRL(c)        (HK_OBS_BASE(c) + 0x00u)
#define HK_OBS_STATUS(c)      (HK_OBS_BASE(c) + 0x04u)
#define HK_OBS_FTW(c)         (HK_OBS_BASE(c) + 0x08u)
#define HK_OBS_SETUP(c)       (HK_OBS_BASE(c) + 0x0Cu)
#define HK_OBS_POWER_LO(c)    (HK_OBS_BASE(c) + 0x10u)
#define HK_OBS_POWER_HI(c)    (HK_OBS_BASE(c) + 0x14u)

/* Oscillator range. OSC1 maps the registers below, and in TX4 every access
 * completes with PSLVERR. b is the bank (0 or 1) and s the slot (0 to 2) */
#define HK_OSC_BASE           0x300u
#define HK_OSC_LAST           0x3FCu
#define HK_OSC_SLOTS          0x300u
#define HK_OSC_STATUS         0x304u
#define HK_OSC_BANK_BASE(b)   (0x340u + 0x40u * (uint32_t)(b))
#define HK_OSC_K0(b, s)       (HK_OSC_BANK_BASE(b) + 0x10u * (uint32_t)(s) + 0x0u)
#define HK_OSC_K1(b, s)       (HK_OSC_BANK_BASE(b) + 0x10u * (uint32_t)(s) + 0x4u)
#define HK_OSC_IC1(b, s)      (HK_OSC_BANK_BASE(b) + 0x10u * (uint32_t)(s) + 0x8u)
#define HK_OSC_IC2(b, s)      (HK_OSC_BANK_BASE(b) + 0x10u * (uint32_t)(s) + 0xCu)

/* Constant and reset values */
#define HK_ID_VALUE           0x484B4453u
#define HK_BUILD_VALUE        0x01000004u
#define HK_BUILD_OSC1_VALUE   0x01000101u
#define HK_BUILD_TX4D_VALUE   0x01000204u
#define HK_OSC_SLOTS_RESET    0x00000001u
#define HK_DITHER_SEED_RESET  0x00000001u
#define HK_MUTE_PATTERN_RESET 0x00000005u
#define HK_MARKER_RESET       0x00000008u
#define HK_OBS_SETUP_RESET    0x00000004u

/* BUILD fields */
#define HK_BUILD_LANES_SHIFT   0u
#define HK_BUILD_LANES_MASK    0x000000FFu
#define HK_BUILD_TYPE_SHIFT    8u
#define HK_BUILD_TYPE_MASK     0x0000FF00u
#define HK_BUILD_MINOR_SHIFT   16u
#define HK_BUILD_MINOR_MASK    0x00FF0000u
#define HK_BUILD_MAJOR_SHIFT   24u
#define HK_BUILD_MAJOR_MASK    0xFF000000u
#define HK_BUILD_TYPE_TX4      0u
#define HK_BUILD_TYPE_OSC1     1u
#define HK_BUILD_TYPE_TX4D     2u

/* Release of this block, as in BUILD */
#define HK_RELEASE_MAJOR       1u
#define HK_RELEASE_MINOR       0u

/* CTRL fields */
#define HK_CTRL_SYNC_ARM       (1u << 0)
#define HK_CTRL_PREPARE        (1u << 1)
#define HK_CTRL_CLEAR_COUNTERS (1u << 2)

/* STATUS fields */
#define HK_STATUS_ACTIVE             (1u << 0)
#define HK_STATUS_PREP_BUSY          (1u << 1)
#define HK_STATUS_READY              (1u << 2)
#define HK_STATUS_PREP_ERROR         (1u << 3)
#define HK_STATUS_SWAP_PENDING       (1u << 4)
#define HK_STATUS_MUTED              (1u << 5)
#define HK_STATUS_QUEUE_LEVEL_SHIFT  8u
#define HK_STATUS_QUEUE_LEVEL_MASK   0x00003F00u
#define HK_STATUS_QUEUE_LEVEL(v) \
  (((uint32_t)(v) & HK_STATUS_QUEUE_LEVEL_MASK) >> HK_STATUS_QUEUE_LEVEL_SHIFT)
#define HK_STATUS_PREP_CAUSE_SHIFT   16u
#define HK_STATUS_PREP_CAUSE_MASK    0x00070000u
#define HK_STATUS_PREP_CAUSE(v) \
  (((uint32_t)(v) & HK_STATUS_PREP_CAUSE_MASK) >> HK_STATUS_PREP_CAUSE_SHIFT)

/* STATUS.PREP_CAUSE codes */
#define HK_PREP_CAUSE_NONE         0u
#define HK_PREP_CAUSE_STATE_RANGE  1u
#define HK_PREP_CAUSE_DIGIT_LOW    2u
#define HK_PREP_CAUSE_SCALE_STEP   3u
#define HK_PREP_CAUSE_CONST_RANGE  4u
#define HK_PREP_CAUSE_NO_EXPONENT  5u
#define HK_PREP_CAUSE_INPUT_SUM    6u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define HK_IRQ_CMD_REJECT   (1u << 0)
#define HK_IRQ_SWAP_REJECT  (1u << 1)
#define HK_IRQ_SYNC_LOAD    (1u << 2)
#define HK_IRQ_SYNC_UNARMED (1u << 3)
#define HK_IRQ_SYNC_FLUSH   (1u << 4)
#define HK_IRQ_BURST_DROP   (1u << 5)
#define HK_IRQ_LATE         (1u << 6)
#define HK_IRQ_UNDERFLOW    (1u << 7)
#define HK_IRQ_OVERLOAD     (1u << 8)
#define HK_IRQ_PREP_DONE    (1u << 9)
#define HK_IRQ_OBS_DONE     (1u << 10)
#define HK_IRQ_ALL          0x000007FFu

/* TX4D adds band B and the clamp, these bits read zero in TX4 and OSC1 */
#define HK_IRQ_B_CMD_REJECT (1u << 11)
#define HK_IRQ_B_SYNC_FLUSH (1u << 12)
#define HK_IRQ_B_BURST_DROP (1u << 13)
#define HK_IRQ_B_LATE       (1u << 14)
#define HK_IRQ_B_UNDERFLOW  (1u << 15)
#define HK_IRQ_CLAMP        (1u << 16)
#define HK_IRQ_ALL_TX4D     0x0001FFFFu

/* Setting fields */
#define HK_SYNC_LOAD_LO_ALIGN_MASK 0x0000000Fu
#define HK_DITHER_SEED_MASK        0x7FFFFFFFu
#define HK_MUTE_PATTERN_MASK       0x0000000Fu
#define HK_MARKER_LOG2_MASK        0x0000001Fu
#define HK_MARKER_LOG2_MIN         2u
#define HK_MARKER_LOG2_MAX         31u

/* Observation fields. POWER_LO is read first, it copies the high word */
#define HK_OBS_START              (1u << 0)
#define HK_OBS_STATUS_BUSY        (1u << 0)
#define HK_OBS_STATUS_DONE        (1u << 1)
#define HK_OBS_STATUS_ABORTED     (1u << 2)
#define HK_OBS_RATIO_LOG2_SHIFT   0u
#define HK_OBS_RATIO_LOG2_MASK    0x0000000Fu
#define HK_OBS_RATIO_LOG2_MIN     4u
#define HK_OBS_RATIO_LOG2_MAX     10u
#define HK_OBS_LENGTH_SHIFT       16u
#define HK_OBS_LENGTH_MASK        0xFFFF0000u
#define HK_OBS_SETUP_WORD(ratio_log2, samples) \
  ((((uint32_t)(ratio_log2) << HK_OBS_RATIO_LOG2_SHIFT) & HK_OBS_RATIO_LOG2_MASK) | \
   ((((uint32_t)(samples) - 1u) << HK_OBS_LENGTH_SHIFT) & HK_OBS_LENGTH_MASK))

/* CMD_PUSH types and arguments */
#define HK_CMD_TYPE_MASK      0x00000007u
#define HK_CMD_RETUNE         0u
#define HK_CMD_GAIN           1u
#define HK_CMD_SWAP           2u
#define HK_CMD_MUTE           3u
#define HK_CMD_DITHER         4u
#define HK_CMD_OSC            5u

#define HK_RETUNE_PWORD_SHIFT   0u
#define HK_RETUNE_PWORD_MASK    0x0000FFFFu
#define HK_RETUNE_PRESET        (1u << 16)
#define HK_GAIN_MASK            0x0000FFFFu
#define HK_MUTE_ON              (1u << 0)
#define HK_DITHER_ENABLE        (1u << 0)
#define HK_DITHER_LEVEL_SHIFT   4u
#define HK_DITHER_LEVEL_MASK    0x000000F0u
#define HK_DITHER_LEVEL_MAX     11u

/* Oscillator fields. K0 is signed and K1 unsigned, both with 28 fraction
 * bits, and IC1 and IC2 are signed with 18 fraction bits */
#define HK_OSC_SLOTS_N_MASK          0x00000003u
#define HK_OSC_SLOTS_N_MIN           1u
#define HK_OSC_SLOTS_N_MAX           3u
#define HK_OSC_STATUS_RUNNING_MASK   0x00000007u
#define HK_OSC_STATUS_RUNNING(s)     (1u << (uint32_t)(s))
#define HK_OSC_STATUS_PENDING_SHIFT  8u
#define HK_OSC_STATUS_PENDING_MASK   0x00003F00u
#define HK_OSC_STATUS_PENDING(v) \
  (((uint32_t)(v) & HK_OSC_STATUS_PENDING_MASK) >> HK_OSC_STATUS_PENDING_SHIFT)
#define HK_OSC_K_FRAC                28u
#define HK_OSC_K1_MASK               0x3FFFFFFFu
#define HK_OSC_IC_FRAC               18u
#define HK_OSC_IC_MASK               0x000FFFFFu
#define HK_OSC_START                 (1u << 0)
#define HK_OSC_ARG_SLOT_SHIFT        4u
#define HK_OSC_ARG_SLOT_MASK         0x00000030u
#define HK_OSC_ARG0(slot, start) \
  ((((uint32_t)(slot) << HK_OSC_ARG_SLOT_SHIFT) & HK_OSC_ARG_SLOT_MASK) | \
   ((start) ? HK_OSC_START : 0u))

/* Bank word fields. D words carry the band bit of their resonator in TX4 and
 * TX4D, so a 24-bit D write selects the first center */
#define HK_CSD_MASK             0x00FFFFFFu
#define HK_BANK_D_BAND          (1u << 24)
#define HK_BANK_D_WORD(word, band) \
  (((uint32_t)(word) & HK_CSD_MASK) | ((band) ? HK_BANK_D_BAND : 0u))
#define HK_CFG_ORDER_SHIFT      0u
#define HK_CFG_ORDER_MASK       0x00000003u
#define HK_CFG_SIGMA_SHIFT(i)   (8u + 4u * (uint32_t)(i))
#define HK_CFG_SIGMA_MASK(i)    (0xFu << HK_CFG_SIGMA_SHIFT(i))
#define HK_CFG_SIGMA_HI_SHIFT(i) (24u + (uint32_t)(i))
#define HK_CFG_SIGMA_HI_MASK(i) (1u << HK_CFG_SIGMA_HI_SHIFT(i))

/* Argument words; in HK_CFG_WORD each scale is 0 to 31, with bit 4 in bits 27:24 */
#define HK_RETUNE_ARG1(pword, preset) \
  (((uint32_t)(pword) & HK_RETUNE_PWORD_MASK) | ((preset) ? HK_RETUNE_PRESET : 0u))
#define HK_DITHER_ARG0(enable, level) \
  (((enable) ? HK_DITHER_ENABLE : 0u) | \
   (((uint32_t)(level) << HK_DITHER_LEVEL_SHIFT) & HK_DITHER_LEVEL_MASK))
#define HK_CFG_SIGMA_FIELD(s, i) \
  ((((uint32_t)(s) << HK_CFG_SIGMA_SHIFT(i)) & HK_CFG_SIGMA_MASK(i)) | \
   ((((uint32_t)(s) >> 4) << HK_CFG_SIGMA_HI_SHIFT(i)) & HK_CFG_SIGMA_HI_MASK(i)))
#define HK_CFG_WORD(order, s1, s2, s3, s4) \
  ((((uint32_t)(order) << HK_CFG_ORDER_SHIFT) & HK_CFG_ORDER_MASK) | \
   HK_CFG_SIGMA_FIELD(s1, 0) | HK_CFG_SIGMA_FIELD(s2, 1) | \
   HK_CFG_SIGMA_FIELD(s3, 2) | HK_CFG_SIGMA_FIELD(s4, 3))

/* Three-digit coefficient words: digit fields of 8 bits at bits 7:0, 15:8
 * and 23:16, each worth (+1 or -1) * 2^(1-p) for position p -8 to 31, held
 * as a 6-bit two's complement number */
#define HK_DIGIT_NONZERO        0x80u
#define HK_DIGIT_NEGATIVE       0x40u
#define HK_DIGIT_POS_MASK       0x3Fu
#define HK_DIGIT_FIELD_MASK     0xFFu
#define HK_DIGITS_PER_WORD      3u
#define HK_DIGIT_SHIFT(k)       (8u * (uint32_t)(k))
#define HK_DIGIT_POS(p)         (HK_DIGIT_NONZERO | ((uint32_t)(p) & HK_DIGIT_POS_MASK))
#define HK_DIGIT_NEG(p)         (HK_DIGIT_POS(p) | HK_DIGIT_NEGATIVE)
#define HK_DIGIT_ZERO           0x00u
#define HK_WORD3(d0, d1, d2) \
  ((((uint32_t)(d0) & HK_DIGIT_FIELD_MASK) << HK_DIGIT_SHIFT(0)) | \
   (((uint32_t)(d1) & HK_DIGIT_FIELD_MASK) << HK_DIGIT_SHIFT(1)) | \
   (((uint32_t)(d2) & HK_DIGIT_FIELD_MASK) << HK_DIGIT_SHIFT(2)))
#define HK_WORD3_DIGIT(w, k) \
  (((uint32_t)(w) >> HK_DIGIT_SHIFT(k)) & HK_DIGIT_FIELD_MASK)
#define HK_DIGIT_IS_NONZERO(d)  (((uint32_t)(d) & HK_DIGIT_NONZERO) != 0u)
#define HK_DIGIT_IS_NEGATIVE(d) (((uint32_t)(d) & HK_DIGIT_NEGATIVE) != 0u)
#define HK_DIGIT_POSITION(d)    ((int32_t)(((uint32_t)(d) & HK_DIGIT_POS_MASK) ^ 0x20u) - 32)

/* 64-bit time split */
#define HK_TIME_LO_WORD(t) ((uint32_t)((uint64_t)(t) & 0xFFFFFFFFu))
#define HK_TIME_HI_WORD(t) ((uint32_t)((uint64_t)(t) >> 32))
#define HK_TIME_JOIN(hi, lo) (((uint64_t)(uint32_t)(hi) << 32) | (uint32_t)(lo))

#endif /* HK_REGS_H */
