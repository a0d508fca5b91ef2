[tasks]
base
model
cover
tight

[options]
base: mode bmc
base: depth 26
model: mode bmc
model: depth 20
cover: mode cover
cover: depth 20
tight: mode cover
tight: depth 26
tight: skip 24
timeout 3600

[engines]
base: smtbmc bitwuzla
model: smtbmc bitwuzla
cover: smtbmc yices
tight: smtbmc yices

[script]
base: read_slang -D ALK_PROOF alk_tsel_gate.v alk_tsel_cbs.v alk_tsel_launch.v alk_tsel_control.v alk_tsel_queue.v alk_tsel_gate_props.sv alk_tsel_gate_formal.sv --top alk_tsel_gate_formal
model: read_slang -D ALK_PROOF -D ALK_PROOF_MODEL alk_tsel_gate.v alk_tsel_cbs.v alk_tsel_launch.v alk_tsel_control.v alk_tsel_queue.v alk_tsel_gate_props.sv alk_tsel_gate_formal.sv --top alk_tsel_gate_formal
cover: read_slang -D ALK_PROOF alk_tsel_gate.v alk_tsel_cbs.v alk_tsel_launch.v alk_tsel_control.v alk_tsel_queue.v alk_tsel_gate_props.sv alk_tsel_gate_formal.sv --top alk_tsel_gate_formal
tight: read_slang -D ALK_PROOF -D ALK_PROOF_TIGHT alk_tsel_gate.v alk_tsel_cbs.v alk_tsel_launch.v alk_tsel_control.v alk_tsel_queue.v alk_tsel_gate_props.sv alk_tsel_gate_formal.sv --top alk_tsel_gate_formal
prep -top alk_tsel_gate_formal
flatten
memory_map -formal
techmap t:$shiftx
setundef -undriven -zero
setundef -zero

[files]
rtl/include/alk_defs.vh
rtl/tsel/alk_tsel.vh
rtl/tsel/alk_tsel_duration.vh
rtl/tsel/alk_tsel_gate.v
rtl/tsel/alk_tsel_cbs.v
rtl/tsel/alk_tsel_launch.v
rtl/tsel/alk_tsel_control.v
rtl/tsel/alk_tsel_queue.v
dv/formal/alk_tsel_gate_props.sv
dv/formal/alk_tsel_gate_formal.sv
