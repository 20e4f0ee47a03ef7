#ifndef DTAU_REGS_H
#define DTAU_REGS_H

/* Register byte addresses */
#define DTAU_ID                 0x00000u
#define DTAU_CAPS               0x00004u
#define DTAU_CTRL               0x00008u
#define DTAU_STATUS             0x0000Cu
#define DTAU_ORBIT_LEN          0x00010u
#define DTAU_RELEASE_LAT        0x00014u
#define DTAU_SEED_THR           0x00018u
#define DTAU_NTT_THR            0x0001Cu
#define DTAU_LINK_MASK0         0x00020u
#define DTAU_LINK_MASK1         0x00024u
#define DTAU_ORBIT_COUNT        0x00028u
#define DTAU_ERR_STICKY         0x00030u
#define DTAU_IRQ_ENABLE         0x00034u
#define DTAU_LUT_STATUS         0x00038u
#define DTAU_LUT_COMMIT         0x0003Cu
#define DTAU_LUT_ERR_COUNT      0x00040u
#define DTAU_LUT_ERR_CAPTURE    0x00044u
#define DTAU_DROP_COUNT         0x00048u
#define DTAU_SPY_CTRL           0x0004Cu
#define DTAU_EG_THR             0x00050u
#define DTAU_EG_DROP_COUNT      0x00054u
#define DTAU_JET_THR            0x00058u
#define DTAU_JET_DROP_COUNT     0x0005Cu
#define DTAU_SUM_THR            0x00060u
#define DTAU_HT_THR             0x00064u
#define DTAU_REGION_ID          0x00068u
#define DTAU_EXCH_ID            0x0006Cu
#define DTAU_EXCH_MASK          0x00070u
#define DTAU_DITAU_THR          0x00074u
#define DTAU_DITAU_WP           0x00078u
#define DTAU_DITAU_DR2          0x0007Cu
#define DTAU_SUM_COEF(i)        (0x00080u + 4u * (unsigned)(i))
#define DTAU_READOUT_CTRL       0x000A0u
#define DTAU_READOUT_STATUS     0x000A4u
#define DTAU_READOUT_EVENT      0x000A8u
#define DTAU_READOUT_L1A_COUNT  0x000ACu
#define DTAU_READOUT_LOSS_COUNT 0x000B0u
#define DTAU_READOUT_SKIP_COUNT 0x000B4u
#define DTAU_READOUT_ECC_COUNT  0x000B8u
#define DTAU_LINK_TEST0         0x000C0u
#define DTAU_LINK_TEST1         0x000C4u
#define DTAU_EXCH_TEST          0x000C8u
#define DTAU_OUT_TEST           0x000CCu
#define DTAU_OUT_TEST_INJECT    0x000D0u
#define DTAU_LINK_STATUS(k)     (0x00100u + 4u * (unsigned)(k))
#define DTAU_EXCH_STATUS(l)     (0x00200u + 8u * (unsigned)(l))
#define DTAU_EXCH_COUNT(l)      (0x00204u + 8u * (unsigned)(l))
#define DTAU_PRBS_STATUS(k, w)  (0x00400u + 16u * (unsigned)(k) + 4u * (unsigned)(w))
#define DTAU_EXCH_PRBS_STATUS(l, w) (0x00800u + 16u * (unsigned)(l) + 4u * (unsigned)(w))

