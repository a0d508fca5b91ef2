[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
cover: mode cover
cover: depth 140
timeout 900

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang alk_sync_bit.v alk_sync_reset.v alk_port_reset.v alk_port_reset_formal.sv --top alk_port_reset_formal
prep -top alk_port_reset_formal

[files]
rtl/lib/alk_sync_bit.v
rtl/lib/alk_sync_reset.v
rtl/lib/alk_port_reset.v
dv/formal/alk_port_reset_formal.sv
