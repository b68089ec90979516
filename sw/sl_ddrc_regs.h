/* Slamet-DDRC register map for software, byte offsets from the APB base */

#ifndef SL_DDRC_REGS_H
#define SL_DDRC_REGS_H

#include <stdint.h>

/* Sizes */
#define SL_NUM_PORTS                       6u
#define SL_NUM_SC                          2u
#define SL_NUM_BANKS                       64u

/* Init step commands */
#define SL_CMD_NOP                         0u
#define SL_CMD_ACT                         1u
#define SL_CMD_RD                          2u
#define SL_CMD_WR                          3u
#define SL_CMD_PRE                         4u
#define SL_CMD_REF                         5u
#define SL_CMD_RFM                         6u
#define SL_CMD_MRW                         7u
#define SL_CMD_SRE                         8u
#define SL_CMD_SRX                         9u
#define SL_CMD_MPC                         10u

/* ECC outcomes, also ERRLOG_INFO.TYPE */
#define SL_ECC_OK                          0u
#define SL_ECC_CE                          1u
#define SL_ECC_UE                          2u
#define SL_ECC_MISADDR                     3u
#define SL_ECC_POISON                      4u

/* QoS */
#define SL_SLOTS                           64u
#define SL_SLOT_FREE                       0u
#define SL_SLOT_MIT                        7u

/* Init sequencer */
#define SL_INIT_STEPS                      32u

/* Control and status */
#define SL_CSR_CTRL                        0x0000u
#define SL_CSR_STATUS                      0x0004u
#define SL_CSR_ID                          0x0008u
#define SL_CSR_IRQ_STATUS                  0x000Cu
#define SL_CSR_IRQ_MASK                    0x0010u
#define SL_CSR_FW_COMMIT                   0x0014u
#define SL_CSR_QOS_COMMIT                  0x0018u
#define SL_ID_VALUE                        0x534C0100u
#define SL_CTRL_ENABLE_SHIFT               0u
#define SL_CTRL_ENABLE_MASK                0x00000001u
#define SL_CTRL_INIT_START_SHIFT           1u
#define SL_CTRL_INIT_START_MASK            0x00000002u
#define SL_CTRL_SR_REQ_SHIFT               2u
#define SL_CTRL_SR_REQ_MASK                0x00000004u
#define SL_STATUS_INIT_DONE_SHIFT          0u
#define SL_STATUS_INIT_DONE_MASK           0x00000001u
#define SL_STATUS_INIT_BUSY_SHIFT          1u
#define SL_STATUS_INIT_BUSY_MASK           0x00000002u
#define SL_STATUS_PHY_READY_SHIFT          2u
#define SL_STATUS_PHY_READY_MASK           0x00000004u
#define SL_STATUS_SR_ACTIVE0_SHIFT         3u
#define SL_STATUS_SR_ACTIVE0_MASK          0x00000008u
#define SL_STATUS_SR_ACTIVE1_SHIFT         4u
#define SL_STATUS_SR_ACTIVE1_MASK          0x00000010u
#define SL_STATUS_IDLE_SHIFT               5u
#define SL_STATUS_IDLE_MASK                0x00000020u
#define SL_STATUS_QOS_PENDING_SHIFT        6u
#define SL_STATUS_QOS_PENDING_MASK         0x00000040u
#define SL_STATUS_FW_PENDING_SHIFT         8u
#define SL_STATUS_FW_PENDING_MASK          0x00003F00u
#define SL_IRQ_CE_SHIFT                    0u
#define SL_IRQ_CE_MASK                     0x00000001u
#define SL_IRQ_UE_SHIFT                    1u
#define SL_IRQ_UE_MASK                     0x00000002u
#define SL_IRQ_MISADDR_SHIFT               2u
#define SL_IRQ_MISADDR_MASK                0x00000004u
#define SL_IRQ_LOG_OVF_SHIFT               3u
#define SL_IRQ_LOG_OVF_MASK                0x00000008u
#define SL_IRQ_INIT_DONE_SHIFT             4u
#define SL_IRQ_INIT_DONE_MASK              0x00000010u
#define SL_IRQ_RD_UNEXP_SHIFT              5u
#define SL_IRQ_RD_UNEXP_MASK               0x00000020u
#define SL_IRQ_SCRUB_PASS_SHIFT            6u
#define SL_IRQ_SCRUB_PASS_MASK             0x00000040u
#define SL_IRQ_DECERR_SHIFT                7u
#define SL_IRQ_DECERR_MASK                 0x00000080u
#define SL_IRQ_REP_ROW_SHIFT               8u
#define SL_IRQ_REP_ROW_MASK                0x00000100u
#define SL_IRQ_REP_BANK_SHIFT              9u
#define SL_IRQ_REP_BANK_MASK               0x00000200u
#define SL_IRQ_REP_DEV_SHIFT               10u
#define SL_IRQ_REP_DEV_MASK                0x00000400u
#define SL_IRQ_REP_DONE_SHIFT              11u
#define SL_IRQ_REP_DONE_MASK               0x00000800u
#define SL_IRQ_REP_REFUSED_SHIFT           12u
#define SL_IRQ_REP_REFUSED_MASK            0x00001000u
#define SL_IRQ_REP_DROP_SHIFT              13u
#define SL_IRQ_REP_DROP_MASK               0x00002000u
#define SL_IRQ_POISON_SHIFT                14u
#define SL_IRQ_POISON_MASK                 0x00004000u
#define SL_IRQ_W                           15u

