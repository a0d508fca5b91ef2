--timescale 1ns/1fs
+incdir+rtl/include
+incdir+rtl/tsel
+incdir+dv/egress
-f rtl/lib/lib.f
rtl/tsel/alk_tsel_gate.v
rtl/tsel/alk_tsel_cbs.v
rtl/tsel/alk_tsel_queue.v
rtl/tsel/alk_tsel_control.v
rtl/tsel/alk_tsel_launch.v
rtl/tsel/alk_tsel_egress.v
-f rtl/port_tx/port_tx.f
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_tsel_chk.sv
dv/checkers/alk_port_tx_chk.sv
dv/formal/alk_tsel_gate_props.sv
dv/egress/tb_egress.sv
