[tasks]
base
cover

[options]
base: mode bmc
base: depth 66
cover: mode cover
cover: depth 60
timeout 3600
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL alk_fifo.v alk_ram_sp.v alk_sched_table.v alk_sched_walk_ctx.v alk_sched_walk.v alk_resv_map_chk.sv alk_resv_walk_formal.sv --top alk_resv_walk_formal
prep -top alk_resv_walk_formal

[files]
rtl/include/alk_defs.vh
rtl/sched/alk_sched.vh
rtl/lib/alk_fifo.v
rtl/lib/alk_ram_sp.v
rtl/sched/alk_sched_table.v
rtl/sched/alk_sched_walk_ctx.v
rtl/sched/alk_sched_walk.v
dv/checkers/alk_resv_map_chk.sv
dv/formal/alk_resv_walk_formal.sv
