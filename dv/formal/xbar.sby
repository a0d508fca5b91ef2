[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 6
timeout 120

[engines]
smtbmc boolector

[script]
read_slang alk_reset_stage.v alk_xbar.v alk_xbar_formal.sv --top alk_xbar_formal
prep -top alk_xbar_formal

[files]
rtl/include/alk_defs.vh
rtl/lib/alk_reset_stage.v
rtl/xbar/alk_xbar.v
dv/formal/alk_xbar_formal.sv
