// Slamet-DDRC shared definitions

`ifndef SL_DEFS_VH
`define SL_DEFS_VH

// Ports and AXI
`define SL_NUM_PORTS 6
`define SL_PORT_W 3
`define SL_REQ_SCRUB 3'd6
`define SL_REQ_COPY 3'd7
`define SL_REQ_NONE 3'd7
`define SL_NUM_REQ 8
`define SL_AXI_ADDR_W 40
`define SL_AXI_DATA_W 256
`define SL_AXI_STRB_W 32
`define SL_AXI_ID_W 8
`define SL_AXI_LEN_W 8
`define SL_AXI_SIZE_W 3
`define SL_AXI_BURST_W 2
`define SL_AXI_RESP_W 2

`define SL_BURST_FIXED 2'd0
`define SL_BURST_INCR 2'd1
`define SL_BURST_WRAP 2'd2

`define SL_RESP_OKAY 2'd0
`define SL_RESP_EXOKAY 2'd1
`define SL_RESP_SLVERR 2'd2
`define SL_RESP_DECERR 2'd3

// Lines
`define SL_LINE_BYTES 64
`define SL_LINE_OFS_W 6
`define SL_LINE_ADDR_W 34
`define SL_LINE_W 512
`define SL_HALF_W 256
`define SL_MASK_W 64
`define SL_HALF_MASK_W 32

// Return buffer
`ifndef SL_RTN_DEPTH
`define SL_RTN_DEPTH 64
`endif
`ifndef SL_RTN_SLOT_W
`define SL_RTN_SLOT_W 6
`endif

// DRAM geometry of one subchannel; proofs can set fewer bank groups
`define SL_NUM_SC 2
`define SL_RANK_W 1
`define SL_NUM_RANKS 2
`ifndef SL_BG_W
`define SL_BG_W 3
`endif
`define SL_BA_W 2
`ifndef SL_BANK_W
`define SL_BANK_W 6
`endif
`ifndef SL_NUM_BANKS
`define SL_NUM_BANKS 64
`endif
`define SL_SB_W 3
`define SL_NUM_SB 8
`define SL_ROW_W 18
`define SL_COL_W 7
`define SL_DEV_PER_SC 10
`define SL_DATA_DEV 8

// Bank index {rank, bg, ba}; same-bank group index {rank, ba}
`define SL_BANK_BA 1:0
`ifndef SL_BANK_BG
`define SL_BANK_BG 4:2
`endif
`ifndef SL_BANK_RANK
`define SL_BANK_RANK 5
`endif

// Fold address {rank, bg, ba, row, col}, also the error-log address layout
`define SL_FOLD_W 31
`define SL_FOLD_COL 6:0
`define SL_FOLD_ROW 24:7
`define SL_FOLD_BA 26:25
`define SL_FOLD_BG 29:27
`define SL_FOLD_RANK 30

// Queues
`ifndef SL_RQ_DEPTH
`define SL_RQ_DEPTH 64
`endif
`ifndef SL_RQ_IDX_W
`define SL_RQ_IDX_W 6
`endif
`ifndef SL_RQ_CNT_W
`define SL_RQ_CNT_W 7
`endif
`ifndef SL_WQ_DEPTH
`define SL_WQ_DEPTH 32
`endif
`ifndef SL_WQ_IDX_W
`define SL_WQ_IDX_W 5
`endif
`ifndef SL_WQ_CNT_W
`define SL_WQ_CNT_W 6
`endif

// Read tag {rmw, index}: rmw=1 names a write-queue entry
`ifndef SL_TAG_W
`define SL_TAG_W 7
`endif
`ifndef SL_TAG_RMW
`define SL_TAG_RMW 6
`endif

// DFI-style port
`define SL_DFI_DATA_W 320
`define SL_DFI_CMD_W 4
`define SL_DFI_CS_W 2
`define SL_DFI_ADDR_W 18
`define SL_DFI_PAYLOAD_W 16

`define SL_CMD_NOP 4'd0
`define SL_CMD_ACT 4'd1
`define SL_CMD_RD 4'd2
`define SL_CMD_WR 4'd3
`define SL_CMD_PRE 4'd4
`define SL_CMD_REF 4'd5
`define SL_CMD_RFM 4'd6
`define SL_CMD_MRW 4'd7
`define SL_CMD_SRE 4'd8
`define SL_CMD_SRX 4'd9
`define SL_CMD_MPC 4'd10

