/* Kildare-OTNE register map */
#ifndef KD_OTNE_REGS_H
#define KD_OTNE_REGS_H

/* Offsets */
#define KD_REG_ID              0x000u
#define KD_REG_VERSION         0x004u
#define KD_REG_CTRL            0x010u
#define KD_REG_LOF_THR         0x014u
#define KD_REG_LOM_THR         0x018u
#define KD_REG_MISMATCH_LIMIT  0x01Cu
#define KD_REG_TX_AID          0x020u
#define KD_REG_RX_AID          0x024u
#define KD_REG_CMD             0x030u
#define KD_REG_INJECT          0x034u
#define KD_REG_KEY(k)          (0x040u + 4u * (k))
#define KD_REG_LOAD_CTR_LO     0x060u
#define KD_REG_LOAD_CTR_HI     0x064u
#define KD_REG_STATUS          0x070u
#define KD_REG_LANE_LOCK       0x074u
#define KD_REG_ALARM           0x080u
#define KD_REG_IRQ_EN          0x084u

/* TCM levels 1 to 6 and trail trace */
#define KD_REG_TCM_CTRL1       0x200u
#define KD_REG_TCM_CTRL2       0x204u
#define KD_REG_TCM_CTRL3       0x208u
#define KD_REG_TCM_CTRL4       0x20Cu
#define KD_REG_TCM_CTRL5       0x210u
#define KD_REG_TCM_CTRL6       0x214u
#define KD_REG_SM_TTI_CTRL     0x218u
#define KD_REG_PM_TTI_CTRL     0x21Cu
#define KD_REG_TTI_ADDR        0x220u
#define KD_REG_TTI_WDATA       0x224u
#define KD_REG_TTI_RDATA       0x228u
#define KD_REG_TTI_STATUS      0x22Cu
#define KD_REG_TCM_STATUS1     0x230u
#define KD_REG_TCM_STATUS2     0x234u
#define KD_REG_TCM_STATUS3     0x238u
#define KD_REG_TCM_STATUS4     0x23Cu
#define KD_REG_TCM_STATUS5     0x240u
#define KD_REG_TCM_STATUS6     0x244u
#define KD_REG_DM_RESULT1      0x250u
#define KD_REG_DM_RESULT2      0x254u
#define KD_REG_DM_RESULT3      0x258u
#define KD_REG_DM_RESULT4      0x25Cu
#define KD_REG_DM_RESULT5      0x260u
#define KD_REG_DM_RESULT6      0x264u
#define KD_REG_TTI_ALARM       0x270u
#define KD_REG_TTI_IRQ_EN      0x274u
#define KD_REG_TCM_IRQ_EN      0x278u
#define KD_REG_TCM_ALARM1      0x280u
#define KD_REG_TCM_ALARM2      0x284u
#define KD_REG_TCM_ALARM3      0x288u
#define KD_REG_TCM_ALARM4      0x28Cu
#define KD_REG_TCM_ALARM5      0x290u
#define KD_REG_TCM_ALARM6      0x294u

