rtl/sched/alk_sched_rr_pick.v
rtl/sched/alk_sched_level_arb.v
rtl/sched/alk_sched.v
