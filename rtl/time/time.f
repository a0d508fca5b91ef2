+incdir+rtl/time
rtl/time/alk_time_scale.v
rtl/time/alk_time_replica.v
rtl/time/alk_time_loop.v
rtl/time/alk_time_calc.v
rtl/time/alk_time_step.v
rtl/time/alk_time.v