/* Key-exchange channel */
#define KD_REG_KEX_CTRL             0x400u
#define KD_REG_KEX_TX_ID            0x404u
#define KD_REG_KEX_RX_ID            0x408u
#define KD_REG_KEX_CMD              0x40Cu
#define KD_REG_KEX_SEND             0x410u
#define KD_REG_KEX_TX_DATA          0x414u
#define KD_REG_KEX_RX_DATA          0x418u
#define KD_REG_KEX_STATUS           0x41Cu
#define KD_REG_KEX_RX_INFO          0x420u
#define KD_REG_KEX_RX_SEQ_LO        0x424u
#define KD_REG_KEX_RX_SEQ_HI        0x428u
#define KD_REG_KEX_TX_SEQ_LO        0x42Cu
#define KD_REG_KEX_TX_SEQ_HI        0x430u
#define KD_REG_KEX_RX_FLOOR_LO      0x434u
#define KD_REG_KEX_RX_FLOOR_HI      0x438u
#define KD_REG_KEX_SLOTS            0x43Cu
#define KD_REG_KEX_ALARM            0x440u
#define KD_REG_KEX_IRQ_EN           0x444u
#define KD_REG_KEX_CNT_TX_SENT      0x480u
#define KD_REG_KEX_CNT_RX_ACCEPTED  0x484u
#define KD_REG_KEX_CNT_DROP_FCS     0x488u
#define KD_REG_KEX_CNT_DROP_LEN     0x48Cu
#define KD_REG_KEX_CNT_DROP_REPLAY  0x490u
#define KD_REG_KEX_CNT_DROP_TAG     0x494u
#define KD_REG_KEX_CNT_DROP_OVERRUN 0x498u
#define KD_REG_KEX_CNT_DROP_ABORT   0x49Cu
#define KD_REG_KEX_CNT_RX_DROP_ECC  0x4A0u
#define KD_REG_KEX_CNT_RX_DROP_KEY  0x4A4u
#define KD_REG_KEX_CNT_TX_DROP_ECC  0x4A8u
#define KD_REG_KEX_CNT_TX_LOST      0x4ACu
#define KD_REG_KEX_CNT_UNDERRUN     0x4B0u
#define KD_REG_KEX_CNT_ECC_CORR     0x4B4u
#define KD_REG_KEX_CNT_ECC_UNCORR   0x4B8u
#define KD_REG_KEX_CNT_REFUSED      0x4BCu

/* Snapshot bank */
#define KD_REG_CNT_FEC_CORR         0x100u
#define KD_REG_CNT_FEC_UNCORR       0x104u
#define KD_REG_CNT_SM_BIP           0x108u
#define KD_REG_CNT_SM_BEI           0x10Cu
#define KD_REG_CNT_PM_BIP           0x110u
#define KD_REG_CNT_PM_BEI           0x114u
#define KD_REG_CNT_VERD_PASS        0x118u
#define KD_REG_CNT_VERD_MISMATCH    0x11Cu
#define KD_REG_CNT_VERD_REPLAY      0x120u
#define KD_REG_CNT_VERD_NOKEY       0x124u
#define KD_REG_CNT_VERD_LOST        0x128u
#define KD_REG_CNT_TX_SMF           0x12Cu
#define KD_REG_CNT_TX_BREAK         0x130u
#define KD_REG_CNT_SOF_ERR          0x134u
#define KD_REG_CNT_MFAS_ERR         0x138u
#define KD_REG_CNT_FAS_ERR          0x13Cu
#define KD_REG_CNT_SKEW_ERR         0x140u
#define KD_REG_CNT_LANE_SLIP        0x144u
#define KD_REG_CNT_LRX_ECC_CORR     0x148u
#define KD_REG_CNT_LRX_ECC_UNCORR   0x14Cu
#define KD_REG_CNT_FDEC_ECC_CORR    0x150u
#define KD_REG_CNT_FDEC_ECC_UNCORR  0x154u
#define KD_REG_CNT_STX_ECC_CORR     0x158u
#define KD_REG_CNT_STX_ECC_UNCORR   0x15Cu
#define KD_REG_CNT_SRX_ECC_CORR     0x160u
#define KD_REG_CNT_SRX_ECC_UNCORR   0x164u
#define KD_REG_PRBS_ERR(lane)       (0x180u + 4u * (lane))
#define KD_REG_TX_CTR0_LO           0x1E0u
#define KD_REG_TX_CTR0_HI           0x1E4u
#define KD_REG_TX_CTR1_LO           0x1E8u
#define KD_REG_TX_CTR1_HI           0x1ECu
#define KD_REG_RX_FLOOR0_LO         0x1F0u
#define KD_REG_RX_FLOOR0_HI         0x1F4u
#define KD_REG_RX_FLOOR1_LO         0x1F8u
#define KD_REG_RX_FLOOR1_HI         0x1FCu
#define KD_REG_CNT_TCM1_BIP         0x300u
#define KD_REG_CNT_TCM1_BEI         0x304u
#define KD_REG_CNT_TCM2_BIP         0x308u
#define KD_REG_CNT_TCM2_BEI         0x30Cu
#define KD_REG_CNT_TCM3_BIP         0x310u
#define KD_REG_CNT_TCM3_BEI         0x314u
#define KD_REG_CNT_TCM4_BIP         0x318u
#define KD_REG_CNT_TCM4_BEI         0x31Cu
#define KD_REG_CNT_TCM5_BIP         0x320u
#define KD_REG_CNT_TCM5_BEI         0x324u
#define KD_REG_CNT_TCM6_BIP         0x328u
#define KD_REG_CNT_TCM6_BEI         0x32Cu
#define KD_REG_CNT_TTI_ECC_CORR     0x330u
#define KD_REG_CNT_TTI_ECC_UNCORR   0x334u

