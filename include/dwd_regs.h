/* Dwight-DAS registers, tables and descriptor layout */
#ifndef DWD_REGS_H
#define DWD_REGS_H

#include <stdint.h>

/* Register offsets */
#define DWD_REG_ID                0x000u
#define DWD_REG_BUILD             0x004u
#define DWD_REG_CTRL              0x008u
#define DWD_REG_STATUS            0x00Cu
#define DWD_REG_IRQ_STATUS        0x010u
#define DWD_REG_IRQ_ENABLE        0x014u
#define DWD_REG_RING_BASE_LO      0x018u
#define DWD_REG_RING_BASE_HI      0x01Cu
#define DWD_REG_RING_SIZE         0x020u
#define DWD_REG_RING_HEAD         0x024u
#define DWD_REG_RING_TAIL         0x028u
#define DWD_REG_FIRE_DEBT         0x02Cu
#define DWD_REG_EVENTS_DONE       0x040u
#define DWD_REG_MISSED_FIRES      0x044u
#define DWD_REG_IGNORED_FIRES     0x048u
#define DWD_REG_OVERRUNS          0x04Cu
#define DWD_REG_SPREAD_OVERFLOWS  0x050u
#define DWD_REG_RANGE_EVENTS      0x054u
#define DWD_REG_FRAMING_ERRORS    0x058u
#define DWD_REG_BUS_ERRORS        0x05Cu
#define DWD_REG_INVALID_EVENTS    0x060u
#define DWD_REG_BANK_BUSY         0x064u
#define DWD_REG_SAT_COUNT_BASE    0x0C000u
#define DWD_REG_SAT_COUNT(c)      (DWD_REG_SAT_COUNT_BASE + 4u * (uint32_t)(c))

/* ID */
#define DWD_ID_MINOR_SHIFT        0
#define DWD_ID_MINOR_MASK         0x000000FFu
#define DWD_ID_MAJOR_SHIFT        8
#define DWD_ID_MAJOR_MASK         0x0000FF00u
#define DWD_ID_CODE_SHIFT         16
#define DWD_ID_CODE_MASK          0xFFFF0000u
#define DWD_ID_CODE               0x4457u
#define DWD_ID_VALUE              0x44570101u

/* BUILD */
#define DWD_BUILD_LANES_SHIFT     0
#define DWD_BUILD_LANES_MASK      0x000000FFu
#define DWD_BUILD_UNITS_SHIFT     8
#define DWD_BUILD_UNITS_MASK      0x0000FF00u
#define DWD_BUILD_GROUPS_SHIFT    16
#define DWD_BUILD_GROUPS_MASK     0x00FF0000u
#define DWD_BUILD_BEAMS_SHIFT     24
#define DWD_BUILD_BEAMS_MASK      0xFF000000u
#define DWD_BUILD_LARGE           0x20100810u
#define DWD_BUILD_SMALL           0x10080408u

/* CTRL */
#define DWD_CTRL_ENABLE           0x00000001u
#define DWD_CTRL_ABORT            0x00000002u

/* STATUS */
#define DWD_STATUS_RUNNING        0x00000001u
#define DWD_STATUS_HALTED         0x00000002u
#define DWD_STATUS_LIVE_SHIFT     2
#define DWD_STATUS_LIVE_MASK      0x0000001Cu
#define DWD_STATUS_CAPTURING      0x00000020u

/* IRQ_STATUS and IRQ_ENABLE */
#define DWD_IRQ_EVENT_DONE        0x00000001u
#define DWD_IRQ_EVENT_ERROR       0x00000002u
#define DWD_IRQ_MISSED_FIRE       0x00000004u
#define DWD_IRQ_RING_HALT         0x00000008u
#define DWD_IRQ_RING_EMPTY        0x00000010u
#define DWD_IRQ_ALL               0x0000001Fu

/* Ring */
#define DWD_RING_BASE_LO_MASK     0xFFFFF800u
#define DWD_RING_BASE_HI_MASK     0x000000FFu
#define DWD_RING_SIZE_MASK        0x00001FFFu
#define DWD_RING_SIZE_MAX         4096u
#define DWD_RING_INDEX_MASK       0x00000FFFu
#define DWD_FIRE_DEBT_MASK        0x0000FFFFu
#define DWD_SAT_COUNT_MASK        0x0000FFFFu

/* Table windows */
#define DWD_TABLE_BASE            0x10000u
#define DWD_TABLE_STRIDE          0x4000u
#define DWD_TABLE_BANK_STRIDE     0x2000u
#define DWD_TABLE_ADDR(table, bank, word)                                    \
  (DWD_TABLE_BASE + DWD_TABLE_STRIDE * (uint32_t)(table) +                   \
   DWD_TABLE_BANK_STRIDE * (uint32_t)(bank) + 4u * (uint32_t)(word))

#define DWD_TABLE_ELEMENT         0u
#define DWD_TABLE_WINDOW          1u
#define DWD_TABLE_FIR             2u
#define DWD_TABLE_IQ_FIR          3u
#define DWD_TABLE_TRIM            4u
#define DWD_TABLE_MUTE            5u
#define DWD_TABLE_TX_WINDOW       6u
#define DWD_TABLE_END             0x2C000u

