// Shared widths, encodings and field layouts of Kamancheh-DMC.
`ifndef KMC_DEFS_VH
`define KMC_DEFS_VH

// AXI
`define KMC_ADDR_W        40
`define KMC_DATA_W        256
`define KMC_STRB_W        32
`define KMC_ID_W          8
`define KMC_LEN_W         8
`define KMC_QOS_W         4
`define KMC_LINE_ADDR_W   34
`define KMC_LINE_BYTES    64
`define KMC_LINE_MASK_W   64
`define KMC_BEATS_PER_LINE 2

`define KMC_BURST_FIXED   2'd0
`define KMC_BURST_INCR    2'd1
`define KMC_BURST_WRAP    2'd2

`define KMC_RESP_OKAY     2'd0
`define KMC_RESP_EXOKAY   2'd1
`define KMC_RESP_SLVERR   2'd2
`define KMC_RESP_DECERR   2'd3
`define KMC_RESP_W        2

// DRAM geometry
`define KMC_RANK_W        1
`define KMC_RANKS         2
`define KMC_BANK_W        4
`define KMC_BANKS         16
`define KMC_BG_W          2
`define KMC_ROW_W         18
`define KMC_LCOL_W        5
`define KMC_MRA_W         8
`define KMC_MRD_W         8
`define KMC_MR4_ADDR      8'd4
`define KMC_SLOTS         2
`define KMC_ECC_LCOL_FIRST 5'd28

// Command types on the PHY slots and between scheduler and bank
`define KMC_CMD_W         4
`define KMC_CMD_NOP       4'd0
`define KMC_CMD_ACT       4'd1
`define KMC_CMD_RD        4'd2
`define KMC_CMD_WR        4'd3
`define KMC_CMD_PRE       4'd4
`define KMC_CMD_PREA      4'd5
`define KMC_CMD_REFAB     4'd6
`define KMC_CMD_REFPB     4'd7
`define KMC_CMD_REFP2B    4'd8
`define KMC_CMD_PDE       4'd9
`define KMC_CMD_PDX       4'd10
`define KMC_CMD_SRE       4'd11
`define KMC_CMD_SRX       4'd12
`define KMC_CMD_MRW       4'd13
`define KMC_CMD_MRR       4'd14

// Line request, port to arbiter to command queue
`define KMC_REQ_WRITE     0
`define KMC_REQ_RANK      1
`define KMC_REQ_BANK      5:2
`define KMC_REQ_ROW       23:6
`define KMC_REQ_LCOL      28:24
`define KMC_REQ_TAG       33:29
`define KMC_REQ_QOS       37:34
`define KMC_REQ_URGENT    38
`define KMC_REQ_MASK      102:39
`define KMC_REQ_W         103

// Request tag: read reorder-buffer slot or write line-buffer index
`define KMC_TAG_W         5
`define KMC_PORT_W        2
// Column tag: {port, tag} of a read, write-buffer slot of a write
`define KMC_CTAG_W        7
// Decode-error events of one port in a cycle, up to a read and a write line
`define KMC_DECERR_EV_W   2

// Queue sizes per channel
`define KMC_RDQ_DEPTH     64
`define KMC_RDQ_IDX_W     6
`define KMC_WRQ_DEPTH     32
`define KMC_WRQ_IDX_W     5
`define KMC_ECC_RESERVED  4

// Timing set image, sixteen 32-bit words, all values in ticks unless noted
`define KMC_TSET_WORDS    16
`define KMC_TSET_W        512
`define KMC_T_RCD         7:0
`define KMC_T_RPPB        15:8
`define KMC_T_RPAB        23:16
`define KMC_T_RAS         31:24
`define KMC_T_RC          39:32
`define KMC_T_RRD         47:40
`define KMC_T_FAW         55:48
`define KMC_T_RTP         63:56
`define KMC_T_CCDS        71:64
`define KMC_T_CCDL        79:72
`define KMC_T_WTRS        87:80
`define KMC_T_WTRL        95:88
`define KMC_T_WR          103:96
`define KMC_T_RTW         111:104
`define KMC_T_CCDR        119:112
`define KMC_T_MRD         127:120
`define KMC_T_MRW         135:128
`define KMC_T_MRR         143:136
`define KMC_T_XP          151:144
`define KMC_T_CKE         159:152
`define KMC_T_RFCAB       171:160
`define KMC_T_RFCPB       187:176
`define KMC_T_XSR         203:192
`define KMC_T_SR          219:208
`define KMC_T_PBR2PBR     231:224
`define KMC_T_PBR2ACT     239:232
`define KMC_T_WL          247:240
`define KMC_T_RL          255:248
`define KMC_T_REFI        271:256
`define KMC_T_REFIPB      287:272
`define KMC_T_REFIP2B     303:288
`define KMC_T_REFGRAN     305:304
`define KMC_T_POINT       321:320

