/* ===========================================================================
 * brg_regs.h : Baringo-CP registers, tables and word formats
 * =========================================================================== */

#ifndef BRG_REGS_H
#define BRG_REGS_H

#define BRG_ID_VALUE                0x42524701u
#define BRG_VERSION_VALUE           0x00000108u

/* ---------------------------------------------------------------------------
 * Register addresses (byte offsets, 32-bit registers)
 * --------------------------------------------------------------------------- */
#define BRG_REG_ID                  0x0000u
#define BRG_REG_CTRL                0x0004u
#define BRG_REG_STATUS              0x0008u
#define BRG_REG_CMD                 0x000Cu
#define BRG_REG_IRQ_STATUS          0x0010u
#define BRG_REG_IRQ_MASK            0x0014u
#define BRG_REG_SECTOR_ID           0x0018u
#define BRG_REG_CG_CTRL             0x001Cu
#define BRG_REG_TIME_PRESET_L       0x0020u
#define BRG_REG_TIME_PRESET_H       0x0024u
#define BRG_REG_TIME_NOW_L          0x0028u
#define BRG_REG_TIME_NOW_H          0x002Cu
#define BRG_REG_BASELINE_HOLD       0x0030u
#define BRG_REG_PILEUP_STEP         0x0034u
#define BRG_REG_PILEUP_LEN          0x0038u
#define BRG_REG_FREEZE_MAX          0x003Cu
#define BRG_REG_BLOCK_KERNEL        0x0040u
#define BRG_REG_E_LOW               0x0044u
#define BRG_REG_E_HIGH              0x0048u
#define BRG_REG_FLOOD_BLOCK         0x004Cu
#define BRG_REG_SPEC_SHIFT          0x0050u
#define BRG_REG_CD_BLOCK            0x0054u
#define BRG_REG_CD_LOG2             0x0058u
#define BRG_REG_MATCH_OFFSET        0x005Cu
#define BRG_REG_MATCH_TOL           0x0060u
#define BRG_REG_HIT_TIMEOUT         0x0064u
#define BRG_REG_SORT_LATENCY        0x0068u
#define BRG_REG_WM_INTERVAL         0x006Cu
#define BRG_REG_STALE_LIMIT         0x0070u
#define BRG_REG_WINDOW              0x0074u
#define BRG_REG_FAN                 0x0078u
#define BRG_REG_DELAY_OFFSET        0x007Cu
#define BRG_REG_LM_ESHIFT           0x0080u
#define BRG_REG_TAG_INTERVAL        0x0084u
#define BRG_REG_SNAP_INTERVAL       0x0088u
#define BRG_REG_VERSION             0x008Cu
#define BRG_REG_ICS_E_LOW           0x0090u
#define BRG_REG_ICS_WINDOW          0x0094u
#define BRG_REG_ICS_ADJ             0x0098u
#define BRG_REG_TRIG_THRESH         0x00A0u
#define BRG_REG_REARM_THRESH        0x00C0u
#define BRG_REG_IMPORT_CFG          0x00E0u
#define BRG_REG_TBL_SEL             0x0100u
#define BRG_REG_TBL_ADDR            0x0104u
#define BRG_REG_TBL_DATA            0x0108u
#define BRG_REG_LT_LOG2             0x010Cu
#define BRG_REG_LM_TOF_SHIFT        0x0110u
#define BRG_REG_LM_TOF_SHORT        0x0114u
#define BRG_REG_LM_E_DROP           0x0118u
#define BRG_REG_LM_E_SHORT          0x011Cu
#define BRG_REG_LM_E_BASE           0x0120u
#define BRG_REG_LM_FLUSH            0x0124u
#define BRG_REG_WALK_CTRL           0x0128u
#define BRG_REG_SPEC_SEL            0x0180u
#define BRG_REG_COUNTER             0x0200u

/* register arrays */
#define BRG_NUM_BLOCKS              8u
#define BRG_NUM_IMPORTS             8u
#define BRG_NUM_SPEC_SEL            32u
#define BRG_NUM_COUNTERS            64u
#define BRG_NUM_UNITS               12u
#define BRG_NUM_ICS_ADJ             2u

