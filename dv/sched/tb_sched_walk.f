+incdir+rtl/include
+incdir+rtl/sched
-f rtl/lib/lib.f
rtl/sched/alk_sched_table.v
rtl/sched/alk_sched_walk_ctx.v
rtl/sched/alk_sched_walk.v
dv/sched/tb_sched_walk.sv
dv/sched/tb_sched_walk4.sv
dv/checkers/alk_resv_map_chk.sv
dv/checkers/alk_sched_walk_chk.sv
