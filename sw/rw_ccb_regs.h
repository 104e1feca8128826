/* ========================================================================= */
/* rw_ccb_regs.h                                                             */
/* Rockwood-CCB register map and table entry layout                          */
/* ========================================================================= */

#ifndef RW_CCB_REGS_H
#define RW_CCB_REGS_H

/* ------------------------------------------------------------------------- */
/* Offsets                                                                   */
/* ------------------------------------------------------------------------- */

#define RW_CCB_ID_OFS                        0x000u
#define RW_CCB_VERSION_OFS                   0x004u
#define RW_CCB_CTRL_OFS                      0x008u
#define RW_CCB_QSC_OFS                       0x00Cu
#define RW_CCB_STATUS_OFS                    0x010u
#define RW_CCB_SLOT_USED_OFS                 0x014u
#define RW_CCB_TO_EPOCH_OFS                  0x020u
#define RW_CCB_TO_LIMIT_OFS                  0x024u
#define RW_CCB_TBL_ADDR_OFS                  0x040u
#define RW_CCB_TBL_DATA_LO_OFS               0x044u
#define RW_CCB_TBL_DATA_HI_OFS               0x048u
#define RW_CCB_TBL_STAT_OFS                  0x04Cu
#define RW_CCB_ERR_STAT_OFS                  0x060u
#define RW_CCB_ERR_IRQ_EN_OFS                0x064u
#define RW_CCB_ERR_INFO_OFS                  0x068u
#define RW_CCB_ERR_ADDR_LO_OFS               0x06Cu
#define RW_CCB_ERR_ADDR_HI_OFS               0x070u
#define RW_CCB_ERR_CNT_OFS                   0x074u

/* ------------------------------------------------------------------------- */
/* Fields                                                                    */
/* ------------------------------------------------------------------------- */

/* VERSION */
#define RW_CCB_VERSION_MINOR_SHIFT           0u
#define RW_CCB_VERSION_MINOR_MASK            0x000000FFu
#define RW_CCB_VERSION_MAJOR_SHIFT           8u
#define RW_CCB_VERSION_MAJOR_MASK            0x0000FF00u
#define RW_CCB_VERSION_REDUCED_SHIFT         16u
#define RW_CCB_VERSION_REDUCED_MASK          0x00010000u

/* CTRL */
#define RW_CCB_CTRL_EN_SHIFT                 0u
#define RW_CCB_CTRL_EN_MASK                  0x00000001u
#define RW_CCB_CTRL_TBL_VLD_SHIFT            1u
#define RW_CCB_CTRL_TBL_VLD_MASK             0x00000002u
#define RW_CCB_CTRL_PEER_ABSENT_SHIFT        2u
#define RW_CCB_CTRL_PEER_ABSENT_MASK         0x00000004u
#define RW_CCB_CTRL_NODE_ID_SHIFT            8u
#define RW_CCB_CTRL_NODE_ID_MASK             0x00003F00u

/* QSC */
#define RW_CCB_QSC_STEP_SHIFT                0u
#define RW_CCB_QSC_STEP_MASK                 0x00000003u

/* STATUS */
#define RW_CCB_STATUS_OTRK_IDLE_SHIFT        0u
#define RW_CCB_STATUS_OTRK_IDLE_MASK         0x00000001u
#define RW_CCB_STATUS_ITRK_REQ_IDLE_SHIFT    1u
#define RW_CCB_STATUS_ITRK_REQ_IDLE_MASK     0x00000002u
#define RW_CCB_STATUS_ALL_IDLE_SHIFT         2u
#define RW_CCB_STATUS_ALL_IDLE_MASK          0x00000004u
#define RW_CCB_STATUS_SF_INIT_BUSY_SHIFT     3u
#define RW_CCB_STATUS_SF_INIT_BUSY_MASK      0x00000008u
#define RW_CCB_STATUS_LNK_UP_SHIFT           4u
#define RW_CCB_STATUS_LNK_UP_MASK            0x00000010u
#define RW_CCB_STATUS_PEER_LOST_SHIFT        5u
#define RW_CCB_STATUS_PEER_LOST_MASK         0x00000020u
#define RW_CCB_STATUS_EN_SHIFT               6u
#define RW_CCB_STATUS_EN_MASK                0x00000040u
#define RW_CCB_STATUS_TBL_WIN_SHIFT          7u
#define RW_CCB_STATUS_TBL_WIN_MASK           0x00000080u

