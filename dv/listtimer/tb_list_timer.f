--timescale 1ns/1ps
+incdir+rtl/include
+incdir+dv/listtimer
-f rtl/lib/lib.f
-f rtl/time/time.f
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_time_chk.sv
dv/listtimer/tb_list_timer.sv
