--timescale 1ns/1ps
+incdir+rtl/include
+incdir+rtl/psfp
-f rtl/lib/lib.f
-f rtl/psfp/psfp.f
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_psfp_chk.sv
dv/psfp/psfp_model_pkg.sv
dv/psfp/tb_psfp.sv