/* Table sizes in words per bank */
#define DWD_ELEMENT_WORDS(channels)  (4u * (uint32_t)(channels))
#define DWD_WINDOW_WORDS          256u
#define DWD_FIR_PHASES            16u
#define DWD_FIR_TAPS              8u
#define DWD_FIR_WORDS             128u
#define DWD_IQ_TAPS               16u
#define DWD_TRIM_WORDS(channels)  ((uint32_t)(channels))
#define DWD_MUTE_WORDS(channels)  ((uint32_t)(channels) / 32u)
#define DWD_TX_WINDOW_WORDS       256u

/* Element table, four words per element */
#define DWD_ELEMENT_X             0u
#define DWD_ELEMENT_Z             1u
#define DWD_ELEMENT_APERTURE      2u
#define DWD_ELEMENT_NORMAL        3u
#define DWD_ELEMENT_WORD(e, field) (4u * (uint32_t)(e) + (field))

/* FIR coefficient word of a phase and tap */
#define DWD_FIR_WORD(phase, tap)  (8u * (uint32_t)(phase) + (uint32_t)(tap))

/* Trim word */
#define DWD_TRIM_OFFSET_SHIFT     0
#define DWD_TRIM_OFFSET_MASK      0x0000FFFFu
#define DWD_TRIM_GAIN_SHIFT       16
#define DWD_TRIM_GAIN_MASK        0xFFFF0000u
#define DWD_TRIM_GAIN_ONE         4096u

/* Number formats */
#define DWD_POS_MASK              0x000FFFFFu
#define DWD_POS_FRAC_BITS         12
#define DWD_DIR_ONE               32767
#define DWD_DIR_SIN_MAX           23170
#define DWD_SCALE_MASK            0x03FFFFFFu
#define DWD_SCALE_FRAC_BITS       20
#define DWD_GAIN_ONE              256u

/* Descriptor slot */
#define DWD_SLOT_BYTES            2048u
#define DWD_SLOT_SHIFT            11
#define DWD_HEADER_BYTES          128u
#define DWD_BEAM_BASE             0x080u
#define DWD_BEAM_BYTES            32u
#define DWD_STATUS_OFFSET         0x070u
#define DWD_BEAM_OFFSET(b)        (DWD_BEAM_BASE + DWD_BEAM_BYTES * (uint32_t)(b))

/* Header word indices */
#define DWD_HDR_CONTROL           0
#define DWD_HDR_CAPTURE           1
#define DWD_HDR_OUTPUT            2
#define DWD_HDR_TIMING            3
#define DWD_HDR_SCALE             4
#define DWD_HDR_TX_DIRECTION      5
#define DWD_HDR_TX_ORIGIN_X       6
#define DWD_HDR_TX_ORIGIN_Z       7
#define DWD_HDR_TX_SOURCE_X       8
#define DWD_HDR_TX_SOURCE_Z       9
#define DWD_HDR_DELAY_ADJUST      10
#define DWD_HDR_APERTURE          11
#define DWD_HDR_APERTURE_MIN      12
#define DWD_HDR_NCO               13
#define DWD_HDR_GAIN              14
#define DWD_HDR_FOCUS             15
#define DWD_HDR_ZONE              16
#define DWD_HDR_TX_APERTURE       17
#define DWD_HDR_FOCAL_WIDTH       18
#define DWD_HDR_LINE_SPACING      19
#define DWD_HDR_SPACING_GROWTH    20
#define DWD_HDR_STATUS            28

/* CONTROL */
#define DWD_CTL_BEAMS_SHIFT       0
#define DWD_CTL_BEAMS_MASK        0x0000003Fu
#define DWD_CTL_GROUPS_SHIFT      6
#define DWD_CTL_GROUPS_MASK       0x000007C0u
#define DWD_CTL_TX_MODEL_SHIFT    11
#define DWD_CTL_TX_MODEL_MASK     0x00001800u
#define DWD_CTL_IQ                13
#define DWD_CTL_IQ_MASK           0x00002000u
#define DWD_CTL_BANK              14
#define DWD_CTL_BANK_MASK         0x00004000u
#define DWD_CTL_IRQ               15
#define DWD_CTL_IRQ_MASK          0x00008000u
#define DWD_CTL_DECIMATION_SHIFT  16
#define DWD_CTL_DECIMATION_MASK   0x00070000u
#define DWD_CTL_PER_BEAM          19
#define DWD_CTL_PER_BEAM_MASK     0x00080000u
#define DWD_CTL_SET_SHIFT         20
#define DWD_CTL_SET_MASK          0x00300000u
#define DWD_CTL_SETS              4u
#define DWD_CTL_COMPOUND_SHIFT    24
#define DWD_CTL_COMPOUND_MASK     0xFF000000u

#define DWD_TX_PLANE              0u
#define DWD_TX_FOCUSED            1u
#define DWD_TX_DIVERGING          2u
#define DWD_TX_VIRTUAL            3u