#define BRG_REG_TRIG_THRESH_N(b)    (BRG_REG_TRIG_THRESH + 4u * (b))
#define BRG_REG_REARM_THRESH_N(b)   (BRG_REG_REARM_THRESH + 4u * (b))
#define BRG_REG_IMPORT_CFG_N(i)     (BRG_REG_IMPORT_CFG + 4u * (i))
#define BRG_REG_SPEC_SEL_N(i)       (BRG_REG_SPEC_SEL + 4u * (i))
#define BRG_REG_COUNTER_N(i)        (BRG_REG_COUNTER + 4u * (i))
#define BRG_REG_ICS_ADJ_N(k)        (BRG_REG_ICS_ADJ + 4u * (k))

/* ---------------------------------------------------------------------------
 * Fields
 * --------------------------------------------------------------------------- */
/* CTRL */
#define BRG_CTRL_RUN                0u
#define BRG_CTRL_REJECT_BOTH        1u
#define BRG_CTRL_FLOOD_WINDOW_ONLY  2u
#define BRG_CTRL_CD_MODE            3u
#define BRG_CTRL_DELAYED_EN         4u
#define BRG_CTRL_TAG_EN             5u
#define BRG_CTRL_SNAP_PERIODIC      6u
#define BRG_CTRL_GATE_RISE          7u
#define BRG_CTRL_GATE_FALL          8u
#define BRG_CTRL_LM_DOI             9u
#define BRG_CTRL_ICS_EN             10u
#define BRG_CTRL_LT_EN              11u
#define BRG_CTRL_LM_COMPRESS        12u
#define BRG_CTRL_RS_EN              13u
#define BRG_CTRL_MASK               0x00003FFFu

/* STATUS */
#define BRG_STATUS_IDLE             0u
#define BRG_STATUS_CD_DONE          1u
#define BRG_STATUS_SNAP_BUSY        2u
#define BRG_STATUS_IMPORT_STALE     8u
#define BRG_STATUS_IMPORT_STALE_MASK 0x0000FF00u
#define BRG_STATUS_UNIT_IDLE        16u
#define BRG_STATUS_UNIT_IDLE_MASK   0x0FFF0000u

/* CMD, write one to act */
#define BRG_CMD_TIME_LOAD           0u
#define BRG_CMD_SNAPSHOT            1u
#define BRG_CMD_FLOOD_CLEAR         2u
#define BRG_CMD_SPEC_CLEAR          3u
#define BRG_CMD_CD_BUILD            4u
#define BRG_CMD_CD_CLEAR            5u
#define BRG_CMD_CNT_CLEAR           6u

/* IRQ_STATUS and IRQ_MASK */
#define BRG_IRQ_TIME_IGNORED        0u
#define BRG_IRQ_CMD_IGNORED         1u
#define BRG_IRQ_CD_DONE             2u
#define BRG_IRQ_IMPORT_STALE        3u
#define BRG_IRQ_LM_DROP             4u
#define BRG_IRQ_QUEUE_OVF           5u
#define BRG_IRQ_SORT_LATE           6u
#define BRG_IRQ_IMPORT_ORDER        7u
#define BRG_IRQ_STROBE_ERR          8u
#define BRG_IRQ_MASK_ALL            0x000001FFu

/* CG_CTRL, force bits in unit order */
#define BRG_CG_ENABLE               0u
#define BRG_CG_FORCE_LSB            16u
#define BRG_CG_FORCE_MASK           0x0FFF0000u

/* units, in clock-gate and idle bit order */
#define BRG_UNIT_INGEST             0u
#define BRG_UNIT_PULSE              1u
#define BRG_UNIT_ANGER              2u
#define BRG_UNIT_ENERGY             3u
#define BRG_UNIT_TDC                4u
#define BRG_UNIT_MATCH              5u
#define BRG_UNIT_SORT               6u
#define BRG_UNIT_XCHG               7u
#define BRG_UNIT_COINC              8u
#define BRG_UNIT_LM                 9u
#define BRG_UNIT_CSR                10u
#define BRG_UNIT_LIVE               11u

/* WALK_CTRL, written only while STATUS.IDLE is set */
#define BRG_WALK_CTRL_EN            0u
#define BRG_WALK_CTRL_MASK          0x00000001u

