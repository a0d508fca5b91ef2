--timescale 1ns/1ps
+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/port_rx/port_rx.f
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_port_rx_chk.sv
dv/ingress/tb_port_rx_reset.sv
