[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 40
prove: mode prove
cover: mode cover
cover: depth 40
timeout 900

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
read_slang alk_ram_1r1w.v alk_ibuf_desc_pool.v alk_ibuf_voq.v alk_ibuf_voq_formal.sv --top alk_ibuf_voq_formal
prep -top alk_ibuf_voq_formal
flatten
memory_map
techmap t:$shiftx
setundef -undriven -zero
setundef -zero

[files]
rtl/include/alk_defs.vh
rtl/lib/alk_ram_1r1w.v
rtl/ibuf/alk_ibuf_desc_pool.v
rtl/ibuf/alk_ibuf_voq.v
dv/formal/alk_ibuf_voq_formal.sv
