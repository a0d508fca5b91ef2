TESTS += time_replica time_replica_seed2
time_replica_FILES       := dv/time/tb_time.f
time_replica_TOP         := tb_time
time_replica_SEED        := 1
time_replica_ARGS        :=
time_replica_seed2_FILES := dv/time/tb_time.f
time_replica_seed2_TOP   := tb_time
time_replica_seed2_SEED  := 2
time_replica_seed2_ARGS  :=

TESTS += time_calc
time_calc_FILES := dv/time/tb_time_calc.f
time_calc_TOP   := tb_time_calc
time_calc_SEED  := 1
time_calc_ARGS  :=

TESTS += time_step time_step_seed2 time_step_seed3
time_step_FILES       := dv/time/tb_time.f
time_step_TOP         := tb_time
time_step_SEED        := 1
time_step_ARGS        := +test=steps
time_step_seed2_FILES := dv/time/tb_time.f
time_step_seed2_TOP   := tb_time
time_step_seed2_SEED  := 2
time_step_seed2_ARGS  := +test=steps
time_step_seed3_FILES := dv/time/tb_time.f
time_step_seed3_TOP   := tb_time
time_step_seed3_SEED  := 3
time_step_seed3_ARGS  := +test=steps

TESTS += time_set_step
time_set_step_FILES := dv/time/tb_time.f
time_set_step_TOP   := tb_time
time_set_step_SEED  := 1
time_set_step_ARGS  := +test=set_step