/* Fixed values */
#define KD_ID_VALUE            0x4B444F54u
#define KD_VERSION_VALUE       0x00010002u

/* Reset values */
#define KD_CTRL_RESET          0x00000004u
#define KD_LOF_THR_RESET       0x0A080A08u
#define KD_LOM_THR_RESET       0x0A080A08u
#define KD_MISMATCH_RESET      0x00000003u

/* CTRL */
#define KD_CTRL_SECURE         (1u << 0)
#define KD_CTRL_AIS_ON_FAIL    (1u << 1)
#define KD_CTRL_FEC_CORR_EN    (1u << 2)
#define KD_CTRL_PRBS_GEN_EN    (1u << 3)
#define KD_CTRL_PRBS_CHK_EN    (1u << 4)
#define KD_CTRL_LPBK_NE        (1u << 5)
#define KD_CTRL_LPBK_FE        (1u << 6)
#define KD_CTRL_TX_SLOT        (1u << 8)

/* LOF_THR, LOM_THR */
#define KD_THR_SET_MASK        0x0000FFFFu
#define KD_THR_SET_SHIFT       0
#define KD_THR_CLR_MASK        0xFFFF0000u
#define KD_THR_CLR_SHIFT       16

/* MISMATCH_LIMIT */
#define KD_MISMATCH_LIMIT_MASK 0x0000000Fu

/* CMD */
#define KD_CMD_SNAPSHOT        (1u << 0)
#define KD_CMD_SNAPSHOT_CLEAR  (1u << 1)
#define KD_CMD_KEY_LOAD        (1u << 2)
#define KD_CMD_ZEROIZE         (1u << 3)
#define KD_CMD_TTI_WRITE       (1u << 4)
#define KD_CMD_TTI_READ        (1u << 5)
#define KD_CMD_TTI_VALIDATE    (1u << 6)
#define KD_CMD_TTI_INVALIDATE  (1u << 7)
#define KD_CMD_KEY_DIR_RX      (1u << 8)
#define KD_CMD_KEY_SLOT(s)     ((unsigned)(s) << 9)
#define KD_CMD_DM_START        (1u << 10)
#define KD_CMD_KEY_CHAN        (1u << 11)
#define KD_CMD_DM_LEVEL_MASK   0x00007000u
#define KD_CMD_DM_LEVEL_SHIFT  12

/* INJECT */
#define KD_INJ_SM_BIP          (1u << 0)
#define KD_INJ_FEC_SYM         (1u << 1)
#define KD_INJ_TAG             (1u << 2)
#define KD_INJ_LRX_ECC_SINGLE  (1u << 3)
#define KD_INJ_LRX_ECC_DOUBLE  (1u << 4)
#define KD_INJ_FDEC_ECC_SINGLE (1u << 5)
#define KD_INJ_FDEC_ECC_DOUBLE (1u << 6)
#define KD_INJ_STX_ECC_SINGLE  (1u << 7)
#define KD_INJ_STX_ECC_DOUBLE  (1u << 8)
#define KD_INJ_SRX_ECC_SINGLE  (1u << 9)
#define KD_INJ_SRX_ECC_DOUBLE  (1u << 10)
#define KD_INJ_TTI_ECC_SINGLE  (1u << 11)
#define KD_INJ_TTI_ECC_DOUBLE  (1u << 12)
#define KD_INJ_TCM_BIP_MASK    0x0007E000u
#define KD_INJ_TCM_BIP_SHIFT   13
#define KD_INJ_TCM_BIP(k)      (1u << (12u + (k)))
#define KD_INJ_KEX_TAG         (1u << 19)
#define KD_INJ_KEX_TX_ECC_SINGLE (1u << 20)
#define KD_INJ_KEX_TX_ECC_DOUBLE (1u << 21)
#define KD_INJ_KEX_RX_ECC_SINGLE (1u << 22)
#define KD_INJ_KEX_RX_ECC_DOUBLE (1u << 23)

