+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/obuf/obuf.f
dv/checkers/alk_obuf_chk.sv
dv/obuf/tb_obuf.sv
dv/obuf/tb_obuf4.sv
