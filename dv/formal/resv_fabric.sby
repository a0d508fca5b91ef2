[tasks]
base
cover

[options]
base: mode bmc
base: depth 72
cover: mode cover
cover: depth 72
timeout 7200

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL alk_fifo.v alk_ram_sp.v alk_sched_table.v alk_sched_walk_ctx.v alk_sched_walk.v alk_sched_rr_pick.v alk_sched_level_arb.v alk_sched_match.v alk_reset_stage.v alk_xbar.v alk_resv_map_chk.sv alk_resv_walk_formal.sv alk_resv_fabric_formal.sv --top alk_resv_fabric_formal
prep -top alk_resv_fabric_formal

[files]
rtl/include/alk_defs.vh
rtl/sched/alk_sched.vh
rtl/lib/alk_fifo.v
rtl/lib/alk_ram_sp.v
rtl/sched/alk_sched_table.v
rtl/sched/alk_sched_walk_ctx.v
rtl/sched/alk_sched_walk.v
rtl/sched/alk_sched_rr_pick.v
rtl/sched/alk_sched_level_arb.v
rtl/sched/alk_sched_match.v
rtl/lib/alk_reset_stage.v
rtl/xbar/alk_xbar.v
dv/checkers/alk_resv_map_chk.sv
dv/formal/alk_resv_walk_formal.sv
dv/formal/alk_resv_fabric_formal.sv
