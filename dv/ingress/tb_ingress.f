+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/port_rx/port_rx.f
-f rtl/psfp/psfp.f
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_port_rx_chk.sv
dv/checkers/alk_psfp_chk.sv
dv/ingress/ingress_model_pkg.sv
dv/ingress/tb_ingress.sv
