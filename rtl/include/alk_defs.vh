`ifndef ALK_DEFS_VH
`define ALK_DEFS_VH

// sizes
`define ALK_MAX_PORTS       16
`define ALK_PORT_W          4
`define ALK_NUM_CLASSES     8
`define ALK_CLASS_W         3
`define ALK_DATA_W          64
`define ALK_KEEP_W          8
`define ALK_CELL_BYTES      64
`define ALK_CELL_BEATS      8
`define ALK_SLOT_W          3
// a received length saturates at all ones, and a forwarded frame fits ALK_LEN_W
`define ALK_LEN_W           11
`define ALK_RX_LEN_W        16
`define ALK_MAX_FRAME       2000
`define ALK_MIN_FRAME       64
`define ALK_FRAME_CELLS_MAX 32

// pipeline latencies in core cycles
`define ALK_L_IBUF          8
`define ALK_L_XBAR          1
`define ALK_L_OBUF_READY    3
`define ALK_L_ELIG          2

// time: {seconds[47:0], nanoseconds[31:0]}, fraction carried apart
`define ALK_SEC_W           48
`define ALK_NS_W            32
`define ALK_FRAC_W          32
`define ALK_TIME_W          80
`define ALK_TIME_FULL_W     112
`define ALK_INCR_W          40

// rx tuser bits
`define ALK_RX_TUSER_W      2
`define ALK_RX_TUSER_ERR    0
`define ALK_RX_TUSER_EXP    1

// header request, port_rx to fdb
`define ALK_HDR_DA          47:0
`define ALK_HDR_SA          95:48
`define ALK_HDR_VID         107:96
`define ALK_HDR_PCP         110:108
`define ALK_HDR_DEI         111
`define ALK_HDR_TAGGED      112
`define ALK_HDR_ETYPE       128:113
`define ALK_HDR_EXPRESS     129
`define ALK_HDR_SHORT       130
`define ALK_HDR_TS          210:131
`define ALK_HDR_TSNS        274:211
`define ALK_HDR_EPOCH       278:275
`define ALK_HDR_W           279

// lookup result, fdb to psfp
`define ALK_RES_PORT        3:0
`define ALK_RES_DROP        4
`define ALK_RES_REASON      8:5
`define ALK_RES_MASK        24:9
`define ALK_RES_LEARN       25
`define ALK_RES_DA          73:26
`define ALK_RES_SA          121:74
`define ALK_RES_VID         133:122
`define ALK_RES_PCP         136:134
`define ALK_RES_DEI         137
`define ALK_RES_EXPRESS     138
`define ALK_RES_TS          218:139
`define ALK_RES_TSNS        282:219
`define ALK_RES_EPOCH       286:283
`define ALK_RES_W           287

// tail report, port_rx to psfp
`define ALK_TAIL_LEN        15:0
`define ALK_TAIL_ERR        16
`define ALK_TAIL_RUNT       17
`define ALK_TAIL_LONG       18
`define ALK_TAIL_PTP        19
`define ALK_TAIL_MSGTYPE    23:20
`define ALK_TAIL_SEQID      39:24
`define ALK_TAIL_W          40

// learn request, psfp to fdb
`define ALK_LEARN_MAC       47:0
`define ALK_LEARN_VID       59:48
`define ALK_LEARN_PORT      63:60
`define ALK_LEARN_W         64

// verdict, psfp to ibuf
`define ALK_VER_DROP        0
`define ALK_VER_REASON      4:1
`define ALK_VER_MASK        20:5
`define ALK_VER_CLASS       23:21
`define ALK_VER_DE          24
`define ALK_VER_PTP         25
`define ALK_VER_LEN         41:26
`define ALK_VER_W           42

// drop reasons
`define ALK_REASON_W        4
`define ALK_DROP_NONE       4'd0
`define ALK_DROP_RX_ERR     4'd1
`define ALK_DROP_RUNT       4'd2
`define ALK_DROP_TOO_LONG   4'd3
`define ALK_DROP_VLAN_UNK   4'd4
`define ALK_DROP_NOT_MEMBER 4'd5
`define ALK_DROP_EMPTY_MASK 4'd6
`define ALK_DROP_SDU        4'd7
`define ALK_DROP_BLOCKED    4'd8
`define ALK_DROP_GATE       4'd9
`define ALK_DROP_RED        4'd10
`define ALK_NUM_REASONS     16

// cell header, first beat of every cell
`define ALK_CH_FIRST        0
`define ALK_CH_LAST         1
`define ALK_CH_SRC          5:2
`define ALK_CH_CLASS        8:6
`define ALK_CH_LEN          19:9
`define ALK_CH_PTP          20
`define ALK_CH_DE           21
`define ALK_CH_W            32

// egress stream sideband, obuf to port_tx
`define ALK_TXU_CLASS       2:0
`define ALK_TXU_PTP         3
`define ALK_TXU_FIRST       4
`define ALK_TXU_W           5

// tx channels
`define ALK_CH_EXPRESS      1'b0
`define ALK_CH_PREEMPT      1'b1

// time stamp record
`define ALK_TSREC_TIME      79:0
`define ALK_TSREC_MSGTYPE   83:80
`define ALK_TSREC_SEQID     99:84
`define ALK_TSREC_W         100

