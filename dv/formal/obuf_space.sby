[tasks]
base
cover

[options]
base: mode bmc
base: depth 12
timeout 420
cover: mode cover
cover: depth 60

[engines]
base: abc bmc3
cover: smtbmc boolector

[script]
read_slang alk_obuf_space.v alk_obuf_space_formal.sv --top alk_obuf_space_formal
prep -top alk_obuf_space_formal

[files]
rtl/include/alk_defs.vh
rtl/obuf/alk_obuf_space.v
dv/formal/alk_obuf_space_formal.sv