/* Timing set, command-to-command spacing in controller cycles */
#define SL_CSR_TIM0                        0x0040u
#define SL_CSR_TIM1                        0x0044u
#define SL_CSR_TIM2                        0x0048u
#define SL_CSR_TIM3                        0x004Cu
#define SL_CSR_TIM4                        0x0050u
#define SL_CSR_TIM5                        0x0054u
#define SL_CSR_TIM6                        0x0058u
#define SL_TIM0_RCD_SHIFT                  0u
#define SL_TIM0_RCD_MASK                   0x000000FFu
#define SL_TIM0_RP_SHIFT                   8u
#define SL_TIM0_RP_MASK                    0x0000FF00u
#define SL_TIM0_RAS_SHIFT                  16u
#define SL_TIM0_RAS_MASK                   0x00FF0000u
#define SL_TIM0_RC_SHIFT                   24u
#define SL_TIM0_RC_MASK                    0xFF000000u
#define SL_TIM1_RRD_S_SHIFT                0u
#define SL_TIM1_RRD_S_MASK                 0x000000FFu
#define SL_TIM1_RRD_L_SHIFT                8u
#define SL_TIM1_RRD_L_MASK                 0x0000FF00u
#define SL_TIM1_CCD_S_SHIFT                16u
#define SL_TIM1_CCD_S_MASK                 0x00FF0000u
#define SL_TIM1_CCD_L_SHIFT                24u
#define SL_TIM1_CCD_L_MASK                 0xFF000000u
#define SL_TIM2_CCD_L_WR_SHIFT             0u
#define SL_TIM2_CCD_L_WR_MASK              0x000000FFu
#define SL_TIM2_WTR_S_SHIFT                8u
#define SL_TIM2_WTR_S_MASK                 0x0000FF00u
#define SL_TIM2_WTR_L_SHIFT                16u
#define SL_TIM2_WTR_L_MASK                 0x00FF0000u
#define SL_TIM2_RTP_SHIFT                  24u
#define SL_TIM2_RTP_MASK                   0xFF000000u
#define SL_TIM3_WR_SHIFT                   0u
#define SL_TIM3_WR_MASK                    0x000000FFu
#define SL_TIM3_FAW_SHIFT                  8u
#define SL_TIM3_FAW_MASK                   0x0000FF00u
#define SL_TIM3_RTW_SHIFT                  16u
#define SL_TIM3_RTW_MASK                   0x00FF0000u
#define SL_TIM3_RTR_SHIFT                  24u
#define SL_TIM3_RTR_MASK                   0xFF000000u
#define SL_TIM4_WL_SHIFT                   0u
#define SL_TIM4_WL_MASK                    0x000000FFu
#define SL_TIM4_RFCSB_SHIFT                16u
#define SL_TIM4_RFCSB_MASK                 0x00FF0000u
#define SL_TIM4_RFMSB_SHIFT                24u
#define SL_TIM4_RFMSB_MASK                 0xFF000000u
#define SL_TIM5_RFC1_SHIFT                 0u
#define SL_TIM5_RFC1_MASK                  0x0000FFFFu
#define SL_TIM5_XS_SHIFT                   16u
#define SL_TIM5_XS_MASK                    0xFFFF0000u
#define SL_TIM6_REFI_SHIFT                 0u
#define SL_TIM6_REFI_MASK                  0x0000FFFFu
#define SL_TIM0_RESET                      0x130D0606u
#define SL_TIM1_RESET                      0x02020202u
#define SL_TIM2_RESET                      0x030C0A08u
#define SL_TIM3_RESET                      0x03080A13u
#define SL_TIM4_RESET                      0x34340006u
#define SL_TIM5_RESET                      0x007A0076u
#define SL_TIM6_RESET                      0x00000618u