/* Windows, one 32-bit word per entry */
#define DTAU_CAL_SHADOW(a)      (0x01000u + 4u * (unsigned)(a))
#define DTAU_ISO_SHADOW(a)      (0x02000u + 4u * (unsigned)(a))
#define DTAU_PU_SHADOW(b, i)    (0x04000u + 4u * (32u * (unsigned)(b) + (unsigned)(i)))
#define DTAU_CAL_ACTIVE(a)      (0x05000u + 4u * (unsigned)(a))
#define DTAU_ISO_ACTIVE(a)      (0x06000u + 4u * (unsigned)(a))
#define DTAU_PU_ACTIVE(b, i)    (0x08000u + 4u * (32u * (unsigned)(b) + (unsigned)(i)))
#define DTAU_EG_SHAPE_SHADOW(a) (0x0A000u + 4u * (unsigned)(a))
#define DTAU_EG_SHAPE_ACTIVE(a) (0x0C000u + 4u * (unsigned)(a))
#define DTAU_EG_HOE_SHADOW(a)   (0x0E000u + 4u * (unsigned)(a))
#define DTAU_EG_HOE_ACTIVE(a)   (0x0F000u + 4u * (unsigned)(a))
#define DTAU_JET_SHADOW(a)      (0x10000u + 4u * (unsigned)(a))
#define DTAU_JET_ACTIVE(a)      (0x11000u + 4u * (unsigned)(a))
#define DTAU_SPY(x, k, w)       (0x20000u + 4u * (512u * (unsigned)(x) + 8u * (unsigned)(k) + (unsigned)(w)))
#define DTAU_SPY_VALID_LO(x)    (0x20000u + 4u * (512u * (unsigned)(x) + 288u))
#define DTAU_SPY_VALID_HI(x)    (0x20000u + 4u * (512u * (unsigned)(x) + 289u))

#define DTAU_ADDR_MASK          0x3FFFFu
#define DTAU_ID_VALUE           0x44544155u
#define DTAU_CAL_WORDS          1024u
#define DTAU_ISO_WORDS          2048u
#define DTAU_EG_SHAPE_WORDS     2048u
#define DTAU_EG_HOE_WORDS       256u
#define DTAU_EG_SHAPE_WORDS_REDUCED 512u
#define DTAU_EG_HOE_WORDS_REDUCED   64u
#define DTAU_JET_WORDS          256u
#define DTAU_JET_WORDS_REDUCED  64u
#define DTAU_PU_NTT_BINS        8u
#define DTAU_PU_IETA_BINS       18u
#define DTAU_SPY_CROSSINGS      64u
#define DTAU_SUM_COEF_ROWS      8u
#define DTAU_SUM_COEF_ROWS_REDUCED 4u
#define DTAU_EXCH_LANES         4u

/* CAPS */
#define DTAU_CAPS_SPY_SHIFT         0
#define DTAU_CAPS_SPY_MASK          0x00000001u
#define DTAU_CAPS_PILEUP_SHIFT      1
#define DTAU_CAPS_PILEUP_MASK       0x00000002u
#define DTAU_CAPS_EG_SHIFT          2
#define DTAU_CAPS_EG_MASK           0x00000004u
#define DTAU_CAPS_JET_SHIFT         3
#define DTAU_CAPS_JET_MASK          0x00000008u
#define DTAU_CAPS_SUMS_SHIFT        4
#define DTAU_CAPS_SUMS_MASK         0x00000010u
#define DTAU_CAPS_DITAU_SHIFT       5
#define DTAU_CAPS_DITAU_MASK        0x00000020u
#define DTAU_CAPS_READOUT_SHIFT     6
#define DTAU_CAPS_READOUT_MASK      0x00000040u
#define DTAU_CAPS_LINK_TEST_SHIFT   7
#define DTAU_CAPS_LINK_TEST_MASK    0x00000080u
#define DTAU_CAPS_LINKS_SHIFT       8
#define DTAU_CAPS_LINKS_MASK        0x00003F00u
#define DTAU_CAPS_ROWS_SHIFT        16
#define DTAU_CAPS_ROWS_MASK         0x001F0000u
#define DTAU_CAPS_COLS_SHIFT        24
#define DTAU_CAPS_COLS_MASK         0x3F000000u

/* CTRL */
#define DTAU_CTRL_RELOCK_SHIFT      0
#define DTAU_CTRL_RELOCK_MASK       0x00000001u

/* STATUS */
#define DTAU_STATUS_LOCKED_SHIFT    0
#define DTAU_STATUS_LOCKED_MASK     0x00000001u
#define DTAU_STATUS_RUNNING_SHIFT   1
#define DTAU_STATUS_RUNNING_MASK    0x00000002u