/* VERSION */
#define BRG_VERSION_MINOR_LSB       0u
#define BRG_VERSION_MINOR_MASK      0x000000FFu
#define BRG_VERSION_MAJOR_LSB       8u
#define BRG_VERSION_MAJOR_MASK      0x0000FF00u

/* IMPORT_CFG */
#define BRG_IMPORT_EN               0u
#define BRG_IMPORT_OWNED            1u
#define BRG_IMPORT_SECTOR_LSB       4u
#define BRG_IMPORT_SECTOR_MASK      0x000000F0u

/* SPEC_SEL, crystal is block x 256 + crystal in block */
#define BRG_SPEC_SEL_CRYSTAL_LSB    0u
#define BRG_SPEC_SEL_CRYSTAL_MASK   0x000007FFu
#define BRG_SPEC_SEL_LAYER          11u
#define BRG_SPEC_SEL_EN             16u

/* ICS_ADJ, one byte per block row r: bit c marks block c adjacent to r */
#define BRG_ICS_ADJ_REG(r)          (BRG_REG_ICS_ADJ + 4u * ((r) / 4u))
#define BRG_ICS_ADJ_ROW_LSB(r)      (8u * ((r) % 4u))
#define BRG_ICS_ADJ_ROW_MASK(r)     (0xFFu << BRG_ICS_ADJ_ROW_LSB(r))
#define BRG_ICS_ADJ_BIT(r, c)       (1u << (BRG_ICS_ADJ_ROW_LSB(r) + (c)))

/* BLOCK_KERNEL, slot of block b */
#define BRG_BLOCK_KERNEL_LSB(b)     (4u * (b))
#define BRG_BLOCK_KERNEL_MASK(b)    (0xFu << BRG_BLOCK_KERNEL_LSB(b))

/* implemented bits of the plain registers */
#define BRG_SECTOR_ID_MASK          0x0000000Fu
#define BRG_TIME_PRESET_H_MASK      0x00000FFFu
#define BRG_BASELINE_HOLD_MASK      0x000000FFu
#define BRG_PILEUP_STEP_MASK        0x0000FFFFu
#define BRG_PILEUP_LEN_MASK         0x000000FFu
#define BRG_FREEZE_MAX_MASK         0x0000FFFFu
#define BRG_E_LOW_MASK              0x0000FFFFu
#define BRG_E_HIGH_MASK             0x0000FFFFu
#define BRG_FLOOD_BLOCK_MASK        0x00000007u
#define BRG_SPEC_SHIFT_MASK         0x0000000Fu
#define BRG_CD_BLOCK_MASK           0x00000007u
#define BRG_CD_LOG2_MASK            0x0000001Fu
#define BRG_MATCH_OFFSET_MASK       0x0000FFFFu
#define BRG_MATCH_TOL_MASK          0x000000FFu
#define BRG_HIT_TIMEOUT_MASK        0x0000FFFFu
#define BRG_SORT_LATENCY_MASK       0x0000FFFFu
#define BRG_WM_INTERVAL_MASK        0x0000FFFFu
#define BRG_STALE_LIMIT_MASK        0x0000FFFFu
#define BRG_WINDOW_MASK             0x0000001Fu
#define BRG_FAN_MASK                0x0000FFFFu
#define BRG_DELAY_OFFSET_MASK       0x000003FFu
#define BRG_LM_ESHIFT_MASK          0x0000000Fu
#define BRG_ICS_E_LOW_MASK          0x0000FFFFu
#define BRG_ICS_WINDOW_MASK         0x00000007u
#define BRG_THRESH_MASK             0x0000FFFFu
#define BRG_TBL_SEL_MASK            0x0000000Fu
#define BRG_TBL_ADDR_MASK           0x0000FFFFu
#define BRG_LT_LOG2_MASK            0x0000001Fu
#define BRG_LM_TOF_SHIFT_MASK       0x00000007u
#define BRG_LM_TOF_SHORT_MASK       0x0000000Fu
#define BRG_LM_E_DROP_MASK          0x00000001u
#define BRG_LM_E_SHORT_MASK         0x00000007u
#define BRG_LM_E_BASE_MASK          0x000000FFu
#define BRG_LM_FLUSH_MASK           0x0000FFFFu