// ECC
`define SL_SYM_W 8
`define SL_CW_PER_HALF 4
`define SL_CW_PER_LINE 8
`define SL_SYND_W 16
`define SL_ECC_POS_W 4
`define SL_ECC_OK 3'd0
`define SL_ECC_CE 3'd1
`define SL_ECC_UE 3'd2
`define SL_ECC_MISADDR 3'd3
`define SL_ECC_POISON 3'd4
`define SL_ECC_RES_W 3
// Syndromes of the poison pattern, the same in every codeword
`define SL_POISON_S1 8'h1C
`define SL_POISON_S2 8'h24
`define SL_POISON_SYND 32'h0FFF_241C

// Error-log record
`define SL_ERR_SYND_W 32

// Timing fields; the counter widths can be set smaller for proofs
`ifndef SL_T_W
`define SL_T_W 8
`endif
`ifndef SL_T_LONG_W
`define SL_T_LONG_W 16
`endif
`define SL_AGE_W 12

// QoS
`define SL_SLOTS 64
`define SL_SLOT_IDX_W 6
`define SL_SLOT_OWNER_W 4
`define SL_SLOT_FREE 4'd0
`define SL_SLOT_MIT 4'd7
`define SL_WEIGHT_W 8
`define SL_RATE_W 9
`define SL_BURST_TOK_W 8
`define SL_GUAR_W 3

// Init sequencer
`define SL_INIT_STEPS 32
`define SL_INIT_IDX_W 5
`define SL_INIT_WAIT_W 16

// Counters
`define SL_CNT_W 32
`define SL_LAT_W 16

// Repair geometry and widths
`define SL_REP_RANKS 4
`define SL_REP_RANK_W 2
`define SL_REP_BANK_W 5
`define SL_REP_BANKS 128
`define SL_REP_BANK_IDX_W 7
`ifndef SL_REP_WIN
`define SL_REP_WIN 4
`endif
`define SL_REP_WIN_W 2
`define SL_REP_ROWS 16
`define SL_REP_ROW_IDX_W 4
`define SL_REP_FIFO_DEPTH 4
`define SL_REP_FIFO_CNT_W 3
`define SL_REP_ROW_CNT_W 8
`define SL_REP_BANK_CNT_W 4
`define SL_REP_DEV_W 4
`define SL_REP_RESERVE_W 3
`define SL_REP_PACE_W 16
`define SL_REP_SPARE_SHIFT 5
`define SL_REP_TAB_IDX_W 6
`define SL_REP_LOC_W 25
`define SL_PPR_STEPS 8
`define SL_PPR_IDX_W 3
`define SL_PPR_LEN_W 32
`define SL_PPR_SLACK 16
`define SL_REF_ROOM_W 21
`define SL_REF_LEFT_W 16

// Row redirect of a PPR: none, copy to the staging row, served from it, copy back
`define SL_REP_PHASE_W 2
`define SL_REP_PHASE_NONE 2'd0
`define SL_REP_PHASE_IN 2'd1
`define SL_REP_PHASE_HELD 2'd2
`define SL_REP_PHASE_OUT 2'd3

// APB
`define SL_APB_ADDR_W 16
`define SL_APB_DATA_W 32

// ---------------------------------------------------------------------------
// Register map (byte offsets)
// ---------------------------------------------------------------------------

// Control and status
`define SL_CSR_CTRL 16'h0000
`define SL_CSR_STATUS 16'h0004
`define SL_CSR_ID 16'h0008
`define SL_CSR_IRQ_STATUS 16'h000C
`define SL_CSR_IRQ_MASK 16'h0010
`define SL_CSR_FW_COMMIT 16'h0014
`define SL_CSR_QOS_COMMIT 16'h0018

`define SL_ID_VALUE 32'h534C_0100

