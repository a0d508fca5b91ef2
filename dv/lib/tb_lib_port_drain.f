--timescale 1ns/1ps
+incdir+rtl/include
-f rtl/lib/lib.f
dv/checkers/alk_lib_chk.sv
dv/lib/tb_lib_port_drain.sv
