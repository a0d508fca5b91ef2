+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/port_rx/port_rx.f
-f rtl/fdb/fdb.f
-f rtl/psfp/psfp.f
-f rtl/ibuf/ibuf.f
-f rtl/sched/sched.f
-f rtl/xbar/xbar.f
-f rtl/obuf/obuf.f
-f rtl/tsel/tsel.f
-f rtl/port_tx/port_tx.f
-f rtl/time/time.f
-f rtl/csr/csr.f
rtl/top/alk_switch.v
