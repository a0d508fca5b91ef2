+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/sched/sched.f
dv/checkers/alk_resv_map_chk.sv
dv/checkers/alk_sched_chk.sv
dv/sched/tb_sched_pick.sv
