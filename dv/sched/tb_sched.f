+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/sched/sched.f
-f rtl/xbar/xbar.f
dv/checkers/alk_sched_chk.sv
dv/checkers/alk_xbar_chk.sv
dv/sched/alk_sched_model_pkg.sv
dv/sched/tb_sched.sv
dv/sched/tb_sched4.sv