/* Address map */
#define SL_CSR_MAP_CFG                     0x0080u
#define SL_CSR_MAP_SEL0                    0x0084u
#define SL_CSR_MAP_SEL1                    0x0088u
#define SL_CSR_MAP_SEL2                    0x008Cu
#define SL_CSR_MAP_SEL3                    0x0090u
#define SL_CSR_MAP_SEL4                    0x0094u
#define SL_CSR_MAP_SEL5                    0x0098u
#define SL_CSR_MAP_SEL6                    0x009Cu
#define SL_CSR_MAP_SEL7                    0x00A0u
#define SL_CSR_HASH_BG0                    0x00A4u
#define SL_CSR_HASH_BG1                    0x00A8u
#define SL_CSR_HASH_BG2                    0x00ACu
#define SL_CSR_HASH_BA0                    0x00B0u
#define SL_CSR_HASH_BA1                    0x00B4u
#define SL_MAP_CFG_ROW_BITS_SHIFT          0u
#define SL_MAP_CFG_ROW_BITS_MASK           0x0000001Fu
#define SL_MAP_CFG_RANK_EN_SHIFT           8u
#define SL_MAP_CFG_RANK_EN_MASK            0x00000100u
#define SL_MAP_CFG_RESERVE_SHIFT           12u
#define SL_MAP_CFG_RESERVE_MASK            0x00007000u
#define SL_MAP_CFG_RESET                   0x00000110u
#define SL_MAP_SEL_W                       6u

/* 32 selects in order SC, RANK, BG0..2, BA0..1, COL0..6, ROW0..17, four per register */
#define SL_MAP_NUM_SEL                     32u
#define SL_MAP_SEL_SC                      0u
#define SL_MAP_SEL_RANK                    1u
#define SL_MAP_SEL_BG0                     2u
#define SL_MAP_SEL_BA0                     5u
#define SL_MAP_SEL_COL0                    7u
#define SL_MAP_SEL_ROW0                    14u
#define SL_MAP_SEL0_RESET                  0x02010D00u
#define SL_MAP_SEL1_RESET                  0x06050403u
#define SL_MAP_SEL2_RESET                  0x0A090807u
#define SL_MAP_SEL3_RESET                  0x0F0E0C0Bu
#define SL_MAP_SEL4_RESET                  0x13121110u
#define SL_MAP_SEL5_RESET                  0x17161514u
#define SL_MAP_SEL6_RESET                  0x1B1A1918u
#define SL_MAP_SEL7_RESET                  0x1F1E1D1Cu
#define SL_HASH_W                          18u

/* Firewall, four windows per port, 4 KB granularity, limit inclusive */
#define SL_FW_WINDOWS                      4u
#define SL_FW_WIN_W                        2u
#define SL_FW_PAGE_W                       28u
#define SL_CSR_FW_BASE                     0x0600u
#define SL_FW_PORT_STRIDE                  0x0020u
#define SL_FW_WIN_STRIDE                   0x0008u
#define SL_FW_BASE_PAGE_SHIFT              0u
#define SL_FW_BASE_PAGE_MASK               0x0FFFFFFFu
#define SL_FW_BASE_WE_SHIFT                30u
#define SL_FW_BASE_WE_MASK                 0x40000000u
#define SL_FW_BASE_RE_SHIFT                31u
#define SL_FW_BASE_RE_MASK                 0x80000000u
#define SL_FW_LIMIT_PAGE_SHIFT             0u
#define SL_FW_LIMIT_PAGE_MASK              0x0FFFFFFFu
#define SL_FW_BASE0_RESET                  0xC0000000u
#define SL_FW_LIMIT0_RESET                 0x0FFFFFFFu

