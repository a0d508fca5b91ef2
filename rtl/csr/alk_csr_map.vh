`ifndef ALK_CSR_MAP_VH
`define ALK_CSR_MAP_VH

// global registers
`define ALK_CSR_ID              16'h0000
`define ALK_CSR_VERSION         16'h0004
`define ALK_CSR_CTRL            16'h0008
`define ALK_CSR_SCRATCH         16'h000C
`define ALK_CSR_AGE_PERIOD      16'h0010
`define ALK_CSR_MGMT_MASK       16'h0014
`define ALK_CSR_LOSSLESS_MASK   16'h0018
`define ALK_CSR_IBUF_SHARED     16'h001C
`define ALK_CSR_IRQ_STATUS      16'h0020
`define ALK_CSR_IRQ_ENABLE      16'h0024
`define ALK_CSR_TS_PENDING      16'h0028
`define ALK_CSR_TS_PENDING_EN   16'h002C
`define ALK_CSR_TS_OVERFLOW     16'h0030
`define ALK_CSR_TS_OVERFLOW_EN  16'h0034
`define ALK_CSR_COUNTER_CTRL    16'h0038

// time
`define ALK_CSR_TIME_INCR_FRAC  16'h0040
`define ALK_CSR_TIME_INCR_NS    16'h0044
`define ALK_CSR_TIME_SET_FRAC   16'h0048
`define ALK_CSR_TIME_SET_NS     16'h004C
`define ALK_CSR_TIME_SET_SEC_LO 16'h0050
`define ALK_CSR_TIME_SET_SEC_HI 16'h0054
`define ALK_CSR_TIME_CTRL       16'h0058
`define ALK_CSR_TIME_NOW_NS     16'h0060
`define ALK_CSR_TIME_NOW_SEC_LO 16'h0064
`define ALK_CSR_TIME_NOW_SEC_HI 16'h0068
`define ALK_CSR_TIME_NOW_FRAC   16'h006C

// time stamp FIFOs: one pop word per port and direction, slot = 2 * port + direction
`define ALK_CSR_TS_NS           16'h0070
`define ALK_CSR_TS_SEC_LO       16'h0074
`define ALK_CSR_TS_SEC_HI       16'h0078
`define ALK_CSR_TS_POP_BASE     16'h0080

// per port, 0x20 apart
`define ALK_CSR_PORT_BASE       16'h0100
`define ALK_CSR_PORT_STRIDE     16'h0020
`define ALK_CSR_PORT_VLAN       5'h00
`define ALK_CSR_PORT_MAX_LEN    5'h04
`define ALK_CSR_PORT_PCP_MAP    5'h08
`define ALK_CSR_PORT_MAC_CFG    5'h0C
`define ALK_CSR_PORT_STATUS     5'h10

// per class, 0x10 apart, and the obuf minimums 4 apart
`define ALK_CSR_CLASS_BASE      16'h0300
`define ALK_CSR_CLASS_CELLS     4'h0
`define ALK_CSR_CLASS_CELL_PFC  4'h4
`define ALK_CSR_CLASS_DESCS     4'h8
`define ALK_CSR_CLASS_DESC_PFC  4'hC
`define ALK_CSR_OBUF_MIN_BASE   16'h0380

// table access
`define ALK_CSR_TBL_DATA0       16'h0400
`define ALK_CSR_TBL_DATA1       16'h0404
`define ALK_CSR_TBL_DATA2       16'h0408
`define ALK_CSR_TBL_DATA3       16'h040C
`define ALK_CSR_TBL_INDEX       16'h0410
`define ALK_CSR_TBL_CMD         16'h0414
`define ALK_CSR_TBL_STATUS      16'h0418

// schedule control
`define ALK_CSR_COMMIT_MASK     16'h0500
`define ALK_CSR_COMMIT_CTRL     16'h0504
`define ALK_CSR_COMMIT_STATUS   16'h0508
`define ALK_CSR_COMMIT_TIME_LO  16'h050C
`define ALK_CSR_COMMIT_TIME_HI  16'h0510
`define ALK_CSR_STEP_OFFSET_LO  16'h0520
`define ALK_CSR_STEP_OFFSET_HI  16'h0524
`define ALK_CSR_STEP_CTRL       16'h0528
`define ALK_CSR_STEP_STATUS     16'h052C
`define ALK_CSR_STEP_TIME_LO    16'h0530
`define ALK_CSR_STEP_TIME_HI    16'h0534
`define ALK_CSR_SCHED_TIME_LO   16'h0540
`define ALK_CSR_SCHED_TIME_HI   16'h0544
`define ALK_CSR_REPLICA_UNLOCK  16'h0548
`define ALK_CSR_REPLICA_UNLOCK_EN 16'h054C
`define ALK_CSR_REPLICA_LOCKED  16'h0550
`define ALK_CSR_COMMIT_GCL_LSB  16

// schedule blocks, 0x40 apart, block s = 0 reservation table, 1 stream gates, 2+p gate list of port p
`define ALK_CSR_SCH_BASE        16'h4000
`define ALK_CSR_SCH_STRIDE      16'h0040
`define ALK_CSR_SCH_ADMIN_BASE_LO 6'h00
`define ALK_CSR_SCH_ADMIN_BASE_HI 6'h04
`define ALK_CSR_SCH_ADMIN_CYCLE 6'h08
`define ALK_CSR_SCH_ADMIN_EXT   6'h0C
`define ALK_CSR_SCH_ADMIN_LEN   6'h10
`define ALK_CSR_SCH_ADMIN_CTRL  6'h14
`define ALK_CSR_SCH_OPER_BASE_LO 6'h20
`define ALK_CSR_SCH_OPER_BASE_HI 6'h24
`define ALK_CSR_SCH_OPER_CYCLE  6'h28
`define ALK_CSR_SCH_OPER_EXT    6'h2C
`define ALK_CSR_SCH_OPER_LEN    6'h30
`define ALK_CSR_SCH_CHANGE_LO   6'h34
`define ALK_CSR_SCH_CHANGE_HI   6'h38
`define ALK_CSR_SCH_STATUS      6'h3C

// transmission selection words per port, 0x40 apart
`define ALK_CSR_TSEL_BASE       16'h4800
`define ALK_CSR_TSEL_STRIDE     16'h0040
`define ALK_CSR_TSEL_WORDS      `ALK_TSEL_CFG_WORDS
`define ALK_CSR_TSEL_STATUS     6'h30

