/* Meuse-RT register map for software: byte addresses, fields and reset values */
#ifndef MRT_REGS_H
#define MRT_REGS_H

/* register byte addresses */
#define MRT_ID                     0x000u
#define MRT_PARAM                  0x004u
#define MRT_CTRL                   0x008u
#define MRT_SKIP_INTERVAL          0x00Cu
#define MRT_REPLAY_TIMEOUT         0x010u
#define MRT_RETRAIN_CFG            0x014u
#define MRT_DRR_QUANTUM            0x018u
#define MRT_POOL_CAP               0x01Cu
#define MRT_LP_CFG                 0x020u
#define MRT_CT_CTRL                0x024u
#define MRT_A_STATUS               0x040u
#define MRT_A_RX_LANES             0x044u
#define MRT_A_TX_LANES             0x048u
#define MRT_B_STATUS               0x050u
#define MRT_B_RX_LANES             0x054u
#define MRT_B_TX_LANES             0x058u
#define MRT_LP_STATUS              0x060u
#define MRT_IRQ_STATUS             0x080u
#define MRT_IRQ_ENABLE             0x084u
#define MRT_IRQ_DEST               0x088u
#define MRT_ERRLOG_CODE            0x08Cu
#define MRT_ERRLOG_DETAIL          0x090u
#define MRT_A_COUNTERS             0x100u
#define MRT_B_COUNTERS             0x140u
#define MRT_A_NULLIFIED            0x180u
#define MRT_A_CT_GOOD              0x184u
#define MRT_A_CT_NULL              0x188u
#define MRT_B_NULLIFIED            0x190u
#define MRT_B_CT_GOOD              0x194u
#define MRT_B_CT_NULL              0x198u
#define MRT_A_LANE_COUNTERS        0x200u
#define MRT_B_LANE_COUNTERS        0x280u

/* counters, port 0 is A and port 1 is B */
#define MRT_HOP_COUNTERS           16u
#define MRT_LANE_COUNTERS          18u
#define MRT_COUNTER(port, i)       (MRT_A_COUNTERS + 0x40u * (port) + 4u * (i))
#define MRT_LANE_COUNTER(port, l)  (MRT_A_LANE_COUNTERS + 0x80u * (port) + 4u * (l))
#define MRT_NULLIFIED(port)        (MRT_A_NULLIFIED + 0x10u * (port))
#define MRT_CT_GOOD(port)          (MRT_A_CT_GOOD + 0x10u * (port))
#define MRT_CT_NULL(port)          (MRT_A_CT_NULL + 0x10u * (port))

#define MRT_CNT_CORRECTED          0u
#define MRT_CNT_CRC_FAIL           1u
#define MRT_CNT_UNCORRECTABLE      2u
#define MRT_CNT_NAK_SENT           3u
#define MRT_CNT_NAK_RCVD           4u
#define MRT_CNT_REPLAYS            5u
#define MRT_CNT_TIMEOUTS           6u
#define MRT_CNT_RETRAINS           7u
#define MRT_CNT_DUPLICATES         8u
#define MRT_CNT_PROTO_ERR          9u
#define MRT_CNT_FLITS_RX           10u
#define MRT_CNT_FLITS_TX           11u
#define MRT_CNT_SKIP_DEL           12u
#define MRT_CNT_SKIP_INS           13u
#define MRT_CNT_EB_ERR             14u
#define MRT_CNT_DROPPED            15u

/* reset values; POOL_CAP depends on the build, see MRT_POOL_CAP_RESET */
#define MRT_ID_VALUE               0x4D525401u
#define MRT_CTRL_RESET             0x00000003u
#define MRT_SKIP_INTERVAL_RESET    1024u
#define MRT_REPLAY_TIMEOUT_RESET   1024u
#define MRT_RETRAIN_CFG_RESET      0x10000408u
#define MRT_DRR_QUANTUM_RESET      0x01010101u
#define MRT_LP_CFG_RESET           0x00000400u
#define MRT_CT_CTRL_RESET          0x00000000u
#define MRT_IRQ_ENABLE_RESET       0x00000000u
#define MRT_IRQ_DEST_RESET         0x00000001u
#define MRT_POOL_CAP_FIELD_RESET(sfb_depth, num_stacks) \
  ((((sfb_depth) - 4u * (num_stacks)) / 2u) & 0xFFu)
#define MRT_POOL_CAP_RESET(sfb_depth, num_stacks) \
  (0x01010101u * MRT_POOL_CAP_FIELD_RESET(sfb_depth, num_stacks))

/* PARAM */
#define MRT_PARAM_NUM_STACKS_SHIFT 0u
#define MRT_PARAM_NUM_STACKS_MASK  0x00000007u
#define MRT_PARAM_SFB_DEPTH_SHIFT  8u
#define MRT_PARAM_SFB_DEPTH_MASK   0x0000FF00u
#define MRT_PARAM_RPLY_DEPTH_SHIFT 16u
#define MRT_PARAM_RPLY_DEPTH_MASK  0x00FF0000u
#define MRT_PARAM_EB_DEPTH_SHIFT   24u
#define MRT_PARAM_EB_DEPTH_MASK    0x1F000000u

