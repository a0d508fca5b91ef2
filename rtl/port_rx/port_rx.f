+incdir+rtl/include
rtl/port_rx/alk_port_rx.v