/* SLOT_USED */
#define RW_CCB_SLOT_USED_COUNT_SHIFT         0u
#define RW_CCB_SLOT_USED_COUNT_MASK          0x000001FFu

/* TO_EPOCH */
#define RW_CCB_TO_EPOCH_CYCLES_SHIFT         0u
#define RW_CCB_TO_EPOCH_CYCLES_MASK          0x0000FFFFu

/* TO_LIMIT */
#define RW_CCB_TO_LIMIT_TO_SHIFT             0u
#define RW_CCB_TO_LIMIT_TO_MASK              0x0000000Fu
#define RW_CCB_TO_LIMIT_ESC_SHIFT            8u
#define RW_CCB_TO_LIMIT_ESC_MASK             0x00000F00u

/* TBL_ADDR */
#define RW_CCB_TBL_ADDR_INDEX_SHIFT          0u
#define RW_CCB_TBL_ADDR_INDEX_MASK           0x000003FFu

/* TBL_DATA_LO */
#define RW_CCB_TBL_DATA_LO_DATA_SHIFT        0u
#define RW_CCB_TBL_DATA_LO_DATA_MASK         0xFFFFFFFFu

/* TBL_DATA_HI */
#define RW_CCB_TBL_DATA_HI_DATA_SHIFT        0u
#define RW_CCB_TBL_DATA_HI_DATA_MASK         0xFFFFFFFFu

/* TBL_STAT */
#define RW_CCB_TBL_STAT_REFUSED_SHIFT        0u
#define RW_CCB_TBL_STAT_REFUSED_MASK         0x00000001u
#define RW_CCB_TBL_STAT_INDEX_SHIFT          16u
#define RW_CCB_TBL_STAT_INDEX_MASK           0x03FF0000u

/* ERR_STAT */
#define RW_CCB_ERR_STAT_PROTO_SHIFT          0u
#define RW_CCB_ERR_STAT_PROTO_MASK           0x00000001u
#define RW_CCB_ERR_STAT_TIMEOUT_SHIFT        1u
#define RW_CCB_ERR_STAT_TIMEOUT_MASK         0x00000002u
#define RW_CCB_ERR_STAT_PEER_LOST_SHIFT      2u
#define RW_CCB_ERR_STAT_PEER_LOST_MASK       0x00000004u
#define RW_CCB_ERR_STAT_TBL_SHIFT            3u
#define RW_CCB_ERR_STAT_TBL_MASK             0x00000008u
#define RW_CCB_ERR_STAT_LOG_VLD_SHIFT        8u
#define RW_CCB_ERR_STAT_LOG_VLD_MASK         0x00000100u

/* ERR_IRQ_EN */
#define RW_CCB_ERR_IRQ_EN_PROTO_SHIFT        0u
#define RW_CCB_ERR_IRQ_EN_PROTO_MASK         0x00000001u
#define RW_CCB_ERR_IRQ_EN_TIMEOUT_SHIFT      1u
#define RW_CCB_ERR_IRQ_EN_TIMEOUT_MASK       0x00000002u
#define RW_CCB_ERR_IRQ_EN_PEER_LOST_SHIFT    2u
#define RW_CCB_ERR_IRQ_EN_PEER_LOST_MASK     0x00000004u
#define RW_CCB_ERR_IRQ_EN_TBL_SHIFT          3u
#define RW_CCB_ERR_IRQ_EN_TBL_MASK           0x00000008u