/* QoS */
#define SL_CSR_QOS_CFG                     0x0100u
#define SL_CSR_QOS_CLASS                   0x0104u
#define SL_CSR_QOS_SLOT0                   0x0110u
#define SL_CSR_QOS_PORT0                   0x0130u
#define SL_CSR_QOS_BUCKET0                 0x0150u
#define SL_QOS_CFG_FRAME_LEN_SHIFT         0u
#define SL_QOS_CFG_FRAME_LEN_MASK          0x0000007Fu
#define SL_QOS_CFG_BE_RD_CAP_SHIFT         8u
#define SL_QOS_CFG_BE_RD_CAP_MASK          0x00007F00u
#define SL_QOS_CFG_SCRUB_WEIGHT_SHIFT      16u
#define SL_QOS_CFG_SCRUB_WEIGHT_MASK       0x00FF0000u
#define SL_QOS_CFG_COPY_WEIGHT_SHIFT       24u
#define SL_QOS_CFG_COPY_WEIGHT_MASK        0xFF000000u
#define SL_QOS_CFG_RESET                   0x00013040u
#define SL_QOS_CLASS_RESET                 0x0000000Fu
#define SL_QOS_SLOT_RESET                  0x00704321u
#define SL_QOS_PORT_WEIGHT_SHIFT           0u
#define SL_QOS_PORT_WEIGHT_MASK            0x000000FFu
#define SL_QOS_PORT_RQ_LIMIT_SHIFT         8u
#define SL_QOS_PORT_RQ_LIMIT_MASK          0x00007F00u
#define SL_QOS_PORT_WQ_LIMIT_SHIFT         16u
#define SL_QOS_PORT_WQ_LIMIT_MASK          0x003F0000u
#define SL_QOS_PORT_RQ_GUAR_SHIFT          24u
#define SL_QOS_PORT_RQ_GUAR_MASK           0x07000000u
#define SL_QOS_PORT_WQ_GUAR_SHIFT          28u
#define SL_QOS_PORT_WQ_GUAR_MASK           0x70000000u
#define SL_QOS_PORT_RESET                  0x22204001u
#define SL_QOS_BUCKET_RATE_SHIFT           0u
#define SL_QOS_BUCKET_RATE_MASK            0x000001FFu
#define SL_QOS_BUCKET_BURST_SHIFT          16u
#define SL_QOS_BUCKET_BURST_MASK           0x00FF0000u
#define SL_QOS_BUCKET_RESET                0x00100100u

/* Scheduler */
#define SL_CSR_SCHED_CFG0                  0x0180u
#define SL_CSR_SCHED_CFG1                  0x0184u
#define SL_CSR_SCHED_CFG2                  0x0188u
#define SL_SCHED_WR_HIGH_SHIFT             0u
#define SL_SCHED_WR_HIGH_MASK              0x0000003Fu
#define SL_SCHED_WR_LOW_SHIFT              8u
#define SL_SCHED_WR_LOW_MASK               0x00003F00u
#define SL_SCHED_WR_MIN_BURST_SHIFT        16u
#define SL_SCHED_WR_MIN_BURST_MASK         0x003F0000u
#define SL_SCHED_CFG0_RESET                0x00040818u
#define SL_SCHED_STREAM_CAP_SHIFT          0u
#define SL_SCHED_STREAM_CAP_MASK           0x00000FFFu
#define SL_SCHED_BE_CAP_SHIFT              16u
#define SL_SCHED_BE_CAP_MASK               0x0FFF0000u
#define SL_SCHED_CFG1_RESET                0x0190000Fu
#define SL_SCHED_WR_CAP_SHIFT              0u
#define SL_SCHED_WR_CAP_MASK               0x00000FFFu
#define SL_SCHED_CFG2_RESET                0x000003E8u

