[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16
timeout 120

[engines]
smtbmc boolector

[script]
read_slang alk_fifo.v alk_fifo_formal.sv --top alk_fifo_formal
prep -top alk_fifo_formal

[files]
rtl/lib/alk_fifo.v
dv/formal/alk_fifo_formal.sv
