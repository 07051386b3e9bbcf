/* Pintle-TSN hub register map */
#ifndef PTL_HUB_REGS_H
#define PTL_HUB_REGS_H

/* Global */
#define PTL_ID                           0x0000u
#define PTL_ID_VALUE                     0x50544C01u
#define PTL_ID_VERSION_SHIFT             0
#define PTL_ID_VERSION_MASK              0x000000FFu

#define PTL_STATUS                       0x0004u
#define PTL_STATUS_INIT_DONE             0x00000001u
#define PTL_STATUS_AUDIT_BUSY            0x00000002u

#define PTL_FREE_CELLS                   0x0008u
#define PTL_FREE_DESC                    0x000Cu
#define PTL_FREE_COUNT_MASK              0x00003FFFu

#define PTL_PORT_UP                      0x0010u
#define PTL_PORT_UP_MASK                 0x000007FFu

#define PTL_RTAG_CFG                     0x0020u
#define PTL_RTAG_ETHERTYPE_MASK          0x0000FFFFu
#define PTL_RTAG_ETHERTYPE_DEFAULT       0xF1C1u

#define PTL_MAX_FRAME                    0x0024u
#define PTL_MAX_FRAME_MASK               0x00000FFFu

#define PTL_SYNC_PERIOD                  0x0028u
#define PTL_SYNC_PERIOD_MASK             0x3FFFFFFFu

#define PTL_REPLAY_CFG                   0x002Cu
#define PTL_REPLAY_TIMEOUT_SHIFT         0
#define PTL_REPLAY_TIMEOUT_MASK          0x0000FFFFu
#define PTL_REPLAY_LIMIT_SHIFT           16
#define PTL_REPLAY_LIMIT_MASK            0x000F0000u

#define PTL_AUDIT_CFG                    0x0030u
#define PTL_AUDIT_ENABLE                 0x00000001u

#define PTL_AGE_CFG                      0x0034u
#define PTL_AGE_PERIOD_MASK              0x0000FFFFu

#define PTL_SCRATCH                      0x0038u

/* Interrupts and first error */
#define PTL_ERR_STATUS                   0x0040u
#define PTL_ERR_ENABLE                   0x0044u
#define PTL_ERR_SET                      0x0050u
#define PTL_ERR_ALL_MASK                 0x0000FFFEu

#define PTL_ERR_REPLAY_LIMIT             1
#define PTL_ERR_REPLAY_ECC               2
#define PTL_ERR_CREDIT_OVER              3
#define PTL_ERR_CREDIT_UNDER             4
#define PTL_ERR_CELL_ECC                 5
#define PTL_ERR_DESC_ECC                 6
#define PTL_ERR_LINK_ECC                 7
#define PTL_ERR_FRAME_ECC                8
#define PTL_ERR_LEAK                     9
#define PTL_ERR_FIFO_OVERFLOW            10
#define PTL_ERR_PORT_DOWN                11
#define PTL_ERR_GCL_SWAP                 12
#define PTL_ERR_QLINK_ECC                13
#define PTL_ERR_OWNER_ECC                14
#define PTL_ERR_CONFIG                   15
#define PTL_ERR_BIT(kind)           (1u << (kind))

#define PTL_ERR_FIRST                    0x0048u
#define PTL_ERR_FIRST_KIND_SHIFT         0
#define PTL_ERR_FIRST_KIND_MASK          0x0000001Fu
#define PTL_ERR_FIRST_PORT_SHIFT         8
#define PTL_ERR_FIRST_PORT_MASK          0x00000F00u
#define PTL_ERR_FIRST_VALID              0x80000000u

#define PTL_ERR_FIRST_INDEX              0x004Cu
#define PTL_ERR_FIRST_INDEX_MASK         0x0000FFFFu

/* Time base. Read TIME_NS first, it latches the rest. */
#define PTL_TIME_NS                      0x0080u
#define PTL_TIME_SEC_LO                  0x0084u
#define PTL_TIME_SEC_HI                  0x0088u
#define PTL_TIME_FRAC                    0x008Cu
#define PTL_TIME_NS_MASK                 0x3FFFFFFFu
#define PTL_TIME_SEC_HI_MASK             0x0000FFFFu

#define PTL_INCR_NS                      0x0090u
#define PTL_INCR_NS_MASK                 0x0000000Fu
#define PTL_INCR_FRAC                    0x0094u
#define PTL_RATE_ADJ                     0x0098u