/* LT_LOG2 is used clamped to this range */
#define BRG_LT_LOG2_MIN             18u
#define BRG_LT_LOG2_MAX             30u

/* packing widths are used clamped up to these, and LM_FLUSH 0 as 1 */
#define BRG_LM_TOF_SHORT_MIN        4u
#define BRG_LM_E_SHORT_MIN          1u
#define BRG_LM_FLUSH_MIN            1u

/* ---------------------------------------------------------------------------
 * Reset values (registers not listed reset to zero)
 * --------------------------------------------------------------------------- */
#define BRG_RST_CG_CTRL             0x00000001u
#define BRG_RST_BASELINE_HOLD       8u
#define BRG_RST_PILEUP_STEP         400u
#define BRG_RST_PILEUP_LEN          32u
#define BRG_RST_FREEZE_MAX          1024u
#define BRG_RST_E_HIGH              0x0000FFFFu
#define BRG_RST_CD_LOG2             16u
#define BRG_RST_MATCH_TOL           8u
#define BRG_RST_HIT_TIMEOUT         2048u
#define BRG_RST_SORT_LATENCY        1024u
#define BRG_RST_WM_INTERVAL         256u
#define BRG_RST_STALE_LIMIT         1024u
#define BRG_RST_WINDOW              4u
#define BRG_RST_FAN                 0x0000FFFEu
#define BRG_RST_DELAY_OFFSET        512u
#define BRG_RST_LM_ESHIFT           8u
#define BRG_RST_ICS_WINDOW          1u
#define BRG_RST_TRIG_THRESH         200u
#define BRG_RST_REARM_THRESH        100u
#define BRG_RST_LT_LOG2             24u
#define BRG_RST_LM_TOF_SHORT        12u
#define BRG_RST_LM_E_SHORT          7u
#define BRG_RST_LM_FLUSH            512u

/* STATUS while brg_live clears its RAM after reset, and from then on */
#define BRG_RST_STATUS_CLEARING     0x07FF0000u
#define BRG_RST_STATUS              0x0FFF0001u

/* ---------------------------------------------------------------------------
 * Tables behind TBL_SEL, TBL_ADDR and TBL_DATA
 * --------------------------------------------------------------------------- */
#define BRG_TBL_COEF                0u
#define BRG_TBL_DESC                1u
#define BRG_TBL_POSMAP              2u
#define BRG_TBL_GAIN                3u
#define BRG_TBL_SKEW                4u
#define BRG_TBL_FINE                5u
#define BRG_TBL_FLOOD               6u
#define BRG_TBL_SPECTRA             7u
#define BRG_TBL_CDHIST              8u
#define BRG_TBL_BASELINE            9u
#define BRG_TBL_WALK                10u

#define BRG_TBL_COEF_SIZE           512u
#define BRG_TBL_DESC_SIZE           32u
#define BRG_TBL_POSMAP_SIZE         32768u
#define BRG_TBL_GAIN_SIZE           4096u
#define BRG_TBL_SKEW_SIZE           4096u
#define BRG_TBL_FINE_SIZE           1024u
#define BRG_TBL_FLOOD_SIZE          4096u
#define BRG_TBL_SPECTRA_SIZE        4096u
#define BRG_TBL_CDHIST_SIZE         128u
#define BRG_TBL_BASELINE_SIZE       32u
#define BRG_TBL_WALK_SIZE           136u

/* table addresses */
#define BRG_TBL_COEF_ADDR(slot, tap)             (32u * (slot) + (tap))
#define BRG_TBL_DESC_ADDR(slot, word)            (2u * (slot) + (word))
#define BRG_TBL_POSMAP_ADDR(block, iy, ix)       (4096u * (block) + 64u * (iy) + (ix))
#define BRG_TBL_GAIN_ADDR(layer, block, crystal) (2048u * (layer) + 256u * (block) + (crystal))
#define BRG_TBL_SKEW_ADDR(layer, block, crystal) (2048u * (layer) + 256u * (block) + (crystal))
#define BRG_TBL_FINE_ADDR(block, code)           (128u * (block) + (code))
#define BRG_TBL_FLOOD_ADDR(iy, ix)               (64u * (iy) + (ix))
#define BRG_TBL_SPECTRA_ADDR(select, bin)        (128u * (select) + (bin))
#define BRG_TBL_BASELINE_ADDR(block, ch)         (4u * (block) + (ch))
#define BRG_TBL_WALK_SEG_ADDR(block, k)          (16u * (block) + (k))
#define BRG_TBL_WALK_DESC_ADDR(block)            (128u + (block))

