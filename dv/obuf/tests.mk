TESTS += obuf_random
obuf_random_FILES := dv/obuf/tb_obuf.f
obuf_random_TOP   := tb_obuf
obuf_random_SEED  := 31
obuf_random_ARGS  := +test=random

TESTS += obuf_small
obuf_small_FILES := dv/obuf/tb_obuf.f
obuf_small_TOP   := tb_obuf
obuf_small_SEED  := 32
obuf_small_ARGS  := +test=small

TESTS += obuf_limits
obuf_limits_FILES := dv/obuf/tb_obuf.f
obuf_limits_TOP   := tb_obuf
obuf_limits_SEED  := 33
obuf_limits_ARGS  := +test=limits

TESTS += obuf_reset
obuf_reset_FILES := dv/obuf/tb_obuf.f
obuf_reset_TOP   := tb_obuf
obuf_reset_SEED  := 34
obuf_reset_ARGS  := +test=reset

TESTS += obuf_random4
obuf_random4_FILES := dv/obuf/tb_obuf.f
obuf_random4_TOP   := tb_obuf4
obuf_random4_SEED  := 35
obuf_random4_ARGS  := +test=random

TESTS += obuf_random_init
obuf_random_init_FILES := dv/obuf/tb_obuf.f
obuf_random_init_TOP   := tb_obuf
obuf_random_init_SEED  := 36
obuf_random_init_ARGS  := +test=reset
obuf_random_init_RANDOM_INIT := alk_obuf

TESTS += obuf_noshared
obuf_noshared_FILES := dv/obuf/tb_obuf.f
obuf_noshared_TOP   := tb_obuf
obuf_noshared_SEED  := 37
obuf_noshared_ARGS  := +test=noshared

TESTS += obuf_drain
obuf_drain_FILES := dv/obuf/tb_obuf.f
obuf_drain_TOP   := tb_obuf
obuf_drain_SEED  := 38
obuf_drain_ARGS  := +test=drain

TESTS += obuf_init
obuf_init_FILES := dv/obuf/tb_obuf.f
obuf_init_TOP   := tb_obuf
obuf_init_SEED  := 39
obuf_init_ARGS  := +test=init
obuf_init_RANDOM_INIT := alk_obuf

TESTS += obuf_reset_full
obuf_reset_full_FILES := dv/obuf/tb_obuf.f
obuf_reset_full_TOP   := tb_obuf
obuf_reset_full_SEED  := 40
obuf_reset_full_ARGS  := +test=reset_full

TESTS += obuf_flush
obuf_flush_FILES := dv/obuf/tb_obuf.f
obuf_flush_TOP   := tb_obuf
obuf_flush_SEED  := 41
obuf_flush_ARGS  := +test=flush

TESTS += obuf_reset_burst
obuf_reset_burst_FILES := dv/obuf/tb_obuf.f
obuf_reset_burst_TOP   := tb_obuf
obuf_reset_burst_SEED  := 42
obuf_reset_burst_ARGS  := +test=reset_burst