/* Refresh */
#define SL_CSR_REF_CFG                     0x01C0u
#define SL_CSR_REF_WINDOW                  0x01C4u
#define SL_REF_CFG_EN_SHIFT                0u
#define SL_REF_CFG_EN_MASK                 0x00000001u
#define SL_REF_CFG_SB_MODE_SHIFT           1u
#define SL_REF_CFG_SB_MODE_MASK            0x00000002u
#define SL_REF_CFG_DEBIT_CAP_SHIFT         4u
#define SL_REF_CFG_DEBIT_CAP_MASK          0x000000F0u
#define SL_REF_CFG_PULLIN_SHIFT            8u
#define SL_REF_CFG_PULLIN_MASK             0x00000F00u
#define SL_REF_CFG_RESET                   0x00000443u
#define SL_REF_WINDOW_LEN_SHIFT            0u
#define SL_REF_WINDOW_LEN_MASK             0x0000FFFFu
#define SL_REF_WINDOW_RESET                0x000007D0u
#define SL_DEBIT_W                         5u

/* Row hammer */
#define SL_CSR_RH_CFG0                     0x0200u
#define SL_CSR_RH_CFG1                     0x0204u
#define SL_RH_CFG0_EN_SHIFT                0u
#define SL_RH_CFG0_EN_MASK                 0x00000001u
#define SL_RH_CFG0_RAA_IMT_SHIFT           4u
#define SL_RH_CFG0_RAA_IMT_MASK            0x00003FF0u
#define SL_RH_CFG0_RAA_MMT_SHIFT           16u
#define SL_RH_CFG0_RAA_MMT_MASK            0x03FF0000u
#define SL_RH_CFG0_RESET                   0x00600201u
#define SL_RH_CFG1_MG_THRESH_SHIFT         0u
#define SL_RH_CFG1_MG_THRESH_MASK          0x0000FFFFu
#define SL_RH_CFG1_REFW_MULT_SHIFT         16u
#define SL_RH_CFG1_REFW_MULT_MASK          0xFFFF0000u
#define SL_RH_CFG1_RESET                   0x20000400u
#define SL_RH_PASS_W                       7u
#define SL_RAA_W                           10u
#define SL_MG_ENTRIES                      16u
#define SL_MG_CNT_W                        16u

/* ECC and RAS */
#define SL_CSR_RAS_CFG                     0x0240u
#define SL_CSR_SCRUB_INTERVAL              0x0244u
#define SL_CSR_SCRUB_WB_DROPS              0x0248u
#define SL_CSR_ERR_CNT_CE                  0x0250u
#define SL_CSR_ERR_CNT_UE                  0x0254u
#define SL_CSR_ERR_CNT_MISADDR             0x0258u
#define SL_CSR_RD_UNEXP_CNT                0x025Cu
#define SL_CSR_ERRLOG_STATUS               0x0260u
#define SL_CSR_ERRLOG_INFO                 0x0264u
#define SL_CSR_ERRLOG_ADDR                 0x0268u
#define SL_CSR_ERRLOG_SYND                 0x026Cu
#define SL_CSR_ERRLOG_POP                  0x0270u
#define SL_CSR_ERR_CNT_POISON              0x0274u
#define SL_RAS_CFG_RETRY_EN_SHIFT          0u
#define SL_RAS_CFG_RETRY_EN_MASK           0x00000001u
#define SL_RAS_CFG_SCRUB_EN_SHIFT          1u
#define SL_RAS_CFG_SCRUB_EN_MASK           0x00000002u
#define SL_RAS_CFG_SCRUB_WB_EN_SHIFT       2u
#define SL_RAS_CFG_SCRUB_WB_EN_MASK        0x00000004u
#define SL_RAS_CFG_RESET                   0x00000005u
#define SL_SCRUB_INTERVAL_W                24u
#define SL_SCRUB_INTERVAL_RESET            0x00010000u
#define SL_ERRLOG_DEPTH                    8u
#define SL_ERRLOG_CNT_W                    4u
#define SL_ERRLOG_STATUS_COUNT_SHIFT       0u
#define SL_ERRLOG_STATUS_COUNT_MASK        0x0000000Fu
#define SL_ERRLOG_STATUS_OVF_SHIFT         8u
#define SL_ERRLOG_STATUS_OVF_MASK          0x00000100u
#define SL_ERRLOG_INFO_TYPE_SHIFT          0u
#define SL_ERRLOG_INFO_TYPE_MASK           0x00000007u
#define SL_ERRLOG_INFO_PORT_SHIFT          4u
#define SL_ERRLOG_INFO_PORT_MASK           0x00000070u
#define SL_ERRLOG_INFO_SC_SHIFT            8u
#define SL_ERRLOG_INFO_SC_MASK             0x00000100u
#define SL_ERRLOG_INFO_RETRY_SHIFT         9u
#define SL_ERRLOG_INFO_RETRY_MASK          0x00000200u

