+incdir+rtl/include
+incdir+dv/model
+incdir+dv/top
-f rtl/alk_switch.f
dv/top/alk_mac_if.sv
dv/top/alk_axil_if.sv
dv/model/alk_model_pkg.sv
dv/top/alk_tb_pkg.sv
dv/top/tb_top.sv
-f dv/checkers.f