`define KMC_REFGRAN_AB    2'd0
`define KMC_REFGRAN_PB    2'd1
`define KMC_REFGRAN_P2B   2'd2

// Address map configuration image, eight 32-bit words
`define KMC_MAPCFG_W      256
`define KMC_MAP_CH_POS    5:0
`define KMC_MAP_RANK_POS  13:8
`define KMC_MAP_BG0_POS   21:16
`define KMC_MAP_BG1_POS   29:24
`define KMC_MAP_BA0_POS   37:32
`define KMC_MAP_BA1_POS   45:40
`define KMC_MAP_ROW_POS   53:48
`define KMC_MAP_LCOL_POS  61:56
`define KMC_MAP_ROW_BITS  68:64
`define KMC_MAP_CAP_LOG2  77:72
`define KMC_MAP_HASH_CH   127:96
`define KMC_MAP_HASH_BG0  159:128
`define KMC_MAP_HASH_BG1  191:160
`define KMC_MAP_HASH_BA0  223:192
`define KMC_MAP_HASH_BA1  255:224

// QoS configuration, two words per port
`define KMC_QOSCFG_W      64
`define KMC_QOS_HI_MIN    3:0
`define KMC_QOS_MID_MIN   7:4
`define KMC_QOS_AGE_LIMIT 15:8
`define KMC_QOS_MODE      17:16
`define KMC_QOS_URG_EN    20
`define KMC_QOS_RATE      43:32
`define KMC_QOS_BURST     59:48

`define KMC_QOS_MODE_OFF      2'd0
`define KMC_QOS_MODE_DEMOTE   2'd1
`define KMC_QOS_MODE_THROTTLE 2'd2

`define KMC_CLASS_W       2
`define KMC_CLASS_LOW     2'd0
`define KMC_CLASS_MID     2'd1
`define KMC_CLASS_HIGH    2'd2

// Scheduler configuration
`define KMC_SCHEDCFG_W    64
`define KMC_SCH_WM_HIGH   5:0
`define KMC_SCH_WM_LOW    13:8
`define KMC_SCH_IDLE_CLOSE 31:16
`define KMC_SCH_RD_CAP    47:32
`define KMC_SCH_WR_CAP    63:48

// Refresh configuration
`define KMC_REFCFG_W      64
`define KMC_REF_ENABLE    0
`define KMC_REF_POSTPONE  7:4
`define KMC_REF_PULLIN    11:8
`define KMC_REF_MR4_EN    12
`define KMC_REF_POLL      63:32

// Power configuration, PWR0 and PWR1
`define KMC_PWRCFG_W      64
`define KMC_PWR_PD_IDLE   15:0
`define KMC_PWR_SR_IDLE   31:16
`define KMC_PWR_PD_EN     32
`define KMC_PWR_SR_EN     33
`define KMC_PWR_SW_SR     34

// ECC configuration, ECC_CTRL, ECC_SCRUB0 and ECC_SCRUB1
`define KMC_ECCCFG_W      96
`define KMC_ECC_SCRUB_EN  0
`define KMC_ECC_SCRUB_INT 31:8
`define KMC_ECC_ROW_FIRST 49:32
`define KMC_ECC_ROW_LAST  81:64

// ECC error log entry: DRAM coordinates of the line, word and source, and a
// flag for further uncorrectable words of the beat that are not logged
`define KMC_ECC_LOG_W     34
`define KMC_ECC_LOG_LCOL  4:0
`define KMC_ECC_LOG_ROW   22:5
`define KMC_ECC_LOG_BANK  26:23
`define KMC_ECC_LOG_RANK  27
`define KMC_ECC_LOG_WORD  30:28
`define KMC_ECC_LOG_KIND  32:31
`define KMC_ECC_LOG_MORE  33
// Entry bits that ECC_ERR_ADDR and ECC_ERR_INFO show, all but the flag
`define KMC_ECC_ERR_W     33
`define KMC_ECC_KIND_READ  2'd0
`define KMC_ECC_KIND_RMW   2'd1
`define KMC_ECC_KIND_SCRUB 2'd2

// Microcode
`define KMC_UC_DEPTH      64
`define KMC_UC_ADDR_W     6
`define KMC_UC_OP         31:28
`define KMC_UC_OP_END     4'd0
`define KMC_UC_OP_WAIT    4'd1
`define KMC_UC_OP_RESET   4'd2
`define KMC_UC_OP_MRWTBL  4'd3
`define KMC_UC_OP_MRWIMM  4'd4
`define KMC_UC_OP_MRR     4'd5
`define KMC_UC_OP_TRAIN   4'd6
`define KMC_UC_OP_WAITPHY 4'd7
`define KMC_UC_OP_CALL    4'd8
`define KMC_UC_OP_RET     4'd9
`define KMC_UC_OP_CMD     4'd10
`define KMC_UC_RANKMASK   25:24
`define KMC_UC_WAIT       23:0
`define KMC_UC_MRA        15:8
`define KMC_UC_MRD        7:0
`define KMC_UC_TBL_FIRST  4:0
`define KMC_UC_TBL_COUNT  13:8
`define KMC_UC_TRAIN_STEP 3:0
`define KMC_UC_TARGET     5:0
`define KMC_UC_CMD        3:0
`define KMC_UC_RESET_VAL  0

`define KMC_MRWTBL_DEPTH  32
`define KMC_MRW_POINTS    2
`define KMC_MRW_VALID     31

