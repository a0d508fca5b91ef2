TESTS += list_timer list_timer_seed2
list_timer_FILES       := dv/listtimer/tb_list_timer.f
list_timer_TOP         := tb_list_timer
list_timer_SEED        := 1
list_timer_ARGS        := +seed=1
list_timer_seed2_FILES := dv/listtimer/tb_list_timer.f
list_timer_seed2_TOP   := tb_list_timer
list_timer_seed2_SEED  := 2
list_timer_seed2_ARGS  := +seed=2
TESTS += list_timer_random_init
list_timer_random_init_FILES       := dv/listtimer/tb_list_timer.f
list_timer_random_init_TOP         := tb_list_timer
list_timer_random_init_SEED        := 3
list_timer_random_init_ARGS        := +seed=3
list_timer_random_init_RANDOM_INIT := alk_list_timer alk_list_timer_view alk_list_timer_change alk_list_timer_seq alk_list_timer_status alk_list_timer_add