/* Repair and sparing */
#define SL_CSR_REP_CFG                     0x0280u
#define SL_CSR_REP_THRESH                  0x0284u
#define SL_CSR_REP_PACE                    0x0288u
#define SL_CSR_REP_REQ                     0x028Cu
#define SL_CSR_REP_STATUS                  0x0290u
#define SL_CSR_REP_CURRENT                 0x0294u
#define SL_CSR_REP_RESULT                  0x0298u
#define SL_CSR_REP_CAND_ROW                0x029Cu
#define SL_CSR_REP_CAND_BANK               0x02A0u
#define SL_CSR_REP_DEV_FAIL                0x02A4u
#define SL_CSR_REP_SPARE                   0x02A8u
#define SL_CSR_PPR_RES                     0x02ACu
#define SL_CSR_PPR_CFG                     0x02B0u
#define SL_CSR_PPR_LEN                     0x02B4u
#define SL_CSR_REP_DROPS                   0x02B8u
#define SL_CSR_PPR_STEP0                   0x0500u
#define SL_PPR_STEP_STRIDE                 0x0008u
#define SL_CSR_REP_BANK_CNT0               0x0540u
#define SL_CSR_REP_ROW0                    0x0580u
#define SL_REP_ROW_STRIDE                  0x0008u
#define SL_REP_CFG_PPR_EN_SHIFT            0u
#define SL_REP_CFG_PPR_EN_MASK             0x00000001u
#define SL_REP_CFG_SPARE_EN_SHIFT          1u
#define SL_REP_CFG_SPARE_EN_MASK           0x00000002u
#define SL_REP_CFG_RESET                   0x00000000u
#define SL_REP_THRESH_PPR_SHIFT            0u
#define SL_REP_THRESH_PPR_MASK             0x000000FFu
#define SL_REP_THRESH_BANK_SHIFT           8u
#define SL_REP_THRESH_BANK_MASK            0x00000F00u
#define SL_REP_THRESH_DEV_SHIFT            16u
#define SL_REP_THRESH_DEV_MASK             0x000F0000u
#define SL_REP_THRESH_RESET                0x00080410u
#define SL_REP_PACE_PACE_SHIFT             0u
#define SL_REP_PACE_PACE_MASK              0x0000FFFFu
#define SL_REP_PACE_RESET                  0x00000010u
#define SL_REP_LOC_ROW_SHIFT               0u
#define SL_REP_LOC_ROW_MASK                0x0003FFFFu
#define SL_REP_LOC_BA_SHIFT                18u
#define SL_REP_LOC_BA_MASK                 0x000C0000u
#define SL_REP_LOC_BG_SHIFT                20u
#define SL_REP_LOC_BG_MASK                 0x00700000u
#define SL_REP_LOC_RANK_SHIFT              23u
#define SL_REP_LOC_RANK_MASK               0x00800000u
#define SL_REP_LOC_SC_SHIFT                24u
#define SL_REP_LOC_SC_MASK                 0x01000000u
#define SL_REP_LOC_KIND_SHIFT              25u
#define SL_REP_LOC_KIND_MASK               0x02000000u
#define SL_REP_LOC_AUTO_SHIFT              26u
#define SL_REP_LOC_AUTO_MASK               0x04000000u
#define SL_REP_LOC_OUTCOME_SHIFT           27u
#define SL_REP_LOC_OUTCOME_MASK            0x78000000u
#define SL_REP_LOC_VALID_SHIFT             31u
#define SL_REP_LOC_VALID_MASK              0x80000000u
#define SL_REP_KIND_PPR                    0u
#define SL_REP_KIND_SPARE                  1u
#define SL_REP_OUT_W                       4u
#define SL_REP_OUT_DONE                    0u
#define SL_REP_OUT_NO_RESERVE              1u
#define SL_REP_OUT_SPARED_RANK             2u
#define SL_REP_OUT_NO_RESOURCE             3u
#define SL_REP_OUT_DEBIT                   4u
#define SL_REP_OUT_WINDOW                  5u
#define SL_REP_OUT_RANK_TAKEN              6u
#define SL_REP_OUT_RANGE                   7u
#define SL_REP_STATUS_BUSY_SHIFT           0u
#define SL_REP_STATUS_BUSY_MASK            0x00000001u
#define SL_REP_STATUS_STATE_SHIFT          4u
#define SL_REP_STATUS_STATE_MASK           0x00000070u
#define SL_REP_STATUS_FIFO_SHIFT           8u
#define SL_REP_STATUS_FIFO_MASK            0x00000700u
#define SL_REP_STATE_W                     3u
#define SL_REP_STATE_IDLE                  0u
#define SL_REP_STATE_COPY_IN               1u
#define SL_REP_STATE_WAIT_WINDOW           2u
#define SL_REP_STATE_QUIESCE               3u
#define SL_REP_STATE_SEQUENCE              4u
#define SL_REP_STATE_COPY_OUT              5u
#define SL_REP_STATE_SPARE_COPY            6u
#define SL_REP_DEV_FAIL_SC0_SHIFT          0u
#define SL_REP_DEV_FAIL_SC0_MASK           0x000003FFu
#define SL_REP_DEV_FAIL_SC1_SHIFT          16u
#define SL_REP_DEV_FAIL_SC1_MASK           0x03FF0000u
#define SL_REP_SPARE_BANK_SHIFT            0u
#define SL_REP_SPARE_BANK_MASK             0x0000001Fu
#define SL_REP_SPARE_VALID_SHIFT           7u
#define SL_REP_SPARE_VALID_MASK            0x00000080u
#define SL_PPR_CFG_STEPS_SHIFT             0u
#define SL_PPR_CFG_STEPS_MASK              0x0000000Fu
#define SL_PPR_STEP_CMD_SHIFT              0u
#define SL_PPR_STEP_CMD_MASK               0x0000000Fu
#define SL_PPR_STEP_PAYLOAD_SHIFT          16u
#define SL_PPR_STEP_PAYLOAD_MASK           0xFFFF0000u
#define SL_PPR_STEP_WAIT_SHIFT             0u
#define SL_PPR_STEP_WAIT_MASK              0xFFFFFFFFu
#define SL_REP_ROW_COUNT_SHIFT             0u
#define SL_REP_ROW_COUNT_MASK              0x000000FFu
#define SL_REP_ROW_DEV_SHIFT               8u
#define SL_REP_ROW_DEV_MASK                0x00000F00u
#define SL_REP_ROW_DEV_VALID_SHIFT         12u
#define SL_REP_ROW_DEV_VALID_MASK          0x00001000u
#define SL_REP_ROW_UE_SHIFT                13u
#define SL_REP_ROW_UE_MASK                 0x00002000u
#define SL_REP_ROW_CAND_SHIFT              14u
#define SL_REP_ROW_CAND_MASK               0x00004000u