/* STATUS */
#define KD_ST_LANE_ALIGN       (1u << 0)
#define KD_ST_OOF              (1u << 1)
#define KD_ST_LOF              (1u << 2)
#define KD_ST_OOM              (1u << 3)
#define KD_ST_LOM              (1u << 4)
#define KD_ST_AIS              (1u << 5)
#define KD_ST_LCK              (1u << 6)
#define KD_ST_OCI              (1u << 7)
#define KD_ST_SM_BDI           (1u << 8)
#define KD_ST_PM_BDI           (1u << 9)
#define KD_ST_TX_SLOT_ACTIVE   (1u << 10)
#define KD_ST_RX_SLOT_ACTIVE   (1u << 11)
#define KD_ST_TX_SLOT_READY_MASK  0x00003000u
#define KD_ST_TX_SLOT_READY_SHIFT 12
#define KD_ST_RX_SLOT_READY_MASK  0x0000C000u
#define KD_ST_RX_SLOT_READY_SHIFT 14
#define KD_ST_RX_STATE_MASK    0x00030000u
#define KD_ST_RX_STATE_SHIFT   16
#define KD_RX_STATE_HUNT       0u
#define KD_RX_STATE_SYNC       1u
#define KD_RX_STATE_LOSS       2u
#define KD_ST_TX_KEY_BUSY      (1u << 18)
#define KD_ST_RX_KEY_BUSY      (1u << 19)
#define KD_ST_CMD_BUSY         (1u << 20)
#define KD_ST_CFG_BUSY         (1u << 21)
#define KD_ST_DP_READY         (1u << 22)
#define KD_ST_TX_SLOT_DRAIN    (1u << 23)
#define KD_ST_KEY_STAGED_MASK  0xFF000000u
#define KD_ST_KEY_STAGED_SHIFT 24

/* ALARM, IRQ_EN */
#define KD_AL_LANE_ALIGN_LOSS  (1u << 0)
#define KD_AL_OOF              (1u << 1)
#define KD_AL_LOF              (1u << 2)
#define KD_AL_OOM              (1u << 3)
#define KD_AL_LOM              (1u << 4)
#define KD_AL_AIS              (1u << 5)
#define KD_AL_LCK              (1u << 6)
#define KD_AL_OCI              (1u << 7)
#define KD_AL_SM_BDI           (1u << 8)
#define KD_AL_PM_BDI           (1u << 9)
#define KD_AL_SKEW_ERR         (1u << 10)
#define KD_AL_LANE_SLIP        (1u << 11)
#define KD_AL_FAS_ERR          (1u << 12)
#define KD_AL_SOF_ERR          (1u << 13)
#define KD_AL_MFAS_ERR         (1u << 14)
#define KD_AL_VERD_MISMATCH    (1u << 15)
#define KD_AL_VERD_REPLAY      (1u << 16)
#define KD_AL_VERD_NOKEY       (1u << 17)
#define KD_AL_VERD_LOST        (1u << 18)
#define KD_AL_TX_BREAK         (1u << 19)
#define KD_AL_LRX_ECC_SINGLE   (1u << 20)
#define KD_AL_LRX_ECC_DOUBLE   (1u << 21)
#define KD_AL_FDEC_ECC_SINGLE  (1u << 22)
#define KD_AL_FDEC_ECC_DOUBLE  (1u << 23)
#define KD_AL_STX_ECC_SINGLE   (1u << 24)
#define KD_AL_STX_ECC_DOUBLE   (1u << 25)
#define KD_AL_SRX_ECC_SINGLE   (1u << 26)
#define KD_AL_SRX_ECC_DOUBLE   (1u << 27)
#define KD_AL_TCM              (1u << 28)
#define KD_AL_ALL              0x1FFFFFFFu