`define SL_CTRL_ENABLE 0
`define SL_CTRL_INIT_START 1
`define SL_CTRL_SR_REQ 2

`define SL_STATUS_INIT_DONE 0
`define SL_STATUS_INIT_BUSY 1
`define SL_STATUS_PHY_READY 2
`define SL_STATUS_SR_ACTIVE0 3
`define SL_STATUS_SR_ACTIVE1 4
`define SL_STATUS_IDLE 5
`define SL_STATUS_QOS_PENDING 6
`define SL_STATUS_FW_PENDING 13:8

`define SL_IRQ_CE 0
`define SL_IRQ_UE 1
`define SL_IRQ_MISADDR 2
`define SL_IRQ_LOG_OVF 3
`define SL_IRQ_INIT_DONE 4
`define SL_IRQ_RD_UNEXP 5
`define SL_IRQ_SCRUB_PASS 6
`define SL_IRQ_DECERR 7
`define SL_IRQ_REP_ROW 8
`define SL_IRQ_REP_BANK 9
`define SL_IRQ_REP_DEV 10
`define SL_IRQ_REP_DONE 11
`define SL_IRQ_REP_REFUSED 12
`define SL_IRQ_REP_DROP 13
`define SL_IRQ_POISON 14
`define SL_IRQ_W 15

// Timing set, command-to-command spacing in controller cycles
`define SL_CSR_TIM0 16'h0040
`define SL_CSR_TIM1 16'h0044
`define SL_CSR_TIM2 16'h0048
`define SL_CSR_TIM3 16'h004C
`define SL_CSR_TIM4 16'h0050
`define SL_CSR_TIM5 16'h0054
`define SL_CSR_TIM6 16'h0058

`define SL_TIM0_RCD 7:0
`define SL_TIM0_RP 15:8
`define SL_TIM0_RAS 23:16
`define SL_TIM0_RC 31:24
`define SL_TIM1_RRD_S 7:0
`define SL_TIM1_RRD_L 15:8
`define SL_TIM1_CCD_S 23:16
`define SL_TIM1_CCD_L 31:24
`define SL_TIM2_CCD_L_WR 7:0
`define SL_TIM2_WTR_S 15:8
`define SL_TIM2_WTR_L 23:16
`define SL_TIM2_RTP 31:24
`define SL_TIM3_WR 7:0
`define SL_TIM3_FAW 15:8
`define SL_TIM3_RTW 23:16
`define SL_TIM3_RTR 31:24
`define SL_TIM4_WL 7:0
`define SL_TIM4_RFCSB 23:16
`define SL_TIM4_RFMSB 31:24
`define SL_TIM5_RFC1 15:0
`define SL_TIM5_XS 31:16
`define SL_TIM6_REFI 15:0

`define SL_TIM0_RESET 32'h13_0D_06_06
`define SL_TIM1_RESET 32'h02_02_02_02
`define SL_TIM2_RESET 32'h03_0C_0A_08
`define SL_TIM3_RESET 32'h03_08_0A_13
`define SL_TIM4_RESET 32'h34_34_00_06
`define SL_TIM5_RESET 32'h007A_0076
`define SL_TIM6_RESET 32'h0000_0618

// Address map
`define SL_CSR_MAP_CFG 16'h0080
`define SL_CSR_MAP_SEL0 16'h0084
`define SL_CSR_MAP_SEL1 16'h0088
`define SL_CSR_MAP_SEL2 16'h008C
`define SL_CSR_MAP_SEL3 16'h0090
`define SL_CSR_MAP_SEL4 16'h0094
`define SL_CSR_MAP_SEL5 16'h0098
`define SL_CSR_MAP_SEL6 16'h009C
`define SL_CSR_MAP_SEL7 16'h00A0
`define SL_CSR_HASH_BG0 16'h00A4
`define SL_CSR_HASH_BG1 16'h00A8
`define SL_CSR_HASH_BG2 16'h00AC
`define SL_CSR_HASH_BA0 16'h00B0
`define SL_CSR_HASH_BA1 16'h00B4

`define SL_MAP_CFG_ROW_BITS 4:0
`define SL_MAP_CFG_RANK_EN 8
`define SL_MAP_CFG_RESERVE 14:12
`define SL_MAP_CFG_RESET 32'h0000_0110
`define SL_MAP_SEL_W 6
// 32 selects in order SC, RANK, BG0..2, BA0..1, COL0..6, ROW0..17, four per register
`define SL_MAP_NUM_SEL 32
`define SL_MAP_SEL_SC 0
`define SL_MAP_SEL_RANK 1
`define SL_MAP_SEL_BG0 2
`define SL_MAP_SEL_BA0 5
`define SL_MAP_SEL_COL0 7
`define SL_MAP_SEL_ROW0 14
`define SL_MAP_SEL0_RESET 32'h02_01_0D_00
`define SL_MAP_SEL1_RESET 32'h06_05_04_03
`define SL_MAP_SEL2_RESET 32'h0A_09_08_07
`define SL_MAP_SEL3_RESET 32'h0F_0E_0C_0B
`define SL_MAP_SEL4_RESET 32'h13_12_11_10
`define SL_MAP_SEL5_RESET 32'h17_16_15_14
`define SL_MAP_SEL6_RESET 32'h1B_1A_19_18
`define SL_MAP_SEL7_RESET 32'h1F_1E_1D_1C
`define SL_HASH_W 18