/* Init sequencer */
#define SL_CSR_INIT_CFG                    0x0300u
#define SL_CSR_INIT_STEP0                  0x0400u
#define SL_INIT_STEP_STRIDE                0x0008u
#define SL_INIT_CFG_STEPS_SHIFT            0u
#define SL_INIT_CFG_STEPS_MASK             0x0000003Fu
#define SL_INIT_CMD_SHIFT                  0u
#define SL_INIT_CMD_MASK                   0x0000000Fu
#define SL_INIT_RANK_MASK_SHIFT            4u
#define SL_INIT_RANK_MASK_MASK             0x00000030u
#define SL_INIT_AB_SHIFT                   8u
#define SL_INIT_AB_MASK                    0x00000100u
#define SL_INIT_PAYLOAD_SHIFT              16u
#define SL_INIT_PAYLOAD_MASK               0xFFFF0000u
#define SL_INIT_WAIT_SHIFT                 0u
#define SL_INIT_WAIT_MASK                  0x0000FFFFu

/* Counters per port, stride 16 bytes */
#define SL_CSR_PORT_CNT0                   0x0800u
#define SL_PORT_CNT_STRIDE                 0x0010u
#define SL_PORT_CNT_RD_BYTES               0x0000u
#define SL_PORT_CNT_WR_BYTES               0x0004u
#define SL_PORT_CNT_WORST_LAT              0x0008u
#define SL_PORT_CNT_DECERR                 0x000Cu