#define PTL_STEP_NS                      0x00A0u
#define PTL_STEP_NS_MASK                 0x3FFFFFFFu
#define PTL_STEP_NEGATIVE                0x80000000u
#define PTL_STEP_SEC_LO                  0x00A4u
#define PTL_STEP_SEC_HI                  0x00A8u
#define PTL_STEP_CTRL                    0x00ACu
#define PTL_STEP_CTRL_GO                 0x00000001u
#define PTL_STEP_CTRL_ABSOLUTE           0x00000002u

#define PTL_LOCAL_NS                     0x00B0u
#define PTL_LOCAL_SEC_LO                 0x00B4u

/* Transmit timestamps */
#define PTL_TXTS_STATUS                  0x00C0u
#define PTL_TXTS_STATUS_COUNT_MASK       0x0000001Fu
#define PTL_TXTS_STATUS_OVERFLOW         0x00010000u
#define PTL_TXTS_INFO                    0x00C4u
#define PTL_TXTS_INFO_TAG_SHIFT          0
#define PTL_TXTS_INFO_TAG_MASK           0x000000FFu
#define PTL_TXTS_INFO_PORT_SHIFT         8
#define PTL_TXTS_INFO_PORT_MASK          0x00000F00u
#define PTL_TXTS_INFO_VALID              0x80000000u
#define PTL_TXTS_NS                      0x00C8u
#define PTL_TXTS_SEC                     0x00CCu

/* Port blocks, p = 0 to 10 */
#define PTL_NUM_PORTS                    11
#define PTL_PORT_BASE(p)            (0x0400u + 0x40u * (unsigned)(p))

#define PTL_PORT_CTRL                    0x00u
#define PTL_PORT_CTRL_ENABLE             0x00000001u
#define PTL_PORT_CTRL_PVID_SHIFT         16
#define PTL_PORT_CTRL_PVID_MASK          0x0FFF0000u

#define PTL_PORT_PCP_MAP                 0x04u
#define PTL_PORT_PCP_MAP_SHIFT(pcp) (3 * (pcp))
#define PTL_PORT_PCP_MAP_MASK(pcp)  (0x7u << (3 * (pcp)))
#define PTL_PORT_PCP_MAP_DEFAULT         0x00FAC688u

#define PTL_PORT_CLASS_MODE              0x08u
#define PTL_PORT_EXPRESS_SHIFT           0
#define PTL_PORT_EXPRESS_MASK            0x000000FFu
#define PTL_PORT_HOLD_SHIFT              8
#define PTL_PORT_HOLD_MASK               0x0000FF00u

#define PTL_PORT_HOLDOFF                 0x0Cu
#define PTL_PORT_HOLDOFF_MASK            0x0000FFFFu

#define PTL_PORT_STATUS                  0x10u
#define PTL_PORT_STATUS_UP               0x00000001u
#define PTL_PORT_STATUS_LINK_SHIFT       1
#define PTL_PORT_STATUS_LINK_MASK        0x00000006u
#define PTL_PORT_LINK_DOWN               0u
#define PTL_PORT_LINK_INIT               1u
#define PTL_PORT_LINK_UP                 2u
#define PTL_PORT_STATUS_LOCAL_FAULT      0x00000008u
#define PTL_PORT_STATUS_REMOTE_FAULT     0x00000010u
#define PTL_PORT_STATUS_HOLD             0x00000020u
#define PTL_PORT_STATUS_FLUSHED          0x00000040u

#define PTL_PORT_FANOUT                  0x14u
#define PTL_PORT_FANOUT_SHIFT(c)    (4 * (c))
#define PTL_PORT_FANOUT_MASK(c)     (0xFu << (4 * (c)))

/* Gate control, p = 0 to 9 */
#define PTL_GCL_BASE(p)             (0x0800u + 0x40u * (unsigned)(p))