/* ORBIT_LEN and RELEASE_LAT */
#define DTAU_ORBIT_LEN_SHIFT        0
#define DTAU_ORBIT_LEN_MASK         0x00000FFFu
#define DTAU_ORBIT_LEN_MIN          16u
#define DTAU_ORBIT_LEN_MAX          4095u
#define DTAU_ORBIT_LEN_RESET        3564u
#define DTAU_RELEASE_LAT_SHIFT      0
#define DTAU_RELEASE_LAT_MASK       0x000003FFu
#define DTAU_RELEASE_LAT_RESET      64u

/* SEED_THR, NTT_THR, EG_THR, JET_THR, SUM_THR, LINK_MASK1 */
#define DTAU_THR_SHIFT              0
#define DTAU_THR_MASK               0x000001FFu
#define DTAU_LINK_MASK1_SHIFT       0
#define DTAU_LINK_MASK1_MASK        0x0000000Fu

/* HT_THR */
#define DTAU_HT_THR_SHIFT           0
#define DTAU_HT_THR_MASK            0x00001FFFu

/* SUM_COEF, signed with 14 fraction bits */
#define DTAU_SUM_COEF_COS_SHIFT     0
#define DTAU_SUM_COEF_COS_MASK      0x0000FFFFu
#define DTAU_SUM_COEF_SIN_SHIFT     16
#define DTAU_SUM_COEF_SIN_MASK      0xFFFF0000u
#define DTAU_SUM_COEF_FRAC_BITS     14
#define DTAU_SUM_COEF_ONE           0x4000u

/* ERR_STICKY and IRQ_ENABLE bits */
#define DTAU_ERR_BC0                (1u << 0)
#define DTAU_ERR_CRC                (1u << 1)
#define DTAU_ERR_FRAMING            (1u << 2)
#define DTAU_ERR_LINK_ID            (1u << 3)
#define DTAU_ERR_BX                 (1u << 4)
#define DTAU_ERR_WINDOW             (1u << 5)
#define DTAU_ERR_LINK_DOWN          (1u << 6)
#define DTAU_ERR_LUT_DED            (1u << 7)
#define DTAU_ERR_OVERFLOW           (1u << 8)
#define DTAU_ERR_EXCH_CRC           (1u << 9)
#define DTAU_ERR_EXCH_FRAMING       (1u << 10)
#define DTAU_ERR_EXCH_ID            (1u << 11)
#define DTAU_ERR_EXCH_BX            (1u << 12)
#define DTAU_ERR_EXCH_WINDOW        (1u << 13)
#define DTAU_ERR_EXCH_DOWN          (1u << 14)
#define DTAU_ERR_EXCH_UNUSABLE      (1u << 15)
#define DTAU_ERR_READOUT_LOST       (1u << 16)
#define DTAU_ERR_READOUT_STROBE     (1u << 17)
#define DTAU_ERR_READOUT_DED        (1u << 18)
#define DTAU_ERR_ALL                0x0007FFFFu

/* REGION_ID, EXCH_ID and EXCH_MASK */
#define DTAU_REGION_ID_SHIFT        0
#define DTAU_REGION_ID_MASK         0x0000003Fu
#define DTAU_EXCH_ID_BELOW_SHIFT    0
#define DTAU_EXCH_ID_BELOW_MASK     0x0000003Fu
#define DTAU_EXCH_ID_ABOVE_SHIFT    8
#define DTAU_EXCH_ID_ABOVE_MASK     0x00003F00u
#define DTAU_EXCH_MASK_SHIFT        0
#define DTAU_EXCH_MASK_MASK         0x0000000Fu

/* DITAU_THR, DITAU_WP and DITAU_DR2 */
#define DTAU_DITAU_THR_SHIFT        0
#define DTAU_DITAU_THR_MASK         0x00000FFFu
#define DTAU_DITAU_WP_LEAD_SHIFT    0
#define DTAU_DITAU_WP_LEAD_MASK     0x00000003u
#define DTAU_DITAU_WP_SUB_SHIFT     2
#define DTAU_DITAU_WP_SUB_MASK      0x0000000Cu
#define DTAU_DITAU_WP_LOOSE         1u
#define DTAU_DITAU_WP_TIGHT         2u
#define DTAU_DITAU_DR2_MIN_SHIFT    0
#define DTAU_DITAU_DR2_MIN_MASK     0x000003FFu
#define DTAU_DITAU_DR2_MAX_SHIFT    16
#define DTAU_DITAU_DR2_MAX_MASK     0x03FF0000u
#define DTAU_DITAU_DR2_RESET        0x03FF0000u