// MAC-domain configuration bundle, per port
`define ALK_MACCFG_PREEMPT_EN   0
`define ALK_MACCFG_PREEMPT_MASK 8:1
`define ALK_MACCFG_TX_EN        9
`define ALK_MACCFG_DELIVERED    31
`define ALK_MACCFG_W            32

// table access
`define ALK_TBL_ID_W        4
`define ALK_TBL_MAC         4'd0
`define ALK_TBL_VLAN        4'd1
`define ALK_TBL_STREAM_ID   4'd2
`define ALK_TBL_FILTER      4'd3
`define ALK_TBL_SGATE       4'd4
`define ALK_TBL_METER       4'd5
`define ALK_TBL_RESV        4'd6
`define ALK_TBL_GCL         4'd7
`define ALK_TBL_SGATE_PARAM 4'd8
`define ALK_TBL_OP_W        3
`define ALK_TBL_OP_READ     3'd0
`define ALK_TBL_OP_WRITE    3'd1
`define ALK_TBL_OP_LOOKUP   3'd2
`define ALK_TBL_OP_INSERT   3'd3
`define ALK_TBL_OP_DELETE   3'd4
`define ALK_TBL_INDEX_W     16
`define ALK_TBL_DATA_W      128
`define ALK_TBL_ST_W        2
`define ALK_TBL_ST_OK       2'd0
`define ALK_TBL_ST_NOTFOUND 2'd1
`define ALK_TBL_ST_FULL     2'd2
`define ALK_TBL_ST_REFUSED  2'd3

// MAC table entry in table data
`define ALK_MACE_MAC        47:0
`define ALK_MACE_VID        59:48
`define ALK_MACE_MASK       75:60
`define ALK_MACE_STATIC     76
`define ALK_MACE_VALID      77
`define ALK_MACE_ACTIVE     78

// VLAN table entry
`define ALK_VLANE_MEMBERS   15:0
`define ALK_VLANE_LEARN     16
`define ALK_VLANE_VALID     17

// stream identification entry
`define ALK_SIDE_DA         47:0
`define ALK_SIDE_VID        59:48
`define ALK_SIDE_HANDLE     69:60
`define ALK_SIDE_VALID      70

// stream filter entry
`define ALK_SFE_VALID       0
`define ALK_SFE_PRIO_EN     1
`define ALK_SFE_PRIO        4:2
`define ALK_SFE_GATE_EN     5
`define ALK_SFE_GATE        13:6
`define ALK_SFE_METER_EN    14
`define ALK_SFE_METER       22:15
`define ALK_SFE_SDU         33:23
`define ALK_SFE_BLOCK_EN    34
`define ALK_SFE_BLOCKED     35

// schedule time: nanoseconds since the PTP epoch, the form every schedule engine works in
`define ALK_STIME_W         64
`define ALK_EPOCH_W         4
`define ALK_CYCLE_W         32
`define ALK_STEP_LEAD_NS    32768
`define ALK_COMMIT_LEAD_NS  32768
`define ALK_CALC_LATENCY    40

// schedule index: commit mask bit, calculator client and status block
`define ALK_SCH_RESV        0
`define ALK_SCH_SGATE       1
`define ALK_SCH_GCL0        2
`define ALK_SCH_ADMCTRL_W   9
`define ALK_SCH_GATE_STATES 7:0
`define ALK_SCH_ENABLE      8

// reservation window, table 6
`define ALK_RSV_DURATION    31:0
`define ALK_RSV_CLASSES     39:32
`define ALK_RSV_PAIR_LSB    40
`define ALK_RSV_PAIR_W      5
`define ALK_RSV_MIN_NS      32
`define ALK_RSV_WINDOWS     1024

// gate control list entry, table 7, index port*256 + entry
`define ALK_GCE_STATES      7:0
`define ALK_GCE_OP          9:8
`define ALK_GCE_INTERVAL    63:32
`define ALK_GCE_W           64
`define ALK_GCE_ENTRIES     256
`define ALK_GCE_MIN_NS      128
`define ALK_GOP_SET         2'd0
`define ALK_GOP_HOLD        2'd1
`define ALK_GOP_RELEASE     2'd2

// gate event, tsel walker to launcher
`define ALK_GEV_TIME        63:0
`define ALK_GEV_STATES      71:64
`define ALK_GEV_OP          73:72
`define ALK_GEV_EPOCH       77:74
`define ALK_GEV_NOW         78
`define ALK_GEV_W           79

// transmission selection configuration words per port, csr to tsel
`define ALK_TSEL_CFG_WORDS  12

// per-stream statistics, psfp to csr, one record per frame that matched a filter
`define ALK_PST_FILTER      9:0
`define ALK_PST_PASS        10
`define ALK_PST_SDU_PASS    11
`define ALK_PST_RED         12
`define ALK_PST_METER       20:13
`define ALK_PST_METER_EN    21
`define ALK_PST_COLOR       23:22
`define ALK_PST_W           24
`define ALK_COLOR_GREEN     2'd0
`define ALK_COLOR_YELLOW    2'd1
`define ALK_COLOR_RED       2'd2

`endif
