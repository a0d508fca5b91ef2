--timescale 1ns/1ps
+incdir+rtl/include
+incdir+dv/walker
-f rtl/lib/lib.f
rtl/tsel/alk_tsel_walker_land.v
rtl/tsel/alk_tsel_walker_exec.v
rtl/tsel/alk_tsel_walker_ring.v
rtl/tsel/alk_tsel_walker.v
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_tsel_walker_chk.sv
dv/walker/tb_walker.sv
