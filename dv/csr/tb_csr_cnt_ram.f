--timescale 1ns/1ps
+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/csr/csr.f
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_csr_chk.sv
dv/csr/tb_csr_cnt_ram.sv
