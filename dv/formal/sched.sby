[tasks]
base
step
cover

[options]
base: mode bmc
base: depth 4
step: mode prove
step: depth 4
cover: mode cover
cover: depth 12
timeout 1800

[engines]
base: abc bmc3
step: smtbmc --induction yices
cover: smtbmc yices

[script]
read_slang alk_sched_rr_pick.v alk_sched_level_arb.v alk_sched_match.v alk_resv_map_chk.sv alk_sched_formal.sv --top alk_sched_formal
prep -top alk_sched_formal

[files]
rtl/include/alk_defs.vh
rtl/sched/alk_sched_rr_pick.v
rtl/sched/alk_sched_level_arb.v
rtl/sched/alk_sched_match.v
dv/checkers/alk_resv_map_chk.sv
dv/formal/alk_sched_formal.sv
