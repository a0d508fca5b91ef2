`ifndef ALK_TSEL_VH
`define ALK_TSEL_VH

// configuration words of one port, cfg_tsel[12*32]
`define ALK_TS_CFG_WORDS       `ALK_TSEL_CFG_WORDS
`define ALK_TS_CTRL_WORD       0
`define ALK_TS_CTRL_GUARD_SKIP 0
`define ALK_TS_ADV_WORD        1
`define ALK_TS_ADV_HOLD        15:0
`define ALK_TS_ADV_RELEASE     31:16
`define ALK_TS_CBS_WORD0       2
`define ALK_TS_CBS_WORDS       5
`define ALK_TS_CBS_ENABLE      0
`define ALK_TS_CBS_CLASS       6:4
`define ALK_TS_SLOPE_W         24
`define ALK_TS_CREDIT_W        20

// configuration bundle into the MAC domain
`define ALK_TS_MC_GUARD_SKIP   0
`define ALK_TS_MC_HOLD_ADV     16:1
`define ALK_TS_MC_RELEASE_ADV  32:17
`define ALK_TS_MC_CBS_LSB      33
`define ALK_TS_MC_CBS_W        92
`define ALK_TS_MC_DELIVERED    217
`define ALK_TS_MC_W            218

// one shaper inside the bundle, from ALK_TS_MC_CBS_LSB + s*ALK_TS_MC_CBS_W
`define ALK_TS_SH_ENABLE       0
`define ALK_TS_SH_CLASS        3:1
`define ALK_TS_SH_IDLE         27:4
`define ALK_TS_SH_SEND         51:28
`define ALK_TS_SH_HI           71:52
`define ALK_TS_SH_LO           91:72

// status word, tsel_status
`define ALK_TS_ST_GATES        7:0
`define ALK_TS_ST_HOLD         8
`define ALK_TS_ST_READY        9
`define ALK_TS_ST_CREDIT_NEG   11:10
`define ALK_TS_ST_EPOCH        15:12
`define ALK_TS_ST_FLUSHES      23:16
`define ALK_TS_ST_EVENTS       28:24
`define ALK_TS_ST_FORCED       31:29
`define ALK_TS_ST_W            32

// launcher timing
`define ALK_TS_WINDOW          17
`define ALK_TS_WINDOW_W        5
// gate states take effect two MAC cycles ahead of the wire: 12.8 ns of pipeline plus 3.2 ns
`define ALK_TS_GATE_LEAD_NS    16
// tx_hold is registered once: 6.4 ns plus 3.2 ns, rounded down to whole ns
`define ALK_TS_HOLD_LEAD_NS    9
// a frame must end this far ahead of its close in 1/5 ns: 11 ns of lead and replica rounding
`define ALK_TS_GUARD_FIFTHS    55
`define ALK_TS_PREFETCH_NS     256
// the first beats of a fetched frame reach the channel 8 to 10 MAC cycles after the fetch
`define ALK_TS_FETCH_LEAD      16
// a MAC control frame occupies the line as a 64-byte frame
`define ALK_TS_CONTROL_CYCLES  12
`define ALK_TS_CONTROL_W       7
`define ALK_TS_DURATION_W      9
`define ALK_TS_NEED_W          15
`define ALK_TS_ELAPSED_W       5
`define ALK_TS_TIME_SAT_W      14
`define ALK_TS_READY_QUIET     8

// pause request release
`define ALK_TS_PFC_HOLD        24
`define ALK_TS_FORCED_AGE      150
`define ALK_TS_AGE_W           8
// the control frame's span in the opening test: A + 14 cycles and 12.2 ns, in 1/5 ns
`define ALK_TS_CONTROL_SPAN    14
`define ALK_TS_CONTROL_FIFTHS  61
// a preemptable frame in a hold is cut after its shortest fragment
`define ALK_TS_FRAGMENT_CYCLES 11

`endif
