--timescale 1ns/1fs
+incdir+rtl/include
+incdir+rtl/tsel
-f rtl/lib/lib.f
-f rtl/tsel/tsel.f
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_tsel_chk.sv
dv/formal/alk_tsel_gate_props.sv
dv/egress/tb_tsel.sv
