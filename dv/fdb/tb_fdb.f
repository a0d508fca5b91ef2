--timescale 1ns/1ps
+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/fdb/fdb.f
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_fdb_chk.sv
dv/fdb/tb_fdb.sv
