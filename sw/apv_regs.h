/* Arua-PTV register map */

#ifndef APV_REGS_H
#define APV_REGS_H

#include <stdint.h>

/* Register offsets */
#define APV_ID              0x00u
#define APV_CTRL            0x04u
#define APV_GEOM0           0x08u
#define APV_GEOM1           0x0Cu
#define APV_DETECT0         0x10u
#define APV_DETECT1         0x14u
#define APV_LINK0           0x18u
#define APV_LINK1           0x1Cu
#define APV_IRQ_STATUS      0x20u
#define APV_IRQ_ENABLE      0x24u
#define APV_STAT_CLEAR      0x28u
#define APV_STAT_FRAMES     0x40u
#define APV_STAT_PEAKS      0x44u
#define APV_STAT_TRACKS     0x48u
#define APV_STAT_BORN       0x4Cu
#define APV_STAT_ENDED      0x50u
#define APV_STAT_DROP_FIFO  0x54u
#define APV_STAT_DROP_CAP   0x58u
#define APV_STAT_DROP_LINK  0x5Cu
#define APV_STAT_DROP_TABLE 0x60u
#define APV_STAT_LATE       0x64u
#define APV_STAT_INPUT_ERR  0x68u
#define APV_STAT_DROP_LATE  0x6Cu
#define APV_LINK_CYCLES     0x70u
#define APV_LINK_SEARCH     0x74u
#define APV_LINK_COAST      0x78u
#define APV_LINK_UPDATE     0x7Cu
#define APV_LINK_TRACKS     0x80u
#define APV_LINK_MAX        0x84u
#define APV_STAT_ACCT_LOST  0x88u

#define APV_ID_VALUE 0x41505610u

/* Version fields of the ID register */
#define APV_ID_MAJOR_SHIFT 4u
#define APV_ID_MAJOR_MASK  0x000000F0u
#define APV_ID_MINOR_SHIFT 0u
#define APV_ID_MINOR_MASK  0x0000000Fu

/* Field shifts and masks, masks already shifted */
#define APV_CTRL_RUN_SHIFT 0u
#define APV_CTRL_RUN_MASK  0x00000001u

#define APV_GEOM0_WIDTH_SHIFT  0u
#define APV_GEOM0_WIDTH_MASK   0x000007FFu
#define APV_GEOM0_HEIGHT_SHIFT 16u
#define APV_GEOM0_HEIGHT_MASK  0x07FF0000u
#define APV_GEOM1_BLACK_SHIFT  0u
#define APV_GEOM1_BLACK_MASK   0x000003FFu

#define APV_DETECT0_REF16_SHIFT   0u
#define APV_DETECT0_REF16_MASK    0x00000001u
#define APV_DETECT0_GUARD_SHIFT   4u
#define APV_DETECT0_GUARD_MASK    0x00000030u
#define APV_DETECT0_MIN_AMP_SHIFT 16u
#define APV_DETECT0_MIN_AMP_MASK  0x03FF0000u
#define APV_DETECT1_CENSOR_SHIFT  0u
#define APV_DETECT1_CENSOR_MASK   0x0000007Fu
#define APV_DETECT1_EDGE_SHIFT    8u
#define APV_DETECT1_EDGE_MASK     0x00007F00u
#define APV_DETECT1_K_SHIFT       16u
#define APV_DETECT1_K_MASK        0x007F0000u

#define APV_LINK0_R1_SHIFT       0u
#define APV_LINK0_R1_MASK        0x0000007Fu
#define APV_LINK0_R2_SHIFT       8u
#define APV_LINK0_R2_MASK        0x00007F00u
#define APV_LINK0_RB_SHIFT       16u
#define APV_LINK0_RB_MASK        0x007F0000u
#define APV_LINK1_MAX_CAND_SHIFT 0u
#define APV_LINK1_MAX_CAND_MASK  0x00000007u
#define APV_LINK1_GAP_SHIFT      8u
#define APV_LINK1_GAP_MASK       0x00000300u

#define APV_IRQ_BATCH_DONE  0x00000001u
#define APV_IRQ_DROP        0x00000002u
#define APV_IRQ_LATE        0x00000004u
#define APV_IRQ_INPUT_ERROR 0x00000008u
#define APV_IRQ_ACCT_LOST   0x00000010u
#define APV_IRQ_ALL         0x0000001Fu

#define APV_STAT_CLEAR_ALL 0x00000001u

/* Place a value into a field */
#define APV_FIELD(name, value) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* Float factors are (1 + m/8) * 2^e, with m in bits 2:0 and e (-8 to 7) in bits 6:3 */
#define APV_FP(mantissa, exponent) \
  ((uint32_t)((((uint32_t)(exponent) & 0xFu) << 3) | ((uint32_t)(mantissa) & 0x7u)))

static inline uint32_t apv_fp_encode(unsigned mantissa, int exponent)
{
  return APV_FP(mantissa, exponent);
}

static inline double apv_fp_value(uint32_t code)
{
  int exponent = (int)((code >> 3) & 0xFu);
  double value = 1.0 + (double)(code & 0x7u) / 8.0;

  if (exponent > 7) {
    exponent -= 16;
  }
  for (; exponent > 0; exponent--) {
    value *= 2.0;
  }
  for (; exponent < 0; exponent++) {
    value /= 2.0;
  }
  return value;
}

/* Default factor encodings */
#define APV_FP_3_0  APV_FP(4, 1) /* 0x0C, censor */
#define APV_FP_4_0  APV_FP(0, 2) /* 0x10, edge */
#define APV_FP_6_0  APV_FP(4, 2) /* 0x14, k and r1 */
#define APV_FP_2_5  APV_FP(2, 1) /* 0x0A, r2 */
#define APV_FP_20_0 APV_FP(2, 4) /* 0x22, rb */

/* Largest radii kept by the register block */
#define APV_FP_RADIUS_MAX       APV_FP(7, 2) /* 0x17, 7.5 pixels */
#define APV_FP_BIRTH_RADIUS_MAX APV_FP(4, 4) /* 0x24, 24 pixels */

/* Reset values */
#define APV_CTRL_RESET    0x00000000u
#define APV_GEOM0_RESET   (APV_FIELD(APV_GEOM0_WIDTH, 1280) | APV_FIELD(APV_GEOM0_HEIGHT, 1024))
#define APV_GEOM1_RESET   APV_FIELD(APV_GEOM1_BLACK, 64)
#define APV_DETECT0_RESET                                                             \
  (APV_FIELD(APV_DETECT0_REF16, 1) | APV_FIELD(APV_DETECT0_GUARD, 2) |               \
   APV_FIELD(APV_DETECT0_MIN_AMP, 24))
#define APV_DETECT1_RESET                                                             \
  (APV_FIELD(APV_DETECT1_CENSOR, APV_FP_3_0) | APV_FIELD(APV_DETECT1_EDGE, APV_FP_4_0) | \
   APV_FIELD(APV_DETECT1_K, APV_FP_6_0))
#define APV_LINK0_RESET                                                               \
  (APV_FIELD(APV_LINK0_R1, APV_FP_6_0) | APV_FIELD(APV_LINK0_R2, APV_FP_2_5) |       \
   APV_FIELD(APV_LINK0_RB, APV_FP_20_0))
#define APV_LINK1_RESET   (APV_FIELD(APV_LINK1_MAX_CAND, 4) | APV_FIELD(APV_LINK1_GAP, 1))
#define APV_IRQ_ENABLE_RESET 0x00000000u

#endif