/* CAPTURE */
#define DWD_CAP_OFFSET_SHIFT      0
#define DWD_CAP_OFFSET_MASK       0x0000FFFFu
#define DWD_CAP_LENGTH_SHIFT      16
#define DWD_CAP_LENGTH_MASK       0xFFFF0000u

/* OUTPUT */
#define DWD_OUT_COUNT_SHIFT       0
#define DWD_OUT_COUNT_MASK        0x00003FFFu
#define DWD_OUT_START_SHIFT       16
#define DWD_OUT_START_MASK        0xFFFF0000u
#define DWD_OUTPUTS_MAX           16384u

/* TIMING */
#define DWD_TIM_CYCLES_SHIFT      0
#define DWD_TIM_CYCLES_MASK       0x0000003Fu
#define DWD_TIM_HOLD_SHIFT        16
#define DWD_TIM_HOLD_MASK         0xFFFF0000u
#define DWD_TIM_CYCLES_MIN        8u
#define DWD_TIM_CYCLES_MAX        48u

/* Sine and cosine words (TX_DIRECTION, beam DIRECTION, element normal) */
#define DWD_DIR_SIN_SHIFT         0
#define DWD_DIR_SIN_MASK          0x0000FFFFu
#define DWD_DIR_COS_SHIFT         16
#define DWD_DIR_COS_MASK          0xFFFF0000u

/* DELAY_ADJUST */
#define DWD_DELAY_ADJUST_MASK     0x0000FFFFu

/* APERTURE */
#define DWD_AP_SLOPE_SHIFT        0
#define DWD_AP_SLOPE_MASK         0x0000FFFFu
#define DWD_AP_ACCEPT_COS_SHIFT   16
#define DWD_AP_ACCEPT_COS_MASK    0xFFFF0000u

/* TX_APERTURE, SPACING_GROWTH and the limits of transmit model 3 */
#define DWD_TXA_SLOPE_SHIFT       0
#define DWD_TXA_SLOPE_MASK        0x0000FFFFu
#define DWD_TXA_LINES_SHIFT       16
#define DWD_TXA_LINES_MASK        0x003F0000u
#define DWD_TXA_LINES_MAX         32u
#define DWD_SPACING_GROWTH_MASK   0x000FFFFFu
#define DWD_DIR_NORM_MAX          0x40000000u
#define DWD_AXIS_COS_MIN          1063283884

/* GAIN */
#define DWD_GAIN_RF_SHIFT         0
#define DWD_GAIN_RF_MASK          0x0000FFFFu
#define DWD_GAIN_IQ_SHIFT         16
#define DWD_GAIN_IQ_MASK          0xFFFF0000u

/* Beam entry word indices */
#define DWD_BEAM_ORIGIN_X         0
#define DWD_BEAM_ORIGIN_Z         1
#define DWD_BEAM_DIRECTION        2
#define DWD_BEAM_AP_CENTRE        3
#define DWD_BEAM_AP_DRIFT         4
#define DWD_BEAM_LINE_LO          5
#define DWD_BEAM_LINE_HI          6
#define DWD_BEAM_MODE             7
#define DWD_BEAM_WORDS            8

#define DWD_BEAM_AP_DRIFT_MASK    0x0000FFFFu
#define DWD_BEAM_LINE_HI_MASK     0x000000FFu
#define DWD_BEAM_ACCUMULATE       0x00000001u
#define DWD_LINE_ALIGN            16u

/* Status record, word indices from slot offset 0x70 */
#define DWD_STW_FLAGS             0
#define DWD_STW_SPREAD            1
#define DWD_STW_CAPTURED          2
#define DWD_STW_FIRE              3

#define DWD_STW_INDEX_SHIFT       16
#define DWD_STW_INDEX_MASK        0xFFFF0000u

/* Status flag bit positions */
#define DWD_ST_DONE               0
#define DWD_ST_INVALID            1
#define DWD_ST_MISSED             2
#define DWD_ST_OVERRUN            3
#define DWD_ST_BUS_ERROR          4
#define DWD_ST_ABORTED            5
#define DWD_ST_FIRE_EARLY         6
#define DWD_ST_RANGE              7
#define DWD_ST_SPREAD             8
#define DWD_ST_COMPOUND_BROKEN    9
#define DWD_ST_FRAMING            10
#define DWD_ST_FLAGS_W            11
#define DWD_ST_FLAGS_MASK         0x000007FFu
#define DWD_ST_ERROR_MASK         0x000007FEu

/* Helpers */
static inline uint32_t dwd_field_get(uint32_t word, uint32_t mask, unsigned shift)
{
  return (word & mask) >> shift;
}

static inline uint32_t dwd_field_put(uint32_t word, uint32_t mask, unsigned shift,
                                     uint32_t value)
{
  return (word & ~mask) | ((value << shift) & mask);
}

static inline uint64_t dwd_slot_address(uint64_t ring_base, uint32_t index)
{
  return ring_base + ((uint64_t)index << DWD_SLOT_SHIFT);
}

static inline uint32_t dwd_passes(uint32_t beams, uint32_t units)
{
  return (beams + units - 1u) / units;
}

#endif
