--timescale 1ns/1ps
+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/ibuf/ibuf.f
dv/checkers/alk_ibuf_chk.sv
dv/ibuf/tb_ibuf.sv
