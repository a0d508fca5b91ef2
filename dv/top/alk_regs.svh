// register offsets and fields, by the names of the C header
localparam bit [15:0] ALK_REG_ID = 16'h0000;
localparam bit [15:0] ALK_REG_VERSION = 16'h0004;
localparam bit [15:0] ALK_REG_CTRL = 16'h0008;
localparam bit [15:0] ALK_REG_SCRATCH = 16'h000C;
localparam bit [15:0] ALK_REG_AGE_PERIOD = 16'h0010;
localparam bit [15:0] ALK_REG_MGMT_MASK = 16'h0014;
localparam bit [15:0] ALK_REG_LOSSLESS_MASK = 16'h0018;
localparam bit [15:0] ALK_REG_IBUF_SHARED = 16'h001C;
localparam bit [15:0] ALK_REG_IRQ_STATUS = 16'h0020;
localparam bit [15:0] ALK_REG_IRQ_ENABLE = 16'h0024;
localparam bit [15:0] ALK_REG_TS_PENDING = 16'h0028;
localparam bit [15:0] ALK_REG_TS_PENDING_EN = 16'h002C;
localparam bit [15:0] ALK_REG_TS_OVERFLOW = 16'h0030;
localparam bit [15:0] ALK_REG_TS_OVERFLOW_EN = 16'h0034;
localparam bit [15:0] ALK_REG_COUNTER_CTRL = 16'h0038;

localparam bit [15:0] ALK_REG_TIME_INCR_FRAC = 16'h0040;
localparam bit [15:0] ALK_REG_TIME_INCR_NS = 16'h0044;
localparam bit [15:0] ALK_REG_TIME_SET_FRAC = 16'h0048;
localparam bit [15:0] ALK_REG_TIME_SET_NS = 16'h004C;
localparam bit [15:0] ALK_REG_TIME_SET_SEC_LO = 16'h0050;
localparam bit [15:0] ALK_REG_TIME_SET_SEC_HI = 16'h0054;
localparam bit [15:0] ALK_REG_TIME_CTRL = 16'h0058;
localparam bit [15:0] ALK_REG_TIME_NOW_NS = 16'h0060;
localparam bit [15:0] ALK_REG_TIME_NOW_SEC_LO = 16'h0064;
localparam bit [15:0] ALK_REG_TIME_NOW_SEC_HI = 16'h0068;
localparam bit [15:0] ALK_REG_TIME_NOW_FRAC = 16'h006C;

localparam bit [15:0] ALK_REG_TS_NS = 16'h0070;
localparam bit [15:0] ALK_REG_TS_SEC_LO = 16'h0074;
localparam bit [15:0] ALK_REG_TS_SEC_HI = 16'h0078;
localparam bit [15:0] ALK_REG_TS_POP = 16'h0080;

localparam bit [15:0] ALK_REG_PORT_BASE = 16'h0100;
localparam bit [15:0] ALK_REG_PORT_STRIDE = 16'h0020;
localparam bit [15:0] ALK_REG_PORT_VLAN = 16'h0000;
localparam bit [15:0] ALK_REG_PORT_MAX_LEN = 16'h0004;
localparam bit [15:0] ALK_REG_PORT_PCP_MAP = 16'h0008;
localparam bit [15:0] ALK_REG_PORT_MAC_CFG = 16'h000C;
localparam bit [15:0] ALK_REG_PORT_STATUS = 16'h0010;

localparam bit [15:0] ALK_REG_CLASS_CELLS = 16'h0300;
localparam bit [15:0] ALK_REG_CLASS_CELL_PFC = 16'h0304;
localparam bit [15:0] ALK_REG_CLASS_DESCS = 16'h0308;
localparam bit [15:0] ALK_REG_CLASS_DESC_PFC = 16'h030C;
localparam bit [15:0] ALK_REG_CLASS_STRIDE = 16'h0010;
localparam bit [15:0] ALK_REG_OBUF_MIN = 16'h0380;

localparam bit [15:0] ALK_REG_TBL_DATA0 = 16'h0400;
localparam bit [15:0] ALK_REG_TBL_INDEX = 16'h0410;
localparam bit [15:0] ALK_REG_TBL_CMD = 16'h0414;
localparam bit [15:0] ALK_REG_TBL_STATUS = 16'h0418;

localparam bit [15:0] ALK_REG_CNT_BASE = 16'h1000;
localparam bit [15:0] ALK_REG_CNT_STRIDE = 16'h0080;
localparam bit [15:0] ALK_REG_CNT_RX_FRAMES = 16'h0000;
localparam bit [15:0] ALK_REG_CNT_TX_FRAMES = 16'h0004;
localparam bit [15:0] ALK_REG_CNT_IBUF_DROPS = 16'h0008;
localparam bit [15:0] ALK_REG_CNT_OBUF_DISCARDS = 16'h000C;
localparam bit [15:0] ALK_REG_CNT_DROP = 16'h0040;
localparam bit [15:0] ALK_REG_CNT_LEARN = 16'h1800;
localparam bit [15:0] ALK_REG_CNT_LEARN_DROPS = 16'h1804;
localparam bit [15:0] ALK_REG_CNT_AGE = 16'h1808;

localparam bit [31:0] ALK_ID_VALUE = 32'h414C4B54;

localparam int ALK_TBL_STATUS_BUSY = 0;
localparam int ALK_TBL_STATUS_DONE = 1;