#define PTL_GCL_CTRL                     0x00u
#define PTL_GCL_CTRL_ENABLE              0x00000001u
#define PTL_GCL_CTRL_SWAP                0x00000002u
#define PTL_GCL_CTRL_OPER_BANK           0x00000010u
#define PTL_GCL_ADMIN_LEN                0x04u
#define PTL_GCL_LEN_MASK                 0x000001FFu
#define PTL_GCL_ADMIN_BASE_NS            0x08u
#define PTL_GCL_ADMIN_BASE_SEC           0x0Cu
#define PTL_GCL_ADMIN_CYCLE              0x10u
#define PTL_GCL_SWAP_NS                  0x14u
#define PTL_GCL_SWAP_SEC                 0x18u
#define PTL_GCL_GUARD                    0x1Cu
#define PTL_GCL_GUARD_MASK               0x0000FFFFu
#define PTL_GCL_OPER_LEN                 0x20u
#define PTL_GCL_OPER_CYCLE               0x24u

/* Table windows */
#define PTL_WIN_FDB                      0x1000u
#define PTL_WIN_VLAN                     0x1040u
#define PTL_WIN_STREAM                   0x1080u
#define PTL_WIN_FILTER                   0x10C0u
#define PTL_WIN_METER                    0x1100u
#define PTL_WIN_GCL                      0x1140u
#define PTL_WIN_CBS                      0x1180u
#define PTL_WIN_CREDIT                   0x11C0u
#define PTL_WIN_THRESH                   0x1200u

#define PTL_WIN_CMD                      0x00u
#define PTL_WIN_CMD_INDEX_MASK           0x0000FFFFu
#define PTL_WIN_CMD_OP_SHIFT             16
#define PTL_WIN_CMD_OP_MASK              0x000F0000u
#define PTL_WIN_OP_READ                  0u
#define PTL_WIN_OP_WRITE                 1u
#define PTL_WIN_OP_INSERT                2u
#define PTL_WIN_OP_DELETE                3u
#define PTL_WIN_OP_FLUSH                 4u
#define PTL_WIN_CMD_VALUE(op, index) \
  ((((unsigned)(op) << PTL_WIN_CMD_OP_SHIFT) & PTL_WIN_CMD_OP_MASK) | \
   ((unsigned)(index) & PTL_WIN_CMD_INDEX_MASK))

#define PTL_WIN_WSTATUS                  0x04u
#define PTL_WIN_WSTATUS_BUSY             0x00000001u
#define PTL_WIN_WSTATUS_ERROR            0x00000002u
#define PTL_WIN_WSTATUS_ECC              0x00000004u
#define PTL_WIN_WSTATUS_WAY_SHIFT        16
#define PTL_WIN_WSTATUS_WAY_MASK         0x00030000u

#define PTL_WIN_DATA(n)             (0x10u + 4u * (unsigned)(n))

/* Window indices */
#define PTL_FDB_INDEX(set, way)     ((((unsigned)(set) & 0x3FFu) << 2) | ((unsigned)(way) & 0x3u))
#define PTL_GCL_INDEX(port, bank, entry) \
  ((((unsigned)(port) & 0xFu) << 9) | (((unsigned)(bank) & 0x1u) << 8) | ((unsigned)(entry) & 0xFFu))
#define PTL_CBS_INDEX(port, shaper) ((((unsigned)(port) & 0xFu) << 1) | ((unsigned)(shaper) & 0x1u))
#define PTL_CREDIT_INDEX(link, cls) ((((unsigned)(link) & 0x7u) << 3) | ((unsigned)(cls) & 0x7u))
#define PTL_THRESH_INDEX(port, cls) ((((unsigned)(port) & 0xFu) << 3) | ((unsigned)(cls) & 0x7u))

/* FDB entry */
#define PTL_FDB_D1_MAC_HI_MASK           0x0000FFFFu
#define PTL_FDB_D1_VID_SHIFT             16
#define PTL_FDB_D1_VID_MASK              0x0FFF0000u
#define PTL_FDB_D2_MASK_MASK             0x000007FFu
#define PTL_FDB_D2_STREAM_SHIFT          16
#define PTL_FDB_D2_STREAM_MASK           0x03FF0000u
#define PTL_FDB_D2_STREAM_VALID          0x04000000u
#define PTL_FDB_D2_VALID                 0x10000000u
#define PTL_FDB_D2_STATIC                0x20000000u
#define PTL_FDB_D2_MULTICAST             0x40000000u
#define PTL_FDB_D3_AGE_MASK              0x000000FFu

/* VLAN entry */
#define PTL_VLAN_D0_MEMBERS_MASK         0x000007FFu

