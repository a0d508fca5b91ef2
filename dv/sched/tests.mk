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

WALK_TB_FILES := dv/sched/tb_sched_walk.f

TESTS += sched_prematch
sched_prematch_FILES := $(SCHED_TB_FILES)
sched_prematch_TOP   := tb_sched
sched_prematch_SEED  := 33
sched_prematch_ARGS  := +test=prematch +slots=1500

TESTS += sched_prematch_4
sched_prematch_4_FILES := $(SCHED_TB_FILES)
sched_prematch_4_TOP   := tb_sched4
sched_prematch_4_SEED  := 34
sched_prematch_4_ARGS  := +test=prematch +slots=3000

TESTS += sched_prematch_pattern
sched_prematch_pattern_FILES := $(SCHED_TB_FILES)
sched_prematch_pattern_TOP   := tb_sched
sched_prematch_pattern_SEED  := 35
sched_prematch_pattern_ARGS  := +test=prematch_pattern +slots=1500

TESTS += sched_window
sched_window_FILES := $(SCHED_TB_FILES)
sched_window_TOP   := tb_sched
sched_window_SEED  := 36
sched_window_ARGS  := +test=window +slots=800

TESTS += sched_window_4
sched_window_4_FILES := $(SCHED_TB_FILES)
sched_window_4_TOP   := tb_sched4
sched_window_4_SEED  := 37
sched_window_4_ARGS  := +test=window +slots=800

TESTS += sched_walk_bounds
sched_walk_bounds_FILES := $(WALK_TB_FILES)
sched_walk_bounds_TOP   := tb_sched_walk
sched_walk_bounds_SEED  := 38
sched_walk_bounds_ARGS  := +test=bounds

TESTS += sched_walk_ppm_plus
sched_walk_ppm_plus_FILES := $(WALK_TB_FILES)
sched_walk_ppm_plus_TOP   := tb_sched_walk
sched_walk_ppm_plus_SEED  := 39
sched_walk_ppm_plus_ARGS  := +test=ppm +ppm=200

TESTS += sched_walk_ppm_minus
sched_walk_ppm_minus_FILES := $(WALK_TB_FILES)
sched_walk_ppm_minus_TOP   := tb_sched_walk
sched_walk_ppm_minus_SEED  := 40
sched_walk_ppm_minus_ARGS  := +test=ppm +ppm=-200

TESTS += sched_walk_past
sched_walk_past_FILES := $(WALK_TB_FILES)
sched_walk_past_TOP   := tb_sched_walk
sched_walk_past_SEED  := 41
sched_walk_past_ARGS  := +test=past

TESTS += sched_walk_extend
sched_walk_extend_FILES := $(WALK_TB_FILES)
sched_walk_extend_TOP   := tb_sched_walk
sched_walk_extend_SEED  := 42
sched_walk_extend_ARGS  := +test=extend

TESTS += sched_walk_truncate
sched_walk_truncate_FILES := $(WALK_TB_FILES)
sched_walk_truncate_TOP   := tb_sched_walk
sched_walk_truncate_SEED  := 43
sched_walk_truncate_ARGS  := +test=truncate +ppm=-200

TESTS += sched_walk_one
sched_walk_one_FILES := $(WALK_TB_FILES)
sched_walk_one_TOP   := tb_sched_walk
sched_walk_one_SEED  := 44
sched_walk_one_ARGS  := +test=one

TESTS += sched_walk_1024
sched_walk_1024_FILES := $(WALK_TB_FILES)
sched_walk_1024_TOP   := tb_sched_walk
sched_walk_1024_SEED  := 45
sched_walk_1024_ARGS  := +test=full

TESTS += sched_table_refuse
sched_table_refuse_FILES := $(WALK_TB_FILES)
sched_table_refuse_TOP   := tb_sched_walk
sched_table_refuse_SEED  := 46
sched_table_refuse_ARGS  := +test=refuse

TESTS += sched_table_refuse_4
sched_table_refuse_4_FILES := $(WALK_TB_FILES)
sched_table_refuse_4_TOP   := tb_sched_walk4
sched_table_refuse_4_SEED  := 47
sched_table_refuse_4_ARGS  := +test=refuse

TESTS += sched_walk_step_back
sched_walk_step_back_FILES := $(WALK_TB_FILES)
sched_walk_step_back_TOP   := tb_sched_walk
sched_walk_step_back_SEED  := 46
sched_walk_step_back_ARGS  := +test=step +offset=-700