/* READOUT_CTRL, limits per build (reduced build with the suffix) */
#define DTAU_READOUT_ENABLE_SHIFT   0
#define DTAU_READOUT_ENABLE_MASK    0x00000001u
#define DTAU_READOUT_L1A_LAT_SHIFT  4
#define DTAU_READOUT_L1A_LAT_MASK   0x00003FF0u
#define DTAU_READOUT_BUSY_ON_SHIFT  16
#define DTAU_READOUT_BUSY_ON_MASK   0x003F0000u
#define DTAU_READOUT_BUSY_OFF_SHIFT 24
#define DTAU_READOUT_BUSY_OFF_MASK  0x3F000000u
#define DTAU_READOUT_L1A_LAT_MIN    6u
#define DTAU_READOUT_L1A_LAT_MAX    619u
#define DTAU_READOUT_L1A_LAT_MAX_REDUCED 123u
#define DTAU_READOUT_L1A_LAT_RESET  20u
#define DTAU_READOUT_BUSY_ON_MAX    8u
#define DTAU_READOUT_BUSY_ON_MAX_REDUCED 2u
#define DTAU_READOUT_BUSY_OFF_RESET 4u
#define DTAU_READOUT_BUSY_OFF_RESET_REDUCED 1u
#define DTAU_READOUT_CTRL_RESET     0x04080140u
#define DTAU_READOUT_CTRL_RESET_REDUCED 0x01020140u

/* READOUT_STATUS */
#define DTAU_READOUT_P_SHIFT        0
#define DTAU_READOUT_P_MASK         0x0000003Fu
#define DTAU_READOUT_Q_SHIFT        8
#define DTAU_READOUT_Q_MASK         0x00003F00u
#define DTAU_READOUT_P_HIGH_SHIFT   16
#define DTAU_READOUT_P_HIGH_MASK    0x003F0000u
#define DTAU_READOUT_Q_HIGH_SHIFT   24
#define DTAU_READOUT_Q_HIGH_MASK    0x3F000000u
#define DTAU_READOUT_BUSY           (1u << 30)
#define DTAU_READOUT_NOT_SYNC       (1u << 31)

/* READOUT_EVENT */
#define DTAU_READOUT_EVENT_SHIFT    0
#define DTAU_READOUT_EVENT_MASK     0x00FFFFFFu
#define DTAU_READOUT_GAP            (1u << 31)

/* READOUT_L1A_COUNT, READOUT_LOSS_COUNT, READOUT_SKIP_COUNT, READOUT_ECC_COUNT */
#define DTAU_READOUT_L1AS_SHIFT       0
#define DTAU_READOUT_L1AS_MASK        0x0000FFFFu
#define DTAU_READOUT_SENT_SHIFT       16
#define DTAU_READOUT_SENT_MASK        0xFFFF0000u
#define DTAU_READOUT_TRUNCATED_SHIFT  0
#define DTAU_READOUT_TRUNCATED_MASK   0x0000FFFFu
#define DTAU_READOUT_LOST_SHIFT       16
#define DTAU_READOUT_LOST_MASK        0xFFFF0000u
#define DTAU_READOUT_NO_DATA_SHIFT    0
#define DTAU_READOUT_NO_DATA_MASK     0x0000FFFFu
#define DTAU_READOUT_SKIPPED_SHIFT    16
#define DTAU_READOUT_SKIPPED_MASK     0xFFFF0000u
#define DTAU_READOUT_CORRECTED_SHIFT  0
#define DTAU_READOUT_CORRECTED_MASK   0x0000FFFFu
#define DTAU_READOUT_UNCORRECTED_SHIFT 16
#define DTAU_READOUT_UNCORRECTED_MASK 0xFFFF0000u

