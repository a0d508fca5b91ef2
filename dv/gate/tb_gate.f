+incdir+rtl/include
+incdir+dv/model
+incdir+dv/top
rtl/lib/asap7/fakeram7_256x256.v
rtl/lib/asap7/fakeram7_64x256.v
rtl/lib/asap7/fakeram7_2048x39.v
rtl/lib/asap7/fakeram7_256x32.v
rtl/lib/asap7/fakeram7_256x34.v
rtl/lib/asap7/fakeram_256x128.v
rtl/lib/asap7/fakeram_256x64.v
rtl/lib/asap7/fakeram_512x8.v
rtl/lib/asap7/fakeram7_128x64.v
rtl/lib/asap7/fakeregfile_128x64.v
rtl/lib/asap7/fakeregfile_64x64.v
rtl/lib/asap7/fakeregfile_32x46.v
dv/top/alk_mac_if.sv
dv/top/alk_axil_if.sv
dv/model/alk_model_pkg.sv
dv/top/alk_tb_pkg.sv
dv/gate/tb_gate.sv