// counters, per port 0x80 apart, then the fdb ones, then the window onto every counter
`define ALK_CSR_CNT_BASE        16'h1000
`define ALK_CSR_CNT_STRIDE      16'h0080
`define ALK_CSR_CNT_GLOBAL      16'h1800
`define ALK_CSR_CNT_SEL         16'h2000
`define ALK_CSR_CNT_LO          16'h2004
`define ALK_CSR_CNT_HI          16'h2008
`define ALK_CSR_CNT_STATUS      16'h200C
`define ALK_CSR_CNT_SEL_INDEX   9:0
`define ALK_CSR_CNT_SEL_COUNTER 20:16
`define ALK_CSR_CNT_SEL_GROUP   26:24
`define ALK_CSR_CNT_SEL_MASK    32'h071F_03FF

// counter groups and the counters within them; a per-port slot is also its word in the direct window
`define ALK_CNT_GROUP_PORT      3'd0
`define ALK_CNT_GROUP_CLASS     3'd1
`define ALK_CNT_GROUP_STREAM    3'd2
`define ALK_CNT_GROUP_METER     3'd3
`define ALK_CNT_GROUP_GLOBAL    3'd4
`define ALK_CNT_RX_FRAMES       0
`define ALK_CNT_TX_FRAMES       1
`define ALK_CNT_IBUF_DROPS      2
`define ALK_CNT_OBUF_DISCARDS   3
`define ALK_CNT_RX_OCTETS       4
`define ALK_CNT_TX_OCTETS       5
`define ALK_CNT_DROP_FRAMES     6
`define ALK_CNT_DROP_OCTETS     7
`define ALK_CNT_PFC             8
`define ALK_CNT_PAUSE           9
`define ALK_CNT_PFC_FORCED      10
`define ALK_CNT_PORT_NAMED      11
`define ALK_CNT_REASON          16
`define ALK_CNT_CLASS_TX        0
`define ALK_CNT_CLASS_IBUF      1
`define ALK_CNT_CLASS_OBUF      2
`define ALK_CNT_CLASS_HOLD      3
`define ALK_CNT_CLASS_COUNTERS  4
`define ALK_CNT_STREAMS         1024
`define ALK_CNT_STREAM_COUNTERS 6
`define ALK_CNT_METERS          256
`define ALK_CNT_METER_COUNTERS  3

// register image: 32 global words, 8 per port, 40 per class block, 8 for the table engine, 4 for
// the counter window, zero above
`define ALK_CSR_IMG_GLOBAL      8'd0
`define ALK_CSR_IMG_PORT        8'd32
`define ALK_CSR_IMG_CLASS       8'd160
`define ALK_CSR_IMG_TBL         8'd200
`define ALK_CSR_IMG_CNT         8'd208
`define ALK_CSR_IMG_ZERO        8'd212
`define ALK_CSR_IMG_WORDS       256

// interrupt status bits
`define ALK_CSR_IRQ_TS_PENDING  0
`define ALK_CSR_IRQ_TS_OVERFLOW 1
`define ALK_CSR_IRQ_TBL_DONE    2
`define ALK_CSR_IRQ_TBL_REFUSED 3
`define ALK_CSR_IRQ_COMMIT_DONE 4
`define ALK_CSR_IRQ_COMMIT_REFUSED 5
`define ALK_CSR_IRQ_CHANGE_ERROR 6
`define ALK_CSR_IRQ_STEP_APPLIED 7
`define ALK_CSR_IRQ_STEP_REFUSED 8
`define ALK_CSR_IRQ_REPLICA     9
`define ALK_CSR_IRQ_BLOCKED     10
`define ALK_CSR_IRQ_LEARN_DROP  11
`define ALK_CSR_IRQ_PPS         12
`define ALK_CSR_IRQ_PFC_FORCED  13
`define ALK_CSR_IRQ_W           14

// reset values
`define ALK_CSR_ID_VALUE        32'h414C_4B54
`define ALK_CSR_RST_AGE_PERIOD  32'h04A8_1800
`define ALK_CSR_RST_PCP_MAP     24'hFAC688
`define ALK_CSR_RST_MAC_CFG     32'h0000_0200
`define ALK_CSR_RST_INCR        40'h01_E000_0000

`endif