/* fine table entry, in 1/65536 of a period */
#define BRG_FINE_WIDTH              16u
#define BRG_FINE_MASK               0x0000FFFFu

/* position map entry */
#define BRG_POSMAP_CRYSTAL_MASK     0x000000FFu
#define BRG_POSMAP_LAYER            8u

/* time-walk segment word, W and D signed in SKEW units */
#define BRG_WALK_SEGMENTS           16u
#define BRG_WALK_W_LSB              0u
#define BRG_WALK_W_MASK             0x0000FFFFu
#define BRG_WALK_D_LSB              16u
#define BRG_WALK_D_MASK             0xFFFF0000u

/* time-walk descriptor */
#define BRG_WALK_BASE_LSB           0u
#define BRG_WALK_BASE_MASK          0x0003FFFFu
#define BRG_WALK_SHIFT_LSB          24u
#define BRG_WALK_SHIFT_MASK         0x0F000000u

/* kernel descriptor, word 0 */
#define BRG_DESC_TYPE_LSB           0u
#define BRG_DESC_LEN_LSB            2u
#define BRG_DESC_OFFSET_LSB         7u
#define BRG_DESC_NOUT_LSB           13u
#define BRG_DESC_SHIFT_LSB          16u
#define BRG_KERNEL_GENERAL          0u
#define BRG_KERNEL_SYMMETRIC        1u
#define BRG_KERNEL_ANTISYMMETRIC    2u
#define BRG_NOUT_1                  0u
#define BRG_NOUT_2                  1u
#define BRG_NOUT_4                  2u

/* ---------------------------------------------------------------------------
 * Counters, at BRG_REG_COUNTER_N(index)
 * --------------------------------------------------------------------------- */
#define BRG_CNT_TRIGGERS            0u
#define BRG_CNT_TAIL_TRIGGERS       1u
#define BRG_CNT_STROBE_ERR          2u
#define BRG_CNT_QUEUE_OVF           3u
#define BRG_CNT_STALE               4u
#define BRG_CNT_PILEUP              5u
#define BRG_CNT_PE_EVENTS           6u
#define BRG_CNT_PE_BUSY             7u
#define BRG_CNT_SUM_ZERO            8u
#define BRG_CNT_ENERGY_REJECT       9u
#define BRG_CNT_HIST_DROP           10u
#define BRG_CNT_TDC_HITS            11u
#define BRG_CNT_TDC_DISCARD         12u
#define BRG_CNT_TDC_ORPHAN          13u
#define BRG_CNT_ADC_ORPHAN          14u
#define BRG_CNT_SINGLES             15u
#define BRG_CNT_SORT_LATE           16u
#define BRG_CNT_SORT_EARLY          17u
#define BRG_CNT_EXPORT_SINGLES      18u
#define BRG_CNT_EXPORT_DROP         19u
#define BRG_CNT_LOCAL_OVF           20u
#define BRG_CNT_IMPORT_SINGLES      21u
#define BRG_CNT_IMPORT_DISCARD      22u
#define BRG_CNT_IMPORT_ORDER        23u
#define BRG_CNT_IMPORT_STALE        24u
#define BRG_CNT_P_PAIRS             25u
#define BRG_CNT_P_ELSEWHERE         26u
#define BRG_CNT_P_MULT_LOCAL        27u
#define BRG_CNT_P_MULT_IMPORT       28u
#define BRG_CNT_P_UNPAIRED_LOCAL    29u
#define BRG_CNT_P_UNPAIRED_IMPORT   30u
#define BRG_CNT_P_OVF_LOCAL         31u
#define BRG_CNT_P_OVF_IMPORT        32u
#define BRG_CNT_D_PAIRS             33u
#define BRG_CNT_D_ELSEWHERE         34u
#define BRG_CNT_D_MULT_LOCAL        35u
#define BRG_CNT_D_MULT_IMPORT       36u
#define BRG_CNT_D_UNPAIRED_LOCAL    37u
#define BRG_CNT_D_UNPAIRED_IMPORT   38u
#define BRG_CNT_D_OVF_LOCAL         39u
#define BRG_CNT_D_OVF_IMPORT        40u
#define BRG_CNT_DELAY_DROP          41u
#define BRG_CNT_LM_WORDS            42u
#define BRG_CNT_LM_DROP_PROMPT      43u
#define BRG_CNT_LM_DROP_DELAYED     44u
#define BRG_CNT_LM_DROP_TAG         45u
#define BRG_CNT_LM_DROP_SNAPSHOT    46u
#define BRG_CNT_TIME_TAGS           47u
#define BRG_CNT_GATE_TAGS           48u
#define BRG_CNT_SNAPSHOTS           49u
#define BRG_CNT_DELAY_FLUSH         50u
#define BRG_CNT_ICS_RECOVERED       51u
#define BRG_CNT_ICS_UNPAIRED        52u
#define BRG_CNT_LT_FRAMES           53u
#define BRG_CNT_LT_SATURATED        54u
#define BRG_CNT_LT_DROP             55u
#define BRG_CNT_LM_DROP_LIVE        56u
#define BRG_CNT_LM_COUNT_RECORDS    57u
#define BRG_CNT_LM_PACKED_WORDS     58u

