--timescale 1ns/1ps
+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/lib/asap7.f
dv/checkers/alk_lib_chk.sv
dv/lib/tb_lib_ram.sv
