SCHED_TB_FILES := dv/sched/tb_sched.f
XBAR_TB_FILES  := dv/sched/tb_xbar.f

TESTS += sched_random
sched_random_FILES := $(SCHED_TB_FILES)
sched_random_TOP   := tb_sched
sched_random_SEED  := 21
sched_random_ARGS  := +test=random +slots=3000

TESTS += sched_random_4
sched_random_4_FILES := $(SCHED_TB_FILES)
sched_random_4_TOP   := tb_sched4
sched_random_4_SEED  := 22
sched_random_4_ARGS  := +test=random +slots=4000

TESTS += sched_full
sched_full_FILES := $(SCHED_TB_FILES)
sched_full_TOP   := tb_sched
sched_full_SEED  := 23
sched_full_ARGS  := +test=full +slots=1000

TESTS += sched_full_4
sched_full_4_FILES := $(SCHED_TB_FILES)
sched_full_4_TOP   := tb_sched4
sched_full_4_SEED  := 24
sched_full_4_ARGS  := +test=full +slots=1000

TESTS += sched_fair
sched_fair_FILES := $(SCHED_TB_FILES)
sched_fair_TOP   := tb_sched
sched_fair_SEED  := 25
sched_fair_ARGS  := +test=fair

TESTS += sched_lock
sched_lock_FILES := $(SCHED_TB_FILES)
sched_lock_TOP   := tb_sched
sched_lock_SEED  := 26
sched_lock_ARGS  := +test=lock +slots=2000

TESTS += sched_lock_4
sched_lock_4_FILES := $(SCHED_TB_FILES)
sched_lock_4_TOP   := tb_sched4
sched_lock_4_SEED  := 27
sched_lock_4_ARGS  := +test=lock +slots=2000

TESTS += sched_reset
sched_reset_FILES := $(SCHED_TB_FILES)
sched_reset_TOP   := tb_sched
sched_reset_SEED  := 28
sched_reset_ARGS  := +test=reset +slots=2000

TESTS += xbar_random
xbar_random_FILES := $(XBAR_TB_FILES)
xbar_random_TOP   := tb_xbar
xbar_random_SEED  := 29
xbar_random_ARGS  :=

TESTS += sched_pattern
sched_pattern_FILES := $(SCHED_TB_FILES)
sched_pattern_TOP   := tb_sched
sched_pattern_SEED  := 30
sched_pattern_ARGS  := +test=pattern +slots=2000

TESTS += sched_pattern_4
sched_pattern_4_FILES := $(SCHED_TB_FILES)
sched_pattern_4_TOP   := tb_sched4
sched_pattern_4_SEED  := 31
sched_pattern_4_ARGS  := +test=pattern +slots=4000

TESTS += sched_pick
sched_pick_FILES := dv/sched/tb_sched_pick.f
sched_pick_TOP   := tb_sched_pick
sched_pick_SEED  := 32
sched_pick_ARGS  :=