/* Link test registers, one bit per lane or link (LINK_TEST1 bit 0 is lane 32) */
#define DTAU_LINK_TEST0_MASK        0xFFFFFFFFu
#define DTAU_LINK_TEST1_MASK        0x0000000Fu
#define DTAU_EXCH_TEST_MASK         0x0000000Fu
#define DTAU_OUT_TEST_MASK          0x000000FFu
#define DTAU_OUT_TEST_INJECT_MASK   0x000000FFu

/* PRBS_STATUS and EXCH_PRBS_STATUS, word w of a checker */
#define DTAU_PRBS_STATE             0u
#define DTAU_PRBS_ERRORS            1u
#define DTAU_PRBS_WORDS_LO          2u
#define DTAU_PRBS_WORDS_HI          3u
#define DTAU_PRBS_STATE_SHIFT       0
#define DTAU_PRBS_STATE_MASK        0x00000003u
#define DTAU_PRBS_STATE_OFF         0u
#define DTAU_PRBS_STATE_SEARCH      1u
#define DTAU_PRBS_STATE_LOCKED      2u
#define DTAU_PRBS_LOSSES_SHIFT      8
#define DTAU_PRBS_LOSSES_MASK       0x0000FF00u
#define DTAU_PRBS_WORDS_HI_SHIFT    0
#define DTAU_PRBS_WORDS_HI_MASK     0x0000FFFFu

/* LUT_STATUS */
#define DTAU_LUT_STATUS_INIT_DONE_SHIFT      0
#define DTAU_LUT_STATUS_INIT_DONE_MASK       0x00000001u
#define DTAU_LUT_STATUS_COMMIT_PENDING_SHIFT 1
#define DTAU_LUT_STATUS_COMMIT_PENDING_MASK  0x00000002u
#define DTAU_LUT_STATUS_ACTIVE_BANK_SHIFT    2
#define DTAU_LUT_STATUS_ACTIVE_BANK_MASK     0x00000004u

/* LUT_ERR_COUNT */
#define DTAU_LUT_ERR_SEC_SHIFT      0
#define DTAU_LUT_ERR_SEC_MASK       0x0000FFFFu
#define DTAU_LUT_ERR_DED_SHIFT      16
#define DTAU_LUT_ERR_DED_MASK       0xFFFF0000u

/* LUT_ERR_CAPTURE */
#define DTAU_CAPTURE_ADDR_SHIFT     0
#define DTAU_CAPTURE_ADDR_MASK      0x000007FFu
#define DTAU_CAPTURE_LUT_HI_SHIFT   25
#define DTAU_CAPTURE_LUT_HI_MASK    0x02000000u
#define DTAU_CAPTURE_REPLICA_SHIFT  26
#define DTAU_CAPTURE_REPLICA_MASK   0x0C000000u
#define DTAU_CAPTURE_BANK_SHIFT     28
#define DTAU_CAPTURE_BANK_MASK      0x10000000u
#define DTAU_CAPTURE_LUT_SHIFT      29
#define DTAU_CAPTURE_LUT_MASK       0x60000000u
#define DTAU_CAPTURE_VALID_SHIFT    31
#define DTAU_CAPTURE_VALID_MASK     0x80000000u
#define DTAU_CAPTURE_LUT_CAL        0u
#define DTAU_CAPTURE_LUT_ISO        1u
#define DTAU_CAPTURE_LUT_PILEUP     2u
#define DTAU_CAPTURE_LUT_SHAPE      3u
#define DTAU_CAPTURE_LUT_HOE        4u
#define DTAU_CAPTURE_LUT_JET        5u
#define DTAU_CAPTURE_LUT(v)         ((((v) & DTAU_CAPTURE_LUT_MASK) >> DTAU_CAPTURE_LUT_SHIFT) | \
                                     (((v) & DTAU_CAPTURE_LUT_HI_MASK) >> (DTAU_CAPTURE_LUT_HI_SHIFT - 2)))

/* DROP_COUNT */
#define DTAU_DROP_PRESORT_SHIFT     0
#define DTAU_DROP_PRESORT_MASK      0x0000FFFFu
#define DTAU_DROP_SORT_SHIFT        16
#define DTAU_DROP_SORT_MASK         0xFFFF0000u

/* EG_DROP_COUNT */
#define DTAU_EG_DROP_SORT_SHIFT     0
#define DTAU_EG_DROP_SORT_MASK      0x0000FFFFu

