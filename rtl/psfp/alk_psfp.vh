`ifndef ALK_PSFP_VH
`define ALK_PSFP_VH

// sizes
`define ALK_SG_GATES        256
`define ALK_SG_GATE_W       8
`define ALK_SG_POOL         2048
`define ALK_SG_POOL_W       11
`define ALK_SG_LEN_W        12
`define ALK_SG_MIN_NS       2000
`define ALK_SG_SLOTS        8
`define ALK_SG_SLOT_W       3
`define ALK_SG_SEQ_W        8
`define ALK_SG_LOOKAHEAD_NS 4096
`define ALK_SG_STEP_W       179
`define ALK_SG_SUM_W        44
`define ALK_MTR_METERS      256
`define ALK_MTR_W           8
`define ALK_MTR_DEPTH       12

// stream gate list entry, table 4, index 0 to 2047
`define ALK_SGE_OPEN        0
`define ALK_SGE_IPV         3:1
`define ALK_SGE_IPV_EN      4
`define ALK_SGE_INTERVAL    63:32
`define ALK_SGE_OCTET_MAX   95:64
`define ALK_SGE_W           96

// stream gate parameters, table 8, word 0 at index 2*g
`define ALK_SGP_BASE        63:0
`define ALK_SGP_CYCLE       95:64
`define ALK_SGP_EXT         127:96

// stream gate parameters, table 8, word 1 at index 2*g+1
`define ALK_SGP_START       10:0
`define ALK_SGP_LEN         23:12
`define ALK_SGP_INIT_OPEN   24
`define ALK_SGP_INIT_IPV    27:25
`define ALK_SGP_INIT_IPV_EN 28
`define ALK_SGP_ENABLE      29
`define ALK_SGP_INV_RX_EN   30
`define ALK_SGP_OCTETS_EN   31
`define ALK_SGP_INV_RX      32
`define ALK_SGP_OCTETS      33
`define ALK_SGP_PENDING     34
`define ALK_SGP_OPER        35
`define ALK_SGP_CHANGE      127:64
`define ALK_SGP_CTRL_W      32
`define ALK_SGP_OPER_INDEX  15

// gate state carried to the header side: open, IPV, IPV enable, octet maximum, sequence
`define ALK_SGS_OPEN        0
`define ALK_SGS_IPV         3:1
`define ALK_SGS_IPV_EN      4
`define ALK_SGS_OCTET_MAX   36:5
`define ALK_SGS_SEQ         44:37
`define ALK_SGS_W           45

// meter configuration, table 5, index m
`define ALK_MTE_CIR         31:0
`define ALK_MTE_EIR         63:32
`define ALK_MTE_CBS         87:64
`define ALK_MTE_EBS         111:88
`define ALK_MTE_CF          112
`define ALK_MTE_COLOR_AWARE 113
`define ALK_MTE_DROP_YELLOW 114
`define ALK_MTE_MAFR_EN     115
`define ALK_MTE_MAFR        116
`define ALK_MTE_VALID       117
`define ALK_MTE_W           118

// meter state, table 5, index 256+m, read only
`define ALK_MTS_COMMITTED   31:0
`define ALK_MTS_EXCESS      63:32
`define ALK_MTS_LAST        127:64
`define ALK_MTR_STATE_INDEX 8

// rates in 2^-24 bytes per ns, buckets in 1/256 bytes
`define ALK_MTR_RATE_FRAC   24
`define ALK_MTR_TOKEN_FRAC  8

// filter fields and lookup result waiting in the queue of the ingress port
`define ALK_PSQ_HANDLE_W    10
`define ALK_PSQ_DROP        0
`define ALK_PSQ_REASON      1
`define ALK_PSQ_MASK        (`ALK_PSQ_REASON + `ALK_REASON_W)
`define ALK_PSQ_LEARN       (`ALK_PSQ_MASK + 16)
`define ALK_PSQ_SA          (`ALK_PSQ_LEARN + 1)
`define ALK_PSQ_VID         (`ALK_PSQ_SA + 48)
`define ALK_PSQ_PCP         (`ALK_PSQ_VID + 12)
`define ALK_PSQ_DEI         (`ALK_PSQ_PCP + 3)
`define ALK_PSQ_APPLY       (`ALK_PSQ_DEI + 1)
`define ALK_PSQ_HANDLE      (`ALK_PSQ_APPLY + 1)
`define ALK_PSQ_SDU         (`ALK_PSQ_HANDLE + `ALK_PSQ_HANDLE_W)
`define ALK_PSQ_BLOCK_EN    (`ALK_PSQ_SDU + `ALK_LEN_W)
`define ALK_PSQ_GATE_EN     (`ALK_PSQ_BLOCK_EN + 1)
`define ALK_PSQ_GATE        (`ALK_PSQ_GATE_EN + 1)
`define ALK_PSQ_METER_EN    (`ALK_PSQ_GATE + `ALK_SG_GATE_W)
`define ALK_PSQ_METER       (`ALK_PSQ_METER_EN + 1)
`define ALK_PSQ_STATE       (`ALK_PSQ_METER + `ALK_MTR_W)
`define ALK_PSQ_W           (`ALK_PSQ_STATE + `ALK_SGS_W)

// walk word of a gate: position of its list, cycle plus extension and the state it holds while idle
`define ALK_SGW_RUN         0
`define ALK_SGW_SEEN        1
`define ALK_SGW_IDX         2
`define ALK_SGW_NEXT        14
`define ALK_SGW_END         78
`define ALK_SGW_CYCLE       142
`define ALK_SGW_CE          174
`define ALK_SGW_START       207
`define ALK_SGW_LEN         218
`define ALK_SGW_SEQ         230
`define ALK_SGW_IDLE        238
`define ALK_SGW_W           243

// operational word: base, cycle, extension, start, length, change time
`define ALK_SGO_START       128
`define ALK_SGO_LEN         139
`define ALK_SGO_CHANGE      151
`define ALK_SGO_W           215

// header slot: time, state with sequence, epoch
`define ALK_SGT_W           113

`endif