/* TCM_CTRLk, and TIM_ACT and TIM_MODE of SM_TTI_CTRL and PM_TTI_CTRL */
#define KD_TCM_TX_MODE         (1u << 0)
#define KD_TCM_RX_MODE_MASK    0x00000006u
#define KD_TCM_RX_MODE_SHIFT   1
#define KD_TCM_DM_MODE_MASK    0x00000030u
#define KD_TCM_DM_MODE_SHIFT   4
#define KD_TCM_AIS_EN          (1u << 8)
#define KD_TCM_BDI_EN          (1u << 9)
#define KD_TCM_TIM_ACT         (1u << 10)
#define KD_TCM_TIM_MODE_MASK   0x00003000u
#define KD_TCM_TIM_MODE_SHIFT  12

/* TTI_ADDR, TTI_RDATA */
#define KD_TTI_ADDR_BYTE_MASK  0x0000003Fu
#define KD_TTI_ADDR_BYTE_SHIFT 0
#define KD_TTI_ADDR_LAYER_MASK 0x00000700u
#define KD_TTI_ADDR_LAYER_SHIFT 8
#define KD_TTI_ADDR_TABLE_MASK 0x00003000u
#define KD_TTI_ADDR_TABLE_SHIFT 12
#define KD_TTI_RDATA_DATA_MASK 0x000000FFu
#define KD_TTI_RDATA_DATA_SHIFT 0
#define KD_TTI_RDATA_VALID     (1u << 8)
#define KD_TTI_RDATA_UNCORR    (1u << 9)

/* TTI_STATUS */
#define KD_TTI_ST_TX_VALID_MASK  0x000000FFu
#define KD_TTI_ST_TX_VALID_SHIFT 0
#define KD_TTI_ST_EXP_VALID_MASK 0x0000FF00u
#define KD_TTI_ST_EXP_VALID_SHIFT 8
#define KD_TTI_ST_RX_VALID_MASK  0x00FF0000u
#define KD_TTI_ST_RX_VALID_SHIFT 16
#define KD_TTI_ST_TIM_MASK     0xFF000000u
#define KD_TTI_ST_TIM_SHIFT    24

/* TCM_STATUSk */
#define KD_TCM_ST_LTC          (1u << 0)
#define KD_TCM_ST_AIS          (1u << 1)
#define KD_TCM_ST_LCK          (1u << 2)
#define KD_TCM_ST_OCI          (1u << 3)
#define KD_TCM_ST_IAE          (1u << 4)
#define KD_TCM_ST_BIAE         (1u << 5)
#define KD_TCM_ST_BDI          (1u << 6)
#define KD_TCM_ST_TIM          (1u << 7)
#define KD_TCM_ST_TSF          (1u << 8)
#define KD_TCM_ST_DM_RUNNING   (1u << 9)
#define KD_TCM_ST_DM_DONE      (1u << 10)
#define KD_TCM_ST_DM_FAILED    (1u << 11)

/* TCM_ALARMk and TCM_IRQ_EN: TCM_STATUSk bits 8:0, then the measurement events */
#define KD_TAL_DEFECTS_MASK    0x000001FFu
#define KD_TAL_DM_DONE         (1u << 10)
#define KD_TAL_DM_FAILED       (1u << 11)
#define KD_TAL_ALL             0x00000DFFu

/* TTI_ALARM and TTI_IRQ_EN */
#define KD_TTIAL_TIM_MASK      0x000000FFu
#define KD_TTIAL_TIM_SHIFT     0
#define KD_TTIAL_ECC_SINGLE    (1u << 8)
#define KD_TTIAL_ECC_DOUBLE    (1u << 9)

/* KEX_CTRL */
#define KD_KEX_CTRL_TX_EN      (1u << 0)
#define KD_KEX_CTRL_RX_EN      (1u << 1)

/* KEX_CMD */
#define KD_KEX_CMD_RELEASE     (1u << 0)
#define KD_KEX_CMD_ZEROIZE     (1u << 1)