/* ERR_INFO */
#define RW_CCB_ERR_INFO_TYPE_SHIFT           0u
#define RW_CCB_ERR_INFO_TYPE_MASK            0x00000007u
#define RW_CCB_ERR_INFO_CODE_SHIFT           4u
#define RW_CCB_ERR_INFO_CODE_MASK            0x000000F0u
#define RW_CCB_ERR_INFO_TIDX_SHIFT           8u
#define RW_CCB_ERR_INFO_TIDX_MASK            0x0003FF00u
#define RW_CCB_ERR_INFO_TRK_SHIFT            20u
#define RW_CCB_ERR_INFO_TRK_MASK             0x1FF00000u

/* ERR_ADDR_LO */
#define RW_CCB_ERR_ADDR_LO_ADDR_SHIFT        0u
#define RW_CCB_ERR_ADDR_LO_ADDR_MASK         0xFFFFFFFFu

/* ERR_ADDR_HI */
#define RW_CCB_ERR_ADDR_HI_ADDR_SHIFT        0u
#define RW_CCB_ERR_ADDR_HI_ADDR_MASK         0x000000FFu

/* ERR_CNT */
#define RW_CCB_ERR_CNT_COUNT_SHIFT           0u
#define RW_CCB_ERR_CNT_COUNT_MASK            0x0000FFFFu

/* ------------------------------------------------------------------------- */
/* Values                                                                    */
/* ------------------------------------------------------------------------- */

#define RW_CCB_ID_VALUE                      0x52434342u
#define RW_CCB_VERSION_MAJOR                 1u
#define RW_CCB_VERSION_MINOR                 0u
#define RW_CCB_ERR_TYPE_NONE                 0u
#define RW_CCB_ERR_TYPE_PROTO                1u
#define RW_CCB_ERR_TYPE_TIMEOUT              2u
#define RW_CCB_ERR_TYPE_PEER_LOST            3u
#define RW_CCB_ERR_TYPE_TBL                  4u
#define RW_CCB_QSC_RUN                       0u
#define RW_CCB_QSC_NO_FAB_REQ                1u
#define RW_CCB_QSC_NO_REQ                    2u
#define RW_CCB_QSC_NO_FAB_SNP                3u
#define RW_CCB_QSC_SETTLE_CYCLES             8u

/* ------------------------------------------------------------------------- */
/* Reset values                                                              */
/* ------------------------------------------------------------------------- */

#define RW_CCB_CTRL_RESET                    0x00000000u
#define RW_CCB_QSC_RESET                     0x00000000u
#define RW_CCB_TO_EPOCH_RESET                0x00001000u
#define RW_CCB_TO_LIMIT_RESET                0x0000020Fu
#define RW_CCB_TBL_ADDR_RESET                0x00000000u
#define RW_CCB_TBL_DATA_LO_RESET             0x00000000u
#define RW_CCB_TBL_DATA_HI_RESET             0x00000000u
#define RW_CCB_TBL_STAT_RESET                0x00000000u
#define RW_CCB_ERR_STAT_RESET                0x00000000u
#define RW_CCB_ERR_IRQ_EN_RESET              0x00000000u

/* ------------------------------------------------------------------------- */
/* Table entry                                                               */
/* ------------------------------------------------------------------------- */