/* Counters per bank, word index {sc, bank} */
#define SL_CSR_BANK_ACT0                   0x1000u
#define SL_CSR_BANK_MIT0                   0x1200u
#define SL_CNT_IDX_W                       7u

/* Indexed registers */
#define SL_CSR_TIM(n)               (SL_CSR_TIM0 + 4u * (n))
#define SL_CSR_MAP_SEL(n)           (SL_CSR_MAP_SEL0 + 4u * (n))
#define SL_CSR_QOS_SLOT(n)          (SL_CSR_QOS_SLOT0 + 4u * (n))
#define SL_CSR_QOS_PORT(p)          (SL_CSR_QOS_PORT0 + 4u * (p))
#define SL_CSR_QOS_BUCKET(p)        (SL_CSR_QOS_BUCKET0 + 4u * (p))
#define SL_CSR_FW_BASE_REG(p, w)    (SL_CSR_FW_BASE + SL_FW_PORT_STRIDE * (p) + SL_FW_WIN_STRIDE * (w))
#define SL_CSR_FW_LIMIT_REG(p, w)   (SL_CSR_FW_BASE_REG(p, w) + 4u)
#define SL_CSR_INIT_STEP_CMD(s)     (SL_CSR_INIT_STEP0 + SL_INIT_STEP_STRIDE * (s))
#define SL_CSR_INIT_STEP_WAIT(s)    (SL_CSR_INIT_STEP_CMD(s) + 4u)
#define SL_CSR_PORT_CNT(p, c)       (SL_CSR_PORT_CNT0 + SL_PORT_CNT_STRIDE * (p) + (c))
#define SL_CSR_BANK_ACT(sc, bank)   (SL_CSR_BANK_ACT0 + 4u * ((sc) * SL_NUM_BANKS + (bank)))
#define SL_CSR_BANK_MIT(sc, bank)   (SL_CSR_BANK_MIT0 + 4u * ((sc) * SL_NUM_BANKS + (bank)))
#define SL_CSR_PPR_STEP_CMD(s)      (SL_CSR_PPR_STEP0 + SL_PPR_STEP_STRIDE * (s))
#define SL_CSR_PPR_STEP_WAIT(s)     (SL_CSR_PPR_STEP_CMD(s) + 4u)
#define SL_CSR_REP_BANK_CNT(w)      (SL_CSR_REP_BANK_CNT0 + 4u * (w))
#define SL_CSR_REP_ROW_LOC(e)       (SL_CSR_REP_ROW0 + SL_REP_ROW_STRIDE * (e))
#define SL_CSR_REP_ROW_INFO(e)      (SL_CSR_REP_ROW_LOC(e) + 4u)

/* REP_SPARE byte of {sc, rank}, and the PPR_RES bit of {sc, rank, bg} */
#define SL_REP_SPARE_BYTE(sc, rank) (8u * (2u * (sc) + (rank)))
#define SL_PPR_RES_BIT(sc, rank, bg) (16u * (sc) + 8u * (rank) + (bg))

/* Slot owner codes: 0 free, 1 + p streaming port p, 7 mitigation; four bits per slot */
#define SL_QOS_SLOT_OWNER(owner, n) ((uint32_t)(owner) << (4u * ((n) % 8u)))

#define SL_FIELD_GET(value, name)   (((value) & name##_MASK) >> name##_SHIFT)
#define SL_FIELD_SET(value, name)   (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

#endif
