`ifndef ALK_TIME_VH
`define ALK_TIME_VH

`define ALK_TM_NS_PER_SEC   32'd1000000000
`define ALK_TM_GEN_W        2
`define ALK_TM_PERIOD_W     8
`define ALK_TM_TRIM_W       32
`define ALK_TM_ADJ_W        28

// mark, replica to loop: replica time at the marked cycle
`define ALK_TM_MARK_FRAC    15:0
`define ALK_TM_MARK_NS      47:16
`define ALK_TM_MARK_SEC     95:48
`define ALK_TM_MARK_PERIOD  103:96
`define ALK_TM_MARK_GEN     105:104
`define ALK_TM_MARK_EPOCH   109:106
`define ALK_TM_MARK_W       110

// correction, loop to replica
`define ALK_TM_CORR_NOM     39:0
`define ALK_TM_CORR_TRIM    71:40
`define ALK_TM_CORR_ADJ     99:72
`define ALK_TM_CORR_LOAD    100
`define ALK_TM_CORR_VALUE   212:101
`define ALK_TM_CORR_PERIOD  220:213
`define ALK_TM_CORR_GEN     222:221
`define ALK_TM_CORR_FLAT    286:223
`define ALK_TM_CORR_EPOCH   290:287
`define ALK_TM_CORR_W       291

// pending step, core to replica
`define ALK_TM_STEP_AT      63:0
`define ALK_TM_STEP_OFFSET  127:64
`define ALK_TM_STEP_SEC     175:128
`define ALK_TM_STEP_NS      205:176
`define ALK_TM_STEP_EPOCH   209:206
`define ALK_TM_STEP_PENDING 210
`define ALK_TM_STEP_W       211

// a replica is not loaded from a sample taken this close before a pending step
`define ALK_TM_STEP_NEAR_NS 2048

`endif