/* JET_DROP_COUNT */
#define DTAU_JET_DROP_SORT_SHIFT    0
#define DTAU_JET_DROP_SORT_MASK     0x0000FFFFu

/* SPY_CTRL */
#define DTAU_SPY_ARM_SHIFT          0
#define DTAU_SPY_ARM_MASK           0x00000001u
#define DTAU_SPY_PLAYBACK_SHIFT     1
#define DTAU_SPY_PLAYBACK_MASK      0x00000002u
#define DTAU_SPY_DONE_SHIFT         2
#define DTAU_SPY_DONE_MASK          0x00000004u
#define DTAU_SPY_BUSY_SHIFT         3
#define DTAU_SPY_BUSY_MASK          0x00000008u

/* LINK_STATUS */
#define DTAU_LINK_STATE_SHIFT       0
#define DTAU_LINK_STATE_MASK        0x00000003u
#define DTAU_LINK_STATE_DOWN        0u
#define DTAU_LINK_STATE_ALIGNING    1u
#define DTAU_LINK_STATE_UP          2u
#define DTAU_LINK_OOW_SHIFT         2
#define DTAU_LINK_OOW_MASK          0x00000004u
#define DTAU_LINK_CRC_SHIFT         4
#define DTAU_LINK_CRC_MASK          0x00000FF0u
#define DTAU_LINK_BX_SHIFT          12
#define DTAU_LINK_BX_MASK           0x000FF000u
#define DTAU_LINK_FRAMING_SHIFT     20
#define DTAU_LINK_FRAMING_MASK      0x0FF00000u
#define DTAU_LINK_ID_SHIFT          28
#define DTAU_LINK_ID_MASK           0xF0000000u

/* EXCH_STATUS, state codes as LINK_STATUS */
#define DTAU_EXCH_STATE_SHIFT       0
#define DTAU_EXCH_STATE_MASK        0x00000003u
#define DTAU_EXCH_CLASS_SHIFT       4
#define DTAU_EXCH_CLASS_MASK        0x00000070u
#define DTAU_EXCH_CRC_SHIFT         8
#define DTAU_EXCH_CRC_MASK          0x0000FF00u
#define DTAU_EXCH_FRAMING_SHIFT     16
#define DTAU_EXCH_FRAMING_MASK      0x00FF0000u
#define DTAU_EXCH_WINDOW_SHIFT      24
#define DTAU_EXCH_WINDOW_MASK       0xFF000000u

/* Exchange frame class codes */
#define DTAU_EXCH_CLASS_GOOD        0u
#define DTAU_EXCH_CLASS_WINDOW      1u
#define DTAU_EXCH_CLASS_FRAMING     2u
#define DTAU_EXCH_CLASS_CRC         3u
#define DTAU_EXCH_CLASS_ID          4u
#define DTAU_EXCH_CLASS_BX          5u
#define DTAU_EXCH_CLASS_PLAYBACK    6u
#define DTAU_EXCH_CLASS_BANK        7u

/* EXCH_COUNT */
#define DTAU_EXCH_ID_ERR_SHIFT      0
#define DTAU_EXCH_ID_ERR_MASK       0x000000FFu
#define DTAU_EXCH_BX_SHIFT          8
#define DTAU_EXCH_BX_MASK           0x0000FF00u
#define DTAU_EXCH_PLAYBACK_SHIFT    16
#define DTAU_EXCH_PLAYBACK_MASK     0x00FF0000u
#define DTAU_EXCH_BANK_SHIFT        24
#define DTAU_EXCH_BANK_MASK         0xFF000000u

/* Window entries */
#define DTAU_CAL_FACTOR_MASK        0x000003FFu
#define DTAU_CAL_FACTOR_ONE         256u
#define DTAU_ISO_LOOSE_SHIFT        0
#define DTAU_ISO_LOOSE_MASK         0x000001FFu
#define DTAU_ISO_TIGHT_SHIFT        9
#define DTAU_ISO_TIGHT_MASK         0x0003FE00u
#define DTAU_PU_VALUE_MASK          0x000000FFu
#define DTAU_EG_SHAPE_MASK          0xFFFFFFFFu
#define DTAU_EG_HOE_MASK            0x0000FFFFu
#define DTAU_JET_FACTOR_EVEN_SHIFT  0
#define DTAU_JET_FACTOR_EVEN_MASK   0x000003FFu
#define DTAU_JET_FACTOR_ODD_SHIFT   10
#define DTAU_JET_FACTOR_ODD_MASK    0x000FFC00u
#define DTAU_JET_DEFAULT            0x00040100u

