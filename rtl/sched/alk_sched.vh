`ifndef ALK_SCHED_VH
`define ALK_SCHED_VH

// reservation walker
`define ALK_SCHED_LOOKAHEAD_NS 10240
`define ALK_SCHED_FIFO_ADDR_W  3
`define ALK_SCHED_INDEX_W      10

// core period as a fraction of a nanosecond, 1.875 ns
`define ALK_SCHED_PERIOD_NUM   15
`define ALK_SCHED_PERIOD_DEN   8

// table index fields
`define ALK_SCHED_TBL_OPER     15
`define ALK_SCHED_TBL_SPARE    14:10

`endif
