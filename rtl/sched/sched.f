+incdir+rtl/sched
rtl/sched/alk_sched_rr_pick.v
rtl/sched/alk_sched_level_arb.v
rtl/sched/alk_sched_match.v
rtl/sched/alk_sched_table.v
rtl/sched/alk_sched_walk_ctx.v
rtl/sched/alk_sched_walk.v
rtl/sched/alk_sched.v