/* Stream (FRER) entry */
#define PTL_STREAM_D0_GENERATION         0x00000001u
#define PTL_STREAM_D0_RECOVERY           0x00000002u
#define PTL_STREAM_D0_IN_ORDER           0x00000004u
#define PTL_STREAM_D0_LATENT             0x00000008u
#define PTL_STREAM_D0_HISTORY_SHIFT      4
#define PTL_STREAM_D0_HISTORY_MASK       0x000003F0u
#define PTL_STREAM_D0_TIMEOUT_SHIFT      16
#define PTL_STREAM_D0_TIMEOUT_MASK       0xFFFF0000u
#define PTL_STREAM_D1_GEN_SEQ_MASK       0x0000FFFFu
#define PTL_STREAM_D1_REC_SEQ_SHIFT      16
#define PTL_STREAM_D1_REC_SEQ_MASK       0xFFFF0000u
#define PTL_STREAM_D3_LATENT_THRESHOLD_MASK 0x0000FFFFu
#define PTL_STREAM_D3_LATENT_PERIOD_SHIFT 16
#define PTL_STREAM_D3_LATENT_PERIOD_MASK 0xFFFF0000u

/* Stream filter (PSFP) entry */
#define PTL_FILTER_D0_ENABLE             0x00000001u
#define PTL_FILTER_D0_BLOCK              0x00000002u
#define PTL_FILTER_D0_GATE_OPEN          0x00000004u
#define PTL_FILTER_D0_METER_ENABLE       0x00000008u
#define PTL_FILTER_D0_DROP_YELLOW        0x00000010u
#define PTL_FILTER_D0_METER_SHIFT        8
#define PTL_FILTER_D0_METER_MASK         0x0000FF00u
#define PTL_FILTER_D0_MAX_SDU_SHIFT      16
#define PTL_FILTER_D0_MAX_SDU_MASK       0x07FF0000u

/* Meter entry: DATA0 CIR, DATA1 CBS, DATA2 EIR, DATA3 EBS, DATA4 and DATA5 buckets */
#define PTL_METER_FIELD_MASK             0x00FFFFFFu

/* Gate control list entry */
#define PTL_GCL_D0_STATES_MASK           0x000000FFu
#define PTL_GCL_D0_OP_SHIFT              8
#define PTL_GCL_D0_OP_MASK               0x00000300u
#define PTL_GCL_OP_SET                   0u
#define PTL_GCL_OP_SET_HOLD              1u
#define PTL_GCL_OP_SET_RELEASE           2u

/* Credit-based shaper entry: DATA1 idle slope, DATA2 hiCredit, DATA3 loCredit */
#define PTL_CBS_D0_ENABLE                0x00000001u
#define PTL_CBS_D0_CLASS_SHIFT           1
#define PTL_CBS_D0_CLASS_MASK            0x0000000Eu

/* Credit entry */
#define PTL_CREDIT_D0_SPACE_MASK         0x0000FFFFu
#define PTL_CREDIT_D1_G_MASK             0x0000FFFFu
#define PTL_CREDIT_D1_C_SHIFT            16
#define PTL_CREDIT_D1_C_MASK             0xFFFF0000u
#define PTL_CREDIT_D2_GRANTS_MASK        0x0000FFFFu
#define PTL_CREDIT_D3_WINDOW_MASK        0x00003FFFu
#define PTL_CREDIT_SPACE_RESET           32u

/* Threshold entry: DATA0 ingress, DATA1 egress, alpha 2^(exponent - 8) */
#define PTL_THRESH_ENTRIES               88u
#define PTL_THRESH_D0_INGRESS            0
#define PTL_THRESH_D1_EGRESS             1
#define PTL_THRESH_RESERVE_MASK          0x00003FFFu
#define PTL_THRESH_ALPHA_SHIFT           16
#define PTL_THRESH_ALPHA_MASK            0x000F0000u
#define PTL_THRESH_ALPHA_ONE             8u
#define PTL_THRESH_VALUE(reserve, alpha) \
  ((((unsigned)(alpha) << PTL_THRESH_ALPHA_SHIFT) & PTL_THRESH_ALPHA_MASK) | \
   ((unsigned)(reserve) & PTL_THRESH_RESERVE_MASK))
#define PTL_THRESH_INGRESS_RESET         0x00080080u
#define PTL_THRESH_EGRESS_RESET          0x00080040u