/* CTRL; RETRAIN and WAKE act when written with 1 and read 0 */
#define MRT_CTRL_A_EN              (1u << 0)
#define MRT_CTRL_B_EN              (1u << 1)
#define MRT_CTRL_LP_EN             (1u << 4)
#define MRT_CTRL_A_RETRAIN         (1u << 8)
#define MRT_CTRL_B_RETRAIN         (1u << 9)
#define MRT_CTRL_WAKE              (1u << 12)

/* SKIP_INTERVAL, clamped on write */
#define MRT_SKIP_INTERVAL_MASK     0x00001FFFu
#define MRT_SKIP_INTERVAL_MIN      256u
#define MRT_SKIP_INTERVAL_MAX      4096u

/* REPLAY_TIMEOUT */
#define MRT_REPLAY_TIMEOUT_MASK    0x0000FFFFu

/* RETRAIN_CFG */
#define MRT_ERR_LIMIT_SHIFT        0u
#define MRT_ERR_LIMIT_MASK         0x000000FFu
#define MRT_RETRAIN_LIMIT_SHIFT    8u
#define MRT_RETRAIN_LIMIT_MASK     0x00000F00u
#define MRT_IDLE_LIMIT_SHIFT       16u
#define MRT_IDLE_LIMIT_MASK        0xFFFF0000u

/* DRR_QUANTUM and POOL_CAP, one byte per stack */
#define MRT_STACK_SHIFT(s)         (8u * (s))
#define MRT_STACK_MASK(s)          (0xFFu << MRT_STACK_SHIFT(s))

/* LP_CFG */
#define MRT_LP_TIMEOUT_MASK        0x0000FFFFu

/* CT_CTRL; AB_EN is the direction A to B, sent on port B, and BA_EN the reverse */
#define MRT_CT_CTRL_AB_EN          (1u << 0)
#define MRT_CT_CTRL_BA_EN          (1u << 1)

/* A_STATUS and B_STATUS */
#define MRT_STATUS_STATE_SHIFT     0u
#define MRT_STATUS_STATE_MASK      0x0000000Fu
#define MRT_STATUS_WIDTH8          (1u << 4)
#define MRT_STATUS_KEPT            (1u << 5)
#define MRT_STATUS_NULL_OK         (1u << 6)
#define MRT_STATUS_EB_FILL_SHIFT   8u
#define MRT_STATUS_EB_FILL_MASK    0x00001F00u

/* link states */
#define MRT_STATE_DOWN             0u
#define MRT_STATE_DETECT           1u
#define MRT_STATE_LANE_TEST        2u
#define MRT_STATE_CONFIG           3u
#define MRT_STATE_ALIGN            4u
#define MRT_STATE_ACTIVE           5u
#define MRT_STATE_RETRAIN          6u
#define MRT_STATE_LOW_POWER        7u

/* x_RX_LANES and x_TX_LANES */
#define MRT_LANE_MASK              0x0003FFFFu

/* LP_STATUS */
#define MRT_LP_STATUS_LOW_POWER    (1u << 0)
#define MRT_LP_STATUS_A_PENDING    (1u << 1)
#define MRT_LP_STATUS_B_PENDING    (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE, port A at bit 2k and port B at bit 2k+1 */
#define MRT_IRQ_MASK               0x00003FFFu
#define MRT_IRQ_LINK_DOWN(port)    (1u << (0u + (port)))
#define MRT_IRQ_RETRAIN(port)      (1u << (2u + (port)))
#define MRT_IRQ_PROTO(port)        (1u << (4u + (port)))
#define MRT_IRQ_CRC(port)          (1u << (6u + (port)))
#define MRT_IRQ_EB(port)           (1u << (8u + (port)))
#define MRT_IRQ_FATAL(port)        (1u << (10u + (port)))
#define MRT_IRQ_SIDEBAND(port)     (1u << (12u + (port)))

/* IRQ_DEST */
#define MRT_IRQ_DEST_PIN           (1u << 0)
#define MRT_IRQ_DEST_A             (1u << 1)
#define MRT_IRQ_DEST_B             (1u << 2)

/* ERRLOG_CODE; writing 1 to VALID clears the log */
#define MRT_ERRLOG_CODE_SHIFT      0u
#define MRT_ERRLOG_CODE_MASK       0x000000FFu
#define MRT_ERRLOG_PORT            (1u << 8)
#define MRT_ERRLOG_VALID           (1u << 31)

/* error log codes */
#define MRT_ERR_CRC_FAIL           0x01u
#define MRT_ERR_UNCORRECTABLE      0x02u
#define MRT_ERR_SEQ_GAP            0x03u
#define MRT_ERR_NO_CREDIT          0x04u
#define MRT_ERR_UNKNOWN_TYPE       0x05u
#define MRT_ERR_BAD_STACK          0x06u
#define MRT_ERR_ACK_WINDOW         0x07u
#define MRT_ERR_CREDIT_WINDOW      0x08u
#define MRT_ERR_EB_OVERFLOW        0x09u
#define MRT_ERR_EB_UNDERFLOW       0x0Au
#define MRT_ERR_LANE_LOSS          0x0Bu
#define MRT_ERR_NO_PROGRESS        0x0Cu
#define MRT_ERR_SB_CRC             0x0Du
#define MRT_ERR_NOP_SEQ            0x0Eu
#define MRT_ERR_EARLY_CLOSE        0x0Fu

#endif /* MRT_REGS_H */
