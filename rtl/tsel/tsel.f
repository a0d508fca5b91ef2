+incdir+rtl/tsel
rtl/tsel/alk_tsel_gate.v
rtl/tsel/alk_tsel_cbs.v
rtl/tsel/alk_tsel_queue.v
rtl/tsel/alk_tsel_control.v
rtl/tsel/alk_tsel_launch.v
rtl/tsel/alk_tsel_egress.v
rtl/tsel/alk_tsel_walker_land.v
rtl/tsel/alk_tsel_walker_exec.v
rtl/tsel/alk_tsel_walker_ring.v
rtl/tsel/alk_tsel_walker.v
rtl/tsel/alk_tsel.v
