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

// counters, per port 0x80 apart, then the global ones
`define ALK_CSR_CNT_BASE        16'h1000
`define ALK_CSR_CNT_STRIDE      16'h0080
`define ALK_CSR_CNT_RX          7'h00
`define ALK_CSR_CNT_TX          7'h04
`define ALK_CSR_CNT_IBUF_DROP   7'h08
`define ALK_CSR_CNT_OBUF_DISC   7'h0C
`define ALK_CSR_CNT_REASON      7'h40
`define ALK_CSR_CNT_GLOBAL      16'h1800

// interrupt status bits
`define ALK_CSR_IRQ_TS_PENDING  0
`define ALK_CSR_IRQ_TS_OVERFLOW 1
`define ALK_CSR_IRQ_TBL_DONE    2
`define ALK_CSR_IRQ_TBL_REFUSED 3

// reset values
`define ALK_CSR_ID_VALUE        32'h414C_4B54
`define ALK_CSR_RST_AGE_PERIOD  32'h04A8_1800
`define ALK_CSR_RST_PCP_MAP     24'hFAC688
`define ALK_CSR_RST_MAC_CFG     32'h0000_0200
`define ALK_CSR_RST_INCR        40'h01_E000_0000

`endif
