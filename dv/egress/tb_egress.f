--timescale 1ns/1fs
+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/tsel/tsel.f
-f rtl/port_tx/port_tx.f
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_tsel_chk.sv
dv/checkers/alk_port_tx_chk.sv
dv/egress/tb_egress.sv
