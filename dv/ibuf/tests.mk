TESTS += ibuf_random
ibuf_random_FILES := dv/ibuf/tb_ibuf.f
ibuf_random_TOP   := tb_ibuf
ibuf_random_SEED  := 1
ibuf_random_ARGS  := +test=random
ibuf_random_RANDOM_INIT := alk_ibuf

TESTS += ibuf_mcast
ibuf_mcast_FILES := dv/ibuf/tb_ibuf.f
ibuf_mcast_TOP   := tb_ibuf
ibuf_mcast_SEED  := 2
ibuf_mcast_ARGS  := +test=mcast

TESTS += ibuf_hotspot
ibuf_hotspot_FILES := dv/ibuf/tb_ibuf.f
ibuf_hotspot_TOP   := tb_ibuf
ibuf_hotspot_SEED  := 3
ibuf_hotspot_ARGS  := +test=hotspot

TESTS += ibuf_limits
ibuf_limits_FILES := dv/ibuf/tb_ibuf.f
ibuf_limits_TOP   := tb_ibuf
ibuf_limits_SEED  := 4
ibuf_limits_ARGS  := +test=limits

TESTS += ibuf_lossy_flood
ibuf_lossy_flood_FILES := dv/ibuf/tb_ibuf.f
ibuf_lossy_flood_TOP   := tb_ibuf
ibuf_lossy_flood_SEED  := 5
ibuf_lossy_flood_ARGS  := +test=lossy_flood

TESTS += ibuf_pfc_flood
ibuf_pfc_flood_FILES := dv/ibuf/tb_ibuf.f
ibuf_pfc_flood_TOP   := tb_ibuf
ibuf_pfc_flood_SEED  := 6
ibuf_pfc_flood_ARGS  := +test=pfc_flood

TESTS += ibuf_reset
ibuf_reset_FILES := dv/ibuf/tb_ibuf.f
ibuf_reset_TOP   := tb_ibuf
ibuf_reset_SEED  := 7
ibuf_reset_ARGS  := +test=reset
ibuf_reset_RANDOM_INIT := alk_ibuf

TESTS += ibuf_burst
ibuf_burst_FILES := dv/ibuf/tb_ibuf.f
ibuf_burst_TOP   := tb_ibuf
ibuf_burst_SEED  := 8
ibuf_burst_ARGS  := +test=burst
ibuf_burst_RANDOM_INIT := alk_ibuf

TESTS += ibuf_pause
ibuf_pause_FILES := dv/ibuf/tb_ibuf.f
ibuf_pause_TOP   := tb_ibuf
ibuf_pause_SEED  := 9
ibuf_pause_ARGS  := +test=pause

TESTS += ibuf_pfc_hold
ibuf_pfc_hold_FILES := dv/ibuf/tb_ibuf.f
ibuf_pfc_hold_TOP   := tb_ibuf
ibuf_pfc_hold_SEED  := 10
ibuf_pfc_hold_ARGS  := +test=pfc_hold