/* ---------------------------------------------------------------------------
 * Link beat, 128 bits
 * --------------------------------------------------------------------------- */
#define BRG_LINK_TYPE_LSB           126u
#define BRG_LINK_TYPE_SINGLE        1u
#define BRG_LINK_TYPE_WATERMARK     2u
#define BRG_LINK_SECTOR_LSB         120u
#define BRG_LINK_SECTOR_WIDTH       4u
#define BRG_LINK_LAYER_BIT          87u
#define BRG_LINK_ENERGY_LSB         71u
#define BRG_LINK_ENERGY_WIDTH       16u
#define BRG_LINK_CRYSTAL_LSB        56u
#define BRG_LINK_CRYSTAL_WIDTH      15u
#define BRG_LINK_TIME_LSB           0u
#define BRG_LINK_TIME_WIDTH         56u

/* timestamps: coarse count of clock periods and a 1/4096 fraction */
#define BRG_COARSE_WIDTH            44u
#define BRG_FRAC_WIDTH              12u

/* ---------------------------------------------------------------------------
 * List-mode word, 64 bits
 * --------------------------------------------------------------------------- */
#define BRG_LM_KIND_LSB             62u
#define BRG_LM_KIND_PROMPT          0u
#define BRG_LM_KIND_DELAYED         1u
#define BRG_LM_KIND_TAG             2u
#define BRG_LM_KIND_SNAPSHOT        3u

/* coincidence word */
#define BRG_LM_CRYSTAL_A_LSB        47u
#define BRG_LM_CRYSTAL_B_LSB        32u
#define BRG_LM_CRYSTAL_WIDTH        15u
#define BRG_LM_TOF_LSB              16u
#define BRG_LM_TOF_WIDTH            16u
#define BRG_LM_ENERGY_A_LSB         8u
#define BRG_LM_ENERGY_B_LSB         0u
#define BRG_LM_ENERGY_WIDTH         8u

/* coincidence word, layer format (CTRL.LM_DOI at the last RUN rise) */
#define BRG_LM_LAYER_A_BIT          15u
#define BRG_LM_DOI_ENERGY_A_LSB     8u
#define BRG_LM_LAYER_B_BIT          7u
#define BRG_LM_DOI_ENERGY_B_LSB     0u
#define BRG_LM_DOI_ENERGY_WIDTH     7u