TESTS += sched_walk_step_forward
sched_walk_step_forward_FILES := $(WALK_TB_FILES)
sched_walk_step_forward_TOP   := tb_sched_walk
sched_walk_step_forward_SEED  := 47
sched_walk_step_forward_ARGS  := +test=step +offset=1900

TESTS += sched_walk_set
sched_walk_set_FILES := $(WALK_TB_FILES)
sched_walk_set_TOP   := tb_sched_walk
sched_walk_set_SEED  := 48
sched_walk_set_ARGS  := +test=set

TESTS += sched_walk_step_deep_forward
sched_walk_step_deep_forward_FILES := $(WALK_TB_FILES)
sched_walk_step_deep_forward_TOP   := tb_sched_walk
sched_walk_step_deep_forward_SEED  := 49
sched_walk_step_deep_forward_ARGS  := +test=step_deep +offset=1200000 +land=1023 +into=5

TESTS += sched_walk_step_deep_back
sched_walk_step_deep_back_FILES := $(WALK_TB_FILES)
sched_walk_step_deep_back_TOP   := tb_sched_walk
sched_walk_step_deep_back_SEED  := 50
sched_walk_step_deep_back_ARGS  := +test=step_deep +offset=-50000 +land=1023 +into=5

TESTS += sched_walk_step_first
sched_walk_step_first_FILES := $(WALK_TB_FILES)
sched_walk_step_first_TOP   := tb_sched_walk
sched_walk_step_first_SEED  := 51
sched_walk_step_first_ARGS  := +test=step_deep +offset=-50000 +land=0 +into=0

TESTS += sched_walk_step_early_forward
sched_walk_step_early_forward_FILES := $(WALK_TB_FILES)
sched_walk_step_early_forward_TOP   := tb_sched_walk
sched_walk_step_early_forward_SEED  := 52
sched_walk_step_early_forward_ARGS  := +test=step_deep +offset=1200000 +land=1023 +into=5 +at=100

TESTS += sched_walk_step_early_back
sched_walk_step_early_back_FILES := $(WALK_TB_FILES)
sched_walk_step_early_back_TOP   := tb_sched_walk
sched_walk_step_early_back_SEED  := 53
sched_walk_step_early_back_ARGS  := +test=step_deep +offset=-50000 +land=1023 +into=5 +at=100

TESTS += sched_walk_step_commands
sched_walk_step_commands_FILES := $(WALK_TB_FILES)
sched_walk_step_commands_TOP   := tb_sched_walk
sched_walk_step_commands_SEED  := 54
sched_walk_step_commands_ARGS  := +test=step_deep +offset=1200000 +land=1023 +into=5 +at=100 +commands=1

TESTS += sched_walk_step_admin
sched_walk_step_admin_FILES := $(WALK_TB_FILES)
sched_walk_step_admin_TOP   := tb_sched_walk
sched_walk_step_admin_SEED  := 55
sched_walk_step_admin_ARGS  := +test=step_deep +offset=-50000 +land=1023 +into=5 +land_list=1

TESTS += sched_walk_step_cut
sched_walk_step_cut_FILES := $(WALK_TB_FILES)
sched_walk_step_cut_TOP   := tb_sched_walk
sched_walk_step_cut_SEED  := 56
sched_walk_step_cut_ARGS  := +test=step_deep +offset=1200000 +land=0 +into=7 +cut=15000

TESTS += sched_walk_step_twice
sched_walk_step_twice_FILES := $(WALK_TB_FILES)
sched_walk_step_twice_TOP   := tb_sched_walk
sched_walk_step_twice_SEED  := 57
sched_walk_step_twice_ARGS  := +test=step_deep +offset=1200000 +land=1023 +into=5 +second

TESTS += sched_walk_step_change
sched_walk_step_change_FILES := $(WALK_TB_FILES)
sched_walk_step_change_TOP   := tb_sched_walk
sched_walk_step_change_SEED  := 58
sched_walk_step_change_ARGS  := +test=step_deep +offset=1200000 +land=1023 +into=5 +at=100 +change=1000

TESTS += sched_walk_step_set
sched_walk_step_set_FILES := $(WALK_TB_FILES)
sched_walk_step_set_TOP   := tb_sched_walk
sched_walk_step_set_SEED  := 59
sched_walk_step_set_ARGS  := +test=step_deep +offset=1200000 +land=1023 +into=5 +set_during