/* KEX_SEND, KEX_RX_INFO */
#define KD_KEX_MAX_LEN         256u
#define KD_KEX_SEND_LEN_MASK   0x000001FFu
#define KD_KEX_SEND_LEN_SHIFT  0
#define KD_KEX_SEND_TYPE_MASK  0x00FF0000u
#define KD_KEX_SEND_TYPE_SHIFT 16
#define KD_KEX_INFO_LEN_MASK   0x000001FFu
#define KD_KEX_INFO_LEN_SHIFT  0
#define KD_KEX_INFO_TYPE_MASK  0x00FF0000u
#define KD_KEX_INFO_TYPE_SHIFT 16
#define KD_KEX_INFO_VALID      (1u << 31)

/* KEX_STATUS */
#define KD_KEX_ST_FILL         (1u << 0)
#define KD_KEX_ST_FILL_SLOT_MASK  0x00000006u
#define KD_KEX_ST_FILL_SLOT_SHIFT 1
#define KD_KEX_ST_TX_QUEUED_MASK  0x00000070u
#define KD_KEX_ST_TX_QUEUED_SHIFT 4
#define KD_KEX_ST_RX_READY     (1u << 8)
#define KD_KEX_ST_RX_COUNT_MASK   0x00000E00u
#define KD_KEX_ST_RX_COUNT_SHIFT  9
#define KD_KEX_ST_RX_DAMAGED   (1u << 12)
#define KD_KEX_ST_TX_KEY_VALID (1u << 13)
#define KD_KEX_ST_RX_KEY_VALID (1u << 14)
#define KD_KEX_ST_TX_KEY_BUSY  (1u << 15)
#define KD_KEX_ST_RX_KEY_BUSY  (1u << 16)
#define KD_KEX_ST_ZEROIZE_BUSY (1u << 17)
#define KD_KEX_ST_ENGINE_BUSY  (1u << 18)
#define KD_KEX_ST_TX_ON_WIRE   (1u << 19)
#define KD_KEX_ST_LINE_READY   (1u << 20)

/* KEX_SLOTS: transmit slot i and receive slot i, and their state codes */
#define KD_KEX_SLOTS_N         4u
#define KD_KEX_SLOT_MASK       0x7u
#define KD_KEX_SLOT_TX_SHIFT(i) (4u * (i))
#define KD_KEX_SLOT_RX_SHIFT(i) (16u + 4u * (i))
#define KD_KEX_TX_FREE         0u
#define KD_KEX_TX_FILL         1u
#define KD_KEX_TX_QUEUED       2u
#define KD_KEX_TX_READY        3u
#define KD_KEX_TX_WIRE         4u
#define KD_KEX_RX_FREE         0u
#define KD_KEX_RX_STORE        1u
#define KD_KEX_RX_QUEUED       2u
#define KD_KEX_RX_READY        3u
#define KD_KEX_RX_READ         4u

/* KEX_ALARM, KEX_IRQ_EN */
#define KD_KEX_AL_RX_MSG       (1u << 0)
#define KD_KEX_AL_TX_FREED     (1u << 1)
#define KD_KEX_AL_DROP_FCS     (1u << 2)
#define KD_KEX_AL_DROP_LEN     (1u << 3)
#define KD_KEX_AL_DROP_REPLAY  (1u << 4)
#define KD_KEX_AL_DROP_TAG     (1u << 5)
#define KD_KEX_AL_DROP_OVERRUN (1u << 6)
#define KD_KEX_AL_DROP_ABORT   (1u << 7)
#define KD_KEX_AL_DROP_ECC     (1u << 8)
#define KD_KEX_AL_DROP_KEY     (1u << 9)
#define KD_KEX_AL_UNDERRUN     (1u << 10)
#define KD_KEX_AL_ECC_SINGLE   (1u << 11)
#define KD_KEX_AL_ECC_DOUBLE   (1u << 12)
#define KD_KEX_AL_REFUSED      (1u << 13)
#define KD_KEX_AL_TX_LOST      (1u << 14)
#define KD_KEX_AL_ALL          0x00007FFFu

#endif
