+incdir+rtl/include
-f rtl/lib/lib.f
+incdir+rtl/sched
rtl/sched/alk_sched_rr_pick.v
rtl/sched/alk_sched_level_arb.v
rtl/sched/alk_sched_match.v
-f rtl/xbar/xbar.f
dv/checkers/alk_resv_map_chk.sv
dv/checkers/alk_sched_chk.sv
dv/checkers/alk_xbar_chk.sv
dv/formal/alk_sched_props.sv
dv/sched/alk_sched_model_pkg.sv
dv/sched/tb_sched.sv
dv/sched/tb_sched4.sv