/* tag word */
#define BRG_LM_TAG_SUBTYPE_LSB      58u
#define BRG_LM_TAG_TIME             0u
#define BRG_LM_TAG_GATE             1u
#define BRG_LM_TAG_DROP             2u
#define BRG_LM_TAG_FRAME            3u
#define BRG_LM_TAG_DEAD             4u
#define BRG_LM_TAG_PAIR             5u
#define BRG_LM_TAG_SETTINGS         6u
#define BRG_LM_TAG_RANDOMS          7u
#define BRG_LM_TAG_EDGE             57u
#define BRG_LM_TAG_FORMAT           56u
#define BRG_LM_TAG_PACKED           55u
#define BRG_LM_TAG_TIME_WIDTH       44u
#define BRG_LM_TAG_DROP_WIDTH       32u

/* format word, written at every RUN rise, tag subtype BRG_LM_TAG_SETTINGS */
#define BRG_LM_FMT_WALK             54u
#define BRG_LM_FMT_SECTOR_LSB       48u
#define BRG_LM_FMT_ESHIFT_LSB       44u
#define BRG_LM_FMT_TOF_SHIFT_LSB    40u
#define BRG_LM_FMT_TOF_SHORT_LSB    36u
#define BRG_LM_FMT_E_DROP           32u
#define BRG_LM_FMT_E_SHORT_LSB      28u
#define BRG_LM_FMT_E_BASE_LSB       20u
#define BRG_LM_FMT_FLUSH_LSB        0u

/* packed word, kind prompt, records from bit 60 down */
#define BRG_LM_PACK_START           61u
#define BRG_LM_PACK_PAYLOAD_WIDTH   61u
#define BRG_LM_PACK_RECORD_MAX      63u

/* live-time words, every one with the frame number mod 4 */
#define BRG_LM_LT_FRAME_LSB         56u
#define BRG_LM_LT_FRAME_WIDTH       2u

/* frame header */
#define BRG_LM_LT_TRAILER           55u
#define BRG_LM_LT_OPEN              54u
#define BRG_LM_LT_STOP              53u
#define BRG_LM_LT_LOG2_LSB          48u
#define BRG_LM_LT_LOG2_WIDTH        5u
#define BRG_LM_LT_WINDOW_LSB        44u
#define BRG_LM_LT_WINDOW_WIDTH      4u
#define BRG_LM_LT_START_LSB         0u
#define BRG_LM_LT_START_WIDTH       44u

/* frame trailer */
#define BRG_LM_LT_SATURATED         54u
#define BRG_LM_LT_LOST_LSB          43u
#define BRG_LM_LT_WRITTEN_LSB       32u
#define BRG_LM_LT_PAIRS_WIDTH       11u
#define BRG_LM_LT_SPAN_LSB          0u
#define BRG_LM_LT_SPAN_WIDTH        31u

/* dead word */
#define BRG_LM_LT_BLOCK_LSB         32u
#define BRG_LM_LT_BLOCK_WIDTH       3u
#define BRG_LM_LT_DEAD_LSB          0u
#define BRG_LM_LT_DEAD_WIDTH        29u

/* pair word, pair index block x 128 + crystal / 2 */
#define BRG_LM_LT_PAIR_LSB          38u
#define BRG_LM_LT_PAIR_WIDTH        10u
#define BRG_LM_LT_ODD_LSB           19u
#define BRG_LM_LT_EVEN_LSB          0u
#define BRG_LM_LT_COUNT_WIDTH       19u

/* randoms words, estimate R = mantissa x 2^exponent or randoms trailer */
#define BRG_LM_RS_END               55u
#define BRG_LM_RS_SATURATED         54u
#define BRG_LM_RS_BLOCK_LSB         51u
#define BRG_LM_RS_IMPORT_LSB        48u
#define BRG_LM_RS_REMOTE_LSB        45u
#define BRG_LM_RS_EXPONENT_LSB      32u
#define BRG_LM_RS_EXPONENT_WIDTH    8u
#define BRG_LM_RS_MANTISSA_LSB      0u
#define BRG_LM_RS_MANTISSA_WIDTH    32u
#define BRG_LM_RS_LOST_LSB          43u
#define BRG_LM_RS_WRITTEN_LSB       32u
#define BRG_LM_RS_WORDS_WIDTH       11u

/* snapshot word */
#define BRG_LM_SNAP_INDEX_LSB       56u
#define BRG_LM_SNAP_SEQUENCE_LSB    48u
#define BRG_LM_SNAP_VALUE_WIDTH     32u

#endif