/* A 64-bit entry is written as TBL_DATA_LO (bits 31:0), then TBL_DATA_HI. */
#define RW_CCB_TENT_VLD_SHIFT                63u
#define RW_CCB_TENT_VLD_MASK                 0x8000000000000000ull
#define RW_CCB_TENT_NXT_SHIFT                59u
#define RW_CCB_TENT_NXT_MASK                 0x7800000000000000ull
#define RW_CCB_TENT_NXT_VIC_SHIFT            55u
#define RW_CCB_TENT_NXT_VIC_MASK             0x0780000000000000ull
#define RW_CCB_TENT_MSG0_SHIFT               41u
#define RW_CCB_TENT_MSG0_MASK                0x007FFE0000000000ull
#define RW_CCB_TENT_MSG0_DST_SHIFT           51u
#define RW_CCB_TENT_MSG0_DST_MASK            0x0078000000000000ull
#define RW_CCB_TENT_MSG0_OP_SHIFT            46u
#define RW_CCB_TENT_MSG0_OP_MASK             0x0007C00000000000ull
#define RW_CCB_TENT_MSG0_ST_SHIFT            43u
#define RW_CCB_TENT_MSG0_ST_MASK             0x0000380000000000ull
#define RW_CCB_TENT_MSG0_VAR_SHIFT           41u
#define RW_CCB_TENT_MSG0_VAR_MASK            0x0000060000000000ull
#define RW_CCB_TENT_MSG1_SHIFT               27u
#define RW_CCB_TENT_MSG1_MASK                0x000001FFF8000000ull
#define RW_CCB_TENT_MSG1_DST_SHIFT           37u
#define RW_CCB_TENT_MSG1_DST_MASK            0x000001E000000000ull
#define RW_CCB_TENT_MSG1_OP_SHIFT            32u
#define RW_CCB_TENT_MSG1_OP_MASK             0x0000001F00000000ull
#define RW_CCB_TENT_MSG1_ST_SHIFT            29u
#define RW_CCB_TENT_MSG1_ST_MASK             0x00000000E0000000ull
#define RW_CCB_TENT_MSG1_VAR_SHIFT           27u
#define RW_CCB_TENT_MSG1_VAR_MASK            0x0000000018000000ull
#define RW_CCB_TENT_SF_OP_SHIFT              23u
#define RW_CCB_TENT_SF_OP_MASK               0x0000000007800000ull
#define RW_CCB_TENT_SF_PIN_SHIFT             22u
#define RW_CCB_TENT_SF_PIN_MASK              0x0000000000400000ull
#define RW_CCB_TENT_T_ALLOC_SHIFT            21u
#define RW_CCB_TENT_T_ALLOC_MASK             0x0000000000200000ull
#define RW_CCB_TENT_T_FREE_SHIFT             20u
#define RW_CCB_TENT_T_FREE_MASK              0x0000000000100000ull
#define RW_CCB_TENT_T_WAIT_SHIFT             19u
#define RW_CCB_TENT_T_WAIT_MASK              0x0000000000080000ull
#define RW_CCB_TENT_T_PARK_SHIFT             18u
#define RW_CCB_TENT_T_PARK_MASK              0x0000000000040000ull
#define RW_CCB_TENT_T_HOLD_SHIFT             17u
#define RW_CCB_TENT_T_HOLD_MASK              0x0000000000020000ull
#define RW_CCB_TENT_SLOT_OP_SHIFT            15u
#define RW_CCB_TENT_SLOT_OP_MASK             0x0000000000018000ull
#define RW_CCB_TENT_FREL_SHIFT               13u
#define RW_CCB_TENT_FREL_MASK                0x0000000000006000ull
#define RW_CCB_TENT_RESEND_SHIFT             12u
#define RW_CCB_TENT_RESEND_MASK              0x0000000000001000ull
#define RW_CCB_TENT_WAKE_SHIFT               11u
#define RW_CCB_TENT_WAKE_MASK                0x0000000000000800ull
#define RW_CCB_TENT_SAVE_SHIFT               10u
#define RW_CCB_TENT_SAVE_MASK                0x0000000000000400ull
#define RW_CCB_TENT_ERR_SHIFT                6u
#define RW_CCB_TENT_ERR_MASK                 0x00000000000003C0ull
#define RW_CCB_TENT_RSVD_SHIFT               0u
#define RW_CCB_TENT_RSVD_MASK                0x000000000000003Full

#endif /* RW_CCB_REGS_H */