`define KMC_MRW_RANKMASK  25:24

// Register offsets (byte address on APB)
`define KMC_APB_ADDR_W    12
`define KMC_REG_ID        12'h000
`define KMC_REG_CTRL      12'h004
`define KMC_REG_STATUS    12'h008
`define KMC_REG_COMMIT    12'h00C
`define KMC_REG_IRQ_STATUS 12'h010
`define KMC_REG_IRQ_ENABLE 12'h014
`define KMC_REG_MRR_RESULT 12'h018
`define KMC_REG_UC_ENTRY  12'h01C
`define KMC_REG_TRAIN_TIMEOUT 12'h020
`define KMC_REG_MAP0      12'h040
`define KMC_REG_QOS0      12'h060
`define KMC_REG_SCHED0    12'h080
`define KMC_REG_SCHED1    12'h084
`define KMC_REG_REF0      12'h088
`define KMC_REG_REF1      12'h08C
`define KMC_REG_PWR0      12'h090
`define KMC_REG_PWR1      12'h094
`define KMC_REG_SWITCH_CTRL 12'h098
`define KMC_REG_SWITCH_STATUS 12'h09C
`define KMC_REG_ECC_CTRL  12'h0A0
`define KMC_REG_ECC_ERR_ADDR 12'h0A4
`define KMC_REG_ECC_ERR_INFO 12'h0A8
`define KMC_REG_ECC_SCRUB0 12'h0AC
`define KMC_REG_ECC_SCRUB1 12'h0B0
`define KMC_REG_REF_ERR   12'h0B4
`define KMC_REG_CNT0      12'h0C0
`define KMC_REG_TSET0     12'h100
`define KMC_REG_TSET1     12'h140
`define KMC_REG_UCODE     12'h200
`define KMC_REG_MRWTBL0   12'h300
`define KMC_REG_MRWTBL1   12'h380

`define KMC_ID_VALUE      32'h4B4D_4301

// POWER AND SWITCH SEQUENCER
`define KMC_UC_ENTRY_W    32
`define KMC_UC_ENTRY_PRE  13:8
`define KMC_UC_ENTRY_POST 21:16
`define KMC_UC_ENTRY_TRAIN 29:24
`define KMC_POINT_W       2
`define KMC_XSR_W         12
`define KMC_IDLE_W        16
`define KMC_SWITCH_COST_W 16

// ECC CACHE AND SCRUBBER
// Line of a request, {rank, bank, row, line column}
`define KMC_LINE_W        28
`define KMC_LINE_LCOL     4:0
`define KMC_LINE_ROW      22:5
`define KMC_LINE_BANK     26:23
`define KMC_LINE_RANK     27
// Line column bits that pick a data line inside its check-byte line, and
// the bits above them, which name the check-byte line of the row
`define KMC_ECC_SUB_W     3
`define KMC_ECC_SUB       2:0
`define KMC_ECC_GROUP_W   2
`define KMC_ECC_GROUP     4:3
`define KMC_ECC_TAG_W     25
`define KMC_ECC_WORDS     8
`define KMC_ECC_CHECK_W   64
`define KMC_ECC_INTERVAL_W 24
`define KMC_INT_KIND_W    2

// APB REGISTER FILE
`define KMC_APB_DATA_W    32
`define KMC_APB_STRB_W    4
`define KMC_IRQ_W         7
`define KMC_CNT_INDEX_W   5
`define KMC_CHANNEL_W     2
`define KMC_TIMEOUT_W     24
`define KMC_MRR_RESULT_W  16
`define KMC_MAP_INDEX_W   3
`define KMC_TSET_WORD_W   4

`endif