/* E/gamma LUT word address and decision bit */
#define DTAU_EG_SHAPE_WORD(bin, et, shape) \
    (((unsigned)(bin) << 7) | ((unsigned)(et) << 3) | ((unsigned)(shape) >> 5))
#define DTAU_EG_SHAPE_BIT(shape)    ((unsigned)(shape) & 0x1Fu)
#define DTAU_EG_HOE_WORD(bin, et)   (((unsigned)(bin) << 4) | (unsigned)(et))
#define DTAU_EG_HOE_BIT(hoe, fg)    ((((unsigned)(hoe) & 0x7u) << 1) | ((unsigned)(fg) & 0x1u))

/* Output frame header */
#define DTAU_OUT_HDR_KIND_SHIFT     22
#define DTAU_OUT_HDR_KIND_MASK      0x01C00000u
#define DTAU_OUT_HDR_KIND_TAU       0u
#define DTAU_OUT_HDR_KIND_EG        1u
#define DTAU_OUT_HDR_KIND_JET       2u
#define DTAU_OUT_HDR_KIND_SUMS      3u
#define DTAU_OUT_HDR_KIND_DITAU     4u
#define DTAU_OUT_HDR_REGION_SHIFT   25
#define DTAU_OUT_HDR_REGION_MASK    0x7E000000u
#define DTAU_OUT_HDR_PLAYBACK       (1u << 31)

/* E/gamma candidate word, links 2 and 3 */
#define DTAU_EG_CAND_VALID_SHIFT    31
#define DTAU_EG_CAND_VALID_MASK     0x80000000u
#define DTAU_EG_CAND_ET_SHIFT       19
#define DTAU_EG_CAND_ET_MASK        0x7FF80000u
#define DTAU_EG_CAND_ETA_SHIFT      14
#define DTAU_EG_CAND_ETA_MASK       0x0007C000u
#define DTAU_EG_CAND_PHI_SHIFT      11
#define DTAU_EG_CAND_PHI_MASK       0x00003800u
#define DTAU_EG_CAND_SHAPE_PASS     (1u << 10)
#define DTAU_EG_CAND_HOE_PASS       (1u << 9)
#define DTAU_EG_CAND_Q_LUT          (1u << 8)
#define DTAU_EG_CAND_Q_MERGED       (1u << 7)
#define DTAU_EG_CAND_Q_CLUSTER      (1u << 6)
#define DTAU_EG_CAND_FINE_GRAIN     (1u << 5)

/* E/gamma summary word, link 2 */
#define DTAU_EG_SUM_SEEDS_SHIFT     0
#define DTAU_EG_SUM_SEEDS_MASK      0x0000007Fu
#define DTAU_EG_SUM_PRESORT_SHIFT   7
#define DTAU_EG_SUM_PRESORT_MASK    0x00003F80u
#define DTAU_EG_SUM_SORT_SHIFT      14
#define DTAU_EG_SUM_SORT_MASK       0x0007C000u

/* E/gamma summary word, link 3 */
#define DTAU_EG_SUM_SHAPE_SEC       (1u << 0)
#define DTAU_EG_SUM_SHAPE_DED       (1u << 1)
#define DTAU_EG_SUM_HOE_SEC         (1u << 2)
#define DTAU_EG_SUM_HOE_DED         (1u << 3)
#define DTAU_EG_SUM_PU_SEC          (1u << 4)
#define DTAU_EG_SUM_PU_DED          (1u << 5)
#define DTAU_EG_SUM_BANK            (1u << 6)
#define DTAU_EG_SUM_INVALID_SHIFT   7
#define DTAU_EG_SUM_INVALID_MASK    0x00001F80u

#endif
