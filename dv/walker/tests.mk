TESTS += walker_exec_long \
  walker_exec_one \
  walker_exec_short16 \
  walker_exec_late \
  walker_exec_change \
  walker_exec_change_seed2 \
  walker_exec_step \
  walker_exec_reset \
  walker_exec_reset_seed2 \
  walker_past \
  walker_ext \
  walker_ext_seed2 \
  walker_len256 \
  walker_one \
  walker_short16 \
  walker_step \
  walker_reset \
  walker_table \
  walker_past_running \
  walker_calc_queue
walker_exec_long_FILES         := dv/walker/tb_walker_exec.f
walker_exec_long_TOP           := tb_walker_exec
walker_exec_long_SEED          := 1
walker_exec_long_ARGS          := +test=long
walker_exec_one_FILES          := dv/walker/tb_walker_exec.f
walker_exec_one_TOP            := tb_walker_exec
walker_exec_one_SEED           := 1
walker_exec_one_ARGS           := +test=one
walker_exec_short16_FILES      := dv/walker/tb_walker_exec.f
walker_exec_short16_TOP        := tb_walker_exec
walker_exec_short16_SEED       := 1
walker_exec_short16_ARGS       := +test=short
walker_exec_late_FILES         := dv/walker/tb_walker_exec.f
walker_exec_late_TOP           := tb_walker_exec
walker_exec_late_SEED          := 1
walker_exec_late_ARGS          := +test=late
walker_exec_change_FILES       := dv/walker/tb_walker_exec.f
walker_exec_change_TOP         := tb_walker_exec
walker_exec_change_SEED        := 1
walker_exec_change_ARGS        := +test=change
walker_exec_change_seed2_FILES := dv/walker/tb_walker_exec.f
walker_exec_change_seed2_TOP   := tb_walker_exec
walker_exec_change_seed2_SEED  := 2
walker_exec_change_seed2_ARGS  := +test=change
walker_exec_step_FILES         := dv/walker/tb_walker_exec.f
walker_exec_step_TOP           := tb_walker_exec
walker_exec_step_SEED          := 1
walker_exec_step_ARGS          := +test=step
walker_exec_reset_FILES        := dv/walker/tb_walker_exec.f
walker_exec_reset_TOP          := tb_walker_exec
walker_exec_reset_SEED         := 1
walker_exec_reset_ARGS         := +test=reset
walker_exec_reset_seed2_FILES  := dv/walker/tb_walker_exec.f
walker_exec_reset_seed2_TOP    := tb_walker_exec
walker_exec_reset_seed2_SEED   := 2
walker_exec_reset_seed2_ARGS   := +test=reset
walker_past_FILES              := dv/walker/tb_walker.f
walker_past_TOP                := tb_walker
walker_past_SEED               := 1
walker_past_ARGS               := +test=past
walker_ext_FILES               := dv/walker/tb_walker.f
walker_ext_TOP                 := tb_walker
walker_ext_SEED                := 1
walker_ext_ARGS                := +test=ext
walker_ext_seed2_FILES         := dv/walker/tb_walker.f
walker_ext_seed2_TOP           := tb_walker
walker_ext_seed2_SEED          := 2
walker_ext_seed2_ARGS          := +test=ext
walker_len256_FILES            := dv/walker/tb_walker.f
walker_len256_TOP              := tb_walker
walker_len256_SEED             := 1
walker_len256_ARGS             := +test=len256
walker_one_FILES               := dv/walker/tb_walker.f
walker_one_TOP                 := tb_walker
walker_one_SEED                := 1
walker_one_ARGS                := +test=one
walker_short16_FILES           := dv/walker/tb_walker.f
walker_short16_TOP             := tb_walker
walker_short16_SEED            := 1
walker_short16_ARGS            := +test=short16
walker_step_FILES              := dv/walker/tb_walker.f
walker_step_TOP                := tb_walker
walker_step_SEED               := 1
walker_step_ARGS               := +test=step
walker_reset_FILES             := dv/walker/tb_walker.f
walker_reset_TOP               := tb_walker
walker_reset_SEED              := 1
walker_reset_ARGS              := +test=reset
walker_table_FILES             := dv/walker/tb_walker.f
walker_table_TOP               := tb_walker
walker_table_SEED              := 1
walker_table_ARGS              := +test=table
walker_past_running_FILES      := dv/walker/tb_walker.f
walker_past_running_TOP        := tb_walker
walker_past_running_SEED       := 1
walker_past_running_ARGS       := +test=past_running
walker_calc_queue_FILES        := dv/walker/tb_walker.f
walker_calc_queue_TOP          := tb_walker
walker_calc_queue_SEED         := 1
walker_calc_queue_ARGS         := +test=calc_queue
TESTS += walker_short16_random
walker_short16_random_FILES       := dv/walker/tb_walker.f
walker_short16_random_TOP         := tb_walker
walker_short16_random_SEED        := 3
walker_short16_random_ARGS        := +test=short16
walker_short16_random_RANDOM_INIT := alk_tsel_walker alk_tsel_walker_exec alk_tsel_walker_ring alk_list_timer alk_list_timer_view alk_list_timer_change alk_list_timer_seq alk_list_timer_status alk_list_timer_add alk_ram_1r1w
TESTS += walker_step_deep
walker_step_deep_FILES := dv/walker/tb_walker.f
walker_step_deep_TOP   := tb_walker
walker_step_deep_SEED  := 4
walker_step_deep_ARGS  := +test=step_deep
