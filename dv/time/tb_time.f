--timescale 1ns/1fs
+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/time/time.f
dv/checkers/alk_time_chk.sv
dv/time/tb_time.sv
