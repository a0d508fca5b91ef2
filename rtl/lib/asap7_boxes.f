rtl/lib/asap7/alk_ram_sp_tiles.v
rtl/lib/asap7/alk_ram_sp_macro.v
rtl/lib/asap7/alk_ram_1r1w_tiles.v
rtl/lib/asap7/alk_ram_1r1w_macro.v
rtl/lib/asap7/box/fakeram7_256x256.v
rtl/lib/asap7/box/fakeram7_64x256.v
rtl/lib/asap7/box/fakeram7_2048x39.v
rtl/lib/asap7/box/fakeram7_256x32.v
rtl/lib/asap7/box/fakeram7_256x34.v
rtl/lib/asap7/box/fakeram_256x128.v
rtl/lib/asap7/box/fakeram_256x64.v
rtl/lib/asap7/box/fakeram_512x8.v
rtl/lib/asap7/box/fakeram7_128x64.v
rtl/lib/asap7/box/fakeregfile_128x64.v
rtl/lib/asap7/box/fakeregfile_64x64.v
rtl/lib/asap7/box/fakeregfile_32x46.v
