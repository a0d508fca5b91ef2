TESTS += model_sched
model_sched_FILES := dv/model/tb_model.f
model_sched_TOP   := tb_model
model_sched_SEED  := 1
model_sched_ARGS  :=