/* Statistics. Reading STAT_LO latches the high word in STAT_HI. */
#define PTL_STAT_SEL                     0x1400u
#define PTL_STAT_SEL_INDEX_MASK          0x0000FFFFu
#define PTL_STAT_SEL_AUTO_INC            0x80000000u
#define PTL_STAT_LO                      0x1404u
#define PTL_STAT_HI                      0x1408u

#define PTL_STAT_PORT(p, k)         (64u * (unsigned)(p) + (unsigned)(k))
#define PTL_STAT_DROP(p, reason)    (64u * (unsigned)(p) + 32u + (unsigned)(reason))
#define PTL_STAT_GLOBAL(k)          (0x2C0u + (unsigned)(k))
#define PTL_STAT_STREAM(s, k)       (0x1000u + 16u * (unsigned)(s) + (unsigned)(k))

#define PTL_STAT_RX_FRAMES               0
#define PTL_STAT_RX_BYTES                1
#define PTL_STAT_TX_FRAMES               2
#define PTL_STAT_TX_BYTES                3
#define PTL_STAT_CRC_ERRORS              4
#define PTL_STAT_FRAMING_ERRORS          5
#define PTL_STAT_SEQ_DISCARDS            6
#define PTL_STAT_BLOCK_DROPS             7
#define PTL_STAT_NAKS_SENT               8
#define PTL_STAT_NAKS_RECEIVED           9
#define PTL_STAT_TIMER_REPLAYS           10
#define PTL_STAT_FRAMES_RESENT           11
#define PTL_STAT_LINK_UPS                12
#define PTL_STAT_RESYNC_DROPS            13
#define PTL_STAT_PROTOCOL_ERRORS         14
#define PTL_STAT_REPLAY_CORRECTED        15
#define PTL_STAT_CREDIT_CLAMPS           16
#define PTL_STAT_WINDOW_MISSES           17
#define PTL_STAT_GATE_ABORTS             18
#define PTL_STAT_PREEMPT_CUTS            19
#define PTL_STAT_REPLACED_COPIES         20

#define PTL_STAT_BUF_CORRECTED           0
#define PTL_STAT_BUF_FATAL               1
#define PTL_STAT_QLINK_CORRECTED         4
#define PTL_STAT_LEAKED_CELLS            8
#define PTL_STAT_AUDIT_SWEEPS            9
#define PTL_STAT_QLINK_SECOND_COPY       10
#define PTL_STAT_QLINK_LOST              11
#define PTL_STAT_LEARN_QUEUE_DROPS       12
#define PTL_STAT_LEARN_SET_DROPS         13
#define PTL_STAT_FDB_PARITY              14

#define PTL_STAT_STREAM_MATCHED          0
#define PTL_STAT_STREAM_PASSED           1
#define PTL_STAT_STREAM_FILTER           2
#define PTL_STAT_STREAM_GATE             3
#define PTL_STAT_STREAM_SDU              4
#define PTL_STAT_STREAM_METER_RED        5
#define PTL_STAT_STREAM_METER_YELLOW     6
#define PTL_STAT_STREAM_DUPLICATE        7
#define PTL_STAT_STREAM_ROGUE            8
#define PTL_STAT_STREAM_OUT_OF_ORDER     9
#define PTL_STAT_STREAM_LOST             10
#define PTL_STAT_STREAM_RESETS           11
#define PTL_STAT_STREAM_LATENT           12

/* Drop reasons */
#define PTL_DROP_CRC                     1
#define PTL_DROP_RUNT                    2
#define PTL_DROP_OVERSIZE                3
#define PTL_DROP_FRAMING                 4
#define PTL_DROP_TRUNCATED               5
#define PTL_DROP_NO_ROUTE                6
#define PTL_DROP_VLAN                    7
#define PTL_DROP_FILTER                  8
#define PTL_DROP_GATE                    9
#define PTL_DROP_SDU                     10
#define PTL_DROP_METER                   11
#define PTL_DROP_DUPLICATE               12
#define PTL_DROP_ROGUE                   13
#define PTL_DROP_LATE                    14
#define PTL_DROP_OUT_OF_ORDER            15
#define PTL_DROP_NO_SPACE                16
#define PTL_DROP_NO_DESC                 17
#define PTL_DROP_FANOUT                  18
#define PTL_DROP_PORT_DOWN               19
#define PTL_DROP_POISON                  20
#define PTL_DROP_FIFO_OVERFLOW           21

#endif