// Firewall, four windows per port, 4 KB granularity, limit inclusive
`define SL_FW_WINDOWS 4
`define SL_FW_WIN_W 2
`define SL_FW_PAGE_W 28
`define SL_CSR_FW_BASE 16'h0600
`define SL_FW_PORT_STRIDE 16'h0020
`define SL_FW_WIN_STRIDE 16'h0008
`define SL_FW_BASE_PAGE 27:0
`define SL_FW_BASE_WE 30
`define SL_FW_BASE_RE 31
`define SL_FW_LIMIT_PAGE 27:0
`define SL_FW_BASE0_RESET 32'hC000_0000
`define SL_FW_LIMIT0_RESET 32'h0FFF_FFFF

// QoS
`define SL_CSR_QOS_CFG 16'h0100
`define SL_CSR_QOS_CLASS 16'h0104
`define SL_CSR_QOS_SLOT0 16'h0110
`define SL_CSR_QOS_PORT0 16'h0130
`define SL_CSR_QOS_BUCKET0 16'h0150

`define SL_QOS_CFG_FRAME_LEN 6:0
`define SL_QOS_CFG_BE_RD_CAP 14:8
`define SL_QOS_CFG_SCRUB_WEIGHT 23:16
`define SL_QOS_CFG_COPY_WEIGHT 31:24
`define SL_QOS_CFG_RESET 32'h0001_3040
`define SL_QOS_CLASS_RESET 32'h0000_000F
`define SL_QOS_SLOT_RESET 32'h0070_4321
`define SL_QOS_PORT_WEIGHT 7:0
`define SL_QOS_PORT_RQ_LIMIT 14:8
`define SL_QOS_PORT_WQ_LIMIT 21:16
`define SL_QOS_PORT_RQ_GUAR 26:24
`define SL_QOS_PORT_WQ_GUAR 30:28
`define SL_QOS_PORT_RESET 32'h2220_4001
`define SL_QOS_BUCKET_RATE 8:0
`define SL_QOS_BUCKET_BURST 23:16
`define SL_QOS_BUCKET_RESET 32'h0010_0100

// Scheduler
`define SL_CSR_SCHED_CFG0 16'h0180
`define SL_CSR_SCHED_CFG1 16'h0184
`define SL_CSR_SCHED_CFG2 16'h0188
`define SL_SCHED_WR_HIGH 5:0
`define SL_SCHED_WR_LOW 13:8
`define SL_SCHED_WR_MIN_BURST 21:16
`define SL_SCHED_CFG0_RESET 32'h0004_0818
`define SL_SCHED_STREAM_CAP 11:0
`define SL_SCHED_BE_CAP 27:16
`define SL_SCHED_CFG1_RESET 32'h0190_000F
`define SL_SCHED_WR_CAP 11:0
`define SL_SCHED_CFG2_RESET 32'h0000_03E8

// Refresh
`define SL_CSR_REF_CFG 16'h01C0
`define SL_CSR_REF_WINDOW 16'h01C4
`define SL_REF_CFG_EN 0
`define SL_REF_CFG_SB_MODE 1
`define SL_REF_CFG_DEBIT_CAP 7:4
`define SL_REF_CFG_PULLIN 11:8
`define SL_REF_CFG_RESET 32'h0000_0443
`define SL_REF_WINDOW_LEN 15:0
`define SL_REF_WINDOW_RESET 32'h0000_07D0
`define SL_DEBIT_W 5

// Row hammer
`define SL_CSR_RH_CFG0 16'h0200
`define SL_CSR_RH_CFG1 16'h0204
`define SL_RH_CFG0_EN 0
`define SL_RH_CFG0_RAA_IMT 13:4
`define SL_RH_CFG0_RAA_MMT 25:16
`define SL_RH_CFG0_RESET 32'h0060_0201
`define SL_RH_CFG1_MG_THRESH 15:0
`define SL_RH_CFG1_REFW_MULT 31:16
`define SL_RH_CFG1_RESET 32'h2000_0400

