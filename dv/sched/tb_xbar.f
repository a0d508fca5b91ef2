+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/xbar/xbar.f
dv/checkers/alk_xbar_chk.sv
dv/sched/tb_xbar.sv
