--timescale 1ns/1ps
+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/port_tx/port_tx.f
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_port_tx_chk.sv
dv/egress/tb_port_tx_reset.sv