// ACTs an aggressor row may take while its victim refresh is pending, 2^W - 1
`define SL_RH_PASS_W 7

`define SL_RAA_W 10
`ifndef SL_MG_ENTRIES
`define SL_MG_ENTRIES 16
`endif
`define SL_MG_CNT_W 16

// ECC and RAS
`define SL_CSR_RAS_CFG 16'h0240
`define SL_CSR_SCRUB_INTERVAL 16'h0244
`define SL_CSR_SCRUB_WB_DROPS 16'h0248
`define SL_CSR_ERR_CNT_CE 16'h0250
`define SL_CSR_ERR_CNT_UE 16'h0254
`define SL_CSR_ERR_CNT_MISADDR 16'h0258
`define SL_CSR_RD_UNEXP_CNT 16'h025C
`define SL_CSR_ERRLOG_STATUS 16'h0260
`define SL_CSR_ERRLOG_INFO 16'h0264
`define SL_CSR_ERRLOG_ADDR 16'h0268
`define SL_CSR_ERRLOG_SYND 16'h026C
`define SL_CSR_ERRLOG_POP 16'h0270
`define SL_CSR_ERR_CNT_POISON 16'h0274

`define SL_RAS_CFG_RETRY_EN 0
`define SL_RAS_CFG_SCRUB_EN 1
`define SL_RAS_CFG_SCRUB_WB_EN 2
`define SL_RAS_CFG_RESET 32'h0000_0005
`define SL_SCRUB_INTERVAL_W 24
`define SL_SCRUB_INTERVAL_RESET 32'h0001_0000
`define SL_ERRLOG_DEPTH 8
`define SL_ERRLOG_CNT_W 4
`define SL_ERRLOG_STATUS_COUNT 3:0
`define SL_ERRLOG_STATUS_OVF 8
`define SL_ERRLOG_INFO_TYPE 2:0
`define SL_ERRLOG_INFO_PORT 6:4
`define SL_ERRLOG_INFO_SC 8
`define SL_ERRLOG_INFO_RETRY 9

// Repair and sparing
`define SL_CSR_REP_CFG 16'h0280
`define SL_CSR_REP_THRESH 16'h0284
`define SL_CSR_REP_PACE 16'h0288
`define SL_CSR_REP_REQ 16'h028C
`define SL_CSR_REP_STATUS 16'h0290
`define SL_CSR_REP_CURRENT 16'h0294
`define SL_CSR_REP_RESULT 16'h0298
`define SL_CSR_REP_CAND_ROW 16'h029C
`define SL_CSR_REP_CAND_BANK 16'h02A0
`define SL_CSR_REP_DEV_FAIL 16'h02A4
`define SL_CSR_REP_SPARE 16'h02A8
`define SL_CSR_PPR_RES 16'h02AC
`define SL_CSR_PPR_CFG 16'h02B0
`define SL_CSR_PPR_LEN 16'h02B4
`define SL_CSR_REP_DROPS 16'h02B8
`define SL_CSR_PPR_STEP0 16'h0500
`define SL_PPR_STEP_STRIDE 16'h0008
`define SL_CSR_REP_BANK_CNT0 16'h0540
`define SL_CSR_REP_ROW0 16'h0580
`define SL_REP_ROW_STRIDE 16'h0008

`define SL_REP_CFG_PPR_EN 0
`define SL_REP_CFG_SPARE_EN 1
`define SL_REP_CFG_RESET 32'h0000_0000
`define SL_REP_THRESH_PPR 7:0
`define SL_REP_THRESH_BANK 11:8
`define SL_REP_THRESH_DEV 19:16
`define SL_REP_THRESH_RESET 32'h0008_0410
`define SL_REP_PACE_PACE 15:0
`define SL_REP_PACE_RESET 32'h0000_0010

// Location word of REP_REQ, REP_CURRENT, REP_RESULT, the candidates and the row table
`define SL_REP_LOC_ROW 17:0
`define SL_REP_LOC_BA 19:18
`define SL_REP_LOC_BG 22:20
`define SL_REP_LOC_RANK 23
`define SL_REP_LOC_SC 24
`define SL_REP_LOC_KIND 25
`define SL_REP_LOC_AUTO 26
`define SL_REP_LOC_OUTCOME 30:27
`define SL_REP_LOC_VALID 31
`define SL_REP_KIND_PPR 1'b0
`define SL_REP_KIND_SPARE 1'b1

// Outcome of a request
`define SL_REP_OUT_W 4
`define SL_REP_OUT_DONE 4'd0
`define SL_REP_OUT_NO_RESERVE 4'd1
`define SL_REP_OUT_SPARED_RANK 4'd2
`define SL_REP_OUT_NO_RESOURCE 4'd3
`define SL_REP_OUT_DEBIT 4'd4
`define SL_REP_OUT_WINDOW 4'd5
`define SL_REP_OUT_RANK_TAKEN 4'd6
`define SL_REP_OUT_RANGE 4'd7

`define SL_REP_STATUS_BUSY 0
`define SL_REP_STATUS_STATE 6:4
`define SL_REP_STATUS_FIFO 10:8
`define SL_REP_STATE_W 3
`define SL_REP_STATE_IDLE 3'd0
`define SL_REP_STATE_COPY_IN 3'd1
`define SL_REP_STATE_WAIT_WINDOW 3'd2
`define SL_REP_STATE_QUIESCE 3'd3
`define SL_REP_STATE_SEQUENCE 3'd4
`define SL_REP_STATE_COPY_OUT 3'd5
`define SL_REP_STATE_SPARE_COPY 3'd6

`define SL_REP_DEV_FAIL_SC0 9:0
`define SL_REP_DEV_FAIL_SC1 25:16

// REP_SPARE byte k = {sc, rank}
`define SL_REP_SPARE_BANK 4:0
`define SL_REP_SPARE_VALID 7

`define SL_PPR_CFG_STEPS 3:0
`define SL_PPR_STEP_CMD 3:0
`define SL_PPR_STEP_PAYLOAD 31:16
`define SL_PPR_STEP_WAIT 31:0

// Row table read-out, second word
`define SL_REP_ROW_COUNT 7:0
`define SL_REP_ROW_DEV 11:8
`define SL_REP_ROW_DEV_VALID 12
`define SL_REP_ROW_UE 13
`define SL_REP_ROW_CAND 14

// Init sequencer
`define SL_CSR_INIT_CFG 16'h0300
`define SL_CSR_INIT_STEP0 16'h0400
`define SL_INIT_STEP_STRIDE 16'h0008
`define SL_INIT_CFG_STEPS 5:0
`define SL_INIT_CMD 3:0
`define SL_INIT_RANK_MASK 5:4
`define SL_INIT_AB 8
`define SL_INIT_PAYLOAD 31:16
`define SL_INIT_WAIT 15:0

// Counters per port, stride 16 bytes
`define SL_CSR_PORT_CNT0 16'h0800
`define SL_PORT_CNT_STRIDE 16'h0010
`define SL_PORT_CNT_RD_BYTES 16'h0000
`define SL_PORT_CNT_WR_BYTES 16'h0004
`define SL_PORT_CNT_WORST_LAT 16'h0008
`define SL_PORT_CNT_DECERR 16'h000C

// Counters per bank, word index {sc, bank}
`define SL_CSR_BANK_ACT0 16'h1000
`define SL_CSR_BANK_MIT0 16'h1200
`define SL_CNT_IDX_W 7

`endif
